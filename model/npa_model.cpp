#include "npa_model.h"

#include <algorithm>
#include <stdexcept>

namespace npa {

namespace {

// REGISTER MAP
constexpr uint32_t kRegId = 0x000;
constexpr uint32_t kRegParam0 = 0x004;
constexpr uint32_t kRegParam1 = 0x008;
constexpr uint32_t kRegCtrl = 0x010;
constexpr uint32_t kRegCmd = 0x014;
constexpr uint32_t kRegStatus = 0x018;
constexpr uint32_t kRegErr = 0x01C;
constexpr uint32_t kRegIrqStatus = 0x020;
constexpr uint32_t kRegIrqEnable = 0x024;
constexpr uint32_t kRegOvrCh = 0x030;
constexpr uint32_t kRegCntOverrun = 0x040;
constexpr uint32_t kRegCntTrunc = 0x044;
constexpr uint32_t kRegCntLost = 0x048;
constexpr uint32_t kRegCntGateDrop = 0x04C;
constexpr uint32_t kRegCntShots = 0x050;
constexpr uint32_t kRegCntSweeps = 0x054;
constexpr uint32_t kRegCntSkipped = 0x058;
constexpr uint32_t kRegPrfPeriod = 0x060;
constexpr uint32_t kRegWdog = 0x064;
constexpr uint32_t kRegSweepNext = 0x080;
constexpr uint32_t kRegSweepActive = 0x084;
constexpr uint32_t kRegStartDelay = 0x100;
constexpr uint32_t kRegRecLen = 0x104;
constexpr uint32_t kRegDecim = 0x108;
constexpr uint32_t kRegMode = 0x10C;
constexpr uint32_t kRegDcShift = 0x110;
constexpr uint32_t kRegNormShift = 0x114;
constexpr uint32_t kRegPulseWidth = 0x118;
constexpr uint32_t kRegFirA = 0x1000;
constexpr uint32_t kRegFirB = 0x1080;
constexpr uint32_t kRegHilbert = 0x1100;
constexpr uint32_t kRegTcg = 0x1200;
constexpr uint32_t kRegGainTrim = 0x1400;
constexpr uint32_t kRegSeq = 0x2000;
constexpr uint32_t kRegSeqEnd = 0x2800;
constexpr uint32_t kRegLaw = 0x400000;
constexpr uint32_t kIdValue = 0x4E504101;

constexpr uint32_t kLawWindow = 0x4000;
constexpr uint32_t kLawTxap = 0x2000;
constexpr uint32_t kLawHeader = 0x2200;
constexpr int kHeaderWords = 16;

// FIELDS
constexpr uint32_t kCtrlSingle = 1u << 1;
constexpr uint32_t kCmdArm = 1u << 0;
constexpr uint32_t kCmdDisarm = 1u << 1;
constexpr uint32_t kCmdAbort = 1u << 2;
constexpr uint32_t kCmdSwap = 1u << 3;
constexpr uint32_t kCmdCommit = 1u << 4;

constexpr int kErrClamp = 1;
constexpr int kErrTxCut = 2;
constexpr int kErrSkipBank = 3;
constexpr int kErrSkipSplit = 4;
constexpr int kErrArmRefused = 5;
constexpr int kErrWdog = 6;
constexpr int kErrStartClamp = 7;
constexpr int kErrOverrange = 8;

constexpr uint32_t kIrqSweepEnd = 1u << 0;
constexpr uint32_t kIrqError = 1u << 1;
constexpr uint32_t kIrqSwap = 1u << 5;
constexpr uint32_t kIrqCommit = 1u << 6;
constexpr uint32_t kIrqAbortEnd = 1u << 7;

constexpr int kSeqIdle = 0;
constexpr int kSeqAcquire = 3;

constexpr std::array<int16_t, kHilCoefs> kHilbertReset = {20676, 6415, 3319, 1877,
                                                          1044,  539,  253,  124};

int log2_ceil(int value) {
  int bits = 0;
  while ((1 << bits) < value) bits++;
  return bits;
}

bool power_of_two(int value) { return value > 0 && (value & (value - 1)) == 0; }

uint32_t byte_mask(uint32_t strb) {
  uint32_t mask = 0;
  for (int byte = 0; byte < 4; byte++) {
    if ((strb >> byte) & 1) mask |= 0xFFu << (8 * byte);
  }
  return mask;
}

}  // namespace

std::string check_config(const Config& config) {
  if (config.nch < 16 || config.nch > kMaxChannels) return "NCH outside 16 to 128";
  if (config.cps < 2 || config.cps > 8) return "CLK_PER_SAMPLE outside 2 to 8";
  if (config.nbeam < 1 || config.nbeam > config.cps) return "NBEAM outside 1 to CLK_PER_SAMPLE";
  if (config.adc_w < 10 || config.adc_w > 16) return "ADC_W outside 10 to 16";
  if (config.dly_depth < 256 || config.dly_depth > 4096 || !power_of_two(config.dly_depth)) {
    return "DLY_DEPTH not a power of two from 256 to 4096";
  }
  if (config.nlaw < 32 || config.nlaw > 256 || !power_of_two(config.nlaw)) {
    return "NLAW not a power of two from 32 to 256";
  }
  return "";
}

Model::Model(const Config& config) : config_(config) {
  const std::string problem = check_config(config);
  if (!problem.empty()) throw std::invalid_argument(problem);
  law_bits_ = log2_ceil(config.nlaw);
  norm_reset_ = log2_ceil(config.nch);
  knots_.assign(size_t(config.nlaw) * kKnots * config.nch * 2, 0);
  txap_.assign(size_t(config.nlaw) * config.nch, 0);
  header_.assign(size_t(config.nlaw) * kHeaderWords, 0);
  seq_[0].assign(config.nlaw, 0);
  seq_[1].assign(config.nlaw, 0);
  ring_mask_ = uint64_t(2 * config.dly_depth) - 1;
  reset();
}

// RESET
Model::Settings Model::default_settings() const {
  Settings settings;
  settings.norm_shift = static_cast<uint32_t>(norm_reset_);
  settings.echo.fir_a[kFirHalf - 1] = 16384;
  settings.echo.fir_b[kFirHalf - 1] = 16384;
  settings.echo.hilbert = kHilbertReset;
  for (int j = 0; j < kTcgPoints; j++) {
    settings.tcg.position[j] = j == 0 ? 0 : 0xFFFF;
    settings.tcg.gain[j] = 256;
    settings.tcg.slope[j] = 0;
  }
  settings.gain_trim.fill(0x4000);
  return settings;
}

void Model::reset() {
  shadow_ = default_settings();
  active_ = shadow_;
  ctrl_ = 0;
  err_ = 0;
  irq_status_ = 0;
  irq_enable_ = 0;
  ovr_ch_.fill(0);
  cnt_overrun_ = cnt_trunc_ = cnt_lost_ = cnt_gate_drop_ = 0;
  cnt_shots_ = cnt_sweeps_ = cnt_skipped_ = 0;
  prf_period_ = 0;
  wdog_ = 4096;
  sweep_next_ = 0;
  active_sweep_ = Sweep{};
  swap_pending_ = false;
  commit_pending_ = false;

  armed_ = false;
  arm_deferred_ = false;
  position_ = 0;
  abort_by_command_ = false;
  shot_ = Shot{};
  tx_start_.assign(config_.nch, -1);
  tx_width_.assign(config_.nch, 0);

  wall_ = 0;
  last_strobe_ovr_ = false;
  dc_.assign(config_.nch, dsp::DcFilter{});
  ring_.assign(config_.nch, std::vector<int16_t>(ring_mask_ + 1, 0));

  rec_queue_.assign(config_.nbeam, std::deque<Beat>{});
  gate_queue_.assign(config_.nbeam, std::deque<Beat>{});
}

// ERRORS AND COUNTERS
void Model::set_err(int bit) {
  const uint32_t mask = 1u << bit;
  if (!(err_ & mask)) irq_status_ |= kIrqError;
  err_ |= mask;
}

void Model::bump(uint32_t& counter) {
  if (counter != 0xFFFFFFFFu) counter++;
}

// LAW MEMORY AND SEQUENCE TABLES
int Model::law_bank(int law) const { return (law >> (law_bits_ - 1)) & 1; }

bool Model::bank_in_use(int bank) const {
  return bank ? active_sweep_.bank_b : active_sweep_.bank_a;
}

bool Model::table_in_use(int table) const {
  return static_cast<int>(active_sweep_.table) == table && active_sweep_.seq_len != 0;
}

bool Model::decode_law(uint32_t addr, size_t* index) const {
  const uint32_t law = (addr - kRegLaw) / kLawWindow;
  const uint32_t offset = (addr - kRegLaw) % kLawWindow;
  if (law >= static_cast<uint32_t>(config_.nlaw)) return false;
  if (offset < kLawTxap) {
    const uint32_t knot = offset >> 10;
    const uint32_t channel = (offset >> 3) & 127;
    const uint32_t half = (offset >> 2) & 1;
    if (channel >= static_cast<uint32_t>(config_.nch)) return false;
    *index = ((size_t(law) * kKnots + knot) * config_.nch + channel) * 2 + half;
    return true;
  }
  if (offset < kLawHeader) {
    const uint32_t channel = (offset - kLawTxap) >> 2;
    if (channel >= static_cast<uint32_t>(config_.nch)) return false;
    *index = knots_.size() + size_t(law) * config_.nch + channel;
    return true;
  }
  if (offset < kLawHeader + 4 * kHeaderWords) {
    *index = knots_.size() + txap_.size() + size_t(law) * kHeaderWords + ((offset - kLawHeader) >> 2);
    return true;
  }
  return false;
}

uint64_t Model::knot_word(int law, int knot, int channel) const {
  const size_t index = ((size_t(law) * kKnots + knot) * config_.nch + channel) * 2;
  return uint64_t{knots_[index]} | (uint64_t{knots_[index + 1]} << 32);
}

uint32_t Model::header_word(int law, int word) const {
  return header_[size_t(law) * kHeaderWords + word];
}

// AXI ACCESS
int Model::axi_write(uint32_t addr, uint32_t data, uint32_t strb) {
  addr &= 0x7FFFFC;
  strb &= 0xF;

  if (addr >= kRegLaw) {
    size_t index = 0;
    if (!decode_law(addr, &index) || strb != 0xF) return kRespSlverr;
    if (bank_in_use(law_bank(static_cast<int>((addr - kRegLaw) / kLawWindow)))) return kRespSlverr;
    if (index < knots_.size()) {
      knots_[index] = data;
    } else if (index < knots_.size() + txap_.size()) {
      txap_[index - knots_.size()] = data;
    } else {
      header_[index - knots_.size() - txap_.size()] = data;
    }
    return kRespOkay;
  }

  if (addr >= kRegSeq && addr < kRegSeqEnd) {
    const int table = (addr >> 10) & 1;
    const uint32_t entry = (addr & 0x3FF) >> 2;
    if (entry >= static_cast<uint32_t>(config_.nlaw) || strb != 0xF) return kRespSlverr;
    if (table_in_use(table)) return kRespSlverr;
    seq_[table][entry] = data & 0xFFFF;
    return kRespOkay;
  }

  return write_register(addr, data, byte_mask(strb)) ? kRespOkay : kRespSlverr;
}

int Model::axi_read(uint32_t addr, uint32_t* data) {
  addr &= 0x7FFFFC;
  *data = 0;

  if (addr >= kRegLaw) {
    size_t index = 0;
    if (!decode_law(addr, &index)) return kRespSlverr;
    if (bank_in_use(law_bank(static_cast<int>((addr - kRegLaw) / kLawWindow)))) return kRespSlverr;
    if (index < knots_.size()) {
      *data = knots_[index];
    } else if (index < knots_.size() + txap_.size()) {
      *data = txap_[index - knots_.size()];
    } else {
      *data = header_[index - knots_.size() - txap_.size()];
    }
    return kRespOkay;
  }

  if (addr >= kRegSeq && addr < kRegSeqEnd) {
    const int table = (addr >> 10) & 1;
    const uint32_t entry = (addr & 0x3FF) >> 2;
    if (entry >= static_cast<uint32_t>(config_.nlaw)) return kRespSlverr;
    if (table_in_use(table)) return kRespSlverr;
    *data = seq_[table][entry];
    return kRespOkay;
  }

  bool mapped = false;
  const uint32_t value = read_register(addr, &mapped);
  if (!mapped) return kRespSlverr;
  *data = value;
  return kRespOkay;
}

// REGISTER FILE
uint32_t Model::read_register(uint32_t addr, bool* mapped) const {
  *mapped = true;
  const Settings& s = shadow_;
  switch (addr) {
    case kRegId:
      return kIdValue;
    case kRegParam0:
      return uint32_t(config_.nch & 0xFF) | uint32_t(config_.cps) << 8 |
             uint32_t(config_.nbeam) << 12 | uint32_t(config_.adc_w) << 16;
    case kRegParam1:
      return uint32_t(config_.dly_depth & 0xFFFF) | uint32_t(config_.nlaw) << 16;
    case kRegCtrl:
      return ctrl_;
    case kRegCmd:
      return 0;
    case kRegStatus:
      return uint32_t(armed_) | uint32_t(shot_.active ? kSeqAcquire : kSeqIdle) << 1 |
             uint32_t(swap_pending_) << 4 | uint32_t(commit_pending_) << 5 |
             uint32_t(!shot_.active) << 6 | uint32_t(position_ & 0xFFFF) << 16;
    case kRegErr:
      return err_;
    case kRegIrqStatus:
      return irq_status_;
    case kRegIrqEnable:
      return irq_enable_;
    case kRegOvrCh:
    case kRegOvrCh + 4:
    case kRegOvrCh + 8:
    case kRegOvrCh + 12:
      return ovr_ch_[(addr - kRegOvrCh) >> 2];
    case kRegCntOverrun:
      return cnt_overrun_;
    case kRegCntTrunc:
      return cnt_trunc_;
    case kRegCntLost:
      return cnt_lost_;
    case kRegCntGateDrop:
      return cnt_gate_drop_;
    case kRegCntShots:
      return cnt_shots_;
    case kRegCntSweeps:
      return cnt_sweeps_;
    case kRegCntSkipped:
      return cnt_skipped_;
    case kRegPrfPeriod:
      return prf_period_;
    case kRegWdog:
      return wdog_;
    case kRegSweepNext:
      return sweep_next_;
    case kRegSweepActive:
      return active_sweep_.table | uint32_t(active_sweep_.bank_a) << 1 |
             uint32_t(active_sweep_.bank_b) << 2 | active_sweep_.seq_len << 16;
    case kRegStartDelay:
      return s.start_delay;
    case kRegRecLen:
      return s.rec_len;
    case kRegDecim:
      return s.decim;
    case kRegMode:
      return s.mode;
    case kRegDcShift:
      return s.dc_shift;
    case kRegNormShift:
      return s.norm_shift;
    case kRegPulseWidth:
      return s.pulse_width;
    default:
      break;
  }
  if (addr >= kRegFirA && addr < kRegFirA + 4 * kFirHalf) {
    return uint16_t(s.echo.fir_a[(addr - kRegFirA) >> 2]);
  }
  if (addr >= kRegFirB && addr < kRegFirB + 4 * kFirHalf) {
    return uint16_t(s.echo.fir_b[(addr - kRegFirB) >> 2]);
  }
  if (addr >= kRegHilbert && addr < kRegHilbert + 4 * kHilCoefs) {
    return uint16_t(s.echo.hilbert[(addr - kRegHilbert) >> 2]);
  }
  if (addr >= kRegTcg && addr < kRegTcg + 8 * kTcgPoints) {
    const int point = (addr - kRegTcg) >> 3;
    if ((addr & 4) == 0) return s.tcg.position[point] | uint32_t(s.tcg.gain[point]) << 16;
    return static_cast<uint32_t>(s.tcg.slope[point]);
  }
  if (addr >= kRegGainTrim && addr < kRegGainTrim + 4u * config_.nch) {
    return s.gain_trim[(addr - kRegGainTrim) >> 2];
  }
  *mapped = false;
  return 0;
}

bool Model::write_register(uint32_t addr, uint32_t data, uint32_t mask) {
  bool mapped = false;
  const uint32_t old = read_register(addr, &mapped);
  if (!mapped) return false;
  const uint32_t merged = (old & ~mask) | (data & mask);
  const uint32_t ones = data & mask;

  switch (addr) {
    case kRegId:
    case kRegParam0:
    case kRegParam1:
    case kRegStatus:
    case kRegSweepActive:
      return true;
    case kRegCtrl:
      ctrl_ = merged & 0x7;
      return true;
    case kRegCmd:
      command(ones);
      return true;
    case kRegErr:
      err_ &= ~ones;
      return true;
    case kRegIrqStatus:
      irq_status_ &= ~ones;
      return true;
    case kRegIrqEnable:
      irq_enable_ = merged & 0xFF;
      return true;
    case kRegOvrCh:
    case kRegOvrCh + 4:
    case kRegOvrCh + 8:
    case kRegOvrCh + 12:
      ovr_ch_[(addr - kRegOvrCh) >> 2] &= ~ones;
      return true;
    // Any write clears a counter whole, whatever its byte enables.
    case kRegCntOverrun:
      cnt_overrun_ = 0;
      return true;
    case kRegCntTrunc:
      cnt_trunc_ = 0;
      return true;
    case kRegCntLost:
      cnt_lost_ = 0;
      return true;
    case kRegCntGateDrop:
      cnt_gate_drop_ = 0;
      return true;
    case kRegCntShots:
      cnt_shots_ = 0;
      return true;
    case kRegCntSweeps:
      cnt_sweeps_ = 0;
      return true;
    case kRegCntSkipped:
      cnt_skipped_ = 0;
      return true;
    case kRegPrfPeriod:
      prf_period_ = merged;
      return true;
    case kRegWdog:
      wdog_ = merged;
      return true;
    case kRegSweepNext: {
      uint32_t length = (merged >> 16) & 0x1FF;
      length = std::min<uint32_t>(length, config_.nlaw);
      sweep_next_ = (merged & 0x7) | length << 16;
      return true;
    }
    default:
      return write_shadow(addr, merged);
  }
}

bool Model::write_shadow(uint32_t addr, uint32_t merged) {
  Settings& s = shadow_;
  switch (addr) {
    case kRegStartDelay:
      s.start_delay = merged & 0xFFFF;
      if (s.start_delay < uint32_t(kStartMin)) {
        s.start_delay = kStartMin;
        set_err(kErrStartClamp);
      }
      return true;
    case kRegRecLen:
      s.rec_len = std::min<uint32_t>(kRecLenMax, std::max<uint32_t>(kRecLenMin, merged & 0x7FFF));
      return true;
    case kRegDecim:
      s.decim = std::min<uint32_t>(16, std::max<uint32_t>(1, merged & 0x1F));
      return true;
    case kRegMode:
      s.mode = merged & 1;
      return true;
    case kRegDcShift:
      s.dc_shift = merged & 0xF;
      return true;
    case kRegNormShift:
      s.norm_shift = merged & 0x7;
      return true;
    case kRegPulseWidth:
      s.pulse_width = std::max<uint32_t>(1, merged & 0xFF);
      return true;
    default:
      break;
  }
  if (addr >= kRegFirA && addr < kRegFirA + 4 * kFirHalf) {
    s.echo.fir_a[(addr - kRegFirA) >> 2] = static_cast<int16_t>(merged & 0xFFFF);
    return true;
  }
  if (addr >= kRegFirB && addr < kRegFirB + 4 * kFirHalf) {
    s.echo.fir_b[(addr - kRegFirB) >> 2] = static_cast<int16_t>(merged & 0xFFFF);
    return true;
  }
  if (addr >= kRegHilbert && addr < kRegHilbert + 4 * kHilCoefs) {
    s.echo.hilbert[(addr - kRegHilbert) >> 2] = static_cast<int16_t>(merged & 0xFFFF);
    return true;
  }
  if (addr >= kRegTcg && addr < kRegTcg + 8 * kTcgPoints) {
    const int point = (addr - kRegTcg) >> 3;
    if ((addr & 4) == 0) {
      s.tcg.position[point] = merged & 0xFFFF;
      s.tcg.gain[point] = merged >> 16;
    } else {
      s.tcg.slope[point] = static_cast<int32_t>(merged);
    }
    return true;
  }
  if (addr >= kRegGainTrim && addr < kRegGainTrim + 4u * config_.nch) {
    s.gain_trim[(addr - kRegGainTrim) >> 2] = merged & 0xFFFF;
    return true;
  }
  return false;
}

// COMMANDS
void Model::command(uint32_t bits) {
  const bool stop = bits & (kCmdDisarm | kCmdAbort);
  if (bits & kCmdSwap) swap_pending_ = true;
  if (bits & kCmdCommit) commit_pending_ = true;

  if (bits & kCmdAbort) {
    abort_shot();
    abort_by_command_ = true;
    irq_status_ |= kIrqAbortEnd;
  }
  if (stop) {
    armed_ = false;
    arm_deferred_ = false;
  }
  try_boundary();

  if ((bits & kCmdArm) && !stop) {
    if (shot_.active) {
      arm_deferred_ = true;
    } else {
      arm();
    }
  }
  try_boundary();
}

void Model::arm() {
  if (active_sweep_.seq_len == 0) {
    set_err(kErrArmRefused);
    return;
  }
  armed_ = true;
  position_ = 0;
}

void Model::apply_pending() {
  if (swap_pending_) {
    active_sweep_.table = sweep_next_ & 1;
    active_sweep_.bank_a = (sweep_next_ >> 1) & 1;
    active_sweep_.bank_b = (sweep_next_ >> 2) & 1;
    active_sweep_.seq_len = (sweep_next_ >> 16) & 0x1FF;
    swap_pending_ = false;
    irq_status_ |= kIrqSwap;
  }
  if (commit_pending_) {
    active_ = shadow_;
    commit_pending_ = false;
    irq_status_ |= kIrqCommit;
  }
}

// A boundary is an idle sequencer that is disarmed or armed at position 0.
void Model::try_boundary() {
  if (!shot_.active && (!armed_ || position_ == 0)) apply_pending();
}

void Model::sync() { apply_pending(); }

void Model::after_shot() {
  shot_.active = false;
  if (arm_deferred_) {
    arm_deferred_ = false;
    arm();
  }
  try_boundary();
}

void Model::sweep_end() {
  irq_status_ |= kIrqSweepEnd;
  bump(cnt_sweeps_);
}

void Model::advance_position() {
  position_++;
  if (position_ >= static_cast<int>(active_sweep_.seq_len)) {
    position_ = 0;
    if (ctrl_ & kCtrlSingle) armed_ = false;
  }
}

// SHOTS
bool Model::entry_valid(uint32_t raw, bool flag) {
  const int tx_law = raw & 0xFF & (config_.nlaw - 1);
  const int rx_law = (raw >> 8) & 0xFF & (config_.nlaw - 1);
  const int tx_bank = law_bank(tx_law);
  const int rx_bank = law_bank(rx_law);
  const bool bad_bank = !bank_in_use(tx_bank) || !bank_in_use(rx_bank);
  const bool split = tx_bank != rx_bank;
  if (flag && bad_bank) set_err(kErrSkipBank);
  if (flag && split) set_err(kErrSkipSplit);
  return !bad_bank && !split;
}

int Model::fire() {
  abort_by_command_ = false;
  if (wall_ == 0 || shot_.active || !armed_) return -1;

  // Skipped entries took triggers that the testbench does not see, so walk over them here.
  int wraps = 0;
  while (true) {
    if (position_ == 0) {
      try_boundary();
      if (++wraps > 2) return -1;
    }
    if (!armed_ || active_sweep_.seq_len == 0) return -1;
    const uint32_t raw = seq_[active_sweep_.table][position_];
    if (entry_valid(raw, true)) {
      const int entry = position_;
      start_shot(raw);
      return entry;
    }
    bump(cnt_skipped_);
    if (position_ == static_cast<int>(active_sweep_.seq_len) - 1) sweep_end();
    advance_position();
  }
}

void Model::start_shot(uint32_t raw) {
  const int half = config_.nlaw / 2;
  const int tx_law = raw & 0xFF & (config_.nlaw - 1);
  const int rx_law = (raw >> 8) & 0xFF & (config_.nlaw - 1);
  const int rx_base = rx_law & half;

  shot_ = Shot{};
  shot_.active = true;
  shot_.serial = shots_fired_++;
  shot_.fire_wall = wall_ - 1;
  shot_.entry = position_;
  shot_.sweep_last = position_ == static_cast<int>(active_sweep_.seq_len) - 1;
  shot_.ovr = last_strobe_ovr_;
  shot_.tracing = trace_depth_ > 0;
  shot_.settings = active_;
  shot_.next_n = -kRoll;

  // RECEIVE LAWS
  const int length = static_cast<int>(active_.rec_len) + 2 * kRoll;
  for (int b = 0; b < config_.nbeam; b++) {
    BeamShot beam;
    beam.law = rx_base | ((rx_law % half + b) % half);
    std::array<uint16_t, kKnots> positions{};
    for (int k = 0; k < kKnots; k++) {
      positions[k] = (header_word(beam.law, k / 2) >> (16 * (k % 2))) & 0xFFFF;
    }
    std::vector<uint64_t> knots(size_t(kKnots) * config_.nch);
    for (int k = 0; k < kKnots; k++) {
      for (int i = 0; i < config_.nch; i++) knots[k * config_.nch + i] = knot_word(beam.law, k, i);
    }
    beam.delay.start(config_.nch, positions, knots);
    beam.aperture = dsp::decode_aperture(header_word(beam.law, 4), header_word(beam.law, 5),
                                         header_word(beam.law, 6));
    beam.apod.resize(config_.nch);
    for (int i = 0; i < config_.nch; i++) {
      beam.apod[i] = (txap_[size_t(beam.law) * config_.nch + i] >> 16) & 0x3FF;
    }
    for (int g = 0; g < kGates; g++) {
      beam.gates[g] = dsp::decode_gate(header_word(beam.law, 8 + 2 * g),
                                       header_word(beam.law, 9 + 2 * g), g > 0);
    }
    beam.fixed.reserve(length);
    if (shot_.tracing) beam.exact.reserve(length);
    shot_.beams.push_back(std::move(beam));
  }

  // TRANSMIT
  bool cut = false;
  for (int i = 0; i < config_.nch; i++) {
    const uint32_t word = txap_[size_t(tx_law) * config_.nch + i];
    const int delay = word & 0xFFF;
    tx_start_[i] = -1;
    tx_width_[i] = 0;
    if (!((word >> 12) & 1)) continue;
    tx_start_[i] = kTTx + delay;
    tx_width_[i] = static_cast<int>(active_.pulse_width);
    if (delay + tx_width_[i] > kTxWindow) {
      tx_width_[i] = kTxWindow - delay;
      cut = true;
    }
  }
  if (cut) set_err(kErrTxCut);

  bump(cnt_shots_);
  advance_position();
}

bool Model::fire_times(int channel, int* start, int* width) const {
  if (channel < 0 || channel >= config_.nch || tx_start_[channel] < 0) return false;
  *start = tx_start_[channel];
  *width = tx_width_[channel];
  return true;
}

// CHANNELS
void Model::strobe(const int* adc, const int* ovr) {
  abort_by_command_ = false;
  bool any_ovr = false;
  for (int i = 0; i < config_.nch; i++) {
    const int32_t x16 = dsp::adc_to_x16(adc[i], config_.adc_w);
    const int32_t y = dc_[i].step(x16, static_cast<int>(active_.dc_shift));
    ring_[i][wall_ & ring_mask_] = dsp::gain_trim(y, active_.gain_trim[i]);
    if (ovr[i] & 1) {
      ovr_ch_[i / 32] |= 1u << (i % 32);
      any_ovr = true;
    }
  }
  if (any_ovr) set_err(kErrOverrange);
  last_strobe_ovr_ = any_ovr;

  if (shot_.active) {
    if (any_ovr) shot_.ovr = true;
    const Settings& s = shot_.settings;
    const int64_t n = int64_t(wall_) - int64_t(shot_.fire_wall) - s.start_delay - kDMin;
    if (n == shot_.next_n) {
      form_sample(n);
      shot_.next_n++;
      if (n == int64_t(s.rec_len) + kRoll - 1) finish_shot();
    }
  }
  wall_++;
}

// BEAM FORMING
void Model::form_sample(int64_t n) {
  const Settings& s = shot_.settings;
  const int64_t max16 = int64_t{16} * (config_.dly_depth - kGuard) + 15;
  const bool tracing = shot_.tracing;
  const double scale = 4.0 / double(int64_t{1} << (6 + s.norm_shift));

  auto sample = [&](int channel, int64_t position) -> int32_t {
    if (position < 0) return 0;
    const uint64_t index = shot_.fire_wall + uint64_t(position);
    if (index > wall_ || wall_ - index > uint64_t(config_.dly_depth)) {
      throw std::logic_error("form_sample: read outside the delay buffer");
    }
    return ring_[channel][index & ring_mask_];
  };

  for (BeamShot& beam : shot_.beams) {
    beam.delay.load(static_cast<int>(n));
    int64_t sum = 0;
    double exact = 0.0;
    bool clamped = false;
    for (int i = 0; i < config_.nch; i++) {
      int64_t d16 = dsp::delay16(beam.delay.delay_acc(i));
      if (d16 < 0 || d16 > max16) {
        d16 = std::min(max16, std::max<int64_t>(0, d16));
        clamped = true;
      }
      const int64_t whole = d16 >> 4;
      const int phase = static_cast<int>(d16 & 15);
      const int64_t m0 = int64_t(s.start_delay) + n - whole;
      int32_t taps[4];
      for (int j = 0; j < 4; j++) taps[j] = sample(i, m0 - 2 + j);
      const int32_t v = dsp::interpolate(phase, taps);
      const uint32_t w = dsp::weight(beam.aperture, beam.apod[i], i, static_cast<int>(n));
      sum += int64_t{v} * w;
      if (tracing) {
        exact += dsp::interpolate_exact(phase, taps) *
                 dsp::weight_exact(beam.aperture, beam.apod[i], i, static_cast<int>(n));
      }
    }
    beam.fixed.push_back(dsp::beam_normalize(sum, static_cast<int>(s.norm_shift)));
    if (tracing) beam.exact.push_back(exact * scale);
    if (clamped) {
      beam.clamp = true;
      set_err(kErrClamp);
    }
    beam.delay.advance();
  }
}

// RECORDS AND GATE RESULTS
void Model::finish_shot() {
  const Settings& s = shot_.settings;
  const int length = static_cast<int>(s.rec_len);
  const bool envelope_mode = s.mode & 1;
  const std::vector<uint32_t> gain = dsp::tcg_gain(s.tcg, length);

  for (int b = 0; b < config_.nbeam; b++) {
    const BeamShot& beam = shot_.beams[b];
    const dsp::ChainOut chain = dsp::echo_chain(beam.fixed, length, s.echo);

    std::vector<uint32_t> envelope(length);
    std::vector<uint16_t> samples(length);
    for (int n = 0; n < length; n++) {
      envelope[n] = dsp::gained_envelope(chain.magnitude[n], gain[n]);
      samples[n] = envelope_mode ? dsp::output_envelope(envelope[n])
                                 : dsp::output_rf(dsp::gained_rf(chain.in_phase[n], gain[n]));
    }
    const std::vector<uint16_t> out = dsp::decimate(samples, static_cast<int>(s.decim), envelope_mode);

    // RECORD BEATS
    const uint32_t user = uint32_t(beam.law) | uint32_t(b) << 10;
    const size_t count = out.size();
    for (size_t j = 0; j < (count + 3) / 4; j++) {
      Beat beat;
      for (size_t lane = 0; lane < 4 && 4 * j + lane < count; lane++) {
        beat.data |= uint64_t{out[4 * j + lane]} << (16 * lane);
      }
      beat.user = user | (j == 0 ? 1u << 8 : 0u);
      rec_queue_[b].push_back(beat);
    }
    Beat closing;
    closing.data = uint64_t(count) | uint64_t(shot_.ovr) << 34 | uint64_t(beam.clamp) << 35 |
                   uint64_t(shot_.entry & 0xFFFF) << 48;
    closing.user = user;
    closing.last = true;
    rec_queue_[b].push_back(closing);

    // GATE BEATS
    const dsp::GateResult result = dsp::evaluate_gates(envelope, chain.magnitude, beam.gates);
    std::array<uint64_t, kGateBeats> data{};
    data[0] = uint64_t(beam.law) | uint64_t(b) << 8 | uint64_t(shot_.entry & 0xFFFF) << 16 |
              uint64_t(shot_.ovr) << 34 | uint64_t(beam.clamp) << 35 |
              uint64_t(result.maxima) << 36 | uint64_t(length) << 48;
    for (int g = 0; g < kGates; g++) {
      const dsp::GateOut& gate = result.gate[g];
      data[1 + g] = uint64_t(gate.amplitude & 0xFFFF) | uint64_t(gate.position & 0xFFFFF) << 16 |
                    uint64_t(gate.crossing & 0xFFFFF) << 36 | uint64_t(gate.open) << 56 |
                    uint64_t(gate.crossed) << 57 | uint64_t(gate.fit_valid) << 58;
      data[5] |= uint64_t(gate.peak_index & 0xFFFF) << (16 * g);
    }
    for (int k = 0; k < kMaxima; k++) {
      data[6 + k / 2] |= (uint64_t(result.max_amplitude[k] & 0xFFFF) |
                          uint64_t(result.max_index[k] & 0xFFFF) << 16)
                         << (32 * (k % 2));
    }
    for (int k = 0; k < kGateBeats; k++) {
      Beat beat;
      beat.data = data[k];
      beat.user = uint32_t(beam.law) | uint32_t(b) << 10 | (k == 0 ? 1u << 8 : 0u);
      beat.last = k == kGateBeats - 1;
      gate_queue_[b].push_back(beat);
    }

    if (shot_.tracing && trace_depth_ > 0) keep_trace(beam, b);
  }

  if (shot_.sweep_last) sweep_end();
  after_shot();
}

// ABORT
void Model::abort_shot() {
  if (!shot_.active) return;
  const Settings& s = shot_.settings;
  if (shot_.next_n > -kRoll) {
    // Records that have started close with ABORT. Their data beats stand for any content.
    const size_t count = (s.rec_len + s.decim - 1) / s.decim;
    for (int b = 0; b < config_.nbeam; b++) {
      const BeamShot& beam = shot_.beams[b];
      const uint32_t user = uint32_t(beam.law) | uint32_t(b) << 10;
      for (size_t j = 0; j < (count + 3) / 4; j++) {
        Beat beat;
        beat.user = user | (j == 0 ? 1u << 8 : 0u);
        rec_queue_[b].push_back(beat);
      }
      Beat closing;
      closing.data = uint64_t(count) | uint64_t{1} << 33 | uint64_t(shot_.ovr) << 34 |
                     uint64_t(beam.clamp) << 35 | uint64_t(shot_.entry & 0xFFFF) << 48;
      closing.user = user | 1u << 9;
      closing.last = true;
      rec_queue_[b].push_back(closing);

      for (int k = 0; k < kGateBeats; k++) {
        Beat beat;
        if (k == 0) {
          beat.data = uint64_t(beam.law) | uint64_t(b) << 8 | uint64_t(shot_.entry & 0xFFFF) << 16 |
                      uint64_t{1} << 33 | uint64_t(shot_.ovr) << 34 | uint64_t(beam.clamp) << 35 |
                      uint64_t(s.rec_len) << 48;
        }
        beat.user = user | 1u << 9 | (k == 0 ? 1u << 8 : 0u);
        beat.last = k == kGateBeats - 1;
        gate_queue_[b].push_back(beat);
      }
    }
    if (shot_.sweep_last) sweep_end();
  }
  shot_.active = false;
}

void Model::abort() {
  // A CMD.ABORT already passed through axi_write ends the shot; the same event is not taken twice.
  if (abort_by_command_) return;
  abort_shot();
  set_err(kErrWdog);
  irq_status_ |= kIrqAbortEnd;
  armed_ = false;
  arm_deferred_ = false;
  try_boundary();
}

// STREAM QUEUES
int Model::rec_avail(int beam) const {
  if (beam < 0 || beam >= config_.nbeam) return 0;
  return static_cast<int>(rec_queue_[beam].size());
}

bool Model::rec_pop(int beam, Beat* beat) {
  if (beam < 0 || beam >= config_.nbeam || rec_queue_[beam].empty()) return false;
  *beat = rec_queue_[beam].front();
  rec_queue_[beam].pop_front();
  return true;
}

int Model::gate_avail(int beam) const {
  if (beam < 0 || beam >= config_.nbeam) return 0;
  return static_cast<int>(gate_queue_[beam].size());
}

bool Model::gate_pop(int beam, Beat* beat) {
  if (beam < 0 || beam >= config_.nbeam || gate_queue_[beam].empty()) return false;
  *beat = gate_queue_[beam].front();
  gate_queue_[beam].pop_front();
  return true;
}

}  // namespace npa
