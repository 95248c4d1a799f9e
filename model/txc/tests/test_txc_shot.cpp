#include <cstdint>
#include <vector>

#include "check.h"
#include "txc_bench.h"

using namespace npa_txc;
using txc_test::Bench;

namespace {

Config small() {
  Config config;
  config.nch = 16;
  config.dac_w = 12;
  config.wave_depth = 256;
  config.nwave = 2;
  config.nlaw = 32;
  config.cps = 4;
  return config;
}

// Waveform 0 is eight samples from row 0, waveform 1 four samples from row 4.
void load(Bench& bench, std::vector<LawEntry>* law) {
  bench.wave(-1, 0, {100, -300, 700, 2000, -1500, 600, -200, 50});
  bench.wave(-1, 8, {1000, 1000, -1000, -1000});
  bench.write(kRegDesc, 8u);
  bench.write(kRegDesc + 4, 4u | 4u << 16);
  law->clear();
  for (int e = 0; e < 16; ++e) {
    LawEntry entry;
    entry.delay = 16 * (e % 5) + e;
    entry.weight = e == 7 ? 0 : 1023 - 100 * e;
    entry.wave = e % 2;
    law->push_back(entry);
  }
  bench.law_all(3, *law);
  bench.seq(0, 0, 3, 0);
  bench.seq(0, 1, 3, 1);
  bench.write(kRegAlign, 0);
  bench.write(kRegEnLead, 2);
  bench.write(kRegEnTail, 3);
  bench.write(kRegCtrl, kCtrlTrigExt);
  bench.write(kRegSweepNext, 2u << 16 | 1u << 1);
  bench.command(kCmdCommit | kCmdSwap);
}

std::vector<int32_t> samples_of(int wave) {
  if (wave == 0) return {100, -300, 700, 2000, -1500, 600, -200, 50};
  return {1000, 1000, -1000, -1000};
}

// Outputs of every cycle from F - 1 to E against the formulas of the specification.
void check_shot(Bench& bench, const std::vector<LawEntry>& law, int select, int64_t fire) {
  int64_t last = fire;
  for (int e = 0; e < 16; ++e) {
    if (law[static_cast<size_t>(e)].weight == 0) continue;
    const int length = static_cast<int>(samples_of((law[static_cast<size_t>(e)].wave ^ select) % 2).size());
    last = std::max<int64_t>(last, fire + kTx + 2 + (law[static_cast<size_t>(e)].delay >> 4) + length + 1 + 3);
  }
  while (bench.model.cycle() <= last + 1) {
    const int64_t now = bench.model.cycle();
    const Outputs& out = bench.model.outputs();
    CHECK_EQ(out.trig, now == fire);
    for (int e = 0; e < 16; ++e) {
      const LawEntry& entry = law[static_cast<size_t>(e)];
      const std::vector<int32_t> samples = samples_of((entry.wave ^ select) % 2);
      const int length = static_cast<int>(samples.size());
      const int64_t word0 = fire + kTx + 2 + (entry.delay >> 4);
      const int64_t n = now - word0;
      int32_t word = 0;
      bool en = false;
      if (entry.weight != 0) {
        if (n >= -1 && n <= length + 1) word = element_word(samples, entry.delay & 15, entry.weight, 12, static_cast<int>(n), nullptr);
        en = now >= fire + kTx + (entry.delay >> 4) - 1 && now <= word0 + length + 1 + 3;
      }
      CHECK_EQ(out.data[static_cast<size_t>(e)], word);
      CHECK_EQ(out.en[static_cast<size_t>(e)] != 0, en);
    }
    bench.cycle();
  }
  CHECK_EQ(bench.model.last_end(), last + kEnd);
}

void test_single_shots() {
  Bench bench{small()};
  std::vector<LawEntry> law;
  load(bench, &law);
  bench.model.axi_write(kRegCmd, kCmdArm, 0xF);
  bench.cycle();
  const int64_t x = bench.model.cycle();
  bench.trig_level = true;
  bench.cycle();
  CHECK_EQ(bench.read(kRegStatus) & (kStatusArmed | kStatusBusy | kStatusNextReady), kStatusArmed | kStatusBusy);
  bench.trig_level = false;
  while (bench.model.cycle() < x + fetch_cycles(small()) - 1) bench.cycle();
  uint32_t status = 0;
  bench.model.axi_read(kRegStatus, &status);
  CHECK_EQ(status & (kStatusBusy | kStatusNextReady | kStatusHeld), kStatusBusy | kStatusHeld);
  bench.cycle();
  bench.model.axi_read(kRegStatus, &status);
  CHECK_EQ(status & (kStatusBusy | kStatusNextReady | kStatusHeld), kStatusNextReady | kStatusHeld);
  CHECK(bench.model.held());
  bench.cycle();
  CHECK_EQ(bench.model.last_accept(), x + fetch_cycles(small()));
  const int64_t fire = bench.model.last_accept() + kSetup + 1;
  while (bench.model.cycle() < fire - 1) bench.cycle();
  check_shot(bench, law, 0, fire);
  CHECK_EQ(bench.read(kRegCntShots), 1u);
  CHECK_EQ(bench.read(kRegStatus) & kStatusNextReady, kStatusNextReady);

  // Second entry with select 1 swaps the waveforms; the sweep then ends and disarms.
  bench.cycle();
  bench.trig_level = true;
  const int64_t trigger = bench.model.cycle() + 3;
  bench.idle(2);
  bench.trig_level = false;
  while (bench.model.cycle() < trigger + kSetup) bench.cycle();
  CHECK_EQ(bench.model.last_accept(), trigger);
  check_shot(bench, law, 1, trigger + kSetup + 1);
  CHECK_EQ(bench.read(kRegCntSweeps), 1u);
  CHECK_EQ(bench.read(kRegStatus), 0u);
  CHECK_EQ(bench.read(kRegIrqStatus), kIrqSweepEnd | kIrqCommit | kIrqSwap);
}

// Abort in play: every output zero from x + 1
void test_abort() {
  Bench bench{small()};
  std::vector<LawEntry> law;
  load(bench, &law);
  bench.command(kCmdArm);
  bench.idle(40);
  bench.pulse();
  bench.idle(4);
  CHECK(bench.model.last_fire() > 0);
  while (bench.model.cycle() < bench.model.last_fire() + kTx + 6) bench.cycle();
  CHECK(!bench.model.quiet());

  // A trigger while the shot plays is an overrun.
  bench.pulse();
  bench.idle(3);
  CHECK_EQ(bench.model.overruns(), 1u);
  bench.model.axi_write(kRegCmd, kCmdAbort, 0xF);
  bench.cycle();
  const int64_t x = bench.model.cycle();
  CHECK(!bench.model.quiet());
  bench.cycle();
  CHECK_EQ(bench.model.cycle(), x + 1);
  CHECK(bench.model.quiet());
  bench.idle(40);
  CHECK(bench.model.quiet());
  CHECK_EQ(bench.read(kRegStatus), 0u);
  CHECK_EQ(bench.read(kRegIrqStatus) & (kIrqAbortEnd | kIrqOverrun), kIrqAbortEnd | kIrqOverrun);
  CHECK_EQ(bench.read(kRegCntOverrun), 1u);
}

// Watchdog: no strobe while the shot waits
void test_watchdog() {
  Bench bench{small()};
  std::vector<LawEntry> law;
  load(bench, &law);
  bench.write(kRegAlign, 1);
  bench.write(kRegWdog, 10);
  bench.command(kCmdCommit);
  bench.strobes = false;
  bench.command(kCmdArm);
  bench.idle(40);
  bench.pulse();
  bench.idle(4);
  const int64_t t = bench.model.last_accept();
  CHECK(t > 0);
  while (bench.model.cycle() < t + kSetup + 10) {
    CHECK_EQ(bench.model.phase() == Phase::kWait, bench.model.cycle() > t + kSetup);
    bench.cycle();
  }
  CHECK(bench.model.in_progress());
  bench.cycle();
  CHECK(!bench.model.in_progress());
  CHECK_EQ(bench.model.shots_fired(), 0u);
  CHECK_EQ(bench.read(kRegErr), kErrWdog);
  CHECK_EQ(bench.read(kRegStatus) >> kStatusPosLsb, 1u);
}

// A swap requested in mid-sweep applies at the boundary, before the fetch of entry 0.
void test_swap_at_boundary() {
  Bench bench{small()};
  std::vector<LawEntry> law;
  load(bench, &law);
  bench.write(kRegCtrl, kCtrlTrigExt | kCtrlContinuous);
  bench.command(kCmdArm);
  bench.idle(40);
  bench.pulse();
  bench.idle(60);
  bench.write(kRegSweepNext, 1u << 16 | 1u << 1 | 1u);
  bench.command(kCmdSwap);
  CHECK_EQ(bench.read(kRegStatus) & kStatusSwapPending, kStatusSwapPending);
  bench.pulse();
  const int64_t trigger = bench.model.cycle() + 1;
  while (bench.model.cycle() <= trigger + kSetup + 1) bench.cycle();
  CHECK_EQ(bench.read(kRegSweepActive), 1u << 16 | 1u << 1 | 1u);
  CHECK_EQ(bench.read(kRegStatus) & kStatusSwapPending, 0u);
  CHECK_EQ(bench.read(kRegCntSweeps), 1u);
  bench.write(kRegCmd, kCmdDisarm);
  bench.idle(200);
  CHECK_EQ(bench.read(kRegStatus), 0u);
}

}  // namespace

// P_min of the specification: W + 19 + EN_LEAD + EN_TAIL at the default build from W = 13
void test_period() {
  Bench bench{Config{}};
  CHECK_EQ(bench.model.shot_min_period(100, 2, 3), 124);
  CHECK_EQ(bench.model.shot_min_period(13, 0, 0), 32);
  CHECK_EQ(bench.model.shot_min_period(0, 0, 0), 32);
  CHECK_EQ(bench.model.shot_min_period(3072, 63, 63), 3217);
}

int main() {
  test_period();
  test_single_shots();
  test_abort();
  test_watchdog();
  test_swap_at_boundary();
  return check::finish("test_txc_shot");
}
