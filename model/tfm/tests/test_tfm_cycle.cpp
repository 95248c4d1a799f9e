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
    ReadResult result;
    int resp = 0;
    model.step(in, &result, &resp);
    last_read = result.data;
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
};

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

}  // namespace

int main() {
  test_arm_timing();
  test_timer_shot();
  test_event_wins();
  test_commit_and_held_arm();
  return check::finish("test_tfm_cycle");
}
