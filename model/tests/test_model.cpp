#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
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

// R and START_MIN at CLK_PER_SAMPLE 4, the build of most cases below
constexpr int kRoll4 = 63;

// registers added with the build-dependent Hilbert length and the fit span
constexpr uint32_t kRegParam2 = 0x00C;
constexpr uint32_t kRegFitSpan = 0x11C;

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

uint64_t last_wall(uint64_t fire, int start, int length, int roll = kRoll4) {
  return fire + start + length + roll - 1 + kDMin;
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
  CHECK_EQ(bench.read(NPA_START_DELAY), 63u);
  CHECK_EQ(bench.read(kRegParam2), 0x103Fu);
  CHECK_EQ(bench.read(kRegFitSpan), 2u);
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
  const uint32_t hilbert[16] = {20805, 6788, 3902, 2612, 1861, 1362, 1006, 741,
                                540,   386,  269,  182,  118,  72,   40,   25};
  for (int k = 0; k < 16; k++) CHECK_EQ(bench.read(NPA_HILBERT(k)), hilbert[k]);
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
  CHECK_EQ(odd.read(kRegParam2), 0x082Fu);
  CHECK_EQ(odd.read(NPA_START_DELAY), 47u);
  const uint32_t hilbert8[8] = {20688, 6450, 3377, 1952, 1128, 618, 305, 138};
  for (int k = 0; k < 8; k++) CHECK_EQ(odd.read(NPA_HILBERT(k)), hilbert8[k]);
  Bench small(make_config(16, 2, 1, 10, 256, 32));
  CHECK_EQ(small.read(NPA_NORM_SHIFT), 4u);
  CHECK_EQ(small.read(NPA_PARAM0), 0x000A1210u);
  CHECK_EQ(small.read(kRegParam2), 0x205Fu);
  CHECK_EQ(small.read(NPA_START_DELAY), 95u);
  CHECK_EQ(small.read(NPA_HILBERT(0)), 20847u);
  CHECK_EQ(small.read(NPA_HILBERT(30)), 13u);
  CHECK_EQ(small.read(NPA_HILBERT(31)), 15u);
  Bench mid(make_config(16, 6, 6, 12, 256, 32));
  CHECK_EQ(mid.read(kRegParam2), 0x103Fu);
  Bench three(make_config(16, 3, 3, 12, 256, 32));
  CHECK_EQ(three.read(kRegParam2), 0x205Fu);
}

