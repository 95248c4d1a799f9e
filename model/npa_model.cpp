#include "npa_model.h"

#include <algorithm>
#include <stdexcept>

#include "npa_hilbert_table.h"

namespace npa {

namespace {

// REGISTER MAP
constexpr uint32_t kRegId = 0x000;
constexpr uint32_t kRegParam0 = 0x004;
constexpr uint32_t kRegParam1 = 0x008;
constexpr uint32_t kRegParam2 = 0x00C;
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
constexpr uint32_t kRegFitSpan = 0x11C;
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

constexpr int kErrStrobe = 0;
constexpr int kErrClamp = 1;
constexpr int kErrTxCut = 2;
constexpr int kErrSkipBank = 3;
constexpr int kErrSkipSplit = 4;
constexpr int kErrArmRefused = 5;
constexpr int kErrWdog = 6;
constexpr int kErrStartClamp = 7;
constexpr int kErrOverrange = 8;

constexpr uint32_t kIrqSweepEnd = 1u << 0;
constexpr uint32_t kIrqSwap = 1u << 5;
constexpr uint32_t kIrqCommit = 1u << 6;
constexpr uint32_t kIrqAbortEnd = 1u << 7;

constexpr int kSeqIdle = 0;
constexpr int kSeqAcquire = 3;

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
  roll_ = roll(config.cps);
  hil_coefs_ = hil_coefs(config.cps);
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
  settings.start_delay = static_cast<uint32_t>(start_min(config_.cps));
  settings.norm_shift = static_cast<uint32_t>(norm_reset_);
  settings.echo.fir_a[kFirHalf - 1] = 16384;
  settings.echo.fir_b[kFirHalf - 1] = 16384;
  settings.echo.hilbert = hilbert_default(hil_coefs_);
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
  shadow_log_.clear();
  shadow_folded_ = kKeyStart;
  ctrl_ = 0;
  status_.reset();
  irq_enable_ = 0;
  prf_period_ = 0;
  wdog_ = 4096;
  sweep_next_ = 0;
  active_sweep_ = Sweep{};
  swap_pending_ = false;
  commit_pending_ = false;
  swap_request_ = Request{};
  commit_request_ = Request{};

  timed_ = false;
  event_key_ = 0;
  write_cycle_ = 0;
  last_strobe_cycle_ = kKeyStart;
  strobes_timed_ = false;
  channel_ = channel_of(active_);
  channel_changes_.clear();

