#include <cstdio>
#include <functional>
#include <stdexcept>
#include <vector>

#include "check.h"
#include "npa_model.h"
#include "npa_regs.h"

using namespace npa;

namespace {

constexpr int kCps = 4;
constexpr int kAdcW = 12;

Config small_config(int nbeam = 1, int cps = kCps) {
  Config config;
  config.nch = 16;
  config.cps = cps;
  config.nbeam = nbeam;
  config.adc_w = kAdcW;
  config.dly_depth = 256;
  config.nlaw = 32;
  return config;
}

int64_t floor_shift(int64_t value, int shift) {
  const int64_t scale = int64_t{1} << shift;
  return value >= 0 ? value / scale : -((-value + scale - 1) / scale);
}

// CHANNEL REFERENCE
// DC removal and gain trim written out from the channel processing rules.
struct RefChannel {
  int64_t estimate = 0;

  int16_t step(int x, int dc_shift, uint16_t gain) {
    const int64_t x16 = int64_t{x} * (int64_t{1} << (16 - kAdcW));
    int64_t y = x16;
    if (dc_shift != 0) {
      y = x16 - floor_shift(estimate, 16);
      estimate += floor_shift(x16 * 65536 - estimate, dc_shift);
    }
    int64_t z = floor_shift(y * gain + 8192, 14);
    if (z > 32767) z = 32767;
    if (z < -32768) z = -32768;
    return static_cast<int16_t>(z);
  }
};

int adc_of(int channel, uint64_t wall) {
  return 300 + 97 * channel - 211 * static_cast<int>(wall % 5) - (channel == 7 ? 2047 : 0);
}

// TIMED BENCH
// Strobes every CPS cycles from cycle 1000, with the cycle of each strobe given to the model.
struct Bench {
  Model model;
  std::vector<int> adc = std::vector<int>(kMaxChannels, 0);
  std::vector<int> ovr = std::vector<int>(kMaxChannels, 0);
  int64_t next_cycle = 1000;

  explicit Bench(const Config& config = small_config()) : model(config) {}

  int64_t strobe_cycle(uint64_t wall) const { return 1000 + int64_t(wall) * model.config().cps; }

  void strobe() {
    for (int i = 0; i < model.config().nch; i++) adc[i] = adc_of(i, model.wall());
    model.strobe_at(next_cycle, adc.data(), ovr.data());
    next_cycle += model.config().cps;
  }

  void strobes(int count) {
    for (int k = 0; k < count; k++) strobe();
  }

  void write_at(int64_t cycle, uint32_t addr, uint32_t data, uint32_t strb = 0xF) {
    CHECK_EQ(model.axi_write_at(cycle, addr, data, strb), kRespOkay);
  }

  uint32_t read_at(int64_t cycle, uint32_t addr) {
    uint32_t data = 0;
    CHECK_EQ(model.axi_read_at(cycle, addr, &data), kRespOkay);
    return data;
  }

