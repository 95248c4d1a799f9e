#include <cstdint>
#include <vector>

#include "check.h"
#include "npa_tfm_cycle.h"

using namespace npa_tfm;

namespace {

Config corner() {
  Config config;
  config.nch = 16;
  config.cps = 2;
  config.adc_w = 14;
  config.ascan_depth = 512;
  config.npix_max = 4096;
  return config;
}

// Steps the model with a strobe on every cycle that is a multiple of CPS.
class Bench {
 public:
  explicit Bench(const Config& config)
      : model(config), cps(config.cps), adc(config.nch, 0), ovr(config.nch, 0) {}

  void step(CycleInputs in = CycleInputs{}) {
    in.strobe = in.strobe || (model.cycle() % cps == 0 && strobes);
    in.adc = adc.data();
    in.ovr = ovr.data();
    if (model.group_due()) issues.push_back(model.cycle());
    ReadResult result;
    int resp = 0;
    model.step(in, &result, &resp);
    last_read = result.data;
    if (fire_out < 0 && model.fire_element() >= 0) fire_out = model.cycle();
  }

  void take_beat() {
    CycleInputs in;
    in.beat_taken = true;
    step(in);
  }

  void idle(int cycles) {
    for (int n = 0; n < cycles; ++n) step();
  }

  void write(uint32_t addr, uint32_t data) {
    CycleInputs in;
    in.write = true;
    in.write_addr = addr;
    in.write_data = data;
    in.write_strb = 0xF;
    step(in);
  }

  uint32_t read(uint32_t addr) {
    CycleInputs in;
    in.read = true;
    in.read_addr = addr;
    step(in);
    return last_read;
  }

