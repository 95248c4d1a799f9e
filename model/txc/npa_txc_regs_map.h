#ifndef NPA_TXC_REGS_MAP_H
#define NPA_TXC_REGS_MAP_H

#include <cstdint>

namespace npa_txc {

constexpr uint32_t kAddrMask = 0xFFC;
constexpr uint32_t kId = 0x4E505458u;

// REGISTER OFFSETS
enum Reg : uint32_t {
  kRegId = 0x000,
  kRegParam0 = 0x004,
  kRegParam1 = 0x008,
  kRegParam2 = 0x00C,
  kRegCtrl = 0x010,
  kRegCmd = 0x014,
  kRegStatus = 0x018,
  kRegErr = 0x01C,
  kRegIrqStatus = 0x020,
  kRegIrqEnable = 0x024,
  kRegCntShots = 0x040,
  kRegCntOverrun = 0x044,
  kRegCntSweeps = 0x048,
  kRegCntSkipped = 0x04C,
  kRegCntClipped = 0x050,
  kRegSweepNext = 0x080,
  kRegSweepActive = 0x084,
  kRegPrfPeriod = 0x100,
  kRegAlign = 0x104,
  kRegEnLead = 0x108,
  kRegEnTail = 0x10C,
  kRegWdog = 0x110,
  kRegDesc = 0x140,
  kRegLawAddr = 0x200,
  kRegLawData = 0x204,
  kRegSeqAddr = 0x208,
  kRegSeqData = 0x20C,
  kRegWaveAddr = 0x210,
  kRegWaveData = 0x214,
};

// Register fields
constexpr uint32_t kCtrlTrigExt = 1u << 0;
constexpr uint32_t kCtrlContinuous = 1u << 1;
constexpr uint32_t kCtrlMask = 0x3;

constexpr uint32_t kCmdArm = 1u << 0;
constexpr uint32_t kCmdDisarm = 1u << 1;
constexpr uint32_t kCmdAbort = 1u << 2;
constexpr uint32_t kCmdCommit = 1u << 3;
constexpr uint32_t kCmdSwap = 1u << 4;

constexpr uint32_t kStatusArmed = 1u << 0;
constexpr uint32_t kStatusBusy = 1u << 1;
constexpr uint32_t kStatusNextReady = 1u << 2;
constexpr uint32_t kStatusHeld = 1u << 3;
constexpr uint32_t kStatusCommitPending = 1u << 4;
constexpr uint32_t kStatusSwapPending = 1u << 5;
constexpr int kStatusPhaseLsb = 8;
constexpr int kStatusPosLsb = 16;

constexpr uint32_t kErrStrobe = 1u << 0;
constexpr uint32_t kErrWdog = 1u << 1;
constexpr uint32_t kErrWave = 1u << 2;
constexpr uint32_t kErrCommitRefused = 1u << 3;
constexpr uint32_t kErrSwapRefused = 1u << 4;
constexpr uint32_t kErrBank = 1u << 5;
constexpr uint32_t kErrClip = 1u << 6;
constexpr uint32_t kErrArmRefused = 1u << 7;
constexpr uint32_t kErrMask = 0xFF;

constexpr uint32_t kIrqSweepEnd = 1u << 0;
constexpr uint32_t kIrqError = 1u << 1;
constexpr uint32_t kIrqOverrun = 1u << 2;
constexpr uint32_t kIrqCommit = 1u << 3;
constexpr uint32_t kIrqSwap = 1u << 4;
constexpr uint32_t kIrqAbortEnd = 1u << 5;
constexpr uint32_t kIrqMask = 0x3F;

constexpr uint32_t kSweepMask = 0x03FF0007;
constexpr uint32_t kDescMask = 0x03FF1FFF;
constexpr uint32_t kLawDataMask = 0x7FFFFFFF;
constexpr uint32_t kWaveBroadcast = 1u << 31;

}  // namespace npa_txc

#endif
