#include <cmath>
#include <functional>
#include <random>
#include <vector>

#include "check.h"
#include "npa_model.h"
#include "npa_regs.h"

using namespace npa;

namespace {

constexpr uint64_t kAbortBit = uint64_t{1} << 33;
constexpr uint64_t kOvrBit = uint64_t{1} << 34;
constexpr uint64_t kClampBit = uint64_t{1} << 35;

Config make_config(int nch, int cps, int nbeam, int adc_w, int dly_depth, int nlaw) {
  Config config;
  config.nch = nch;
  config.cps = cps;
  config.nbeam = nbeam;
  config.adc_w = adc_w;
  config.dly_depth = dly_depth;
  config.nlaw = nlaw;
  return config;
}

// TESTBENCH HELPERS
struct Bench {
  Model model;
  std::vector<int> adc = std::vector<int>(kMaxChannels, 0);
  std::vector<int> ovr = std::vector<int>(kMaxChannels, 0);

  explicit Bench(const Config& config) : model(config) {}

  uint32_t read(uint32_t addr) {
    uint32_t data = 0;
    CHECK_EQ(model.axi_read(addr, &data), kRespOkay);
    return data;
  }

  void write(uint32_t addr, uint32_t data) { CHECK_EQ(model.axi_write(addr, data, 0xF), kRespOkay); }

  void strobe() { model.strobe(adc.data(), ovr.data()); }

  // Strobes with ADC values from a function of the wall index.
  void run_to(uint64_t wall, const std::function<int(int, uint64_t)>& value) {
    while (model.wall() < wall) {
      for (int i = 0; i < model.config().nch; i++) adc[i] = value(i, model.wall());
      strobe();
    }
  }

  void idle_strobes(int count) {
    std::fill(adc.begin(), adc.end(), 0);
    for (int k = 0; k < count; k++) strobe();
  }

  std::vector<Beat> drain_rec(int beam) {
    std::vector<Beat> beats;
    Beat beat;
    while (model.rec_pop(beam, &beat)) beats.push_back(beat);
    return beats;
  }

  std::vector<Beat> drain_gate(int beam) {
    std::vector<Beat> beats;
    Beat beat;
    while (model.gate_pop(beam, &beat)) beats.push_back(beat);
    return beats;
  }

  // A law with knot 0 at sample 0, the other knots unreached, gates off.
  void plain_law(int law) {
    write(NPA_LAW_HDR(law, 0), 0xFFFF0000u);
    for (int w = 1; w < 16; w++) write(NPA_LAW_HDR(law, w), w < 4 ? 0xFFFFFFFFu : 0u);
    for (int i = 0; i < model.config().nch; i++) {
      write(NPA_LAW_TXAP(law, i), 0);
      for (int k = 0; k < 8; k++) {
        write(NPA_LAW_KNOT(law, k, i), 0);
        write(NPA_LAW_KNOT(law, k, i) + 4, 0);
      }
    }
  }

  void set_delay(int law, int channel, uint32_t delay64) {
    write(NPA_LAW_KNOT(law, 0, channel), delay64 & 0x3FFFF);
    write(NPA_LAW_KNOT(law, 0, channel) + 4, 0);
  }