  void write(uint32_t addr, uint32_t data) { CHECK_EQ(model.axi_write(addr, data, 0xF), kRespOkay); }
};

bool throws(const std::function<void()>& body) {
  try {
    body();
  } catch (const std::logic_error&) {
    return true;
  }
  return false;
}

// Stored samples of every strobe against the reference, with new settings from strobe first_new.
void check_channels(const Bench& bench, uint64_t first_new, int old_shift, uint16_t old_gain3,
                    int new_shift, uint16_t new_gain3, const char* what) {
  int mismatches = 0;
  for (int i = 0; i < bench.model.config().nch; i++) {
    RefChannel ref;
    for (uint64_t wall = 0; wall < bench.model.wall(); wall++) {
      const bool fresh = wall >= first_new;
      const uint16_t gain = i == 3 ? (fresh ? new_gain3 : old_gain3) : 0x4000;
      const int16_t expected = ref.step(adc_of(i, wall), fresh ? new_shift : old_shift, gain);
      if (bench.model.stored_sample(i, wall) != expected) mismatches++;
    }
  }
  if (mismatches) std::printf("%s: %d stored samples differ from the reference\n", what, mismatches);
  CHECK_EQ(mismatches, 0);
}

// COMMIT WHILE STROBES RUN
// The commit is requested at h and applies in c. The strobe in cycle c is the last with the old
// DC_SHIFT and gain trim, and the strobe in c + 1 or later the first with the new ones.
void commit_case(int64_t c_after_strobe) {
  Bench bench;
  bench.strobes(20);
  const int64_t h_gain = bench.strobe_cycle(20) - 3;
  bench.write_at(h_gain, NPA_GAIN_TRIM(3), 0x6000);
  bench.strobes(1);
  bench.write_at(h_gain + 5, NPA_DC_SHIFT, 3);
  bench.strobes(2);
  const int64_t h = bench.strobe_cycle(23) - 2;
  bench.write_at(h, NPA_CMD, NPA_CMD_COMMIT);

  // shadow read back from h + 2, active values unchanged
  CHECK_EQ(bench.read_at(h_gain + 1, NPA_GAIN_TRIM(3)), 0x6000u);
  CHECK_EQ(bench.read_at(h_gain, NPA_GAIN_TRIM(3)), 0x4000u);

  bench.strobes(3);
  const uint64_t boundary_wall = 26;
  const int64_t c = bench.strobe_cycle(boundary_wall) + c_after_strobe;
  bench.model.commit_at(c);
  bench.strobes(30);

  const uint64_t first_new = c_after_strobe < 0 ? boundary_wall : boundary_wall + 1;
  check_channels(bench, first_new, 0, 0x4000, 3, 0x6000,
                 c_after_strobe < 0 ? "commit in the cycle before a strobe" : "commit in a strobe's cycle");

  // pending from h + 2, applied in c, reads from c + 1
  CHECK_EQ(bench.read_at(h, NPA_STATUS) & NPA_STATUS_COMMIT_PENDING, 0u);
  CHECK_EQ(bench.read_at(h + 1, NPA_STATUS) & NPA_STATUS_COMMIT_PENDING, NPA_STATUS_COMMIT_PENDING);
  CHECK_EQ(bench.read_at(c - 1, NPA_STATUS) & NPA_STATUS_COMMIT_PENDING, NPA_STATUS_COMMIT_PENDING);
  CHECK_EQ(bench.read_at(c, NPA_STATUS) & NPA_STATUS_COMMIT_PENDING, 0u);
  CHECK_EQ(bench.read_at(c - 1, NPA_IRQ_STATUS) & NPA_IRQ_COMMIT, 0u);
  CHECK_EQ(bench.read_at(c, NPA_IRQ_STATUS) & NPA_IRQ_COMMIT, NPA_IRQ_COMMIT);
}

void test_commit_around_strobe() {
  commit_case(-1);
  commit_case(0);
}

// A commit at h + 2 on an idle block acts from the cycle BVALID rises.
void test_commit_at_earliest() {
  Bench bench;
  bench.strobes(10);
  const int64_t h = bench.strobe_cycle(10) - 3;
  bench.write_at(h - 8, NPA_DC_SHIFT, 2);
  bench.write_at(h, NPA_CMD, NPA_CMD_COMMIT);
  bench.model.commit_at(h + 2);
  bench.strobes(20);
  check_channels(bench, 10, 0, 0x4000, 2, 0x4000, "commit at h + 2");
  CHECK(throws([&] { bench.model.commit_at(h + 100); }));
}

// A shadow write lands in a pending commit only if it acts by cycle c.
void test_shadow_write_during_commit() {
  Bench bench;
  bench.strobes(10);
  const int64_t h = bench.strobe_cycle(10);
  bench.write_at(h, NPA_CMD, NPA_CMD_COMMIT);
  bench.strobes(10);
  const int64_t c = bench.strobe_cycle(20) - 1;
  bench.write_at(c - 2, NPA_DC_SHIFT, 4);
  bench.write_at(c - 1, NPA_GAIN_TRIM(3), 0x2000);
  bench.model.commit_at(c);
  bench.strobes(10);
  check_channels(bench, 20, 0, 0x4000, 4, 0x4000, "shadow writes at c - 2 and c - 1");
  CHECK_EQ(bench.read_at(c, NPA_GAIN_TRIM(3)), 0x2000u);

  // the trim of c - 1 waits for the next commit
  const int64_t h2 = bench.strobe_cycle(30) - 3;
  bench.write_at(h2, NPA_CMD, NPA_CMD_COMMIT);
  bench.model.commit_at(h2 + 2);
  bench.strobes(4);
  RefChannel ref;
  int mismatches = 0;
  for (uint64_t wall = 0; wall < bench.model.wall(); wall++) {
    const uint16_t gain = wall >= 30 ? 0x2000 : 0x4000;
    if (bench.model.stored_sample(3, wall) != ref.step(adc_of(3, wall), wall >= 20 ? 4 : 0, gain)) {
      mismatches++;
    }
  }
  CHECK_EQ(mismatches, 0);
}

// A write given before a strobe of an earlier cycle still sorts by cycle.
void test_report_order() {
  Bench early;
  Bench late;
  early.strobes(5);
  late.strobes(5);
  const int64_t h = early.strobe_cycle(5) - 1;
  early.write_at(h, NPA_DC_SHIFT, 1);
  early.write_at(h + 6, NPA_CMD, NPA_CMD_COMMIT);
  early.strobes(3);
  late.strobes(3);
  late.write_at(h, NPA_DC_SHIFT, 1);
  late.write_at(h + 6, NPA_CMD, NPA_CMD_COMMIT);
  early.model.commit_at(h + 9);
  late.model.commit_at(h + 9);
  early.strobes(5);
  late.strobes(5);
  int differences = 0;
  for (uint64_t wall = 0; wall < early.model.wall(); wall++) {
    for (int i = 0; i < 16; i++) {
      if (early.model.stored_sample(i, wall) != late.model.stored_sample(i, wall)) differences++;
    }
  }
  CHECK_EQ(differences, 0);
  check_channels(early, 8, 0, 0x4000, 1, 0x4000, "write given before and after the strobes");
}

// W1C CLEAR RACING AN EVENT
// The overrange bits of a strobe in cycle t are events of cycle t + 1.
void test_w1c_race() {
  Bench bench;
  bench.strobes(4);

  // event in h is cleared
  const int64_t t0 = bench.strobe_cycle(4);
  bench.ovr[5] = 1;
  bench.strobe();
  bench.ovr[5] = 0;
  bench.write_at(t0 + 1, NPA_OVR_CH(0), 1u << 5);
  CHECK_EQ(bench.read_at(t0 - 1, NPA_OVR_CH(0)), 0u);
  CHECK_EQ(bench.read_at(t0, NPA_OVR_CH(0)), 0u);
  CHECK_EQ(bench.read_at(t0 + 1, NPA_OVR_CH(0)), 1u << 5);
  CHECK_EQ(bench.read_at(t0 + 2, NPA_OVR_CH(0)), 0u);

  // strobe in h, so event in h + 1, survives, given before or after the write
  const int64_t t1 = bench.strobe_cycle(5);
  bench.write_at(t1, NPA_OVR_CH(0), 1u << 5);
  bench.ovr[5] = 1;
  bench.strobe();
  bench.ovr[5] = 0;
  CHECK_EQ(bench.read_at(t1 + 2, NPA_OVR_CH(0)), 1u << 5);
  const int64_t t2 = bench.strobe_cycle(6);
  bench.ovr[6] = 1;
  bench.strobe();
  bench.ovr[6] = 0;
  bench.write_at(t2, NPA_OVR_CH(0), 1u << 6);
  CHECK_EQ(bench.read_at(t2 + 2, NPA_OVR_CH(0)), (1u << 5) | (1u << 6));

  // strobe in h - 1 is cleared
  const int64_t t6 = bench.strobe_cycle(7);
  bench.ovr[7] = 1;
  bench.strobe();
  bench.ovr[7] = 0;
  bench.write_at(t6 + 1, NPA_OVR_CH(0), 1u << 7);
  CHECK_EQ(bench.read_at(t6 + 2, NPA_OVR_CH(0)), (1u << 5) | (1u << 6));

  // a bit cleared and set at one edge reads 1 throughout, so IRQ.ERROR does not rise again
  bench.write_at(t6 + 2, NPA_IRQ_STATUS, NPA_IRQ_ERROR);
  const int64_t t3 = bench.strobe_cycle(8);
  bench.write_at(t3, NPA_ERR, NPA_ERR_OVERRANGE);
  bench.ovr[1] = 1;
  bench.strobe();
  bench.ovr[1] = 0;
  CHECK_EQ(bench.read_at(t3, NPA_ERR), NPA_ERR_OVERRANGE);
  CHECK_EQ(bench.read_at(t3 + 1, NPA_ERR), NPA_ERR_OVERRANGE);
  CHECK_EQ(bench.read_at(t3 + 3, NPA_IRQ_STATUS) & NPA_IRQ_ERROR, 0u);

  // a clear that acts before the event lets the bit read 0, so it rises in the cycle after the strobe
  const int64_t t4 = bench.strobe_cycle(9);
  bench.write_at(t4 - 1, NPA_ERR, NPA_ERR_OVERRANGE);
  bench.ovr[1] = 1;
  bench.strobe();
  bench.ovr[1] = 0;
  CHECK_EQ(bench.read_at(t4, NPA_ERR), 0u);
  CHECK_EQ(bench.read_at(t4 + 1, NPA_ERR), NPA_ERR_OVERRANGE);
  CHECK_EQ(bench.read_at(t4, NPA_IRQ_STATUS) & NPA_IRQ_ERROR, 0u);
  CHECK_EQ(bench.read_at(t4 + 1, NPA_IRQ_STATUS) & NPA_IRQ_ERROR, NPA_IRQ_ERROR);

  // byte enables pick the bytes that clear
  const int64_t t5 = bench.strobe_cycle(10);
  bench.ovr[2] = 1;
  bench.ovr[12] = 1;
  bench.strobe();
  bench.ovr[2] = 0;
  bench.ovr[12] = 0;
  bench.write_at(t5 + 1, NPA_OVR_CH(0), 0xFFFFFFFFu, 0x2);
  CHECK_EQ(bench.read_at(t5 + 3, NPA_OVR_CH(0)), (1u << 6) | (1u << 5) | (1u << 2) | (1u << 1));
}

// RC READ RACING AN INCREMENT
// The fire strobe in cycle t_F counts a shot in t_F + 1.
void test_rc_race() {
  Bench bench;
  bench.write(NPA_SEQ(0, 0), NPA_SEQ_ENTRY(0, 0));
  bench.write(NPA_SWEEP_NEXT, NPA_SWEEP(0, 1, 0, 1));
  bench.write(NPA_CMD, NPA_CMD_SWAP);
  bench.write(NPA_CMD, NPA_CMD_ARM);
  bench.strobes(3);

  const int64_t fire1 = bench.strobe_cycle(bench.model.wall());
  bench.strobe();
  CHECK_EQ(bench.model.fire(), 0);
  CHECK_EQ(bench.read_at(fire1, NPA_CNT_SHOTS), 0u);
  CHECK_EQ(bench.read_at(fire1 + 1, NPA_CNT_SHOTS), 1u);
  while (bench.model.shot_active()) bench.strobe();

  // a clear served in the cycle before the increment leaves a count of 1
  const int64_t fire2 = bench.strobe_cycle(bench.model.wall());
  bench.write_at(fire2, NPA_CNT_SHOTS, 0, 0x0);
  bench.strobe();
  CHECK_EQ(bench.model.fire(), 0);
  CHECK_EQ(bench.read_at(fire2, NPA_CNT_SHOTS), 1u);
  CHECK_EQ(bench.read_at(fire2 + 1, NPA_CNT_SHOTS), 1u);
  CHECK_EQ(bench.read_at(fire2 + 2, NPA_CNT_SHOTS), 1u);
  while (bench.model.shot_active()) bench.strobe();

  // a clear served in the cycle of the increment takes it
  const int64_t fire3 = bench.strobe_cycle(bench.model.wall());
  bench.strobe();
  CHECK_EQ(bench.model.fire(), 0);
  bench.write_at(fire3 + 1, NPA_CNT_SHOTS, 0);
  CHECK_EQ(bench.read_at(fire3 + 1, NPA_CNT_SHOTS), 2u);
  CHECK_EQ(bench.read_at(fire3 + 2, NPA_CNT_SHOTS), 0u);
}

// EVENT CYCLES OF THE STATUS TABLE
void test_event_cycles() {
  Bench bench;

  // early strobe in cycle t counts in t + 1
  bench.strobes(2);
  const int64_t early = bench.next_cycle - kCps + 1;
  bench.model.strobe_at(early, bench.adc.data(), bench.ovr.data());
  bench.next_cycle = early + kCps;
  CHECK_EQ(bench.read_at(early, NPA_ERR) & NPA_ERR_STROBE, 0u);
  CHECK_EQ(bench.read_at(early + 1, NPA_ERR) & NPA_ERR_STROBE, NPA_ERR_STROBE);
  CHECK_EQ(bench.read_at(early + 1, NPA_IRQ_STATUS) & NPA_IRQ_ERROR, NPA_IRQ_ERROR);

  // a refused arm acts in h + 2 and counts in h + 3
  bench.strobes(2);
  const int64_t arm = bench.next_cycle;
  bench.write_at(arm, NPA_CMD, NPA_CMD_ARM);
  CHECK_EQ(bench.read_at(arm + 2, NPA_ERR) & NPA_ERR_ARM_REFUSED, 0u);
  CHECK_EQ(bench.read_at(arm + 3, NPA_ERR) & NPA_ERR_ARM_REFUSED, NPA_ERR_ARM_REFUSED);

  // an abort counts ABORT_END in h + 3
  bench.strobes(2);
  const int64_t abort = bench.next_cycle;
  bench.write_at(abort, NPA_CMD, NPA_CMD_ABORT);
  CHECK_EQ(bench.read_at(abort + 2, NPA_IRQ_STATUS) & NPA_IRQ_ABORT_END, 0u);
  CHECK_EQ(bench.read_at(abort + 3, NPA_IRQ_STATUS) & NPA_IRQ_ABORT_END, NPA_IRQ_ABORT_END);

  // a skipped entry counts in t + 4, and the next trigger fires
  bench.write(NPA_SEQ(0, 0), NPA_SEQ_ENTRY(16, 16));
  bench.write(NPA_SEQ(0, 1), NPA_SEQ_ENTRY(0, 0));
  bench.write(NPA_LAW_TXAP(0, 3), NPA_TXAP(4090, 1, 512));
  bench.write(NPA_SWEEP_NEXT, NPA_SWEEP(0, 1, 0, 2));
  bench.write(NPA_CMD, NPA_CMD_SWAP);
  bench.write(NPA_CMD, NPA_CMD_ARM);
  bench.strobes(2);
  const int64_t trigger = bench.next_cycle - 1;
  CHECK_EQ(bench.model.trigger_at(trigger), 1);
  CHECK_EQ(bench.read_at(trigger + 3, NPA_CNT_SKIPPED), 0u);
  CHECK_EQ(bench.read_at(trigger + 4, NPA_CNT_SKIPPED), 1u);
  CHECK_EQ(bench.read_at(trigger + 3, NPA_ERR) & NPA_ERR_SKIP_BANK, 0u);
  CHECK_EQ(bench.read_at(trigger + 4, NPA_ERR) & NPA_ERR_SKIP_BANK, NPA_ERR_SKIP_BANK);
  CHECK_EQ(bench.model.position(), 1);
  CHECK_EQ(bench.model.trigger_at(bench.next_cycle + 1), 0);

  // the shot of entry 1 cuts a pulse, counted in t_F + 2
  bench.strobes(18);
  const int64_t fire = bench.next_cycle;
  bench.strobe();
  CHECK_EQ(bench.model.fire(), 1);
  CHECK_EQ(bench.read_at(fire + 1, NPA_ERR) & NPA_ERR_TX_CUT, 0u);
  CHECK_EQ(bench.read_at(fire + 2, NPA_ERR) & NPA_ERR_TX_CUT, NPA_ERR_TX_CUT);
  CHECK_EQ(bench.read_at(fire + 1, NPA_CNT_SHOTS), 1u);
  CHECK_EQ(bench.read_at(fire, NPA_CNT_SHOTS), 0u);
}

// TIMED AND UNTIMED CALLS AGREE
// A record after a DC_SHIFT commit depends on the strobe where the filter started, so one
// strobe later gives a different record.
std::vector<Beat> record_after_commit(bool timed, uint64_t first_new) {
  Bench bench;
  bench.write(NPA_LAW_HDR(0, 0), 0xFFFF0000u);
  for (int w = 1; w < 4; w++) bench.write(NPA_LAW_HDR(0, w), 0xFFFFFFFFu);
  for (int i = 0; i < 16; i++) bench.write(NPA_LAW_TXAP(0, i), NPA_TXAP(0, 1, 512 + 31 * i));
  bench.write(NPA_SEQ(0, 0), NPA_SEQ_ENTRY(0, 0));
  bench.write(NPA_SWEEP_NEXT, NPA_SWEEP(0, 1, 0, 1));
  bench.write(NPA_CMD, NPA_CMD_SWAP);

  std::vector<int> adc(kMaxChannels, 0);
  std::vector<int> ovr(kMaxChannels, 0);
  auto strobe = [&] {
    for (int i = 0; i < 16; i++) adc[i] = adc_of(i, bench.model.wall());
    if (timed) {
      bench.model.strobe_at(bench.next_cycle, adc.data(), ovr.data());
      bench.next_cycle += kCps;
    } else {
      bench.model.strobe(adc.data(), ovr.data());
    }
  };
  for (int k = 0; k < 12; k++) strobe();
  if (timed) {
    bench.write_at(bench.next_cycle - 3, NPA_DC_SHIFT, 8);
    bench.write_at(bench.next_cycle - 1, NPA_CMD, NPA_CMD_COMMIT);
    while (bench.model.wall() < first_new) strobe();
    bench.model.commit_at(bench.strobe_cycle(first_new) - 1);
  } else {
    while (bench.model.wall() < first_new) strobe();
    bench.write(NPA_DC_SHIFT, 8);
    bench.write(NPA_CMD, NPA_CMD_COMMIT);
  }
  for (int k = 0; k < 10; k++) strobe();
  bench.write(NPA_CMD, NPA_CMD_ARM);
  strobe();
  CHECK_EQ(bench.model.fire(), 0);
  while (bench.model.shot_active()) strobe();
  std::vector<Beat> beats;
  Beat beat;
  while (bench.model.rec_pop(0, &beat)) beats.push_back(beat);
  return beats;
}

bool same_beats(const std::vector<Beat>& a, const std::vector<Beat>& b) {
  if (a.size() != b.size()) return false;
  for (size_t k = 0; k < a.size(); k++) {
    if (a[k].data != b[k].data || a[k].user != b[k].user || a[k].last != b[k].last) return false;
  }
  return true;
}

void test_timed_matches_untimed() {
  const std::vector<Beat> timed = record_after_commit(true, 15);
  const std::vector<Beat> untimed = record_after_commit(false, 15);
  const std::vector<Beat> later = record_after_commit(true, 16);
  CHECK_EQ(timed.size(), size_t(17));
  CHECK(same_beats(timed, untimed));
  CHECK(!same_beats(timed, later));
}

// CALLS THE MODEL CANNOT PLACE
void test_refusals() {
  Bench bench;
  bench.strobes(5);
  CHECK(throws([&] { bench.model.strobe_at(bench.next_cycle - kCps, bench.adc.data(), bench.ovr.data()); }));
  CHECK(throws([&] { bench.model.commit_at(bench.next_cycle); }));

  const int64_t h = bench.next_cycle - 2;
  bench.write_at(h, NPA_CMD, NPA_CMD_COMMIT);
  CHECK(throws([&] { bench.model.commit_at(h + 1); }));
  bench.strobes(3);
  CHECK(throws([&] { bench.model.commit_at(h + 2); }));

  // a timed commit of new channel settings that must apply without its cycle
  Bench guess;
  guess.write(NPA_SEQ(0, 0), NPA_SEQ_ENTRY(0, 0));
  guess.write(NPA_SWEEP_NEXT, NPA_SWEEP(0, 1, 0, 1));
  guess.write(NPA_CMD, NPA_CMD_SWAP);
  guess.write(NPA_CMD, NPA_CMD_ARM);
  guess.strobes(2);
  guess.write_at(guess.next_cycle - 10, NPA_GAIN_TRIM(0), 0x1000);
  guess.write_at(guess.next_cycle - 4, NPA_CMD, NPA_CMD_COMMIT);
  guess.strobes(3);
  CHECK(throws([&] { guess.model.fire(); }));

  // without a change of channel settings the commit may apply at the fire
  Bench plain;
  plain.write(NPA_SEQ(0, 0), NPA_SEQ_ENTRY(0, 0));
  plain.write(NPA_SWEEP_NEXT, NPA_SWEEP(0, 1, 0, 1));
  plain.write(NPA_CMD, NPA_CMD_SWAP);
  plain.write(NPA_CMD, NPA_CMD_ARM);
  plain.strobes(2);
  plain.write_at(plain.next_cycle - 10, NPA_START_DELAY, 70);
  plain.write_at(plain.next_cycle - 4, NPA_CMD, NPA_CMD_COMMIT);
  plain.strobes(3);
  CHECK_EQ(plain.model.fire(), 0);
  CHECK_EQ(plain.read_at(plain.next_cycle, NPA_STATUS) & NPA_STATUS_COMMIT_PENDING, 0u);

  // history is kept for kHistoryCycles
  Bench old;
  old.strobes(2000);
  CHECK(throws([&] { old.write_at(1000, NPA_ERR, 1); }));
}

// ABORT NEAR THE END OF A SHOT
// CMD.ABORT with h acts in x = h + 2 and ends the shot only if x <= t_last. Channel 0 reads past
// DLY_MAX and an overrange bit rides on a strobe of the shot, so a complete record carries OVR and
// CLAMP and an aborted one has both clear.
void abort_tail_case(int offset) {
  Bench bench;
  const int roll_4 = roll(kCps);
  bench.write(NPA_LAW_HDR(0, 0), 0xFFFF0000u);
  for (int w = 1; w < 4; w++) bench.write(NPA_LAW_HDR(0, w), 0xFFFFFFFFu);
  for (int i = 0; i < 16; i++) bench.write(NPA_LAW_TXAP(0, i), NPA_TXAP(0, 1, 512));
  bench.write(NPA_LAW_KNOT(0, 0, 0), 250 * 64);
  bench.write(NPA_SEQ(0, 0), NPA_SEQ_ENTRY(0, 0));
  bench.write(NPA_SWEEP_NEXT, NPA_SWEEP(0, 1, 0, 1));
  bench.write(NPA_CMD, NPA_CMD_SWAP);
  bench.write(NPA_CMD, NPA_CMD_ARM);
  bench.strobes(3);
  CHECK_EQ(bench.model.fire(), 0);
  const uint64_t fire_wall = bench.model.wall() - 1;
  const uint64_t last = fire_wall + roll_4 + kDMin + kRecLenMin + roll_4 - 1;
  const int64_t t_last = bench.strobe_cycle(last);
  const int64_t h = t_last + offset - 2;

  bench.strobes(10);
  bench.ovr[5] = 1;
  bench.strobe();
  bench.ovr[5] = 0;
  while (bench.next_cycle <= h) bench.strobe();
  bench.write_at(h, NPA_CMD, NPA_CMD_ABORT);
  CHECK_EQ(bench.model.shot_active(), t_last > h);
  CHECK_EQ(bench.model.rec_avail(0), t_last > h ? 0 : 17);
  while (bench.next_cycle < h + 2 + kCps) bench.strobe();
  CHECK(!bench.model.shot_active());
  CHECK_EQ(bench.read_at(h + 2, NPA_IRQ_STATUS) & NPA_IRQ_ABORT_END, 0u);
  CHECK_EQ(bench.read_at(h + 3, NPA_IRQ_STATUS) & NPA_IRQ_ABORT_END, NPA_IRQ_ABORT_END);
  CHECK_EQ(bench.read_at(h + 3, NPA_STATUS) & NPA_STATUS_ARMED, 0u);
  CHECK_EQ(bench.read_at(h + 3, NPA_ERR) & (NPA_ERR_CLAMP | NPA_ERR_OVERRANGE),
           NPA_ERR_CLAMP | NPA_ERR_OVERRANGE);

  const bool aborted = offset <= 0;
  std::vector<Beat> record;
  Beat beat;
  while (bench.model.rec_pop(0, &beat)) record.push_back(beat);
  std::vector<Beat> gate;
  while (bench.model.gate_pop(0, &beat)) gate.push_back(beat);
  // The last data beat is written once sample L + R - 2, from the strobe t_last - CPS, is formed.
  const size_t data_beats = offset > -kCps ? 16 : 15;
  CHECK_EQ(record.size(), data_beats + 1);
  CHECK_EQ(gate.size(), size_t(8));
  if (record.size() != data_beats + 1 || gate.size() != 8) return;
  const uint64_t abort_bit = uint64_t{1} << 33;
  const uint64_t flags = uint64_t{3} << 34;
  const uint64_t closing = record[data_beats].data;
  if (aborted) {
    CHECK_EQ(closing, abort_bit | uint64_t(4 * data_beats));
    CHECK_EQ(record[data_beats].user, 0x200u);
    CHECK_EQ(gate[0].data, abort_bit | uint64_t{kRecLenMin} << 48);
    for (int k = 1; k < 8; k++) CHECK_EQ(gate[k].data, 0u);
  } else {
    CHECK_EQ(closing, flags | uint64_t{kRecLenMin});
    CHECK_EQ(record[data_beats].user, 0u);
    CHECK_EQ(gate[0].data & (abort_bit | flags), flags);
  }
}

void test_abort_tail() {
  for (int offset = -kCps - 2; offset <= 2; offset++) abort_tail_case(offset);
}

// SWAP TO AN EMPTY SWEEP
// A swap that leaves an armed block with SEQ_LEN zero disarms it. A swap back to one entry leaves
// it disarmed, and an arm before that is refused.
void test_swap_empty() {
  Bench bench;
  bench.write(NPA_SEQ(0, 0), NPA_SEQ_ENTRY(0, 0));
  bench.write(NPA_SWEEP_NEXT, NPA_SWEEP(0, 1, 0, 1));
  bench.write(NPA_CMD, NPA_CMD_SWAP);
  bench.write(NPA_CMD, NPA_CMD_ARM);
  bench.strobes(2);
  CHECK(bench.model.armed());

  const int64_t h = bench.next_cycle - 1;
  bench.write_at(h - 4, NPA_SWEEP_NEXT, NPA_SWEEP(0, 1, 0, 0));
  bench.write_at(h, NPA_CMD, NPA_CMD_SWAP);
  CHECK(!bench.model.armed());
  CHECK_EQ(bench.read_at(h + 2, NPA_SWEEP_ACTIVE), NPA_SWEEP(0, 1, 0, 0));
  CHECK_EQ(bench.read_at(h + 2, NPA_STATUS) & NPA_STATUS_ARMED, 0u);
  CHECK_EQ(bench.read_at(h + 2, NPA_IRQ_STATUS) & NPA_IRQ_SWAP, NPA_IRQ_SWAP);
  CHECK_EQ(bench.model.trigger_at(h + 3), -1);

  bench.strobes(2);
  const int64_t arm = bench.next_cycle;
  bench.write_at(arm, NPA_CMD, NPA_CMD_ARM);
  CHECK_EQ(bench.read_at(arm + 3, NPA_ERR) & NPA_ERR_ARM_REFUSED, NPA_ERR_ARM_REFUSED);
  CHECK(!bench.model.armed());

  bench.write_at(arm + 8, NPA_SWEEP_NEXT, NPA_SWEEP(0, 1, 0, 1));
  bench.write_at(arm + 12, NPA_CMD, NPA_CMD_SWAP);
  CHECK_EQ(bench.read_at(arm + 14, NPA_SWEEP_ACTIVE), NPA_SWEEP(0, 1, 0, 1));
  CHECK(!bench.model.armed());
  bench.strobes(2);
  CHECK_EQ(bench.model.fire(), -1);
  CHECK_EQ(bench.read_at(bench.next_cycle, NPA_CNT_SHOTS), 0u);
}

// OVERLAPPING SHOT WINDOWS
// Each shot gives its own pulses and its own TX_CUT in t_F + 2, while the windows of earlier
// shots are still open. Channel 2 has TX_EN clear in both laws.
void test_tx_overlap() {
  Bench bench;
  bench.write(NPA_LAW_TXAP(0, 0), NPA_TXAP(1500, 1, 0));
  bench.write(NPA_LAW_TXAP(0, 1), NPA_TXAP(4000, 1, 0));
  bench.write(NPA_LAW_TXAP(1, 0), NPA_TXAP(10, 1, 0));
  bench.write(NPA_LAW_TXAP(1, 1), NPA_TXAP(4093, 1, 0));
  bench.write(NPA_SEQ(0, 0), NPA_SEQ_ENTRY(0, 0));
  bench.write(NPA_SEQ(0, 1), NPA_SEQ_ENTRY(1, 0));
  bench.write(NPA_SWEEP_NEXT, NPA_SWEEP(0, 1, 0, 2));
  bench.write(NPA_CMD, NPA_CMD_SWAP);
  bench.write(NPA_CMD, NPA_CMD_ARM);
  bench.strobes(2);

  const int expected_start[2][2] = {{1502, 4002}, {12, 4095}};
  const int expected_width[2][2] = {{8, 8}, {8, 3}};
  int64_t previous = 0;
  for (int shot = 0; shot < 4; shot++) {
    const int64_t fire = bench.next_cycle;
    bench.strobe();
    CHECK_EQ(bench.model.fire(), shot % 2);
    if (shot > 0) CHECK(fire - previous < 4096);
    int start = 0;
    int width = 0;
    for (int i = 0; i < 2; i++) {
      CHECK(bench.model.fire_times(i, &start, &width));
      CHECK_EQ(start, expected_start[shot % 2][i]);
      CHECK_EQ(width, expected_width[shot % 2][i]);
    }
    CHECK(!bench.model.fire_times(2, &start, &width));

    // the bit read in t_F + 1 also shows that the previous clear took
    const uint32_t cut = shot % 2 ? NPA_ERR_TX_CUT : 0u;
    CHECK_EQ(bench.read_at(fire + 1, NPA_ERR) & NPA_ERR_TX_CUT, 0u);
    CHECK_EQ(bench.read_at(fire + 2, NPA_ERR) & NPA_ERR_TX_CUT, cut);
    bench.write_at(fire + 3, NPA_ERR, NPA_ERR_TX_CUT);
    previous = fire;
    while (bench.model.shot_active()) bench.strobe();
  }
}


// ARM AFTER AN ABORTED SHOT
// An arm acted on in cycle x before t_F + TX_WINDOW of a shot that fired and was then ended by
// CMD.ABORT or the watchdog takes effect in t_F + TX_WINDOW. An arm while the sequencer is busy
// takes effect in t_last + NBEAM, unless an abort acted on after t_last has left the sequencer
// idle. The arm shows in STATUS from the cycle after, and a trigger in its own cycle is ignored.
enum class ShotEnd { kAbort, kWatchdog, kAbortLate, kNone };

struct ArmCase {
  const char* what;
  ShotEnd end;
  int nbeam;
  int64_t arm_after;  // x - t_F, or x - t_last for kAbortLate and kNone
  int64_t effect_after;  // expected cycle of the arm's effect, counted as arm_after
  bool disarm = false;
  bool empty_sweep = false;
  int cps = kCps;
};

void arm_wait_case(const ArmCase& test) {
  Bench bench(small_config(test.nbeam, test.cps));
  const int roll_cps = roll(test.cps);
  bench.write(NPA_LAW_TXAP(0, 0), NPA_TXAP(4000, 1, 0));
  bench.write(NPA_LAW_TXAP(0, 1), NPA_TXAP(0, 1, 0));
  bench.write(NPA_SEQ(0, 0), NPA_SEQ_ENTRY(0, 0));
  bench.write(NPA_SWEEP_NEXT, NPA_SWEEP(0, 1, 0, 1));
  bench.write(NPA_CMD, NPA_CMD_SWAP);
  bench.write(NPA_WDOG, 100);
  bench.write(NPA_CTRL, NPA_CTRL_SINGLE);
  bench.write(NPA_CMD, NPA_CMD_ARM);
  bench.strobes(2);
  const int64_t fire = bench.next_cycle;
  bench.strobe();
  CHECK_EQ(bench.model.fire(), 0);
  const int64_t t_last = fire + int64_t{test.cps} * (roll_cps + kRecLenMin + roll_cps - 1 + kDMin);

  // END OF THE SHOT
  int64_t base = fire;
  switch (test.end) {
    case ShotEnd::kAbort:
      bench.strobes(10);
      bench.write_at(bench.next_cycle - 1, NPA_CMD, NPA_CMD_ABORT);
      break;
    case ShotEnd::kWatchdog:
      bench.strobes(10);
      bench.model.abort();
      bench.next_cycle += 100 + 2 * test.cps;
      break;
    case ShotEnd::kAbortLate:
      while (bench.next_cycle <= t_last) bench.strobe();
      bench.write_at(t_last - 1, NPA_CMD, NPA_CMD_ABORT);
      base = t_last;
      break;
    case ShotEnd::kNone:
      while (bench.next_cycle <= t_last) bench.strobe();
      base = t_last;
      break;
  }
  if (test.empty_sweep) {
    bench.write_at(bench.next_cycle, NPA_SWEEP_NEXT, NPA_SWEEP(0, 1, 0, 0));
    bench.write_at(bench.next_cycle + 2, NPA_CMD, NPA_CMD_SWAP);
  }

  // ARM
  const int64_t x = base + test.arm_after;
  const int64_t effect = base + test.effect_after;
  while (bench.next_cycle <= x - 2) bench.strobe();
  bench.write_at(x - 2, NPA_CMD, NPA_CMD_ARM);
  if (test.disarm) bench.write_at(x + 4, NPA_CMD, NPA_CMD_DISARM);
  const bool armed = !test.disarm && !test.empty_sweep;
  CHECK(!bench.model.shot_active());
  CHECK_EQ(bench.model.arm_waiting(), effect > x && !test.disarm);
  while (bench.next_cycle <= effect) bench.strobe();
  CHECK_EQ(bench.read_at(effect, NPA_STATUS) & NPA_STATUS_ARMED, armed ? NPA_STATUS_ARMED : 0u);
  CHECK_EQ(bench.read_at(effect - 1, NPA_STATUS) & NPA_STATUS_ARMED, 0u);
  CHECK_EQ(bench.read_at(effect, NPA_ERR) & NPA_ERR_ARM_REFUSED, 0u);
  CHECK_EQ(bench.read_at(effect + 1, NPA_ERR) & NPA_ERR_ARM_REFUSED,
           test.empty_sweep ? NPA_ERR_ARM_REFUSED : 0u);
  if (!armed) {
    CHECK_EQ(bench.model.trigger_at(effect + 1), -1);
    return;
  }

  // FIRST TRIGGER
  CHECK_EQ(bench.model.trigger_at(effect), -1);
  CHECK_EQ(bench.model.trigger_at(effect + 1), 0);
  const int64_t earliest = effect + 1 + kTSetup + 1;
  while (bench.next_cycle < earliest) {
    bench.strobe();
    CHECK_EQ(bench.model.fire(), -1);
  }
  bench.strobe();
  CHECK_EQ(bench.model.fire(), 0);
}

void test_arm_wait() {
  const int64_t window = kTxWindow;
  const ArmCase cases[] = {
      {"abort, then an arm", ShotEnd::kAbort, 1, 60, window},
      {"watchdog, then an arm", ShotEnd::kWatchdog, 1, 200, window},
      {"arm in t_F + TX_WINDOW - 1", ShotEnd::kAbort, 1, window - 1, window},
      {"arm in t_F + TX_WINDOW", ShotEnd::kAbort, 1, window, window},
      {"arm in t_F + TX_WINDOW + 1", ShotEnd::kAbort, 1, window + 1, window + 1},
      {"abort after t_last", ShotEnd::kAbortLate, 1, 4, 4},
      {"abort after t_last, arm in t_last + NBEAM", ShotEnd::kAbortLate, 4, 4, 4},
      {"abort after t_last, arm before t_last + NBEAM", ShotEnd::kAbortLate, 8, 4, 4, false, false, 8},
      {"arm while busy", ShotEnd::kNone, 4, 1, 4},
      {"arm while busy at NBEAM 8", ShotEnd::kNone, 8, 4, 8, false, false, 8},
      {"disarm while the arm waits", ShotEnd::kAbort, 1, 60, window, true},
      {"arm refused at t_F + TX_WINDOW", ShotEnd::kAbort, 1, 60, window, false, true},
  };
  for (const ArmCase& test : cases) {
    const int before = check::failures();
    arm_wait_case(test);
    if (check::failures() != before) std::printf("arm wait case failed: %s\n", test.what);
  }
}

// ABORT AFTER T_LAST
// At CPS 8 and NBEAM 8 the shot stays busy until t_last + 7. CMD.ABORT acted on in x = t_last + 1
// to t_last + 7 ends nothing, so every record and gate result completes and the sweep still ends,
// but the block disarms, IRQ.ABORT_END counts in h + 3 and SEQ_STATE reads 0 from x + 1. An
// ARM written three cycles after the abort, the earliest the slave can serve it, takes effect at
// once in x + 3.
void late_abort_case(int offset) {
  constexpr int kCps8 = 8;
  constexpr int kBeams = 8;
  Bench bench(small_config(kBeams, kCps8));
  const int roll_8 = roll(kCps8);
  bench.write(NPA_SEQ(0, 0), NPA_SEQ_ENTRY(0, 0));
  bench.write(NPA_SWEEP_NEXT, NPA_SWEEP(0, 1, 0, 1));
  bench.write(NPA_CMD, NPA_CMD_SWAP);
  bench.write(NPA_IRQ_ENABLE, 0xFF);
  bench.write(NPA_CMD, NPA_CMD_ARM);
  bench.strobes(2);
  const int64_t fire = bench.next_cycle;
  bench.strobe();
  CHECK_EQ(bench.model.fire(), 0);
  const int64_t t_last = fire + int64_t{kCps8} * (roll_8 + kRecLenMin + roll_8 - 1 + kDMin);
  const int64_t x = t_last + offset;
  const int64_t h = x - 2;

  // ABORT
  while (bench.next_cycle <= t_last) bench.strobe();
  CHECK(!bench.model.shot_active());
  bench.write_at(h, NPA_CMD, NPA_CMD_ABORT);
  const uint32_t state_mask = NPA_STATUS_STATE_MASK | NPA_STATUS_ARMED;
  CHECK_EQ(bench.read_at(h + 2, NPA_IRQ_STATUS) & NPA_IRQ_ABORT_END, 0u);
  CHECK_EQ(bench.read_at(h + 3, NPA_IRQ_STATUS) & NPA_IRQ_ABORT_END, NPA_IRQ_ABORT_END);
  CHECK_EQ(bench.read_at(x - 1, NPA_STATUS) & state_mask, (3u << NPA_STATUS_STATE_SHIFT) | NPA_STATUS_ARMED);
  CHECK_EQ(bench.read_at(x, NPA_STATUS) & state_mask, 0u);

  // RECORDS AND END OF SWEEP
  const uint64_t abort_bit = uint64_t{1} << 33;
  for (int b = 0; b < kBeams; b++) {
    std::vector<Beat> record;
    Beat beat;
    while (bench.model.rec_pop(b, &beat)) record.push_back(beat);
    std::vector<Beat> gate;
    while (bench.model.gate_pop(b, &beat)) gate.push_back(beat);
    CHECK_EQ(record.size(), size_t(17));
    CHECK_EQ(gate.size(), size_t(8));
    if (record.size() != 17 || gate.size() != 8) continue;
    CHECK_EQ(record[16].data & (abort_bit | 0xFFFFu), uint64_t{kRecLenMin});
    CHECK_EQ(record[16].user, uint32_t(b) | uint32_t(b) << 10);
    CHECK_EQ(gate[0].data & abort_bit, 0u);
    CHECK_EQ(gate[0].user, uint32_t(b) | uint32_t(b) << 10 | 1u << 8);
  }
  CHECK_EQ(bench.read_at(x + 1, NPA_IRQ_STATUS) & NPA_IRQ_SWEEP_END, NPA_IRQ_SWEEP_END);
  CHECK_EQ(bench.read_at(x + 1, NPA_CNT_SWEEPS), 1u);

  // ARM AT ONCE
  const int64_t arm = x + 3;
  bench.write_at(arm - 2, NPA_CMD, NPA_CMD_ARM);
  CHECK(!bench.model.arm_waiting());
  CHECK_EQ(bench.read_at(arm - 1, NPA_STATUS) & NPA_STATUS_ARMED, 0u);
  CHECK_EQ(bench.read_at(arm, NPA_STATUS) & NPA_STATUS_ARMED, NPA_STATUS_ARMED);
  CHECK_EQ(bench.model.trigger_at(arm), -1);
  CHECK_EQ(bench.model.trigger_at(arm + 1), 0);
  const int64_t earliest = arm + 1 + kTSetup + 1;
  while (bench.next_cycle < earliest) {
    bench.strobe();
    CHECK_EQ(bench.model.fire(), -1);
  }
  bench.strobe();
  CHECK_EQ(bench.model.fire(), 0);
}

void test_late_abort() {
  for (int offset = 1; offset < 8; offset++) {
    const int before = check::failures();
    late_abort_case(offset);
    if (check::failures() != before) std::printf("late abort case failed: x = t_last + %d\n", offset);
  }
}

}  // namespace

int main() {
  test_commit_around_strobe();
  test_commit_at_earliest();
  test_shadow_write_during_commit();
  test_report_order();
  test_w1c_race();
  test_rc_race();
  test_event_cycles();
  test_timed_matches_untimed();
  test_refusals();
  test_abort_tail();
  test_swap_empty();
  test_tx_overlap();
  test_arm_wait();
  test_late_abort();
  return check::finish("test_timing");
}
