#include <cstdint>
#include <vector>

#include "check.h"
#include "npa_tfm_model.h"

using namespace npa_tfm;

namespace {

uint32_t read(Model& model, uint32_t addr, int expected_resp = kRespOkay) {
  uint32_t data = 0xDEADBEEF;
  CHECK_EQ(model.axi_read(addr, &data), expected_resp);
  return data;
}

void test_reset_values() {
  Config config;
  config.nch = 16;
  config.cps = 2;
  config.adc_w = 14;
  config.ascan_depth = 512;
  config.npix_max = 4096;
  Model model(config);
  CHECK_EQ(read(model, kRegId), 0x4E505401u);
  CHECK_EQ(read(model, kRegParam0), 16u | 2u << 8 | 14u << 12);
  CHECK_EQ(read(model, kRegParam1), 9u | 12u << 8);
  CHECK_EQ(read(model, kRegParam2), 31u | 64u << 8);
  CHECK_EQ(read(model, kRegCtrl), 0u);
  CHECK_EQ(read(model, kRegStatus), kStatusOutEmpty);
  CHECK_EQ(read(model, kRegWdog), 4096u);
  CHECK_EQ(read(model, kRegTxList), 16u << 8 | 1u << 16);
  CHECK_EQ(read(model, kRegLength), 512u);
  CHECK_EQ(read(model, kRegGridNx), 16u);
  CHECK_EQ(read(model, kRegGridNz), 16u);
  CHECK_EQ(read(model, kRegPitchM), 1u);
  CHECK_EQ(read(model, kRegDx), 1024u);
  CHECK_EQ(read(model, kRegDz), 1024u);
  CHECK_EQ(read(model, kRegAperture), 4095u);
  CHECK_EQ(read(model, kRegFireWidth), 8u);
  CHECK_EQ(read(model, kRegRxWeight + 4 * 15), 1023u);
  CHECK_EQ(read(model, kRegTxWeight), 1023u);
  CHECK_EQ(read(model, kRegGainTrim + 4 * 7), 0x4000u);
  CHECK_EQ(read(model, kRegHilbert), 20805u);
  CHECK_EQ(read(model, kRegHilbert + 4 * 15), 25u);

  // Table entries at or above NCH are unmapped.
  CHECK_EQ(read(model, kRegRxWeight + 4 * 16, kRespSlverr), 0u);
  CHECK_EQ(read(model, kRegGainTrim + 4 * 16, kRespSlverr), 0u);
  CHECK_EQ(read(model, kRegHilbert + 4 * 16, kRespSlverr), 0u);
  CHECK_EQ(model.axi_write(kRegTxWeight + 4 * 16, 5, 0xF), kRespSlverr);

  // The commit check holds the reset settings valid.
  CHECK(check_grid(config, model.shadow()).empty());
}

void test_masks_and_strobes() {
  Model model(Config{});
  CHECK_EQ(model.axi_write(kRegCtrl, 0xFFFFFFFF, 0xF), kRespOkay);
  CHECK_EQ(read(model, kRegCtrl), 7u);
  CHECK_EQ(model.axi_write(kRegT0, 0xFFFFFFFF, 0xF), kRespOkay);
  CHECK_EQ(read(model, kRegT0), 0xFFFFFFu);
  CHECK_EQ(model.shadow().t0, -1);
  CHECK_EQ(model.axi_write(kRegXOff, 0x00800000, 0xF), kRespOkay);
  CHECK_EQ(model.shadow().x_off, -8388608);
  CHECK_EQ(model.axi_write(kRegZ0, 0xFFFFFFFF, 0xF), kRespOkay);
  CHECK_EQ(read(model, kRegZ0), 0x7FFFFFu);
  CHECK_EQ(model.axi_write(kRegGridNx, 0xFFFF, 0xF), kRespOkay);
  CHECK_EQ(read(model, kRegGridNx), 0x1FFu);
  CHECK_EQ(model.axi_write(kRegLength, 0xFFFF, 0xF), kRespOkay);
  CHECK_EQ(read(model, kRegLength), 0x1FFFu);

  // Bytes not enabled keep their value on registers.
  CHECK_EQ(model.axi_write(kRegShotPeriod, 0x11223344, 0xF), kRespOkay);
  CHECK_EQ(model.axi_write(kRegShotPeriod, 0xAABBCCDD, 0x5), kRespOkay);
  CHECK_EQ(read(model, kRegShotPeriod), 0x11BB33DDu);
  CHECK_EQ(model.axi_write(kRegWdog, 0, 0x2), kRespOkay);
  CHECK_EQ(read(model, kRegWdog), 0u);

  // Zero fire width is stored as one.
  CHECK_EQ(model.axi_write(kRegFireWidth, 0, 0xF), kRespOkay);
  CHECK_EQ(read(model, kRegFireWidth), 1u);

  // Partial strobes on a table are refused with no side effect.
  CHECK_EQ(model.axi_write(kRegRxWeight + 8, 5, 0x1), kRespSlverr);
  CHECK_EQ(read(model, kRegRxWeight + 8), 1023u);
  CHECK_EQ(model.axi_write(kRegHilbert + 4, 0x1234, 0x3), kRespSlverr);
  CHECK_EQ(model.axi_write(kRegHilbert + 4, 0xFFFF8000, 0xF), kRespOkay);
  CHECK_EQ(read(model, kRegHilbert + 4), 0x8000u);
  CHECK_EQ(model.shadow().hilbert[1], -32768);

  // Unmapped addresses
  for (uint32_t addr : {0x028u, 0x02Cu, 0x050u, 0x060u, 0x068u, 0x0FCu, 0x140u, 0x3FCu, 0xA40u, 0xFFCu}) {
    CHECK_EQ(model.axi_write(addr, 0xFFFFFFFF, 0xF), kRespSlverr);
    CHECK_EQ(read(model, addr, kRespSlverr), 0u);
  }

  // Read-only registers ignore writes with OKAY, and CMD reads 0.
  CHECK_EQ(model.axi_write(kRegId, 0, 0xF), kRespOkay);
  CHECK_EQ(read(model, kRegId), kId);
  CHECK_EQ(read(model, kRegCmd), 0u);
}

void test_w1c_and_counters() {
  Model model(Config{});
  std::vector<int> adc(64, 0);
  std::vector<int> ovr(64, 0);
  ovr[3] = 1;
  ovr[40] = 1;
  model.strobe(adc.data(), ovr.data());
  CHECK_EQ(read(model, kRegOvrCh), 1u << 3);
  CHECK_EQ(read(model, kRegOvrCh + 4), 1u << 8);
  CHECK_EQ(read(model, kRegErr), kErrOverrange);
  CHECK_EQ(read(model, kRegIrqStatus), kIrqError);

  // W1C clears per enabled byte.
  CHECK_EQ(model.axi_write(kRegOvrCh + 4, 0xFFFFFFFF, 0xD), kRespOkay);
  CHECK_EQ(read(model, kRegOvrCh + 4), 1u << 8);
  CHECK_EQ(model.axi_write(kRegOvrCh + 4, 0xFFFFFFFF, 0x2), kRespOkay);
  CHECK_EQ(read(model, kRegOvrCh + 4), 0u);
  CHECK_EQ(model.axi_write(kRegErr, kErrOverrange, 0xF), kRespOkay);
  CHECK_EQ(read(model, kRegErr), 0u);
  CHECK_EQ(read(model, kRegIrqStatus), kIrqError);

  // An ERR bit that reads 1 raises no new IRQ.ERROR.
  model.strobe(adc.data(), ovr.data());
  CHECK_EQ(model.axi_write(kRegIrqStatus, kIrqError, 0xF), kRespOkay);
  model.strobe(adc.data(), ovr.data());
  CHECK_EQ(read(model, kRegIrqStatus), 0u);
  CHECK(!model.irq());

  // Interrupt output
  CHECK_EQ(model.axi_write(kRegIrqEnable, 0xFF, 0xF), kRespOkay);
  CHECK_EQ(read(model, kRegIrqEnable), 0x3Fu);
  model.trigger_lost();
  model.trigger_lost();
  CHECK(model.irq());
  CHECK_EQ(read(model, kRegCntOverrun), 2u);

  // RC: any write clears the whole counter, whatever wstrb holds.
  CHECK_EQ(model.axi_write(kRegCntOverrun, 0, 0x0), kRespOkay);
  CHECK_EQ(read(model, kRegCntOverrun), 0u);
}

void test_commit_and_arm() {
  Model model(Config{});

  // Arm with the reset list of NCH transmits
  CHECK_EQ(model.axi_write(kRegCmd, kCmdArm, 0xF), kRespOkay);
  CHECK(model.armed());
  CHECK_EQ(model.axi_write(kRegCmd, kCmdArm | kCmdDisarm, 0xF), kRespOkay);
  CHECK(!model.armed());
  CHECK_EQ(model.axi_write(kRegCmd, kCmdArm, 0xE), kRespOkay);
  CHECK(!model.armed());

  // A refused commit keeps the settings active before it.
  CHECK_EQ(model.axi_write(kRegLength, 66, 0xF), kRespOkay);
  CHECK_EQ(model.axi_write(kRegGridNx, 32, 0xF), kRespOkay);
  CHECK_EQ(model.axi_write(kRegCmd, kCmdCommit, 0xF), kRespOkay);
  CHECK_EQ(read(model, kRegErr), kErrCommitRefused);
  CHECK_EQ(read(model, kRegIrqStatus), kIrqCommit | kIrqError);
  CHECK_EQ(model.active().length, 2048);
  CHECK_EQ(model.active().nx, 16);
  CHECK_EQ(read(model, kRegLength), 66u);

  CHECK_EQ(model.axi_write(kRegLength, 68, 0xF), kRespOkay);
  CHECK_EQ(model.axi_write(kRegCmd, kCmdCommit, 0xF), kRespOkay);
  CHECK_EQ(model.active().length, 68);
  CHECK_EQ(model.active().nx, 32);
  CHECK((read(model, kRegIrqStatus) & kIrqCommit) != 0);

  // Arm with TX_COUNT 0, committed in the same write, is refused.
  CHECK_EQ(model.axi_write(kRegTxList, 0, 0xF), kRespOkay);
  CHECK_EQ(model.axi_write(kRegErr, 0x1F, 0xF), kRespOkay);
  CHECK_EQ(model.axi_write(kRegCmd, kCmdCommit | kCmdArm, 0xF), kRespOkay);
  CHECK(!model.armed());
  CHECK_EQ(read(model, kRegErr), kErrArmRefused);

  // Abort wins over arm.
  CHECK_EQ(model.axi_write(kRegTxList, 2u << 8, 0xF), kRespOkay);
  CHECK_EQ(model.axi_write(kRegCmd, kCmdCommit | kCmdArm | kCmdAbort, 0xF), kRespOkay);
  CHECK(!model.armed());
  CHECK((read(model, kRegIrqStatus) & kIrqAbortEnd) != 0);

  // Reset returns every register and table.
  model.reset();
  CHECK_EQ(read(model, kRegLength), 2048u);
  CHECK_EQ(read(model, kRegErr), 0u);
  CHECK_EQ(model.active().nx, 16);
}

}  // namespace

int main() {
  test_reset_values();
  test_masks_and_strobes();
  test_w1c_and_counters();
  test_commit_and_arm();
  return check::finish("test_tfm_regs");
}