  armed_ = false;
  armed_before_ = false;
  armed_key_ = kKeyStart;
  arm_deferred_ = false;
  arm_waiting_ = false;
  arm_wait_cycle_ = 0;
  idle_cycle_ = kKeyStart;
  tx_hold_until_ = kKeyStart;
  position_ = 0;
  abort_by_command_ = false;
  abort_waiting_ = false;
  abort_cycle_ = 0;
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
void Model::set_err(int bit) { status_.set(event_stamp(), StatusFile::kErr, 1u << bit); }

void Model::bump(int word) { status_.set(event_stamp(), word, 1); }

void Model::raise_irq(uint32_t bits) { status_.set(event_stamp(), StatusFile::kIrq, bits); }

void Model::set_err_later(int cycles, int bit) {
  status_.set(later_stamp(cycles), StatusFile::kErr, 1u << bit);
}

// TIMING
void Model::use_cycle(int64_t cycle) {
  timed_ = true;
  event_key_ = event_key(cycle);
}

void Model::use_untimed() { timed_ = false; }

Stamp Model::stamp_at(int64_t key) { return Stamp{key, ++order_, true}; }

Stamp Model::event_stamp() { return timed_ ? stamp_at(event_key_) : Stamp{0, ++order_, false}; }

Stamp Model::next_event_stamp() { return later_stamp(1); }

Stamp Model::later_stamp(int cycles) {
  return timed_ ? stamp_at(event_key_ + 2 * int64_t{cycles}) : Stamp{0, ++order_, false};
}

Model::Channel Model::channel_of(const Settings& s) const {
  Channel channel;
  channel.dc_shift = s.dc_shift;
  channel.gain_trim = s.gain_trim;
  return channel;
}

void Model::take_channel_changes(int64_t limit) {
  while (!channel_changes_.empty() && channel_changes_.front().key < limit) {
    channel_ = channel_changes_.front().values;
    channel_changes_.pop_front();
  }
}

bool Model::request_seen(const Request& request, int64_t limit) const {
  if (limit == kKeyEnd) return request.pending;
  if (request.pending) return request.set_key < limit;
  return request.set_key < limit && request.clear_key >= limit;
}

// History older than kHistoryCycles before the last strobe joins the base values.
void Model::forget_history() {
  const int64_t limit = seen_in(last_strobe_cycle_ - kHistoryCycles);
  status_.fold(limit);
  if (!commit_pending_) fold_shadow(limit);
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
  settle_abort(kKeyEnd);
  settle_arm(kKeyEnd);
  use_untimed();
  return write_access(addr, data, strb);
}

// Commands act in cycle h + 2, so events that a write raises carry that cycle.
int Model::axi_write_at(int64_t cycle, uint32_t addr, uint32_t data, uint32_t strb) {
  settle_abort(cycle);
  settle_arm(cycle + 2);
  use_cycle(cycle + 2);
  write_cycle_ = cycle;
  return write_access(addr, data, strb);
}

int Model::axi_read(uint32_t addr, uint32_t* data) {
  settle_abort(kKeyEnd);
  settle_arm(kKeyEnd);
  use_untimed();
  return read_access(addr, data, kKeyEnd);
}

// A read that starts in cycle h returns the values of cycle h + 1. A read starts with its AR
// handshake, or in the cycle after the B handshake of a write that was served ahead of it.
int Model::axi_read_at(int64_t cycle, uint32_t addr, uint32_t* data) {
  settle_abort(cycle);
  settle_arm(cycle);
  use_cycle(cycle);
  return read_access(addr, data, seen_in(cycle + 1));
}

int Model::write_access(uint32_t addr, uint32_t data, uint32_t strb) {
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

int Model::read_access(uint32_t addr, uint32_t* data, int64_t limit) {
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
  const uint32_t value = read_register(addr, &mapped, limit);
  if (!mapped) return kRespSlverr;
  *data = value;
  return kRespOkay;
}

// SEQ_STATE stays busy after the strobe of t_last until the sequencer is idle.
bool Model::sequencer_busy(int64_t limit) const {
  if (shot_.active) return true;
  return idle_cycle_ != kKeyStart && limit < seen_in(idle_cycle_);
}

// REGISTER FILE
uint32_t Model::read_register(uint32_t addr, bool* mapped, int64_t limit) const {
  *mapped = true;
  const auto word_at = [&](int word) { return status_.at(limit)[word]; };
  switch (addr) {
    case kRegId:
      return kIdValue;
    case kRegParam0:
      return uint32_t(config_.nch & 0xFF) | uint32_t(config_.cps) << 8 |
             uint32_t(config_.nbeam) << 12 | uint32_t(config_.adc_w) << 16;
    case kRegParam1:
      return uint32_t(config_.dly_depth & 0xFFFF) | uint32_t(config_.nlaw) << 16;
    case kRegParam2:
      return uint32_t(roll_) | uint32_t(hil_coefs_) << 8;
    case kRegCtrl:
      return ctrl_;
    case kRegCmd:
      return 0;
    case kRegStatus:
      return uint32_t(armed_at(limit)) | uint32_t(sequencer_busy(limit) ? kSeqAcquire : kSeqIdle) << 1 |
             uint32_t(request_seen(swap_request_, limit)) << 4 |
             uint32_t(request_seen(commit_request_, limit)) << 5 | uint32_t(!shot_.active) << 6 |
             uint32_t(position_ & 0xFFFF) << 16;
    case kRegErr:
      return word_at(StatusFile::kErr);
    case kRegIrqStatus:
      return word_at(StatusFile::kIrq);
    case kRegIrqEnable:
      return irq_enable_;
    case kRegOvrCh:
    case kRegOvrCh + 4:
    case kRegOvrCh + 8:
    case kRegOvrCh + 12:
      return word_at(StatusFile::kOvr0 + int((addr - kRegOvrCh) >> 2));
    case kRegCntOverrun:
    case kRegCntTrunc:
    case kRegCntLost:
    case kRegCntGateDrop:
    case kRegCntShots:
    case kRegCntSweeps:
    case kRegCntSkipped:
      return word_at(StatusFile::kCntOverrun + int((addr - kRegCntOverrun) >> 2));
    case kRegPrfPeriod:
      return prf_period_;
    case kRegWdog:
      return wdog_;
    case kRegSweepNext:
      return sweep_next_;
    case kRegSweepActive:
      return active_sweep_.table | uint32_t(active_sweep_.bank_a) << 1 |
             uint32_t(active_sweep_.bank_b) << 2 | active_sweep_.seq_len << 16;
    default:
      break;
  }
  uint32_t value = 0;
  if (!read_setting(shadow_log_.empty() ? shadow_ : shadow_at(limit), addr, &value)) {
    *mapped = false;
    return 0;
  }
  return value;
}

bool Model::read_setting(const Settings& s, uint32_t addr, uint32_t* value) const {
  switch (addr) {
    case kRegStartDelay:
      *value = s.start_delay;
      return true;
    case kRegRecLen:
      *value = s.rec_len;
      return true;
    case kRegDecim:
      *value = s.decim;
      return true;
    case kRegMode:
      *value = s.mode;
      return true;
    case kRegDcShift:
      *value = s.dc_shift;
      return true;
    case kRegNormShift:
      *value = s.norm_shift;
      return true;
    case kRegPulseWidth:
      *value = s.pulse_width;
      return true;
    case kRegFitSpan:
      *value = s.fit_span_log2;
      return true;
    default:
      break;
  }
  if (addr >= kRegFirA && addr < kRegFirA + 4 * kFirHalf) {
    *value = uint16_t(s.echo.fir_a[(addr - kRegFirA) >> 2]);
    return true;
  }
  if (addr >= kRegFirB && addr < kRegFirB + 4 * kFirHalf) {
    *value = uint16_t(s.echo.fir_b[(addr - kRegFirB) >> 2]);
    return true;
  }
  if (addr >= kRegHilbert && addr < kRegHilbert + 4u * hil_coefs_) {
    *value = uint16_t(s.echo.hilbert[(addr - kRegHilbert) >> 2]);
    return true;
  }
  if (addr >= kRegTcg && addr < kRegTcg + 8 * kTcgPoints) {
    const int point = (addr - kRegTcg) >> 3;
    if ((addr & 4) == 0) {
      *value = s.tcg.position[point] | uint32_t(s.tcg.gain[point]) << 16;
    } else {
      *value = static_cast<uint32_t>(s.tcg.slope[point]);
    }
    return true;
  }
  if (addr >= kRegGainTrim && addr < kRegGainTrim + 4u * config_.nch) {
    *value = s.gain_trim[(addr - kRegGainTrim) >> 2];
    return true;
  }
  return false;
}

bool Model::write_register(uint32_t addr, uint32_t data, uint32_t mask) {
  // The old value is the one just before the write changes the register.
  const int64_t before = timed_ ? write_key(write_cycle_) : kKeyEnd;
  bool mapped = false;
  const uint32_t old = read_register(addr, &mapped, before);
  if (!mapped) return false;
  const uint32_t merged = (old & ~mask) | (data & mask);
  const uint32_t ones = data & mask;
  const Stamp change = timed_ ? stamp_at(write_key(write_cycle_)) : Stamp{0, ++order_, false};

  switch (addr) {
    case kRegId:
    case kRegParam0:
    case kRegParam1:
    case kRegParam2:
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
      status_.clear(change, StatusFile::kErr, ones);
      return true;
    case kRegIrqStatus:
      status_.clear(change, StatusFile::kIrq, ones);
      return true;
    case kRegIrqEnable:
      irq_enable_ = merged & 0xFF;
      return true;
    case kRegOvrCh:
    case kRegOvrCh + 4:
    case kRegOvrCh + 8:
    case kRegOvrCh + 12:
      status_.clear(change, StatusFile::kOvr0 + int((addr - kRegOvrCh) >> 2), ones);
      return true;
    // Any write clears a counter whole, whatever its byte enables.
    case kRegCntOverrun:
    case kRegCntTrunc:
    case kRegCntLost:
    case kRegCntGateDrop:
    case kRegCntShots:
    case kRegCntSweeps:
    case kRegCntSkipped:
      status_.clear(change, StatusFile::kCntOverrun + int((addr - kRegCntOverrun) >> 2), ~0u);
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
      break;
  }

  // SHADOWED SETTINGS
  // START_CLAMP is set with the register, at the end of cycle h + 1.
  if (addr == kRegStartDelay && (merged & 0xFFFF) < uint32_t(roll_)) {
    status_.set(timed_ ? stamp_at(event_key(write_cycle_ + 1)) : Stamp{0, ++order_, false},
                StatusFile::kErr, 1u << kErrStartClamp);
  }
  if (!timed_) {
    fold_shadow(kKeyEnd);
    return write_setting(shadow_, addr, merged);
  }
  if (change.key <= shadow_folded_) {
    throw std::logic_error("shadow write given after a commit or history that follows it");
  }
  const ShadowWrite entry{change.key, addr, merged};
  const auto place = std::upper_bound(shadow_log_.begin(), shadow_log_.end(), entry,
                                      [](const ShadowWrite& a, const ShadowWrite& b) { return a.key < b.key; });
  shadow_log_.insert(place, entry);
  return true;
}

bool Model::write_setting(Settings& s, uint32_t addr, uint32_t merged) const {
  switch (addr) {
    case kRegStartDelay:
      s.start_delay = std::max<uint32_t>(merged & 0xFFFF, static_cast<uint32_t>(roll_));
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
    case kRegFitSpan:
      s.fit_span_log2 = merged & 0x3;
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
  if (addr >= kRegHilbert && addr < kRegHilbert + 4u * hil_coefs_) {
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

Model::Settings Model::shadow_at(int64_t limit) const {
  Settings s = shadow_;
  for (const ShadowWrite& entry : shadow_log_) {
    if (entry.key >= limit) break;
    write_setting(s, entry.addr, entry.merged);
  }
  return s;
}

void Model::fold_shadow(int64_t limit) {
  size_t count = 0;
  while (count < shadow_log_.size() && shadow_log_[count].key < limit) {
    write_setting(shadow_, shadow_log_[count].addr, shadow_log_[count].merged);
    shadow_folded_ = std::max(shadow_folded_, shadow_log_[count].key);
    count++;
  }
  shadow_log_.erase(shadow_log_.begin(), shadow_log_.begin() + static_cast<std::ptrdiff_t>(count));
}

// COMMANDS
void Model::command(uint32_t bits) {
  const bool stop = bits & (kCmdDisarm | kCmdAbort);
  const int64_t request_key = timed_ ? write_key(write_cycle_) : kKeyStart;
  if (bits & kCmdSwap) {
    swap_pending_ = true;
    swap_request_ = Request{true, timed_, write_cycle_, request_key, kKeyStart};
  }
  if (bits & kCmdCommit) {
    commit_pending_ = true;
    commit_request_ = Request{true, timed_, write_cycle_, request_key, kKeyStart};
  }

  // Commands act in cycle h + 2, and ABORT_END counts in h + 3. The strobes of h + 1 and
  // earlier still belong to the shot, so a timed abort of a running shot waits for cycle h + 2.
  if (bits & kCmdAbort) {
    if (timed_ && strobes_timed_ && shot_.active) {
      if (!abort_waiting_) abort_cycle_ = write_cycle_ + 2;
      abort_waiting_ = true;
    } else {
      abort_shot();
      if (timed_) idle_after_abort(write_cycle_ + 2);
    }
    abort_by_command_ = true;
    status_.set(next_event_stamp(), StatusFile::kIrq, kIrqAbortEnd);
  }
  if (stop) {
    set_armed(false);
    arm_deferred_ = false;
    arm_waiting_ = false;
  }
  try_boundary();

  // An arm acted on in cycle x waits while the sequencer is busy, and until t_F + TX_WINDOW
  // after an abort or the watchdog ended a shot that had fired, so that its pulses still come.
  if ((bits & kCmdArm) && !stop) {
    const int64_t x = write_cycle_ + 2;
    const int64_t wait_until = std::max(idle_cycle_, tx_hold_until_);
    if (shot_.active) {
      arm_deferred_ = true;
    } else if (timed_ && wait_until > x) {
      arm_waiting_ = true;
      arm_wait_cycle_ = wait_until;
    } else {
      arm();
    }
  }
  try_boundary();
}

// A refused arm acted on in cycle x counts in x + 1.
void Model::arm() {
  if (active_sweep_.seq_len == 0) {
    set_err_later(1, kErrArmRefused);
    return;
  }
  set_armed(true);
  position_ = 0;
}

// ARMED keeps its value before the latest change, for reads and triggers given a few cycles
// late. A change in cycle x is seen from cycle x + 1.
void Model::set_armed(bool value) {
  if (timed_) {
    armed_before_ = armed_at(event_key_);
    armed_key_ = event_key_;
  } else {
    armed_key_ = kKeyStart;
  }
  armed_ = value;
}

bool Model::armed_at(int64_t limit) const { return armed_key_ < limit ? armed_ : armed_before_; }

void Model::settle_arm(int64_t cycle) {
  if (!arm_waiting_ || arm_wait_cycle_ > cycle) return;
  arm_waiting_ = false;
  const bool timed = timed_;
  const int64_t key = event_key_;
  use_cycle(arm_wait_cycle_);
  arm();
  try_boundary();
  timed_ = timed;
  event_key_ = key;
}

void Model::apply_swap(const Stamp& at) {
  active_sweep_.table = sweep_next_ & 1;
  active_sweep_.bank_a = (sweep_next_ >> 1) & 1;
  active_sweep_.bank_b = (sweep_next_ >> 2) & 1;
  active_sweep_.seq_len = (sweep_next_ >> 16) & 0x1FF;
  if (active_sweep_.seq_len == 0) {
    set_armed(false);
    arm_deferred_ = false;
  }
  swap_pending_ = false;
  swap_request_.pending = false;
  swap_request_.clear_key = at.timed ? at.key : kKeyStart;
  status_.set(at, StatusFile::kIrq, kIrqSwap);
}

// A commit in cycle c takes the shadow as it is in cycle c, and its values act from c + 1.
void Model::apply_commit(const Stamp& at) {
  const int64_t shadow_limit = at.timed ? at.key - 1 : kKeyEnd;
  if (at.timed && shadow_folded_ >= shadow_limit) {
    throw std::logic_error("commit cycle given after shadow writes that follow it were taken");
  }
  fold_shadow(shadow_limit);
  active_ = shadow_;
  const Channel values = channel_of(active_);
  if (at.timed) {
    if (strobes_timed_ && event_key(last_strobe_cycle_) > at.key + 1) {
      throw std::logic_error("commit cycle given after a strobe that it applies to");
    }
    channel_changes_.push_back(ChannelChange{at.key, values});
  } else {
    channel_changes_.clear();
    channel_ = values;
  }
  commit_pending_ = false;
  commit_request_.pending = false;
  commit_request_.clear_key = at.timed ? at.key : kKeyStart;
  status_.set(at, StatusFile::kIrq, kIrqCommit);
}

// A commit requested by a timed write waits for its cycle from commit_at. If it must apply
// without one, strobes since h + 3 may already have used the old channel settings, and the
// model refuses to guess when the commit changes them.
void Model::check_untimed_commit() {
  if (!strobes_timed_ || last_strobe_cycle_ < commit_request_.cycle + 3) return;
  const Settings next = shadow_at(kKeyEnd);
  const Channel& now = channel_changes_.empty() ? channel_ : channel_changes_.back().values;
  bool same = next.dc_shift == now.dc_shift;
  for (int i = 0; i < config_.nch; i++) same = same && next.gain_trim[i] == now.gain_trim[i];
  if (!same) {
    throw std::logic_error(
        "a commit of new channel settings applied while strobes ran, and its cycle was not given");
  }
}

void Model::apply_pending(bool at_fire) {
  if (swap_pending_) apply_swap(event_stamp());
  if (commit_pending_ && (!commit_request_.timed || at_fire)) {
    if (commit_request_.timed) check_untimed_commit();
    apply_commit(Stamp{0, ++order_, false});
  }
}

// A boundary is an idle sequencer that is disarmed or armed at position 0.
void Model::try_boundary(bool at_fire) {
  if (!shot_.active && (!armed_ || position_ == 0)) apply_pending(at_fire);
}

void Model::sync() {
  settle_abort(kKeyEnd);
  settle_arm(kKeyEnd);
  use_untimed();
  apply_pending(true);
}

void Model::commit_at(int64_t cycle) {
  use_cycle(cycle);
  if (!commit_pending_) throw std::logic_error("commit cycle given with no commit pending");
  if (commit_request_.timed && cycle < commit_request_.cycle + 2) {
    throw std::logic_error("commit cycle given before h + 2 of its request");
  }
  apply_commit(stamp_at(event_key(cycle)));
}

// The model places a swap itself at the sweep boundary, so a swap it has applied already is
// not taken again.
void Model::swap_at(int64_t cycle) {
  use_cycle(cycle);
  if (swap_pending_) apply_swap(stamp_at(event_key(cycle)));
}

// A deferred arm is acted on in the first idle cycle, t_last + NBEAM.
void Model::after_shot() {
  shot_.active = false;
  if (timed_) idle_cycle_ = (event_key_ - 1) / 2 + config_.nbeam;
  if (arm_deferred_) {
    arm_deferred_ = false;
    if (timed_) {
      arm_waiting_ = true;
      arm_wait_cycle_ = idle_cycle_;
    } else {
      arm();
    }
  }
  try_boundary();
}

void Model::sweep_end() {
  raise_irq(kIrqSweepEnd);
  bump(StatusFile::kCntSweeps);
}

void Model::advance_position() {
  position_++;
  if (position_ >= static_cast<int>(active_sweep_.seq_len)) {
    position_ = 0;
    // The trigger cycle is not known here, so ARMED keeps no earlier value.
    if (ctrl_ & kCtrlSingle) {
      armed_ = false;
      armed_key_ = kKeyStart;
    }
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
  if (strobes_timed_) {
    use_cycle(last_strobe_cycle_);
  } else {
    use_untimed();
  }
  abort_by_command_ = false;
  if (strobes_timed_) settle_arm(last_strobe_cycle_);
  if (wall_ == 0 || shot_.active || !armed_) return -1;

  // The trigger of a shot that fires in cycle t_F came no later than t_F - T_SETUP - 1, and a
  // trigger in the cycle of the arm or before it is ignored.
  if (strobes_timed_ && !armed_before_ && armed_key_ >= seen_in(last_strobe_cycle_ - kTSetup - 1)) {
    return -1;
  }

  // Skipped entries took triggers that the testbench does not see, so walk over them here.
  int wraps = 0;
  while (true) {
    if (position_ == 0) {
      try_boundary(true);
      if (++wraps > 2) return -1;
    }
    if (!armed_ || active_sweep_.seq_len == 0) return -1;
    const uint32_t raw = seq_[active_sweep_.table][position_];
    if (entry_valid(raw, true)) {
      const int entry = position_;
      start_shot(raw);
      return entry;
    }
    bump(StatusFile::kCntSkipped);
    if (position_ == static_cast<int>(active_sweep_.seq_len) - 1) sweep_end();
    advance_position();
  }
}

// A trigger accepted in cycle t whose entry is skipped counts the skip in t + 4. An entry that
// fires is left to fire(), and a trigger held at a boundary is left to it as well.
int Model::trigger_at(int64_t cycle) {
  settle_abort(cycle);
  settle_arm(cycle);
  use_cycle(cycle);
  const bool armed = armed_at(seen_in(cycle));
  if (wall_ == 0 || shot_.active || !armed || active_sweep_.seq_len == 0) return -1;
  if (position_ == 0 && (swap_pending_ || commit_pending_)) return -1;
  const uint32_t raw = seq_[active_sweep_.table][position_];
  use_cycle(cycle + 4);
  if (entry_valid(raw, true)) return 0;
  bump(StatusFile::kCntSkipped);
  if (position_ == static_cast<int>(active_sweep_.seq_len) - 1) sweep_end();
  advance_position();
  return 1;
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
  shot_.fire_timed = strobes_timed_;
  shot_.fire_cycle = last_strobe_cycle_;
  shot_.entry = position_;
  shot_.sweep_last = position_ == static_cast<int>(active_sweep_.seq_len) - 1;
  shot_.ovr = last_strobe_ovr_;
  shot_.tracing = trace_depth_ > 0;
  shot_.settings = active_;
  shot_.next_n = -roll_;

  // RECEIVE LAWS
  const int length = static_cast<int>(active_.rec_len) + 2 * roll_;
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
                                         header_word(beam.law, 6), header_word(beam.law, 7));
    beam.apod.resize(config_.nch);
    for (int i = 0; i < config_.nch; i++) {
      beam.apod[i] = (txap_[size_t(beam.law) * config_.nch + i] >> 16) & 0x3FF;
    }
    for (int g = 0; g < kGates; g++) {
      beam.gates[g] = dsp::decode_gate(header_word(beam.law, 8 + 2 * g),
                                       header_word(beam.law, 9 + 2 * g), g > 0);
    }
    beam.fixed.reserve(length);
    beam.wsum.reserve(length);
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
  // The fire strobe in cycle t_F counts a shot in t_F + 1 and a cut pulse in t_F + 2.
  if (cut) set_err_later(2, kErrTxCut);

  status_.set(next_event_stamp(), StatusFile::kCntShots, 1);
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
  settle_abort(kKeyEnd);
  settle_arm(kKeyEnd);
  use_untimed();
  take_channel_changes(kKeyEnd);
  channel_strobe(adc, ovr);
}

// A strobe in cycle t uses the channel settings active in cycle t.
void Model::strobe_at(int64_t cycle, const int* adc, const int* ovr) {
  if (strobes_timed_ && cycle <= last_strobe_cycle_) {
    throw std::logic_error("strobe cycles must increase");
  }
  const bool early = strobes_timed_ && cycle - last_strobe_cycle_ < config_.cps;
  strobes_timed_ = true;
  last_strobe_cycle_ = cycle;
  settle_abort(cycle);
  settle_arm(cycle);
  use_cycle(cycle);
  if (early) set_err_later(1, kErrStrobe);
  take_channel_changes(seen_in(cycle));
  channel_strobe(adc, ovr);
  if ((wall_ & 0xFF) == 0) forget_history();
}

void Model::channel_strobe(const int* adc, const int* ovr) {
  abort_by_command_ = false;
  std::array<uint32_t, 4> over{};
  for (int i = 0; i < config_.nch; i++) {
    const int32_t x16 = dsp::adc_to_x16(adc[i], config_.adc_w);
    const int32_t y = dc_[i].step(x16, static_cast<int>(channel_.dc_shift));
    ring_[i][wall_ & ring_mask_] = dsp::gain_trim(y, channel_.gain_trim[i]);
    if (ovr[i] & 1) over[i / 32] |= 1u << (i % 32);
  }
  // The overrange bits of a strobe in cycle t are status events of cycle t + 1.
  bool any_ovr = false;
  for (int word = 0; word < 4; word++) {
    if (over[word] == 0) continue;
    status_.set(next_event_stamp(), StatusFile::kOvr0 + word, over[word]);
    any_ovr = true;
  }
  if (any_ovr) status_.set(next_event_stamp(), StatusFile::kErr, 1u << kErrOverrange);
  last_strobe_ovr_ = any_ovr;

  if (shot_.active) {
    if (any_ovr) shot_.ovr = true;
    const Settings& s = shot_.settings;
    const int64_t n = int64_t(wall_) - int64_t(shot_.fire_wall) - s.start_delay - kDMin;
    if (n == shot_.next_n) {
      form_sample(n);
      shot_.next_n++;
      if (n == int64_t(s.rec_len) + roll_ - 1) finish_shot();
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

  for (size_t b = 0; b < shot_.beams.size(); b++) {
    BeamShot& beam = shot_.beams[b];
    beam.delay.load(static_cast<int>(n));
    int64_t sum = 0;
    uint32_t wsum = 0;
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
      wsum += w;
      if (tracing) {
        exact += dsp::interpolate_exact(phase, taps) *
                 dsp::weight_exact(beam.aperture, beam.apod[i], i, static_cast<int>(n));
      }
    }
    beam.fixed.push_back(dsp::beam_normalize(sum, static_cast<int>(s.norm_shift)));
    beam.wsum.push_back(wsum);
    if (tracing) beam.exact.push_back(exact * scale);
    // A clamp of beam b at the strobe in cycle t_s counts in t_s + b + 6.
    if (clamped) {
      beam.clamp = true;
      set_err_later(static_cast<int>(b) + 6, kErrClamp);
    }
    beam.delay.advance();
  }
}

// RECORDS AND GATE RESULTS
std::vector<int32_t> Model::chain_input(const BeamShot& beam, int norm_shift) const {
  std::vector<int32_t> input(beam.fixed.size());
  for (size_t k = 0; k < input.size(); k++) {
    input[k] = dsp::post_norm(beam.fixed[k], beam.wsum[k], norm_shift, beam.aperture.normalize);
  }
  return input;
}

void Model::finish_shot() {
  const Settings& s = shot_.settings;
  const int length = static_cast<int>(s.rec_len);
  const bool envelope_mode = s.mode & 1;
  const std::vector<uint32_t> gain = dsp::tcg_gain(s.tcg, length);

  for (int b = 0; b < config_.nbeam; b++) {
    const BeamShot& beam = shot_.beams[b];
    const std::vector<int32_t> input = chain_input(beam, static_cast<int>(s.norm_shift));
    const dsp::ChainOut chain = dsp::echo_chain(input, length, s.echo);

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
    const dsp::GateResult result = dsp::evaluate_gates(envelope, chain.magnitude, beam.gates, static_cast<int>(s.fit_span_log2));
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

    if (shot_.tracing && trace_depth_ > 0) keep_trace(beam, b, input);
  }

  if (shot_.sweep_last) sweep_end();
  after_shot();
}

// ABORT
void Model::abort_shot() {
  if (!shot_.active) return;
  if (timed_ && shot_.fire_timed) tx_hold_until_ = shot_.fire_cycle + kTxWindow;
  const Settings& s = shot_.settings;
  if (shot_.next_n > -roll_) {
    // Records that have started close with ABORT, and OVR and CLAMP clear. The abort follows
    // the last formed sample down the pipeline, so data beat j is written when sample r + R - 1
    // of its last record sample r was formed. The data beats stand for any content.
    const int64_t length = s.rec_len;
    const int64_t step = 4 * int64_t{s.decim};
    const size_t full = (s.rec_len + s.decim - 1) / s.decim;
    size_t beats = 0;
    while (4 * beats < full && std::min(step * int64_t(beats + 1), length) + roll_ - 2 < shot_.next_n) {
      beats++;
    }
    const size_t count = std::min(4 * beats, full);
    for (int b = 0; b < config_.nbeam; b++) {
      const BeamShot& beam = shot_.beams[b];
      const uint32_t user = uint32_t(beam.law) | uint32_t(b) << 10;
      for (size_t j = 0; j < beats; j++) {
        Beat beat;
        beat.user = user | (j == 0 ? 1u << 8 : 0u);
        rec_queue_[b].push_back(beat);
      }
      Beat closing;
      closing.data = uint64_t(count) | uint64_t{1} << 33 | uint64_t(shot_.entry & 0xFFFF) << 48;
      closing.user = user | 1u << 9;
      closing.last = true;
      rec_queue_[b].push_back(closing);

      for (int k = 0; k < kGateBeats; k++) {
        Beat beat;
        if (k == 0) {
          beat.data = uint64_t(beam.law) | uint64_t(b) << 8 | uint64_t(shot_.entry & 0xFFFF) << 16 |
                      uint64_t{1} << 33 | uint64_t(s.rec_len) << 48;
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

// A CMD.ABORT acted on in cycle x ends the shot only if its last formed sample comes from a strobe
// in x or later. Either way the sequencer is idle from x + 1.
void Model::settle_abort(int64_t cycle) {
  if (!abort_waiting_ || abort_cycle_ > cycle) return;
  abort_waiting_ = false;
  const bool timed = timed_;
  const int64_t key = event_key_;
  use_cycle(abort_cycle_);
  abort_shot();
  idle_after_abort(abort_cycle_);
  try_boundary();
  timed_ = timed;
  event_key_ = key;
}

// A late abort leaves the tail of the last shot's slots to complete, but the sequencer itself
// is idle from x + 1, so an arm from then on does not wait for t_last + NBEAM.
void Model::idle_after_abort(int64_t cycle) { idle_cycle_ = std::min(idle_cycle_, cycle + 1); }

void Model::abort() {
  settle_abort(kKeyEnd);
  // A CMD.ABORT already passed through axi_write ends the shot; the same event is not taken twice.
  if (abort_by_command_) return;
  // With the last strobe in cycle t, the watchdog fires in w = t + WDOG + 1 and counts in w + 1.
  if (strobes_timed_) {
    use_cycle(last_strobe_cycle_ + int64_t{wdog_} + 2);
  } else {
    use_untimed();
  }
  abort_shot();
  if (strobes_timed_) idle_after_abort(last_strobe_cycle_ + int64_t{wdog_} + 1);
  set_err(kErrWdog);
  raise_irq(kIrqAbortEnd);
  set_armed(false);
  arm_deferred_ = false;
  arm_waiting_ = false;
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
