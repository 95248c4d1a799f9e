#include <cstdint>
#include <vector>

#include "check.h"
#include "txc_bench.h"

using namespace npa_txc;
using txc_test::Bench;

namespace {

Config corner() {
  Config config;
  config.nch = 16;
  config.dac_w = 8;
  config.wave_depth = 256;
  config.nwave = 2;
  config.nlaw = 32;
  config.cps = 2;
  return config;
}

void test_reset_values() {
  Bench bench{Config{}};
  CHECK_EQ(bench.read(kRegId), 0x4E505458u);
  CHECK_EQ(bench.read(kRegParam0), 64u | 4u << 8 | 12u << 12);
  CHECK_EQ(bench.read(kRegParam1), 10u | 3u << 4 | 8u << 8);
  CHECK_EQ(bench.read(kRegParam2), 4u | 12u << 8 | 27u << 16);
  CHECK_EQ(bench.read(kRegCtrl), 0u);
  CHECK_EQ(bench.read(kRegStatus), 0u);
  CHECK_EQ(bench.read(kRegSweepNext), 0x00010006u);
  CHECK_EQ(bench.read(kRegSweepActive), 0x00010006u);
  CHECK_EQ(bench.read(kRegAlign), 1u);
  CHECK_EQ(bench.read(kRegWdog), 4096u);
  CHECK_EQ(bench.read(kRegDesc + 4 * 7), 1024u);
  int resp = 0;
  bench.read(kRegDesc + 4 * 8, &resp);
  CHECK_EQ(resp, kRespSlverr);
  bench.read(0x028, &resp);
  CHECK_EQ(resp, kRespSlverr);
  CHECK_EQ(bench.write(0x030, 1), kRespSlverr);

  Bench small{corner()};
  CHECK_EQ(small.read(kRegParam0), 16u | 2u << 8 | 8u << 12);
  CHECK_EQ(small.read(kRegParam1), 8u | 1u << 4 | 5u << 8);
  CHECK_EQ(small.read(kRegParam2), 4u | 12u << 8 | 15u << 16);
  CHECK_EQ(small.read(kRegDesc + 4), 256u);
  small.read(kRegDesc + 8, &resp);
  CHECK_EQ(resp, kRespSlverr);
}

void test_fields() {
  Bench bench{corner()};
  bench.write(kRegCtrl, 0xFFFFFFFF);
  CHECK_EQ(bench.read(kRegCtrl), 3u);
  bench.write(kRegEnLead, 0xFF);
  CHECK_EQ(bench.read(kRegEnLead), 0x3Fu);
  bench.write(kRegDesc, 0xFFFFFFFF);
  CHECK_EQ(bench.read(kRegDesc), 0x03FF1FFFu);
  bench.write(kRegSweepNext, 0xFFFFFFFF);
  CHECK_EQ(bench.read(kRegSweepNext), 0x03FF0007u);
  bench.write(kRegLawAddr, 0xFFFFFFFF);
  CHECK_EQ(bench.read(kRegLawAddr), 0x1F7Fu);
  bench.write(kRegSeqAddr, 0xFFFFFFFF);
  CHECK_EQ(bench.read(kRegSeqAddr), 0x1003Fu);
  bench.write(kRegWaveAddr, 0xFFFFFFFF);
  CHECK_EQ(bench.read(kRegWaveAddr), 0x807F007Fu);

  // Partial strobes keep the other bytes.
  bench.write(kRegPrfPeriod, 0x11223344);
  bench.write(kRegPrfPeriod, 0xAABBCCDD, 0x4);
  CHECK_EQ(bench.read(kRegPrfPeriod), 0x11BB3344u);

  // A CMD write acts only with wstrb[0].
  bench.write(kRegCmd, kCmdArm, 0x2);
  CHECK_EQ(bench.read(kRegStatus) & kStatusArmed, 0u);
}

void test_data_ports() {
  Bench bench{corner()};

  // Law entries land four at a time.
  bench.write(kRegLawAddr, 5u << 8);
  bench.write(kRegLawData, 0x12345 & 0xFFFF);
  bench.write(kRegLawData, 0x00010020);
  bench.write(kRegLawData, 0x7FF00030);
  CHECK_EQ(bench.read(kRegLawAddr), 5u << 8 | 3u);
  bench.write(kRegLawAddr, 5u << 8);
  CHECK_EQ(bench.read(kRegLawData), 0u);  // the row is not written until slot 3
  bench.write(kRegLawAddr, 5u << 8 | 3u);
  bench.write(kRegLawData, 0x4400FFFF);
  bench.write(kRegLawAddr, 5u << 8);
  CHECK_EQ(bench.read(kRegLawData), 0x2345u);
  CHECK_EQ(bench.read(kRegLawData), 0x00010020u);
  CHECK_EQ(bench.read(kRegLawData), 0x7FF00030u);
  CHECK_EQ(bench.read(kRegLawData), 0x4400FFFFu);
  CHECK_EQ(bench.model.law_entry(5, 2).weight, -16);
  CHECK_EQ(bench.model.law_entry(5, 3).wave, 8);

  // Element and law wrap
  bench.write(kRegLawAddr, 31u << 8 | 15u);
  bench.read(kRegLawData);
  CHECK_EQ(bench.read(kRegLawAddr), 0u);
  bench.write(kRegLawAddr, 16u);
  int resp = 0;
  bench.read(kRegLawData, &resp);
  CHECK_EQ(resp, kRespSlverr);
  CHECK_EQ(bench.read(kRegLawAddr), 16u);
  CHECK_EQ(bench.write(kRegLawData, 1, 0x3), kRespSlverr);

  // Sequence tables
  bench.write(kRegSeqAddr, 1u << 16 | 63u);
  bench.write(kRegSeqData, 0xFFFF);
  CHECK_EQ(bench.read(kRegSeqAddr), 1u << 16);
  bench.write(kRegSeqAddr, 1u << 16 | 63u);
  CHECK_EQ(bench.read(kRegSeqData), 0xF1Fu);

  // Waveform rows: even word staged, odd word writes the row
  bench.write(kRegWaveAddr, 3u << 16 | 4u);
  bench.write(kRegWaveData, 0x00FF007F);
  bench.write(kRegWaveData, 0x12800001);
  bench.write(kRegWaveAddr, 3u << 16 | 4u);
  CHECK_EQ(bench.read(kRegWaveData), 0xFFFF007Fu);
  CHECK_EQ(bench.read(kRegWaveData), 0xFF800001u);
  bench.write(kRegWaveAddr, kWaveBroadcast | 127u);
  bench.read(kRegWaveData, &resp);
  CHECK_EQ(resp, kRespSlverr);
  CHECK_EQ(bench.write(kRegWaveData, 5), kRespOkay);
  CHECK_EQ(bench.read(kRegWaveAddr), kWaveBroadcast);
  bench.write(kRegWaveAddr, 16u << 16);
  CHECK_EQ(bench.write(kRegWaveData, 5), kRespSlverr);
  CHECK_EQ(bench.read(kRegErr), 0u);

  // Armed, a waveform access is flagged whatever its element and strobes.
  bench.write(kRegCmd, kCmdArm);
  bench.write(kRegWaveAddr, 100u << 16);
  CHECK_EQ(bench.write(kRegWaveData, 5, 0x3), kRespSlverr);
  CHECK_EQ(bench.read(kRegErr), kErrWave);
}

// Counters and W1C bits: the event wins over a clear in the same cycle.
void test_event_wins() {
  Bench bench{corner()};
  bench.strobes = false;
  bench.model.step(true, false);
  bench.model.step(true, false);
  bench.idle(3);
  CHECK_EQ(bench.read(kRegErr), kErrStrobe);
  CHECK_EQ(bench.read(kRegIrqStatus), kIrqError);

  // Clear served in the cycle of a second early strobe
  bench.model.step(true, false);
  bench.model.axi_write(kRegErr, kErrStrobe, 0xF);
  bench.model.step(true, false);
  bench.idle(3);
  CHECK_EQ(bench.read(kRegErr), kErrStrobe);
  bench.write(kRegErr, 0xFF);
  CHECK_EQ(bench.read(kRegErr), 0u);

  // IRQ_ENABLE drives irq_o from h + 2
  bench.model.axi_write(kRegIrqEnable, kIrqError, 0xF);
  CHECK(!bench.model.outputs().irq);
  bench.model.step(false, false);
  CHECK(bench.model.outputs().irq);
}

void test_commit_and_swap() {
  Bench bench{corner()};
  bench.write(kRegDesc, 200u | 20u << 16);
  bench.write(kRegCmd, kCmdCommit);
  CHECK_EQ(bench.read(kRegErr), kErrCommitRefused);
  CHECK_EQ(bench.read(kRegIrqStatus), kIrqCommit | kIrqError);
  CHECK_EQ(bench.model.active().descriptors[0].length, 256);
  bench.write(kRegDesc, 176u | 20u << 16);
  bench.write(kRegCmd, kCmdCommit);
  CHECK_EQ(bench.model.active().descriptors[0].length, 176);
  CHECK_EQ(bench.model.active().descriptors[0].start_row, 20);

  bench.write(kRegSweepNext, 65u << 16 | 2u);
  bench.write(kRegCmd, kCmdSwap);
  CHECK_EQ(bench.read(kRegErr) & kErrSwapRefused, kErrSwapRefused);
  bench.write(kRegSweepNext, 64u << 16 | 1u << 1 | 1u);
  bench.write(kRegCmd, kCmdSwap);
  CHECK_EQ(bench.read(kRegSweepActive), 64u << 16 | 1u << 1 | 1u);
}

}  // namespace

int main() {
  test_reset_values();
  test_fields();
  test_data_ports();
  test_event_wins();
  test_commit_and_swap();
  return check::finish("test_txc_regs");
}