void test_unmapped() {
  Bench bench(make_config(64, 4, 4, 12, 1024, 32));
  const uint32_t holes[] = {0x028,   0x02C,   0x05C,   0x068,   0x07C,   0x088,   0x0FC,   0x120,
                            0x200,   0x0FFC,  0x1140,  0x11FC,  0x1280,  0x1500,  0x2080,  0x2480,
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
  bench.write(kRegParam2, 0);
  CHECK_EQ(bench.read(kRegParam2), 0x103Fu);

  // HILBERT[k] is mapped for k below N_H only
  Bench short_table(make_config(16, 8, 1, 12, 256, 32));
  uint32_t data = 0xDEAD;
  CHECK_EQ(short_table.model.axi_read(NPA_HILBERT(7), &data), kRespOkay);
  CHECK_EQ(short_table.model.axi_read(NPA_HILBERT(8), &data), kRespSlverr);
  CHECK_EQ(data, 0u);
  CHECK_EQ(short_table.model.axi_write(NPA_HILBERT(8), 1, 0xF), kRespSlverr);
  CHECK_EQ(short_table.model.axi_write(NPA_HILBERT(15), 1, 0xF), kRespSlverr);
  Bench long_table(make_config(16, 2, 1, 12, 256, 32));
  CHECK_EQ(long_table.model.axi_write(NPA_HILBERT(31), 0x12345678u, 0xF), kRespOkay);
  CHECK_EQ(long_table.read(NPA_HILBERT(31)), 0x5678u);
  CHECK_EQ(long_table.model.axi_read(NPA_HILBERT(32), &data), kRespSlverr);
  CHECK_EQ(long_table.model.axi_write(NPA_HILBERT(32), 1, 0xF), kRespSlverr);
}

void test_clamps() {
  Bench bench(make_config(64, 4, 4, 12, 1024, 32));
  bench.write(NPA_START_DELAY, 10);
  CHECK_EQ(bench.read(NPA_START_DELAY), 63u);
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
  bench.write(kRegFitSpan, 0xFFFFFFFFu);
  CHECK_EQ(bench.read(kRegFitSpan), 3u);
  bench.write(kRegFitSpan, 0xFFFFFFFCu);
  CHECK_EQ(bench.read(kRegFitSpan), 0u);
  bench.write(NPA_ERR, 0xFFFFFFFFu);
  bench.write(NPA_START_DELAY, 63);
  CHECK_EQ(bench.read(NPA_START_DELAY), 63u);
  bench.write(NPA_START_DELAY, 62);
  CHECK_EQ(bench.read(NPA_START_DELAY), 63u);
  CHECK_EQ(bench.read(NPA_ERR), 1u << 7);

  // START_DELAY clamps to the build's R
  Bench fast(make_config(16, 2, 1, 12, 256, 32));
  fast.write(NPA_START_DELAY, 94);
  CHECK_EQ(fast.read(NPA_START_DELAY), 95u);
  CHECK_EQ(fast.read(NPA_ERR), 1u << 7);
  Bench slow(make_config(16, 8, 1, 12, 256, 32));
  slow.write(NPA_START_DELAY, 47);
  CHECK_EQ(slow.read(NPA_START_DELAY), 47u);
  CHECK_EQ(slow.read(NPA_ERR), 0u);
  slow.write(NPA_START_DELAY, 46);
  CHECK_EQ(slow.read(NPA_START_DELAY), 47u);

  Bench wide(make_config(64, 4, 4, 12, 1024, 256));
  wide.write(NPA_SWEEP_NEXT, NPA_SWEEP(1, 1, 0, 300));
  CHECK_EQ(wide.read(NPA_SWEEP_NEXT), NPA_SWEEP(1, 1, 0, 256));
  wide.write(NPA_SWEEP_NEXT, NPA_SWEEP(0, 0, 1, 141));
  CHECK_EQ(wide.read(NPA_SWEEP_NEXT), NPA_SWEEP(0, 0, 1, 141));
}

void test_strobes_and_clearing() {
  Bench bench(make_config(64, 4, 4, 12, 1024, 32));
  CHECK_EQ(bench.model.axi_write(NPA_START_DELAY, 0x1254, 0x1), kRespOkay);
  CHECK_EQ(bench.read(NPA_START_DELAY), 0x54u);
  CHECK_EQ(bench.model.axi_write(NPA_START_DELAY, 0x0000, 0x2), kRespOkay);
  CHECK_EQ(bench.read(NPA_START_DELAY), 0x54u);
  CHECK_EQ(bench.model.axi_write(NPA_START_DELAY, 0x0100, 0x2), kRespOkay);
  CHECK_EQ(bench.read(NPA_START_DELAY), 0x154u);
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
  const uint64_t last = last_wall(fire, 63, 64);
  CHECK_EQ(last, 197u);
  auto impulses = [](int channel, uint64_t wall) {
    if (channel == 0 && wall == 76) return 1000;
    if (channel == 1 && wall == 96) return 1000;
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
    CHECK_EQ(trace->fixed.size(), size_t(64 + 2 * kRoll4));
    CHECK_EQ(trace->fixed[13 + kRoll4], 63938);
    CHECK_NEAR(trace->exact[13 + kRoll4], 63937.5, 1e-9);
    CHECK_EQ(trace->fixed[36 + kRoll4], 35965);
    CHECK_NEAR(trace->exact[36 + kRoll4], 35964.84375, 1e-9);
    CHECK_NEAR(trace->exact[35 + kRoll4], -3996.09375, 1e-9);
    CHECK_EQ(trace->wsum.size(), trace->fixed.size());
    CHECK_EQ(trace->wsum[0], 2046u);
    CHECK(!trace->normalize);
    CHECK(trace->input == trace->fixed);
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
  bench.set_delay(0, 0, 4 * (63 * 16 + 8));
  bench.write(NPA_NORM_SHIFT, 0);
  bench.write(NPA_CMD, NPA_CMD_COMMIT);
  bench.start_sweep(NPA_SWEEP(0, 1, 0, 1));
  bench.run_to(50, [](int channel, uint64_t) { return channel == 0 ? 500 : 0; });
  bench.run_to(51, [](int channel, uint64_t) { return channel == 0 ? 1000 : 0; });
  CHECK_EQ(bench.model.fire(), 0);
  bench.run_to(last_wall(50, 63, 64) + 1, [](int, uint64_t) { return 0; });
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
  bench.idle_strobes(static_cast<int>(last_wall(0, 63, 64)));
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
  bench.idle_strobes(static_cast<int>(last_wall(0, 63, 70)));
  // K = 5 output samples, two data beats, the second zero padded
  const std::vector<Beat> beats = bench.drain_rec(0);
  CHECK_EQ(beats.size(), size_t(3));
  CHECK_EQ(beats[2].data, 5u);
  CHECK_EQ(bench.drain_gate(0)[0].data >> 48, 70u);
}

// SWEEPS
void run_shot(Bench& bench, int start = 63, int length = 64) {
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
  bench.write(NPA_START_DELAY, 80);
  bench.write(NPA_CMD, NPA_CMD_SWAP | NPA_CMD_COMMIT);
  CHECK_EQ(bench.read(NPA_STATUS),
           NPA_STATUS_ARMED | NPA_STATUS_SWAP_PENDING | NPA_STATUS_COMMIT_PENDING |
               NPA_STATUS_PIPE_IDLE | (1u << 16));
  CHECK_EQ(bench.read(NPA_START_DELAY), 80u);
  CHECK_EQ(bench.read(NPA_SWEEP_ACTIVE), NPA_SWEEP(0, 1, 0, 2));
  CHECK_EQ(bench.model.fire(), 1);
  const uint64_t fire = bench.model.wall() - 1;
  bench.run_to(last_wall(fire, 63, 64), [](int, uint64_t) { return 0; });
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
  bench.run_to(last_wall(next, 80, 64), [](int, uint64_t) { return 0; });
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
  // Record sample n comes from the strobe F + 63 + 8 + n, so the last strobe below forms n = 90.
  // Data beat j holds samples up to r = 12 (j + 1) - 1 and is written once r + 62 is formed.
  bench.idle_strobes(kDMin + kRoll4 + 90);
  bench.write(NPA_IRQ_STATUS, 0xFF);
  bench.write(NPA_CMD, NPA_CMD_ABORT);
  bench.model.abort();
  CHECK_EQ(bench.read(NPA_STATUS) & NPA_STATUS_ARMED, 0u);
  CHECK_EQ(bench.read(NPA_IRQ_STATUS), NPA_IRQ_ABORT_END);
  CHECK_EQ(bench.read(NPA_ERR), 0u);
  const std::vector<Beat> record = bench.drain_rec(1);
  CHECK_EQ(record.size(), size_t(3));
  if (record.size() == 3) {
    CHECK_EQ(record[0].user, 0x501u);
    CHECK_EQ(record[2].user, 0x601u);
    CHECK_EQ(record[2].data, kAbortBit | 8u);
  }
  const std::vector<Beat> gate = bench.drain_gate(0);
  CHECK_EQ(gate.size(), size_t(8));
  CHECK_EQ(gate[0].data, kAbortBit | (uint64_t{64} << 48));
  CHECK_EQ(gate[0].user, 0x300u);
  CHECK_EQ(gate[7].user, 0x200u);
  CHECK_EQ(bench.drain_rec(0).size(), size_t(3));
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
  bench.run_to(last_wall(fire, 63, 64), [](int, uint64_t) { return 0; });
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
    bench.run_to(last_wall(0, 63, 64) + 1, [&](int, uint64_t) { return sample(random); });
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


// APERTURE AND APERTURE GAIN
// Every expected value below is worked from the text of the specification in this
// file, without the model's DSP functions. Delays are whole samples, so the
// interpolator gives v = 4 z exactly.
struct LawSpec {
  bool enable = true;
  int center = 0;
  int half_start = 0;
  int taper_log2 = 0;
  int growth = 0;
  int half_max = 0;
  int growth_start = 0;
  bool norm = false;
  std::vector<int> apod;
  std::vector<int> delay;  // whole samples
};

int64_t floor_shift(int64_t value, int shift) {
  const int64_t unit = int64_t{1} << shift;
  return value >= 0 ? value / unit : -((-value + unit - 1) / unit);
}

int64_t clip(int64_t value, int bits) {
  const int64_t high = (int64_t{1} << (bits - 1)) - 1;
  return std::min(high, std::max(-high - 1, value));
}

int64_t spec_weight(const LawSpec& law, int channel, int64_t n) {
  if (!law.enable) return law.apod[channel];
  const int64_t depth = std::max<int64_t>(n - law.growth_start, 0);
  const int64_t half = std::min<int64_t>(law.half_max, law.half_start + ((depth * law.growth) >> 16));
  const int64_t distance = std::llabs(int64_t{16} * channel - law.center);
  int64_t tau = 1024;
  if (distance > half) {
    tau = std::max<int64_t>(0, 1024 - (distance - half) * (int64_t{1} << (6 - std::min(law.taper_log2, 6))));
  }
  return (law.apod[channel] * tau + 512) >> 10;
}

// x = b 2^(10 + N) / W through the table reciprocal of the specification
int64_t spec_gain(int64_t beam, int64_t wsum, int norm_shift) {
  if (wsum == 0) return 0;
  int e = 0;
  while ((wsum >> (e + 1)) != 0) e++;
  const int64_t m = wsum << (16 - e);
  const int64_t j = (m - 65536) / 512;
  const int64_t t = (m - 65536) % 512;
  auto table = [](int64_t index) {
    const int64_t den = 65536 + 512 * index;
    return ((int64_t{1} << 33) + den) / (2 * den);
  };
  const int64_t r = table(j) - ((table(j) - table(j + 1)) * t + 256) / 512;
  const int64_t product = beam * r;
  const int s = 6 + e - norm_shift;
  if (s <= 0) return clip(product * (int64_t{1} << -s), 22);
  return clip(floor_shift(product + (int64_t{1} << (s - 1)), s), 22);
}

struct Expected {
  std::vector<int64_t> beam;  // b[n], n = -R .. L + R - 1
  std::vector<int64_t> wsum;
  std::vector<int> record;    // RF output samples with the reset filters and TCG
};

Expected spec_record(const LawSpec& law, const std::function<int(int, uint64_t)>& adc, int nch,
                     int start, int length, int norm_shift) {
  Expected out;
  for (int64_t n = -kRoll4; n < length + kRoll4; n++) {
    int64_t sum = 0;
    int64_t wsum = 0;
    for (int i = 0; i < nch; i++) {
      const int64_t position = start + n - law.delay[i];
      const int64_t z = position < 0 ? 0 : adc(i, uint64_t(position));
      const int64_t w = spec_weight(law, i, n);
      sum += 4 * z * w;
      wsum += w;
    }
    out.beam.push_back(clip(floor_shift(sum + (int64_t{1} << (5 + norm_shift)), 6 + norm_shift), 22));
    out.wsum.push_back(wsum);
  }
  for (int n = 0; n < length; n++) {
    const int64_t beam = out.beam[n + kRoll4];
    const int64_t x = law.norm ? spec_gain(beam, out.wsum[n + kRoll4], norm_shift) : beam;
    out.record.push_back(static_cast<int>(clip(floor_shift(x + 32, 6), 16)));
  }
  return out;
}

void write_law(Bench& bench, int index, const LawSpec& law) {
  bench.plain_law(index);
  bench.write(NPA_LAW_HDR(index, 4), uint32_t(law.center) | uint32_t(law.half_start) << 16 |
                                         uint32_t(law.taper_log2) << 28 | uint32_t(law.enable) << 31);
  bench.write(NPA_LAW_HDR(index, 5), uint32_t(law.growth));
  bench.write(NPA_LAW_HDR(index, 6), uint32_t(law.half_max));
  bench.write(NPA_LAW_HDR(index, 7), (uint32_t(law.growth_start) & 0x1FFFF) | uint32_t(law.norm) << 31);
  for (int i = 0; i < bench.model.config().nch; i++) {
    bench.write(NPA_LAW_TXAP(index, i), NPA_TXAP(0, 0, law.apod[i]));
    bench.set_delay(index, i, uint32_t(64 * law.delay[i]));
  }
}

// One shot of NBEAM laws 0 .. NBEAM-1, fired at wall 0, checked against the specification.
void check_shot(const std::vector<LawSpec>& laws, const std::function<int(int, uint64_t)>& adc,
                int length, const char* what) {
  const int nch = 16;
  const int norm_shift = 4;
  Bench bench(make_config(nch, 4, static_cast<int>(laws.size()), 16, 1024, 32));
  bench.model.set_trace_depth(1);
  for (size_t b = 0; b < laws.size(); b++) write_law(bench, static_cast<int>(b), laws[b]);
  bench.write(NPA_REC_LEN, uint32_t(length));
  bench.write(NPA_CMD, NPA_CMD_COMMIT);
  bench.write(NPA_SEQ(0, 0), NPA_SEQ_ENTRY(0, 0));
  bench.start_sweep(NPA_SWEEP(0, 1, 0, 1));
  bench.idle_strobes(1);
  CHECK_EQ(bench.model.fire(), 0);
  bench.run_to(last_wall(0, kRoll4, length) + 1, adc);

  for (size_t b = 0; b < laws.size(); b++) {
    const Expected expected = spec_record(laws[b], adc, nch, kRoll4, length, norm_shift);
    const BeamTrace* trace = bench.model.beam_trace(0, static_cast<int>(b));
    CHECK(trace != nullptr);
    if (trace == nullptr) continue;
    CHECK_EQ(trace->normalize, laws[b].norm);
    int beam_bad = 0;
    int wsum_bad = 0;
    for (size_t k = 0; k < expected.beam.size(); k++) {
      if (k >= trace->fixed.size() || trace->fixed[k] != expected.beam[k]) beam_bad++;
      if (k >= trace->wsum.size() || trace->wsum[k] != expected.wsum[k]) wsum_bad++;
    }
    int record_bad = 0;
    const std::vector<int> seen = samples_of(bench.drain_rec(static_cast<int>(b)));
    for (int n = 0; n < length; n++) {
      if (n >= static_cast<int>(seen.size()) || seen[n] != expected.record[n]) record_bad++;
    }
    if (beam_bad + wsum_bad + record_bad != 0) std::printf("%s, beam %zu:\n", what, b);
    CHECK_EQ(beam_bad, 0);
    CHECK_EQ(wsum_bad, 0);
    CHECK_EQ(record_bad, 0);
  }
}

int random_adc(int channel, uint64_t wall) {
  if (wall == 0) return 0;
  uint64_t state = (wall * 0x9E3779B97F4A7C15ull) ^ (uint64_t(channel) * 0xBF58476D1CE4E5B9ull);
  state ^= state >> 29;
  state *= 0x94D049BB133111EBull;
  state ^= state >> 32;
  return static_cast<int>(state % 16001) - 8000;
}

std::vector<int> ramp_apod(int nch) {
  std::vector<int> apod(nch);
  for (int i = 0; i < nch; i++) apod[i] = 300 + 45 * i;
  return apod;
}

std::vector<int> skew_delay(int nch) {
  std::vector<int> delay(nch);
  for (int i = 0; i < nch; i++) delay[i] = (5 * i) % 7;
  return delay;
}

// With NORM set the beam sample stays the apodized sum, and only the record changes.
void test_norm_beam_rule() {
  LawSpec grown;
  grown.center = 120;
  grown.half_start = 16;
  grown.taper_log2 = 1;
  grown.growth = 0x8000;
  grown.half_max = 64;
  grown.growth_start = 20;
  grown.norm = true;
  grown.apod = ramp_apod(16);
  grown.delay = skew_delay(16);
  LawSpec plain = grown;
  plain.norm = false;
  check_shot({grown, plain}, random_adc, 128, "normalized and plain laws");

  // a uniform field gives the same record at any aperture size when normalized
  auto uniform = [](int, uint64_t wall) { return wall == 0 ? 0 : 1000; };
  LawSpec narrow = grown;
  narrow.delay.assign(16, 0);
  LawSpec wide = narrow;
  wide.half_start = 96;
  wide.half_max = 128;
  Bench bench(make_config(16, 4, 2, 16, 1024, 32));
  write_law(bench, 0, narrow);
  write_law(bench, 1, wide);
  bench.write(NPA_SEQ(0, 0), NPA_SEQ_ENTRY(0, 0));
  bench.start_sweep(NPA_SWEEP(0, 1, 0, 1));
  bench.idle_strobes(1);
  CHECK_EQ(bench.model.fire(), 0);
  bench.run_to(last_wall(0, kRoll4, 64) + 1, uniform);
  for (int b = 0; b < 2; b++) {
    int off = 0;
    for (int sample : samples_of(bench.drain_rec(b))) {
      if (sample < 999 || sample > 1001) off++;
    }
    CHECK_EQ(off, 0);
  }
}

void test_growth_start_record() {
  LawSpec law;
  law.center = 64;
  law.half_start = 0;
  law.taper_log2 = 2;
  law.growth = 0x3000;
  law.half_max = 160;
  law.apod = ramp_apod(16);
  law.delay.assign(16, 0);
  std::vector<LawSpec> laws(4, law);
  laws[0].growth_start = -kRoll4;  // depth zero at the fire, as for a contact probe
  laws[1].growth_start = 70;       // behind a wedge, inside the record
  laws[2].growth_start = 5000;     // after the record: the aperture stays at h0
  laws[3].growth_start = -65536;   // most negative: grown to h_max from the first sample
  laws[1].norm = true;
  check_shot(laws, random_adc, 200, "growth start");
}

void test_gain_corners() {
  // one element, W = 0 with NORM set, and a tapered edge of two elements
  LawSpec single;
  single.center = 16 * 5;
  single.norm = true;
  single.apod.assign(16, 1023);
  single.apod[5] = 300;
  single.delay = skew_delay(16);
  LawSpec empty = single;
  empty.center = 4095;
  LawSpec edge = single;
  edge.center = 16 * 15;
  edge.half_start = 8;
  edge.half_max = 8;
  edge.taper_log2 = 5;
  edge.apod = ramp_apod(16);
  LawSpec off = single;
  off.enable = false;
  off.apod.assign(16, 0);
  off.apod[3] = 1;
  check_shot({single, empty, edge, off}, random_adc, 96, "aperture gain corners");

  // one element of 300 passes the channel sample through to the record
  Bench bench(make_config(16, 4, 1, 16, 1024, 32));
  LawSpec through = single;
  through.delay.assign(16, 0);
  write_law(bench, 0, through);
  bench.write(NPA_SEQ(0, 0), NPA_SEQ_ENTRY(0, 0));
  bench.start_sweep(NPA_SWEEP(0, 1, 0, 1));
  bench.idle_strobes(1);
  CHECK_EQ(bench.model.fire(), 0);
  bench.run_to(last_wall(0, kRoll4, 64) + 1, random_adc);
  const std::vector<int> seen = samples_of(bench.drain_rec(0));
  int off_by_more = 0;
  for (int n = 0; n < 64; n++) {
    if (std::abs(seen[n] - random_adc(5, uint64_t(kRoll4 + n))) > 1) off_by_more++;
  }
  CHECK_EQ(off_by_more, 0);
}

// FIT_SPAN reaches the gates of the next shot after a commit.
void test_fit_span_register() {
  Bench bench(make_config(16, 4, 1, 16, 1024, 32));
  bench.model.set_trace_depth(4);
  LawSpec law;
  law.enable = false;
  law.apod.assign(16, 0);
  law.apod[0] = 1023;
  law.delay.assign(16, 0);
  write_law(bench, 0, law);
  // gate A over the whole record, threshold 1
  bench.write(NPA_LAW_HDR(0, 8), 64u << 16);
  bench.write(NPA_LAW_HDR(0, 9), (1u << 16) | 1u);
  bench.write(NPA_MODE, 1);
  bench.write(NPA_CMD, NPA_CMD_COMMIT);
  bench.write(NPA_SEQ(0, 0), NPA_SEQ_ENTRY(0, 0));
  bench.start_sweep(NPA_SWEEP(0, 1, 0, 1));

  // an echo on channel 0 at sample 30 of the record: U is the Hilbert envelope of it
  auto echo = [](int channel, uint64_t wall) {
    const double t = double(wall) - (kRoll4 + 30.3);
    return channel == 0 ? static_cast<int>(std::lround(12000.0 * std::exp(-t * t / 50.0) * std::cos(1.3 * t))) : 0;
  };
  uint32_t positions[4] = {};
  bool valid[4] = {};
  for (int span = 0; span < 4; span++) {
    bench.write(kRegFitSpan, uint32_t(span));
    bench.write(NPA_CMD, NPA_CMD_COMMIT);
    bench.idle_strobes(1);
    const uint64_t fire = bench.model.wall() - 1;
    CHECK_EQ(bench.model.fire(), 0);
    bench.run_to(last_wall(fire, kRoll4, 64) + 1,
                 [&](int channel, uint64_t wall) { return echo(channel, wall - fire); });
    const std::vector<Beat> gate = bench.drain_gate(0);
    CHECK_EQ(gate.size(), size_t(8));
    if (gate.size() != 8) return;
    positions[span] = uint32_t(gate[1].data >> 16) & 0xFFFFF;
    valid[span] = (gate[1].data >> 58) & 1;
    bench.drain_rec(0);
  }
  // every span finds the envelope peak near 30.3 samples, about 485/16
  for (int span = 0; span < 4; span++) {
    CHECK(valid[span]);
    CHECK(positions[span] >= 480 && positions[span] <= 490);
  }
  // the spans see different samples, so at least two of the four fits differ
  CHECK(positions[0] != positions[1] || positions[1] != positions[2] || positions[2] != positions[3]);

  // FIT_SPAN is shadowed: a write reads back at once and acts only after a commit
  CHECK(positions[0] != positions[3]);
  bench.write(kRegFitSpan, 0);
  CHECK_EQ(bench.read(kRegFitSpan), 0u);
  bench.idle_strobes(1);
  const uint64_t fire = bench.model.wall() - 1;
  CHECK_EQ(bench.model.fire(), 0);
  bench.run_to(last_wall(fire, kRoll4, 64) + 1,
               [&](int channel, uint64_t wall) { return echo(channel, wall - fire); });
  const std::vector<Beat> gate = bench.drain_gate(0);
  CHECK_EQ(gate.size(), size_t(8));
  if (gate.size() == 8) CHECK_EQ(uint32_t(gate[1].data >> 16) & 0xFFFFF, positions[3]);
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
  test_norm_beam_rule();
  test_growth_start_record();
  test_gain_corners();
  test_fit_span_register();
  return check::finish("test_model");
}