  CycleModel model;
  int cps;
  bool strobes = true;
  std::vector<int> adc;
  std::vector<int> ovr;
  uint32_t last_read = 0;
  std::vector<int64_t> issues;  // cycles in which a group of the last transmit issued
  int64_t fire_out = -1;        // first cycle of fire_o
};

// One transmit of element 0, L = 64 and S = 0, with the timer at one cycle
void arm_one_transmit(Bench* bench, uint32_t nx, uint32_t nz, uint32_t pitch) {
  bench->write(kRegTxList, 1u << 8 | 1u << 16);
  bench->write(kRegStart, 0);
  bench->write(kRegLength, 64);
  bench->write(kRegGridNx, nx);
  bench->write(kRegGridNz, nz);
  bench->write(kRegPitchM, pitch);
  bench->write(kRegShotPeriod, 1);
  bench->write(kRegCmd, kCmdCommit);
  bench->idle(4);
  bench->write(kRegCmd, kCmdArm);
}

// g_0 of the processing schedule, from the first cycle of fire_o
int64_t first_issue(const Bench& bench, int pitch) {
  const Config config = corner();
  const int64_t fire = bench.fire_out - kFireToStrobe;
  const int64_t processing = fire + (64 - 1 + kHilbertDelay) * config.cps + t_cap(config);
  return std::max<int64_t>(processing, fire + d_setup(config) + pitch * (config.nch - 1) + 1);
}

// ARMED from x + 1 of an arm acted on in x = h + 2, so a read in the write's
// own cycle h + 1 and in x still sees it clear.
void test_arm_timing() {
  Bench bench(corner());
  bench.idle(5);
  bench.write(kRegCmd, kCmdArm);
  CHECK_EQ(bench.read(kRegStatus) & kStatusArmed, 0u);
  CHECK_EQ(bench.read(kRegStatus) & kStatusArmed, kStatusArmed);
}

// A shot from the timer: trigger in x + SHOT_PERIOD, fire strobe in the first
// strobe cycle from t + T_SETUP + 1, fire_o from t_F + 2 for FIRE_WIDTH cycles.
void test_timer_shot() {
  Bench bench(corner());
  bench.write(kRegShotPeriod, 10);
  bench.write(kRegFireWidth, 3);
  bench.write(kRegCtrl, kCtrlTrigOutEn);
  bench.write(kRegCmd, kCmdCommit);
  bench.idle(4);
  const int64_t served = bench.model.cycle();
  bench.write(kRegCmd, kCmdArm);
  const int64_t x = served + 1;
  const int64_t t = x + 10;
  int64_t fire_start = -1;
  int fire_cycles = 0;
  int trig_cycles = 0;
  while (bench.model.cycle() < t + 200) {
    bench.step();
    if (bench.model.fire_element() >= 0) {
      if (fire_start < 0) fire_start = bench.model.cycle();
      ++fire_cycles;
      CHECK_EQ(bench.model.fire_element(), 0);
    }
    if (bench.model.trig_out()) ++trig_cycles;
  }
  int64_t strobe = t + kSetupCycles + 1;
  while (strobe % 2 != 0) ++strobe;
  CHECK_EQ(fire_start, strobe + kFireToStrobe);
  CHECK_EQ(fire_cycles, 3);
  CHECK_EQ(trig_cycles, 16);
  CHECK_EQ(bench.read(kRegCntShots), 1u);
  CHECK_EQ(bench.read(kRegStatus) >> 1 & 3u, 2u);
}

// An event in the cycle of a clearing write wins, and IRQ.ERROR follows only a
// bit that read 0.
void test_event_wins() {
  Bench bench(corner());
  bench.strobes = false;
  bench.idle(3);
  bench.ovr[5] = 1;
  CycleInputs in;
  in.strobe = true;
  bench.step(in);
  CHECK_EQ(bench.read(kRegErr), kErrOverrange);
  CHECK_EQ(bench.read(kRegIrqStatus), kIrqError);
  bench.write(kRegIrqStatus, 0x3F);
  in.write = true;
  in.write_addr = kRegErr;
  in.write_data = kErrOverrange;
  in.write_strb = 0xF;
  bench.step(in);
  CHECK_EQ(bench.read(kRegErr), kErrOverrange);
  CHECK_EQ(bench.read(kRegIrqStatus), 0u);
  CHECK_EQ(bench.read(kRegOvrCh), 1u << 5);
  bench.ovr[5] = 0;
  bench.idle(2);
  bench.write(kRegErr, kErrOverrange);
  CHECK_EQ(bench.read(kRegErr), 0u);
}

// A commit written while idle applies in h + 2, and an arm written with it is
// held to the cycle after.
void test_commit_and_held_arm() {
  Bench bench(corner());
  bench.idle(3);
  bench.write(kRegCmd, kCmdCommit | kCmdArm);
  CHECK_EQ(bench.read(kRegStatus) & (kStatusCommitPending | kStatusArmed), kStatusCommitPending);
  CHECK_EQ(bench.read(kRegStatus) & (kStatusCommitPending | kStatusArmed), 0u);
  CHECK_EQ(bench.read(kRegStatus) & kStatusArmed, kStatusArmed);
  CHECK_EQ(bench.read(kRegIrqStatus), kIrqCommit);
}

// With the stream ready the gate never pauses, and the last shot ends in
// g_0 + (NZ - 1) T_ROW + NX - 1 + T_PROC_LAST.
void test_gate_open() {
  Bench bench(corner());
  arm_one_transmit(&bench, 256, 16, 1);
  // A beat seen in one cycle and not taken is still there in the next.
  int64_t frame_end = -1;
  bool waiting = false;
  while (bench.model.cycle() < 8000 && frame_end < 0) {
    CycleInputs in;
    in.read = true;
    in.read_addr = kRegStatus;
    in.beat_taken = waiting;
    bench.step(in);
    const uint32_t status = bench.last_read;
    if (bench.fire_out >= 0 && !(status & kStatusInFrame)) frame_end = bench.model.cycle() - 2;
    waiting = !in.beat_taken && !(status & kStatusOutEmpty);
  }
  const int64_t g0 = first_issue(bench, 1);
  CHECK_EQ(bench.issues.size(), size_t{1024});
  bool regular = true;
  for (size_t i = 0; i < bench.issues.size(); ++i) regular = regular && bench.issues[i] == g0 + 4 * int64_t(i);
  CHECK(regular);
  CHECK_EQ(frame_end, g0 + 15 * 256 + 255 + t_proc_last(corner()));
  CHECK_EQ(bench.read(kRegCntFrames), 1u);
}

// With the stream stalled exactly 512 groups issue. A beat taken in cycle c
// leaves the count in c + 1, where the next group issues, and the group after
// it waits for the four cycles of the first.
void test_gate_limit() {
  Bench bench(corner());
  arm_one_transmit(&bench, 256, 16, 1);
  bench.idle(4000);
  const int64_t g0 = first_issue(bench, 1);
  CHECK_EQ(bench.issues.size(), size_t{kOutFifoBeats});
  CHECK_EQ(bench.issues.back(), g0 + 4 * (kOutFifoBeats - 1));
  CHECK_EQ(bench.model.committed_beats(), kOutFifoBeats);
  CHECK_EQ(bench.read(kRegStatus) & (kStatusOutEmpty | 6u), 3u << 1);

  const int64_t first_take = bench.model.cycle();
  bench.take_beat();
  bench.idle(1);
  CHECK_EQ(bench.issues.size(), size_t{kOutFifoBeats + 1});
  CHECK_EQ(bench.issues.back(), first_take + 1);
  CHECK_EQ(bench.model.committed_beats(), kOutFifoBeats);

  bench.idle(20);
  const int64_t second_take = bench.model.cycle();
  bench.take_beat();
  bench.take_beat();
  bench.idle(8);
  CHECK_EQ(bench.issues.size(), size_t{kOutFifoBeats + 3});
  CHECK_EQ(bench.issues[kOutFifoBeats + 1], second_take + 1);
  CHECK_EQ(bench.issues[kOutFifoBeats + 2], second_take + 5);
  CHECK_EQ(bench.model.committed_beats(), kOutFifoBeats);
}

// A narrow grid at M = 4 has T_ROW = 61. After a pause at a row boundary the
// row issues at once, and the next row waits only for its prefill from there.
void test_gate_row() {
  Bench bench(corner());
  arm_one_transmit(&bench, 16, 256, 4);
  bench.idle(40000);
  const int64_t g0 = first_issue(bench, 4);
  CHECK_EQ(bench.issues.size(), size_t{kOutFifoBeats});
  CHECK_EQ(bench.issues.back(), g0 + 127 * 61 + 12);
  const int64_t take = bench.model.cycle();
  for (int n = 0; n < 70; ++n) bench.take_beat();
  CHECK_EQ(bench.issues.size(), size_t{kOutFifoBeats + 6});
  const int64_t expected[] = {take + 1, take + 5, take + 9, take + 13, take + 62, take + 66};
  for (int n = 0; n < 6; ++n) CHECK_EQ(bench.issues[kOutFifoBeats + n], expected[n]);
}

// An abort keeps the beats written by x, discards the groups behind them and
// queues a closing beat.
void test_gate_abort() {
  Bench bench(corner());
  arm_one_transmit(&bench, 256, 16, 1);
  while (bench.fire_out < 0) bench.step();
  const int64_t g0 = first_issue(bench, 1);
  const int64_t x = g0 + 4 * 100 + 3 + t_proc_last(corner()) - 1 + 5;
  while (bench.model.cycle() < x - 1) bench.step();
  bench.write(kRegCmd, kCmdAbort);
  bench.step();
  CHECK_EQ(bench.issues.size(), size_t{123});
  CHECK_EQ(bench.model.committed_beats(), 102);
  const Frame& frame = bench.model.data().frames().back();
  CHECK(frame.cut);
  CHECK_EQ(frame.prefix, size_t{102});
  bench.idle(2);
  CHECK_EQ(bench.model.committed_beats(), 103);
  CHECK_EQ(bench.read(kRegCntFrames), 1u);
}

}  // namespace

int main() {
  test_arm_timing();
  test_timer_shot();
  test_event_wins();
  test_commit_and_held_arm();
  test_gate_open();
  test_gate_limit();
  test_gate_row();
  test_gate_abort();
  return check::finish("test_tfm_cycle");
}