  void start_sweep(uint32_t sweep) {
    write(NPA_SWEEP_NEXT, sweep);
    write(NPA_CMD, NPA_CMD_SWAP);
    write(NPA_CMD, NPA_CMD_ARM);
  }
};

std::vector<int> samples_of(const std::vector<Beat>& beats) {
  std::vector<int> samples;
  for (const Beat& beat : beats) {
    if (beat.last) break;
    for (int lane = 0; lane < 4; lane++) {
      samples.push_back(static_cast<int16_t>((beat.data >> (16 * lane)) & 0xFFFF));
    }
  }
  return samples;
}

uint64_t last_wall(uint64_t fire, int start, int length) {
  return fire + start + length + kRoll - 1 + kDMin;
}

// REGISTERS
void test_reset_values() {
  Bench bench(make_config(64, 4, 4, 12, 1024, 256));
  CHECK_EQ(bench.read(NPA_ID), NPA_ID_VALUE);
  CHECK_EQ(bench.read(NPA_PARAM0), 0x000C4440u);
  CHECK_EQ(bench.read(NPA_PARAM1), 0x01000400u);
  CHECK_EQ(bench.read(NPA_CTRL), 0u);
  CHECK_EQ(bench.read(NPA_CMD), 0u);
  CHECK_EQ(bench.read(NPA_STATUS), NPA_STATUS_PIPE_IDLE);
  CHECK_EQ(bench.read(NPA_ERR), 0u);
  CHECK_EQ(bench.read(NPA_IRQ_STATUS), 0u);
  CHECK_EQ(bench.read(NPA_IRQ_ENABLE), 0u);
  CHECK_EQ(bench.read(NPA_PRF_PERIOD), 0u);
  CHECK_EQ(bench.read(NPA_WDOG), 4096u);
  CHECK_EQ(bench.read(NPA_SWEEP_NEXT), 0u);
  CHECK_EQ(bench.read(NPA_SWEEP_ACTIVE), 0u);
  CHECK_EQ(bench.read(NPA_START_DELAY), 47u);
  CHECK_EQ(bench.read(NPA_REC_LEN), 64u);
  CHECK_EQ(bench.read(NPA_DECIM), 1u);
  CHECK_EQ(bench.read(NPA_MODE), 0u);
  CHECK_EQ(bench.read(NPA_DC_SHIFT), 0u);
  CHECK_EQ(bench.read(NPA_NORM_SHIFT), 6u);
  CHECK_EQ(bench.read(NPA_PULSE_WIDTH), 8u);
  CHECK_EQ(bench.read(NPA_FIR_A(31)), 16384u);
  CHECK_EQ(bench.read(NPA_FIR_B(31)), 16384u);
  CHECK_EQ(bench.read(NPA_FIR_A(0)), 0u);
  CHECK_EQ(bench.read(NPA_FIR_B(30)), 0u);
  const uint32_t hilbert[8] = {20676, 6415, 3319, 1877, 1044, 539, 253, 124};
  for (int k = 0; k < 8; k++) CHECK_EQ(bench.read(NPA_HILBERT(k)), hilbert[k]);
  CHECK_EQ(bench.read(NPA_TCG_POS(0)), 0x01000000u);
  CHECK_EQ(bench.read(NPA_TCG_POS(1)) & 0xFFFF, 0xFFFFu);
  CHECK_EQ(bench.read(NPA_TCG_POS(15)) & 0xFFFF, 0xFFFFu);
  CHECK_EQ(bench.read(NPA_TCG_SLOPE(0)), 0u);
  CHECK_EQ(bench.read(NPA_GAIN_TRIM(0)), 0x4000u);
  CHECK_EQ(bench.read(NPA_GAIN_TRIM(63)), 0x4000u);
  for (int w = 0; w < 4; w++) CHECK_EQ(bench.read(NPA_OVR_CH(w)), 0u);
  for (uint32_t addr = NPA_CNT_OVERRUN; addr <= NPA_CNT_SKIPPED; addr += 4) CHECK_EQ(bench.read(addr), 0u);

  Bench odd(make_config(100, 8, 8, 14, 4096, 32));
  CHECK_EQ(odd.read(NPA_PARAM0), 0x000E8864u);
  CHECK_EQ(odd.read(NPA_PARAM1), 0x00201000u);
  CHECK_EQ(odd.read(NPA_NORM_SHIFT), 7u);
  Bench small(make_config(16, 2, 1, 10, 256, 32));
  CHECK_EQ(small.read(NPA_NORM_SHIFT), 4u);
  CHECK_EQ(small.read(NPA_PARAM0), 0x000A1210u);
}

void test_unmapped() {
  Bench bench(make_config(64, 4, 4, 12, 1024, 32));
  const uint32_t holes[] = {0x00C,   0x028,   0x02C,   0x05C,   0x068,   0x07C,   0x088,   0x0FC,
                            0x11C,   0x200,   0x0FFC,  0x1120,  0x1280,  0x1500,  0x2080,  0x2480,
                            0x2800,  0x3FFFFC,
                            NPA_LAW_BASE(32),
                            NPA_LAW_KNOT(0, 0, 64),
                            NPA_LAW_KNOT(3, 7, 127) + 4,
                            NPA_LAW_TXAP(0, 64),
                            NPA_LAW_BASE(0) + 0x2240,
                            NPA_LAW_BASE(5) + 0x3FFC};
  for (uint32_t addr : holes) {
    uint32_t data = 0xDEAD;
    CHECK_EQ(bench.model.axi_read(addr, &data), kRespSlverr);
    CHECK_EQ(data, 0u);
    CHECK_EQ(bench.model.axi_write(addr, 0xFFFFFFFFu, 0xF), kRespSlverr);
  }
  CHECK_EQ(bench.read(NPA_GAIN_TRIM(63)), 0x4000u);
  CHECK_EQ(bench.read(NPA_SEQ(0, 31)), 0u);
  CHECK_EQ(bench.read(NPA_LAW_HDR(31, 15)), 0u);
  CHECK_EQ(bench.read(NPA_LAW_HDR(31, 7)), 0u);
  CHECK_EQ(bench.read(NPA_ERR), 0u);

  // RO registers accept a write and keep their value
  bench.write(NPA_ID, 0);
  bench.write(NPA_SWEEP_ACTIVE, 0xFFFFFFFFu);
  bench.write(NPA_STATUS, 0xFFFFFFFFu);
  CHECK_EQ(bench.read(NPA_ID), NPA_ID_VALUE);
  CHECK_EQ(bench.read(NPA_SWEEP_ACTIVE), 0u);
}

void test_clamps() {
  Bench bench(make_config(64, 4, 4, 12, 1024, 32));
  bench.write(NPA_START_DELAY, 10);
  CHECK_EQ(bench.read(NPA_START_DELAY), 47u);
  CHECK_EQ(bench.read(NPA_ERR), 1u << 7);
  CHECK_EQ(bench.read(NPA_IRQ_STATUS), NPA_IRQ_ERROR);
  bench.write(NPA_START_DELAY, 0x12345);
  CHECK_EQ(bench.read(NPA_START_DELAY), 0x2345u);
  bench.write(NPA_REC_LEN, 0);
  CHECK_EQ(bench.read(NPA_REC_LEN), 64u);
  bench.write(NPA_REC_LEN, 20000);
  CHECK_EQ(bench.read(NPA_REC_LEN), 16384u);
  bench.write(NPA_REC_LEN, 0x8041);
  CHECK_EQ(bench.read(NPA_REC_LEN), 65u);
  bench.write(NPA_DECIM, 0);
  CHECK_EQ(bench.read(NPA_DECIM), 1u);
  bench.write(NPA_DECIM, 31);
  CHECK_EQ(bench.read(NPA_DECIM), 16u);
  bench.write(NPA_DECIM, 0x27);
  CHECK_EQ(bench.read(NPA_DECIM), 7u);
  bench.write(NPA_PULSE_WIDTH, 0);
  CHECK_EQ(bench.read(NPA_PULSE_WIDTH), 1u);
  bench.write(NPA_PULSE_WIDTH, 0x1FF);
  CHECK_EQ(bench.read(NPA_PULSE_WIDTH), 0xFFu);
  bench.write(NPA_MODE, 0xFFFFFFFFu);
  CHECK_EQ(bench.read(NPA_MODE), 1u);
  bench.write(NPA_DC_SHIFT, 0xFFFFFFFFu);
  CHECK_EQ(bench.read(NPA_DC_SHIFT), 15u);
  bench.write(NPA_NORM_SHIFT, 0xFFFFFFFFu);
  CHECK_EQ(bench.read(NPA_NORM_SHIFT), 7u);
  bench.write(NPA_FIR_A(3), 0xFFFF8001u);
  CHECK_EQ(bench.read(NPA_FIR_A(3)), 0x8001u);
  bench.write(NPA_TCG_SLOPE(4), 0x80000001u);
  CHECK_EQ(bench.read(NPA_TCG_SLOPE(4)), 0x80000001u);
  bench.write(NPA_TCG_POS(4), 0x12345678u);
  CHECK_EQ(bench.read(NPA_TCG_POS(4)), 0x12345678u);
  bench.write(NPA_SWEEP_NEXT, 0xFFFFFFFFu);
  CHECK_EQ(bench.read(NPA_SWEEP_NEXT), 0x00200007u);
  bench.write(NPA_CTRL, 0xFFFFFFFFu);
  CHECK_EQ(bench.read(NPA_CTRL), 7u);
  bench.write(NPA_IRQ_ENABLE, 0xFFFFFFFFu);
  CHECK_EQ(bench.read(NPA_IRQ_ENABLE), 0xFFu);
  bench.write(NPA_PRF_PERIOD, 0xFFFFFFFFu);
  CHECK_EQ(bench.read(NPA_PRF_PERIOD), 0xFFFFFFFFu);
  bench.write(NPA_GAIN_TRIM(5), 0xABCDEF01u);
  CHECK_EQ(bench.read(NPA_GAIN_TRIM(5)), 0xEF01u);

  Bench wide(make_config(64, 4, 4, 12, 1024, 256));
  wide.write(NPA_SWEEP_NEXT, NPA_SWEEP(1, 1, 0, 300));
  CHECK_EQ(wide.read(NPA_SWEEP_NEXT), NPA_SWEEP(1, 1, 0, 256));
  wide.write(NPA_SWEEP_NEXT, NPA_SWEEP(0, 0, 1, 141));
  CHECK_EQ(wide.read(NPA_SWEEP_NEXT), NPA_SWEEP(0, 0, 1, 141));
}

void test_strobes_and_clearing() {
  Bench bench(make_config(64, 4, 4, 12, 1024, 32));
  CHECK_EQ(bench.model.axi_write(NPA_START_DELAY, 0x1234, 0x1), kRespOkay);
  CHECK_EQ(bench.read(NPA_START_DELAY), 0x34u);
  CHECK_EQ(bench.model.axi_write(NPA_START_DELAY, 0x0000, 0x2), kRespOkay);
  CHECK_EQ(bench.read(NPA_START_DELAY), 0x34u);
  CHECK_EQ(bench.model.axi_write(NPA_START_DELAY, 0x0100, 0x2), kRespOkay);
  CHECK_EQ(bench.read(NPA_START_DELAY), 0x134u);
  CHECK_EQ(bench.model.axi_write(NPA_CTRL, 0x7, 0x2), kRespOkay);
  CHECK_EQ(bench.read(NPA_CTRL), 0u);
  CHECK_EQ(bench.model.axi_write(NPA_CMD, NPA_CMD_ARM, 0x0), kRespOkay);
  CHECK_EQ(bench.read(NPA_ERR), 0u);

  // W1C and its byte enables
  bench.write(NPA_START_DELAY, 1);
  CHECK_EQ(bench.model.axi_write(NPA_CMD, NPA_CMD_ARM, 0xF), kRespOkay);
  CHECK_EQ(bench.read(NPA_ERR), (1u << 7) | (1u << 5));
  CHECK_EQ(bench.model.axi_write(NPA_ERR, 0xFFFFFFFFu, 0x2), kRespOkay);
  CHECK_EQ(bench.read(NPA_ERR), (1u << 7) | (1u << 5));
  bench.write(NPA_ERR, 1u << 5);
  CHECK_EQ(bench.read(NPA_ERR), 1u << 7);
  CHECK_EQ(bench.read(NPA_IRQ_STATUS), NPA_IRQ_ERROR);
  bench.write(NPA_IRQ_STATUS, NPA_IRQ_ERROR);
  CHECK_EQ(bench.read(NPA_IRQ_STATUS), 0u);
  // a bit that is set again raises IRQ.ERROR again
  bench.write(NPA_ERR, 0xFFFFFFFFu);
  bench.write(NPA_START_DELAY, 2);
  CHECK_EQ(bench.read(NPA_IRQ_STATUS), NPA_IRQ_ERROR);
  // a bit already set does not
  bench.write(NPA_IRQ_STATUS, 0xFF);
  bench.write(NPA_START_DELAY, 3);
  CHECK_EQ(bench.read(NPA_IRQ_STATUS), 0u);
}

// LAW MEMORY AND SEQUENCE TABLES
void test_bank_rules() {
  Bench bench(make_config(16, 4, 2, 12, 256, 32));
  bench.write(NPA_LAW_KNOT(3, 2, 5), 0x89ABCDEFu);
  bench.write(NPA_LAW_KNOT(3, 2, 5) + 4, 0x01234567u);
  bench.write(NPA_LAW_TXAP(20, 15), 0xFFFFFFFFu);
  bench.write(NPA_LAW_HDR(20, 7), 0xCAFEF00Du);
  CHECK_EQ(bench.read(NPA_LAW_KNOT(3, 2, 5)), 0x89ABCDEFu);
  CHECK_EQ(bench.read(NPA_LAW_KNOT(3, 2, 5) + 4), 0x01234567u);
  CHECK_EQ(bench.read(NPA_LAW_TXAP(20, 15)), 0xFFFFFFFFu);
  CHECK_EQ(bench.read(NPA_LAW_HDR(20, 7)), 0xCAFEF00Du);

  // partial strobes are refused on law memory and sequence tables
  CHECK_EQ(bench.model.axi_write(NPA_LAW_KNOT(3, 2, 5), 0, 0x7), kRespSlverr);
  CHECK_EQ(bench.model.axi_write(NPA_SEQ(0, 3), 0x0101, 0x3), kRespSlverr);
  CHECK_EQ(bench.read(NPA_LAW_KNOT(3, 2, 5)), 0x89ABCDEFu);
  CHECK_EQ(bench.read(NPA_SEQ(0, 3)), 0u);
  bench.write(NPA_SEQ(0, 3), 0x0F10);
  bench.write(NPA_SEQ(1, 31), 0xFFFFFFFFu);
  CHECK_EQ(bench.read(NPA_SEQ(0, 3)), 0x0F10u);
  CHECK_EQ(bench.read(NPA_SEQ(1, 31)), 0xFFFFu);

  // a table with SEQ_LEN 0 is not in use, bank A is
  bench.write(NPA_SWEEP_NEXT, NPA_SWEEP(0, 1, 0, 0));
  bench.write(NPA_CMD, NPA_CMD_SWAP);
  CHECK_EQ(bench.read(NPA_SWEEP_ACTIVE), NPA_SWEEP(0, 1, 0, 0));
  CHECK_EQ(bench.read(NPA_IRQ_STATUS), NPA_IRQ_SWAP);
  bench.write(NPA_SEQ(0, 4), 0x0101);
  uint32_t data = 1;
  CHECK_EQ(bench.model.axi_write(NPA_LAW_TXAP(15, 0), 1, 0xF), kRespSlverr);
  CHECK_EQ(bench.model.axi_read(NPA_LAW_KNOT(3, 2, 5), &data), kRespSlverr);
  CHECK_EQ(data, 0u);
  CHECK_EQ(bench.read(NPA_LAW_TXAP(20, 15)), 0xFFFFFFFFu);
  bench.write(NPA_LAW_TXAP(16, 0), 5);

  // table 0 in use once SEQ_LEN is not zero
  bench.write(NPA_SWEEP_NEXT, NPA_SWEEP(0, 0, 1, 2));
  bench.write(NPA_CMD, NPA_CMD_SWAP);
  CHECK_EQ(bench.model.axi_write(NPA_SEQ(0, 0), 0, 0xF), kRespSlverr);
  CHECK_EQ(bench.model.axi_read(NPA_SEQ(0, 3), &data), kRespSlverr);
  CHECK_EQ(bench.model.axi_write(NPA_LAW_TXAP(16, 0), 0, 0xF), kRespSlverr);
  bench.write(NPA_SEQ(1, 0), 0x0303);
  bench.write(NPA_LAW_TXAP(15, 0), 1);
  CHECK_EQ(bench.read(NPA_LAW_KNOT(3, 2, 5) + 4), 0x01234567u);

  // arm with SEQ_LEN 0 is refused
  bench.write(NPA_SWEEP_NEXT, NPA_SWEEP(1, 1, 1, 0));
  bench.write(NPA_CMD, NPA_CMD_SWAP);
  bench.write(NPA_ERR, 0xFFFFFFFFu);
  bench.write(NPA_CMD, NPA_CMD_ARM);
  CHECK_EQ(bench.read(NPA_ERR), 1u << 5);
  CHECK_EQ(bench.read(NPA_STATUS) & NPA_STATUS_ARMED, 0u);
  bench.idle_strobes(2);
  CHECK_EQ(bench.model.fire(), -1);
}

// RECORDS
void test_impulse_record() {
  Bench bench(make_config(16, 4, 2, 16, 1024, 32));
  bench.model.set_trace_depth(2);
  bench.plain_law(0);
  bench.plain_law(1);
  bench.write(NPA_LAW_TXAP(0, 0), NPA_TXAP(0, 1, 1023));
  bench.write(NPA_LAW_TXAP(0, 1), NPA_TXAP(0, 0, 1023));
  bench.set_delay(0, 1, 224);
  bench.write(NPA_LAW_TXAP(1, 0), NPA_TXAP(0, 0, 1023));
  bench.set_delay(1, 0, 5 * 64);
  bench.write(NPA_SEQ(0, 0), NPA_SEQ_ENTRY(0, 0));
  bench.write(NPA_NORM_SHIFT, 0);
  bench.write(NPA_CMD, NPA_CMD_COMMIT);
  CHECK_EQ(bench.read(NPA_IRQ_STATUS), NPA_IRQ_COMMIT);
  bench.start_sweep(NPA_SWEEP(0, 1, 0, 1));
  CHECK_EQ(bench.read(NPA_STATUS), NPA_STATUS_ARMED | NPA_STATUS_PIPE_IDLE);

  bench.idle_strobes(1);
  CHECK_EQ(bench.model.fire(), 0);
  CHECK_EQ(bench.read(NPA_STATUS) & NPA_STATUS_PIPE_IDLE, 0u);
  const uint64_t fire = 0;
  const uint64_t last = last_wall(fire, 47, 64);
  CHECK_EQ(last, 165u);
  auto impulses = [](int channel, uint64_t wall) {
    if (channel == 0 && wall == 60) return 1000;
    if (channel == 1 && wall == 80) return 1000;
    return 0;
  };
  bench.run_to(last, impulses);
  CHECK_EQ(bench.model.rec_avail(0), 0);
  CHECK_EQ(bench.model.gate_avail(1), 0);
  bench.run_to(last + 1, impulses);
  CHECK_EQ(bench.model.rec_avail(0), 17);
  CHECK_EQ(bench.model.rec_avail(1), 17);
  CHECK_EQ(bench.model.gate_avail(0), 8);

  const std::vector<Beat> beam0 = bench.drain_rec(0);
  std::vector<int> expected(64, 0);
  expected[13] = 999;
  expected[35] = -62;
  expected[36] = 562;
  expected[37] = 562;
  expected[38] = -62;
  CHECK(samples_of(beam0) == expected);
  CHECK_EQ(beam0[0].user, 0x100u);
  CHECK_EQ(beam0[1].user, 0x000u);
  CHECK_EQ(beam0[16].user, 0x000u);
  CHECK(beam0[16].last);
  CHECK(!beam0[15].last);
  CHECK_EQ(beam0[16].data, 64u);

  const std::vector<Beat> beam1 = bench.drain_rec(1);
  std::vector<int> shifted(64, 0);
  shifted[18] = 999;
  CHECK(samples_of(beam1) == shifted);
  CHECK_EQ(beam1[0].user, 0x501u);
  CHECK_EQ(beam1[16].user, 0x401u);
  CHECK_EQ(beam1[16].data, 64u);

  const std::vector<Beat> gate = bench.drain_gate(1);
  CHECK_EQ(gate.size(), size_t(8));
  CHECK_EQ(gate[0].data, (uint64_t{64} << 48) | (1u << 8) | 1u);
  CHECK_EQ(gate[0].user, 0x501u);
  CHECK_EQ(gate[1].user, 0x401u);
  CHECK(gate[7].last);
  CHECK(!gate[6].last);
  for (int k = 1; k < 8; k++) CHECK_EQ(gate[k].data, 0u);

  CHECK_EQ(bench.read(NPA_IRQ_STATUS), NPA_IRQ_COMMIT | NPA_IRQ_SWAP | NPA_IRQ_SWEEP_END);
  CHECK_EQ(bench.read(NPA_CNT_SHOTS), 1u);
  CHECK_EQ(bench.read(NPA_CNT_SWEEPS), 1u);
  CHECK_EQ(bench.read(NPA_STATUS), NPA_STATUS_ARMED | NPA_STATUS_PIPE_IDLE);

  // double-precision sum of the same delays
  const BeamTrace* trace = bench.model.beam_trace(0, 0);
  CHECK(trace != nullptr);
  if (trace != nullptr) {
    CHECK_EQ(trace->fixed.size(), size_t(64 + 2 * kRoll));
    CHECK_EQ(trace->fixed[13 + kRoll], 63938);
    CHECK_NEAR(trace->exact[13 + kRoll], 63937.5, 1e-9);
    CHECK_EQ(trace->fixed[36 + kRoll], 35965);
    CHECK_NEAR(trace->exact[36 + kRoll], 35964.84375, 1e-9);
    CHECK_NEAR(trace->exact[35 + kRoll], -3996.09375, 1e-9);
  }

  // RC counters clear whole on any write
  CHECK_EQ(bench.read(NPA_CNT_SHOTS), 1u);
  CHECK_EQ(bench.model.axi_write(NPA_CNT_SHOTS, 0, 0x2), kRespOkay);
  CHECK_EQ(bench.read(NPA_CNT_SHOTS), 0u);
}

void test_before_fire_and_limit() {
  // samples before the fire read as zero, not as older buffer contents
  Bench bench(make_config(16, 4, 1, 16, 256, 32));
  bench.plain_law(0);
  bench.write(NPA_LAW_TXAP(0, 0), NPA_TXAP(0, 0, 1023));
  bench.set_delay(0, 0, 4 * (47 * 16 + 8));
  bench.write(NPA_NORM_SHIFT, 0);
  bench.write(NPA_CMD, NPA_CMD_COMMIT);
  bench.start_sweep(NPA_SWEEP(0, 1, 0, 1));
  bench.run_to(50, [](int channel, uint64_t) { return channel == 0 ? 500 : 0; });
  bench.run_to(51, [](int channel, uint64_t) { return channel == 0 ? 1000 : 0; });
  CHECK_EQ(bench.model.fire(), 0);
  bench.run_to(last_wall(50, 47, 64) + 1, [](int, uint64_t) { return 0; });
  std::vector<int> expected(64, 0);
  expected[0] = 562;
  expected[1] = 562;
  expected[2] = -62;
  CHECK(samples_of(bench.drain_rec(0)) == expected);

  // largest delay with phase 15 at DLY_DEPTH 256 reads 234 samples back
  bench.model.reset();
  bench.plain_law(0);
  bench.write(NPA_LAW_TXAP(0, 0), NPA_TXAP(0, 0, 1023));
  bench.set_delay(0, 0, 14396);
  bench.write(NPA_NORM_SHIFT, 0);
  bench.write(NPA_START_DELAY, 300);
  bench.write(NPA_CMD, NPA_CMD_COMMIT);
  bench.start_sweep(NPA_SWEEP(0, 1, 0, 1));
  bench.idle_strobes(1);
  CHECK_EQ(bench.model.fire(), 0);
  bench.run_to(last_wall(0, 300, 64) + 1,
               [](int channel, uint64_t wall) { return channel == 0 && wall == 100 ? 1000 : 0; });
  std::vector<int> limit(64, 0);
  limit[23] = -10;
  limit[24] = 64;
  limit[25] = 964;
  limit[26] = -19;
  const std::vector<Beat> beats = bench.drain_rec(0);
  CHECK(samples_of(beats) == limit);
  CHECK_EQ(beats.back().data & kClampBit, 0u);
  CHECK_EQ(bench.read(NPA_ERR), 0u);
}

void test_clamp_flag() {
  Bench bench(make_config(16, 4, 2, 12, 256, 32));
  bench.plain_law(0);
  bench.plain_law(1);
  bench.set_delay(1, 5, 250 * 64);  // beyond DLY_MAX on a channel with no weight
  bench.write(NPA_SEQ(0, 0), NPA_SEQ_ENTRY(0, 0));
  bench.start_sweep(NPA_SWEEP(0, 1, 0, 1));
  bench.idle_strobes(1);
  CHECK_EQ(bench.model.fire(), 0);
  bench.idle_strobes(static_cast<int>(last_wall(0, 47, 64)));
  const std::vector<Beat> clean = bench.drain_rec(0);
  const std::vector<Beat> clamped = bench.drain_rec(1);
  CHECK_EQ(clean.back().data & kClampBit, 0u);
  CHECK_EQ(clamped.back().data & kClampBit, kClampBit);
  CHECK_EQ(bench.drain_gate(1)[0].data & kClampBit, kClampBit);
  CHECK_EQ(bench.drain_gate(0)[0].data & kClampBit, 0u);
  CHECK_EQ(bench.read(NPA_ERR), 1u << 1);
}

void test_decimated_envelope() {
  Bench bench(make_config(16, 4, 1, 12, 1024, 32));
  bench.plain_law(0);
  bench.write(NPA_REC_LEN, 70);
  bench.write(NPA_DECIM, 16);
  bench.write(NPA_MODE, 1);
  bench.write(NPA_CMD, NPA_CMD_COMMIT);
  bench.start_sweep(NPA_SWEEP(0, 1, 0, 1));
  bench.idle_strobes(1);
  CHECK_EQ(bench.model.fire(), 0);
  bench.idle_strobes(static_cast<int>(last_wall(0, 47, 70)));
  // K = 5 output samples, two data beats, the second zero padded
  const std::vector<Beat> beats = bench.drain_rec(0);
  CHECK_EQ(beats.size(), size_t(3));
  CHECK_EQ(beats[2].data, 5u);
  CHECK_EQ(bench.drain_gate(0)[0].data >> 48, 70u);
}

// SWEEPS
void run_shot(Bench& bench, int start = 47, int length = 64) {
  const uint64_t fire = bench.model.wall() - 1;
  bench.run_to(last_wall(fire, start, length) + 1, [](int, uint64_t) { return 0; });
}

int law_of(const Beat& beat) { return beat.user & 0xFF; }

void test_skips() {
  Bench bench(make_config(16, 4, 2, 12, 256, 32));
  bench.write(NPA_SEQ(0, 0), NPA_SEQ_ENTRY(0, 0));
  bench.write(NPA_SEQ(0, 1), NPA_SEQ_ENTRY(20, 20));
  bench.write(NPA_SEQ(0, 2), NPA_SEQ_ENTRY(0, 17));
  bench.write(NPA_SEQ(0, 3), NPA_SEQ_ENTRY(1, 15));
  bench.start_sweep(NPA_SWEEP(0, 1, 0, 4));
  bench.idle_strobes(1);
  CHECK_EQ(bench.model.fire(), 0);
  run_shot(bench);
  CHECK_EQ(bench.read(NPA_CNT_SWEEPS), 0u);
  bench.idle_strobes(3);
  CHECK_EQ(bench.model.fire(), 3);
  CHECK_EQ(bench.read(NPA_CNT_SKIPPED), 2u);
  CHECK_EQ(bench.read(NPA_ERR), (1u << 3) | (1u << 4));
  CHECK_EQ(bench.read(NPA_CNT_SHOTS), 2u);
  run_shot(bench);
  CHECK_EQ(bench.read(NPA_CNT_SWEEPS), 1u);
  CHECK_EQ(bench.read(NPA_STATUS) >> 16, 0u);
  std::vector<Beat> first = bench.drain_rec(0);
  std::vector<Beat> second = bench.drain_rec(1);
  CHECK_EQ(law_of(first[0]), 0);
  CHECK_EQ(law_of(second[0]), 1);
  CHECK_EQ(law_of(first[17]), 15);
  CHECK_EQ(law_of(second[17]), 0);
  CHECK_EQ(first[33].data >> 48, 3u);
  bench.idle_strobes(2);
  CHECK_EQ(bench.model.fire(), 0);

  // receive laws wrap inside bank B
  Bench wrap(make_config(16, 4, 4, 12, 256, 32));
  wrap.write(NPA_SEQ(1, 0), NPA_SEQ_ENTRY(30, 30));
  wrap.write(NPA_SEQ(1, 1), NPA_SEQ_ENTRY(5, 5));
  wrap.start_sweep(NPA_SWEEP(1, 0, 1, 2));
  wrap.idle_strobes(1);
  CHECK_EQ(wrap.model.fire(), 0);
  run_shot(wrap);
  const int laws[4] = {30, 31, 16, 17};
  for (int b = 0; b < 4; b++) {
    const std::vector<Beat> beats = wrap.drain_rec(b);
    CHECK_EQ(law_of(beats[0]), laws[b]);
    CHECK_EQ((beats[0].user >> 10) & 7, uint32_t(b));
    CHECK_EQ(wrap.drain_gate(b)[0].data & 0xFF, uint64_t(laws[b]));
  }
  // entry 1 skipped, then the sweep starts over at entry 0
  wrap.idle_strobes(1);
  CHECK_EQ(wrap.model.fire(), 0);
  CHECK_EQ(wrap.read(NPA_CNT_SKIPPED), 1u);
  CHECK_EQ(wrap.read(NPA_CNT_SWEEPS), 1u);
  CHECK_EQ(wrap.read(NPA_ERR), 1u << 3);
}

void test_single_and_arm() {
  Bench bench(make_config(16, 4, 1, 12, 256, 32));
  bench.write(NPA_SEQ(0, 0), NPA_SEQ_ENTRY(0, 0));
  bench.write(NPA_SEQ(0, 1), NPA_SEQ_ENTRY(1, 1));
  bench.write(NPA_CTRL, NPA_CTRL_SINGLE);
  bench.start_sweep(NPA_SWEEP(0, 1, 0, 2));
  bench.idle_strobes(1);
  CHECK_EQ(bench.model.fire(), 0);
  run_shot(bench);
  CHECK_EQ(bench.model.fire(), 1);
  CHECK_EQ(bench.read(NPA_STATUS) & NPA_STATUS_ARMED, 0u);
  run_shot(bench);
  CHECK_EQ(bench.model.fire(), -1);
  CHECK_EQ(bench.read(NPA_CNT_SWEEPS), 1u);

  // ARM with DISARM: disarm wins
  bench.write(NPA_CMD, NPA_CMD_ARM | NPA_CMD_DISARM);
  CHECK_EQ(bench.read(NPA_STATUS) & NPA_STATUS_ARMED, 0u);
  bench.write(NPA_CMD, NPA_CMD_ARM);
  CHECK_EQ(bench.model.fire(), 0);

  // disarm lets the shot finish, an arm during it waits for the sequencer
  bench.write(NPA_CMD, NPA_CMD_DISARM);
  bench.write(NPA_CMD, NPA_CMD_ARM);
  CHECK_EQ(bench.read(NPA_STATUS) & NPA_STATUS_ARMED, 0u);
  run_shot(bench);
  CHECK_EQ(bench.read(NPA_STATUS) & NPA_STATUS_ARMED, 1u);
  CHECK_EQ(bench.model.fire(), 0);
  CHECK_EQ(bench.drain_rec(0).size(), size_t(17 * 3));
}

void test_swap_and_commit() {
  Bench bench(make_config(16, 4, 1, 12, 256, 32));
  bench.write(NPA_SEQ(0, 0), NPA_SEQ_ENTRY(0, 0));
  bench.write(NPA_SEQ(0, 1), NPA_SEQ_ENTRY(1, 1));
  bench.write(NPA_SEQ(1, 0), NPA_SEQ_ENTRY(16, 16));
  bench.start_sweep(NPA_SWEEP(0, 1, 0, 2));
  bench.idle_strobes(1);
  CHECK_EQ(bench.model.fire(), 0);
  run_shot(bench);
  bench.drain_rec(0);

  // requested mid-sweep, both wait for the sweep boundary
  bench.write(NPA_SWEEP_NEXT, NPA_SWEEP(1, 0, 1, 1));
  bench.write(NPA_START_DELAY, 60);
  bench.write(NPA_CMD, NPA_CMD_SWAP | NPA_CMD_COMMIT);
  CHECK_EQ(bench.read(NPA_STATUS),
           NPA_STATUS_ARMED | NPA_STATUS_SWAP_PENDING | NPA_STATUS_COMMIT_PENDING |
               NPA_STATUS_PIPE_IDLE | (1u << 16));
  CHECK_EQ(bench.read(NPA_START_DELAY), 60u);
  CHECK_EQ(bench.read(NPA_SWEEP_ACTIVE), NPA_SWEEP(0, 1, 0, 2));
  CHECK_EQ(bench.model.fire(), 1);
  const uint64_t fire = bench.model.wall() - 1;
  bench.run_to(last_wall(fire, 47, 64), [](int, uint64_t) { return 0; });
  CHECK_EQ(bench.model.rec_avail(0), 0);
  CHECK_EQ(bench.read(NPA_STATUS) & NPA_STATUS_SWAP_PENDING, NPA_STATUS_SWAP_PENDING);
  bench.idle_strobes(1);
  CHECK_EQ(bench.model.rec_avail(0), 17);
  CHECK_EQ(bench.read(NPA_STATUS) & (NPA_STATUS_SWAP_PENDING | NPA_STATUS_COMMIT_PENDING), 0u);
  CHECK_EQ(bench.read(NPA_SWEEP_ACTIVE), NPA_SWEEP(1, 0, 1, 1));
  CHECK_EQ(bench.read(NPA_IRQ_STATUS) & (NPA_IRQ_SWAP | NPA_IRQ_COMMIT), NPA_IRQ_SWAP | NPA_IRQ_COMMIT);
  bench.write(NPA_LAW_TXAP(0, 0), 1);
  CHECK_EQ(bench.model.axi_write(NPA_LAW_TXAP(16, 0), 1, 0xF), kRespSlverr);

  // the next shot uses table 1 and the committed start delay
  bench.drain_rec(0);
  CHECK_EQ(bench.model.fire(), 0);
  const uint64_t next = bench.model.wall() - 1;
  bench.run_to(last_wall(next, 60, 64), [](int, uint64_t) { return 0; });
  CHECK_EQ(bench.model.rec_avail(0), 0);
  bench.idle_strobes(1);
  CHECK_EQ(bench.model.rec_avail(0), 17);
  CHECK_EQ(law_of(bench.drain_rec(0)[0]), 16);

  // sync forces a pending swap that the model has not placed yet
  bench.write(NPA_SEQ(0, 0), NPA_SEQ_ENTRY(0, 0));
  bench.write(NPA_SWEEP_NEXT, NPA_SWEEP(0, 1, 0, 1));
  CHECK_EQ(bench.model.fire(), 0);
  bench.write(NPA_CMD, NPA_CMD_SWAP);
  CHECK_EQ(bench.read(NPA_STATUS) & NPA_STATUS_SWAP_PENDING, NPA_STATUS_SWAP_PENDING);
  bench.model.sync();
  CHECK_EQ(bench.read(NPA_STATUS) & NPA_STATUS_SWAP_PENDING, 0u);
  CHECK_EQ(bench.read(NPA_SWEEP_ACTIVE), NPA_SWEEP(0, 1, 0, 1));
}

void test_abort() {
  Bench bench(make_config(16, 4, 2, 12, 256, 32));
  bench.write(NPA_SEQ(0, 0), NPA_SEQ_ENTRY(0, 0));
  bench.write(NPA_SEQ(0, 1), NPA_SEQ_ENTRY(1, 2));
  bench.write(NPA_DECIM, 3);
  bench.write(NPA_CMD, NPA_CMD_COMMIT);
  bench.start_sweep(NPA_SWEEP(0, 1, 0, 2));
  bench.idle_strobes(1);
  CHECK_EQ(bench.model.fire(), 0);
  bench.idle_strobes(47 - kRoll + kDMin + 5);
  bench.write(NPA_IRQ_STATUS, 0xFF);
  bench.write(NPA_CMD, NPA_CMD_ABORT);
  bench.model.abort();
  CHECK_EQ(bench.read(NPA_STATUS) & NPA_STATUS_ARMED, 0u);
  CHECK_EQ(bench.read(NPA_IRQ_STATUS), NPA_IRQ_ABORT_END);
  CHECK_EQ(bench.read(NPA_ERR), 0u);
  const std::vector<Beat> record = bench.drain_rec(1);
  // K = ceil(64 / 3) = 22 output samples in 6 data beats
  CHECK_EQ(record.size(), size_t(7));
  CHECK_EQ(record[0].user, 0x501u);
  CHECK_EQ(record[6].user, 0x601u);
  CHECK_EQ(record[6].data, kAbortBit | 22u);
  const std::vector<Beat> gate = bench.drain_gate(0);
  CHECK_EQ(gate.size(), size_t(8));
  CHECK_EQ(gate[0].data, kAbortBit | (uint64_t{64} << 48));
  CHECK_EQ(gate[0].user, 0x300u);
  CHECK_EQ(gate[7].user, 0x200u);
  CHECK_EQ(bench.drain_rec(0).size(), size_t(7));
  CHECK_EQ(bench.drain_gate(1).size(), size_t(8));
  bench.idle_strobes(400);
  CHECK_EQ(bench.model.rec_avail(0), 0);

  // watchdog before the first formed sample: nothing is produced
  bench.write(NPA_CMD, NPA_CMD_ARM);
  bench.idle_strobes(1);
  CHECK_EQ(bench.model.fire(), 0);
  bench.idle_strobes(3);
  bench.model.abort();
  CHECK_EQ(bench.read(NPA_ERR), 1u << 6);
  CHECK_EQ(bench.read(NPA_STATUS) & NPA_STATUS_ARMED, 0u);
  bench.idle_strobes(400);
  CHECK_EQ(bench.model.rec_avail(0), 0);
  CHECK_EQ(bench.model.gate_avail(1), 0);
  CHECK_EQ(bench.read(NPA_CNT_SHOTS), 2u);
}

void test_overrange() {
  Bench bench(make_config(64, 4, 1, 12, 256, 32));
  bench.ovr[33] = 1;
  bench.idle_strobes(1);
  bench.ovr[33] = 0;
  CHECK_EQ(bench.read(NPA_OVR_CH(1)), 2u);
  CHECK_EQ(bench.read(NPA_OVR_CH(0)), 0u);
  CHECK_EQ(bench.read(NPA_ERR), 1u << 8);
  bench.write(NPA_OVR_CH(1), 2);
  CHECK_EQ(bench.read(NPA_OVR_CH(1)), 0u);

  bench.write(NPA_SEQ(0, 0), NPA_SEQ_ENTRY(0, 0));
  bench.start_sweep(NPA_SWEEP(0, 1, 0, 1));
  bench.idle_strobes(1);
  CHECK_EQ(bench.model.fire(), 0);
  run_shot(bench);
  CHECK_EQ(bench.drain_rec(0).back().data & kOvrBit, 0u);
  CHECK_EQ(bench.drain_gate(0)[0].data & kOvrBit, 0u);

  // overrange on the fire strobe belongs to the shot
  bench.ovr[63] = 1;
  bench.idle_strobes(1);
  bench.ovr[63] = 0;
  CHECK_EQ(bench.model.fire(), 0);
  run_shot(bench);
  CHECK_EQ(bench.drain_rec(0).back().data & kOvrBit, kOvrBit);
  CHECK_EQ(bench.drain_gate(0)[0].data & kOvrBit, kOvrBit);
  CHECK_EQ(bench.read(NPA_OVR_CH(1)), 0x80000000u);

  // and on the last formed sample
  bench.idle_strobes(1);
  CHECK_EQ(bench.model.fire(), 0);
  const uint64_t fire = bench.model.wall() - 1;
  bench.run_to(last_wall(fire, 47, 64), [](int, uint64_t) { return 0; });
  bench.ovr[0] = 1;
  bench.idle_strobes(1);
  bench.ovr[0] = 0;
  CHECK_EQ(bench.drain_rec(0).back().data & kOvrBit, kOvrBit);
}

void test_fire_times() {
  Bench bench(make_config(16, 4, 1, 12, 256, 32));
  bench.write(NPA_LAW_TXAP(2, 0), NPA_TXAP(0, 1, 0));
  bench.write(NPA_LAW_TXAP(2, 1), NPA_TXAP(4090, 1, 0));
  bench.write(NPA_LAW_TXAP(2, 2), NPA_TXAP(100, 0, 0));
  bench.write(NPA_LAW_TXAP(2, 3), NPA_TXAP(4095, 1, 0));
  bench.write(NPA_LAW_TXAP(2, 4), NPA_TXAP(4088, 1, 0));
  bench.write(NPA_SEQ(0, 0), NPA_SEQ_ENTRY(2, 0));
  bench.start_sweep(NPA_SWEEP(0, 1, 0, 1));
  bench.idle_strobes(1);
  CHECK_EQ(bench.model.fire(), 0);
  int start = 0;
  int width = 0;
  CHECK(bench.model.fire_times(0, &start, &width));
  CHECK_EQ(start, 2);
  CHECK_EQ(width, 8);
  CHECK(bench.model.fire_times(1, &start, &width));
  CHECK_EQ(start, 4092);
  CHECK_EQ(width, 6);
  CHECK(!bench.model.fire_times(2, &start, &width));
  CHECK(bench.model.fire_times(3, &start, &width));
  CHECK_EQ(start, 4097);
  CHECK_EQ(width, 1);
  CHECK(bench.model.fire_times(4, &start, &width));
  CHECK_EQ(width, 8);
  CHECK(!bench.model.fire_times(16, &start, &width));
  CHECK_EQ(bench.read(NPA_ERR), 1u << 2);
  run_shot(bench);

  bench.write(NPA_PULSE_WIDTH, 0);
  bench.write(NPA_CMD, NPA_CMD_COMMIT);
  bench.idle_strobes(1);
  CHECK_EQ(bench.model.fire(), 0);
  CHECK(bench.model.fire_times(0, &start, &width));
  CHECK_EQ(width, 1);
}

void test_double_trace() {
  // random fractional delays and apodization over 64 channels, with and without a taper
  for (int tapered = 0; tapered < 2; tapered++) {
    Bench bench(make_config(64, 4, 2, 12, 1024, 32));
    bench.model.set_trace_depth(1);
    std::mt19937 random(21);
    for (int law = 0; law < 2; law++) {
      bench.plain_law(law);
      bench.write(NPA_LAW_HDR(law, 4), uint32_t(tapered) << 31 | (2u << 28) | (40u << 16) | 500u);
      bench.write(NPA_LAW_HDR(law, 5), 0x30000);
      bench.write(NPA_LAW_HDR(law, 6), 400);
      for (int i = 0; i < 64; i++) {
        bench.write(NPA_LAW_TXAP(law, i), NPA_TXAP(0, 0, 512 + random() % 512));
        bench.set_delay(law, i, random() % (64 * 200));
      }
    }
    bench.start_sweep(NPA_SWEEP(0, 1, 0, 1));
    bench.idle_strobes(1);
    CHECK_EQ(bench.model.fire(), 0);
    std::uniform_int_distribution<int> sample(-2048, 2047);
    bench.run_to(last_wall(0, 47, 64) + 1, [&](int, uint64_t) { return sample(random); });
    for (int b = 0; b < 2; b++) {
      const BeamTrace* trace = bench.model.beam_trace(0, b);
      CHECK(trace != nullptr);
      if (trace == nullptr) continue;
      CHECK_EQ(trace->exact.size(), trace->fixed.size());
      double error = 0.0;
      double signal = 0.0;
      double worst = 0.0;
      for (size_t n = 0; n < trace->fixed.size(); n++) {
        const double diff = trace->fixed[n] - trace->exact[n];
        error += diff * diff;
        signal += trace->exact[n] * trace->exact[n];
        worst = std::max(worst, std::fabs(diff));
      }
      const double rms = std::sqrt(error / trace->fixed.size());
      CHECK(std::sqrt(signal / trace->fixed.size()) > 1000.0);
      if (tapered) {
        // weight rounding adds up to half an apodization step per lane
        CHECK(20.0 * std::log10(rms / double(1 << 21)) < -66.0);
      } else {
        // 64 lanes of half a v step at weight 1023 / 4096, and the final rounding
        CHECK(worst <= 64 * 0.5 * 1023.0 / 4096.0 + 0.5);
        CHECK(rms < 1.5);
      }
    }
    CHECK(bench.model.beam_trace(1, 0) == nullptr);
  }
}

}  // namespace

int main() {
  test_reset_values();
  test_unmapped();
  test_clamps();
  test_strobes_and_clearing();
  test_bank_rules();
  test_impulse_record();
  test_before_fire_and_limit();
  test_clamp_flag();
  test_decimated_envelope();
  test_skips();
  test_single_and_arm();
  test_swap_and_commit();
  test_abort();
  test_overrange();
  test_fire_times();
  test_double_trace();
  return check::finish("test_model");
}
