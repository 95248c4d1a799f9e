#include <algorithm>
#include <sstream>

#include "npa_tfm_cycle.h"

namespace npa_tfm {

namespace {

constexpr uint32_t kCounterMax = 0xFFFFFFFFu;
constexpr int kTrigOutCycles = 16;
constexpr int kTrigSyncCycles = 3;
constexpr int kStatusPhaseShift = 1;
constexpr int kGroupPixels = 4;

int log2_of(int value) {
  int bits = 0;
  while ((1 << bits) < value) ++bits;
  return bits;
}

uint32_t byte_mask(uint32_t strb) {
  uint32_t mask = 0;
  for (int b = 0; b < 4; ++b) {
    if (strb & (1u << b)) mask |= 0xFFu << (8 * b);
  }
  return mask;
}

}  // namespace

// PIPELINE CONSTANTS
int d_setup(const Config& config) { return log2_of(config.nch) + 30; }

int t_cap(const Config& config) {
  return config.cps + 10 + log2_of((16 + config.cps - 1) / config.cps);
}

int t_proc(const Config& config) { return log2_of(config.nch) + 47; }

int t_proc_last(const Config& config) { return 3 * log2_of(config.nch) + 72; }

int row_cycles(const Config& config, const Settings& settings) {
  return std::max(settings.nx, settings.pitch_m * (config.nch - 1) + 1);
}

CycleModel::CycleModel(const Config& config) : config_(config), data_(config) {
  data_.enable_cycle_mode();
  reset();
}

// RESET
void CycleModel::reset() {
  data_.reset();
  cycle_ = 0;
  wall_ = 0;
  ctrl_ = 0;
  wdog_ = 4096;
  irq_enable_ = 0;
  err_ = 0;
  irq_status_ = 0;
  std::fill(std::begin(ovr_ch_), std::end(ovr_ch_), 0u);
  cnt_frames_ = 0;
  cnt_shots_ = 0;
  cnt_overrun_ = 0;
  cnt_dropped_ = 0;
  commit_pending_ = false;
  command_due_ = false;
  command_ = 0;
  held_arm_at_ = -1;
  arm_held_ = false;
  armed_ = false;
  in_frame_ = false;
  disarm_at_end_ = false;
  position_ = 0;
  shot_ = Shot{};
  zero_frame_at_ = -1;
  fire_from_ = -1;
  fire_to_ = -1;
  fire_element_ = -1;
  trig_to_ = -1;
  issuing_ = false;
  group_row_ = 0;
  group_column_ = 0;
  group_earliest_ = -1;
  row_start_ = -1;
  groups_issued_ = 0;
  timer_ = 0;
  timer_stopped_ = false;
  trig_level_ = false;
  ext_triggers_.clear();
  watchdog_at_ = -1;
  last_strobe_ = -1;
  writes_.clear();
  fifo_count_ = 0;
  closing_waiting_ = 0;
  out_empty_open_until_ = -1;
  early_end_at_ = -1;
  early_end_dropped_ = false;
}

// OUTPUTS
int CycleModel::fire_element() const {
  return cycle_ >= fire_from_ && cycle_ <= fire_to_ ? fire_element_ : -1;
}

bool CycleModel::trig_out() const { return cycle_ >= fire_from_ && cycle_ <= trig_to_; }

int CycleModel::phase() const {
  if (!shot_.open) return 0;
  if (shot_.fire < 0 || cycle_ <= shot_.fire) return 1;
  if (shot_.capture_end < 0 || cycle_ <= shot_.capture_end) return 2;
  return 3;
}

uint32_t CycleModel::status_word() const {
  const bool out_empty = fifo_count_ == 0 && closing_waiting_ == 0;
  return (armed_ ? kStatusArmed : 0) | static_cast<uint32_t>(phase()) << kStatusPhaseShift |
         (in_frame_ ? kStatusInFrame : 0) | (commit_pending_ ? kStatusCommitPending : 0) |
         (out_empty ? kStatusOutEmpty : 0) | static_cast<uint32_t>(position_ & 0xFF) << 16;
}

void CycleModel::read_register(uint32_t addr, ReadResult* result) {
  addr &= 0xFFC;
  result->known = 0xFFFFFFFFu;
  result->data = 0;
  result->resp = kRespOkay;
  switch (addr) {
    case kRegCtrl:
      result->data = ctrl_;
      return;
    case kRegStatus:
      result->data = status_word();
      if (cycle_ <= out_empty_open_until_) result->known &= ~kStatusOutEmpty;
      return;
    case kRegErr:
      result->data = err_;
      return;
    case kRegIrqStatus:
      result->data = irq_status_;
      return;
    case kRegIrqEnable:
      result->data = irq_enable_;
      return;
    case kRegOvrCh:
    case kRegOvrCh + 4:
    case kRegOvrCh + 8:
    case kRegOvrCh + 12:
      result->data = ovr_ch_[(addr - kRegOvrCh) / 4];
      return;
    case kRegCntFrames:
      result->data = cnt_frames_;
      return;
    case kRegCntShots:
      result->data = cnt_shots_;
      return;
    case kRegCntOverrun:
      result->data = cnt_overrun_;
      return;
    case kRegCntDropped:
      result->data = cnt_dropped_;
      return;
    case kRegWdog:
      result->data = wdog_;
      return;
    default:
      result->resp = data_.axi_read(addr, &result->data);
      return;
  }
}

// EVENTS
void CycleModel::set_error(uint32_t bits) {
  if (bits & ~err_ & ~err_events_) irq_events_ |= kIrqError;
  err_events_ |= bits;
}

// CREDIT GATE
// Beats in the FIFO and the closing slot, and the issued groups whose beats are
// not written yet. A beat written in this cycle is still in writes_.
int CycleModel::committed_beats() const {
  return static_cast<int>(fifo_count_ + closing_waiting_ + static_cast<int64_t>(writes_.size()));
}

bool CycleModel::group_due() const {
  return issuing_ && shot_.open && cycle_ >= group_earliest_ && committed_beats() < kOutFifoBeats;
}

int CycleModel::groups_left() const {
  if (!issuing_) return 0;
  return static_cast<int>(static_cast<int64_t>(frame_.nx) * frame_.nz / kGroupPixels - groups_issued_);
}

// The group's first pixel issues in this cycle and the other three follow.
void CycleModel::issue_group() {
  const int64_t k = cycle_;
  if (group_column_ == 0) row_start_ = k;
  const int64_t last_pixel = k + kGroupPixels - 1;
  writes_.push_back(last_pixel + t_proc_last(config_) - 1);
  ++groups_issued_;
  group_column_ += kGroupPixels;
  group_earliest_ = k + kGroupPixels;
  if (group_column_ < frame_.nx) return;

  // The next row's entries are formed during a pause, so its column 0 waits
  // only for the prefill that started with this row's column 0.
  group_column_ = 0;
  ++group_row_;
  group_earliest_ = std::max<int64_t>(group_earliest_,
                                      row_start_ + frame_.pitch_m * (config_.nch - 1) + 1);
  if (group_row_ < frame_.nz) return;
  issuing_ = false;
  shot_.end = last_pixel + t_proc_last(config_);
}

// COMMANDS
// ABORT wins over DISARM and DISARM over ARM.
void CycleModel::act_on_command(uint32_t command) {
  if (command & kCmdAbort) {
    acted_ = true;
    abort_now(false);
  } else if (command & kCmdDisarm) {
    acted_ = true;
    arm_held_ = false;
    held_arm_at_ = -1;
    if (in_frame_) {
      disarm_at_end_ = true;
    } else {
      armed_ = false;
    }
  } else if (command & kCmdArm) {
    // A held arm is acted on only in c + 1, so only that cycle ignores triggers.
    if (commit_pending_) {
      arm_held_ = true;
    } else {
      acted_ = true;
      arm_now();
    }
  }
}

void CycleModel::arm_now() {
  if (data_.active().tx_count == 0) {
    set_error(kErrArmRefused);
    return;
  }
  armed_now_ = true;
  armed_ = true;
  disarm_at_end_ = false;
  timer_ = data_.active().shot_period;
  timer_stopped_ = timer_ == 0;
}

void CycleModel::abort_now(bool watchdog) {
  const int64_t x = cycle_;
  if (watchdog) {
    set_error(kErrWdog);
  } else {
    irq_events_ |= kIrqAbortEnd;
  }
  arm_held_ = false;
  held_arm_at_ = -1;
  armed_ = false;
  disarm_at_end_ = false;
  fire_to_ = std::min(fire_to_, x);
  trig_to_ = std::min(trig_to_, x);
  watchdog_at_ = -1;
  if (!in_frame_) return;

  if (zero_frame_at_ >= 0) {
    zero_frame_at_ = -1;
    in_frame_ = false;
    return;
  }

  // A frame whose last beat is written by x is complete and ends as usual.
  if (shot_.open && shot_.last && shot_.end >= 0 && x >= shot_.end - 1) return;

  // Beats written up to x stay, and the groups behind them leave the count.
  int64_t written = 0;
  if (shot_.open && shot_.last) {
    int64_t later = 0;
    for (int64_t write : writes_) later += write > x ? 1 : 0;
    written = groups_issued_ - later;
    writes_.erase(std::remove_if(writes_.begin(), writes_.end(), [x](int64_t w) { return w > x; }),
                  writes_.end());
  }
  issuing_ = false;
  early_end_at_ = x + 2;
  early_end_dropped_ = written == 0;
  if (written == 0) {
    data_.end_frame_early(0);
  } else {
    data_.end_frame_early(static_cast<size_t>(written));
    out_empty_open_until_ = x + 2;
  }
  shot_ = Shot{};
  in_frame_ = false;
  position_ = 0;
}

// SHOTS
void CycleModel::accept_trigger() {
  const int64_t t = cycle_;
  if (!in_frame_) {
    frame_ = data_.active();
    in_frame_ = true;
    position_ = 0;
    if (frame_.tx_count == 0) {
      zero_frame_at_ = t + 1;
      return;
    }
    data_.begin_frame();
  }
  shot_ = Shot{};
  shot_.open = true;
  shot_.t = t;
  shot_.position = position_;
  shot_.last = position_ == frame_.tx_count - 1;
  watchdog_at_ = wdog_ != 0 ? t + static_cast<int64_t>(wdog_) : -1;
}

// Called on the strobe of the last wall index that the capture needs.
void CycleModel::schedule_processing() {
  const int64_t processing = cycle_ + t_cap(config_);
  shot_.capture_end = processing - 1;
  shot_.first_pixel = std::max<int64_t>(
      processing, shot_.fire + d_setup(config_) + frame_.pitch_m * (config_.nch - 1) + 1);
  if (!shot_.last) {
    const int64_t row = row_cycles(config_, frame_);
    shot_.end = shot_.first_pixel + (frame_.nz - 1) * row + frame_.nx - 1 + t_proc(config_);
    return;
  }
  issuing_ = true;
  group_row_ = 0;
  group_column_ = 0;
  group_earliest_ = shot_.first_pixel;
  groups_issued_ = 0;
}

void CycleModel::end_shot() {
  const bool last = shot_.last;
  shot_ = Shot{};
  watchdog_at_ = -1;
  ++position_;
  if (!last) return;
  ++frame_events_;
  irq_events_ |= kIrqFrameEnd;
  in_frame_ = false;
  position_ = 0;
  if (!(ctrl_ & kCtrlContinuous) || disarm_at_end_) armed_ = false;
  disarm_at_end_ = false;
}

// ONE CYCLE
void CycleModel::step(const CycleInputs& in, ReadResult* read, int* write_resp) {
  const int64_t k = cycle_;
  err_events_ = 0;
  irq_events_ = 0;
  frame_events_ = 0;
  shot_events_ = 0;
  overrun_events_ = 0;
  dropped_events_ = 0;
  acted_ = false;
  armed_now_ = false;
  uint32_t ovr_events[4] = {0, 0, 0, 0};

  // State of this cycle, before any of its events
  const bool armed = armed_;
  const bool frame_in_progress = in_frame_;
  const bool shot_in_progress = shot_.open;
  const uint32_t period = data_.active().shot_period;

  if (in.read && read != nullptr) read_register(in.read_addr, read);

  // Commands acted on in this cycle
  if (command_due_) {
    command_due_ = false;
    act_on_command(command_);
  }
  if (held_arm_at_ == k) {
    held_arm_at_ = -1;
    acted_ = true;
    arm_now();
  }

  // Zero transmits in the settings of the frame
  if (zero_frame_at_ == k) {
    zero_frame_at_ = -1;
    set_error(kErrArmRefused);
    in_frame_ = false;
    armed_ = false;
    disarm_at_end_ = false;
  }

  // ADC strobe
  if (in.strobe) {
    if (last_strobe_ >= 0 && k - last_strobe_ < config_.cps) set_error(kErrStrobe);
    last_strobe_ = k;
    bool any = false;
    for (int c = 0; c < config_.nch; ++c) {
      if (in.ovr[c]) {
        ovr_events[c / 32] |= 1u << (c % 32);
        any = true;
      }
    }
    if (any) set_error(kErrOverrange);
    if (shot_.open && shot_.fire < 0 && k >= shot_.t + kSetupCycles + 1) {
      shot_.fire = k;
      shot_.fire_index = wall_;
      ++shot_events_;
      fire_element_ = tx_element(frame_, shot_.position);
      fire_from_ = k + kFireToStrobe;
      fire_to_ = k + kFireToStrobe + std::max(frame_.fire_width, 1) - 1;
      trig_to_ = (ctrl_ & kCtrlTrigOutEn) ? k + kFireToStrobe + kTrigOutCycles - 1 : -1;
      data_.begin_shot(shot_.position, wall_);
    }
    data_.strobe(in.adc, in.ovr);
    if (shot_.open && shot_.fire >= 0 && shot_.capture_end < 0 &&
        wall_ == shot_.fire_index + frame_.start + frame_.length - 1 + kHilbertDelay) {
      schedule_processing();
    }
    ++wall_;
    if (shot_.open) watchdog_at_ = wdog_ != 0 ? k + static_cast<int64_t>(wdog_) : -1;
  }

  // Strobe watchdog
  if (shot_.open && !in.strobe && watchdog_at_ == k && k != shot_.capture_end &&
      (shot_.capture_end < 0 || k < shot_.capture_end)) {
    acted_ = true;
    abort_now(true);
  }

  // Commit
  if (commit_pending_ && !frame_in_progress) {
    commit_pending_ = false;
    if (!data_.commit_shadow()) set_error(kErrCommitRefused);
    irq_events_ |= kIrqCommit;
    if (arm_held_) {
      arm_held_ = false;
      held_arm_at_ = k + 1;
    }
  }

  // Triggers
  // The timer keeps counting in the cycle of a disarm, whose triggers are
  // ignored, and an arm reloads it instead.
  bool trigger = false;
  if (armed && !armed_now_) {
    if (timer_stopped_) {
      if (period != 0) {
        trigger = !(ctrl_ & kCtrlTrigExt);
        timer_ = period;
        timer_stopped_ = false;
      }
    } else if (--timer_ == 0) {
      trigger = !(ctrl_ & kCtrlTrigExt);
      timer_ = period;
      timer_stopped_ = period == 0;
    }
  }
  if (in.trig && !trig_level_) ext_triggers_.push_back(k + kTrigSyncCycles);
  trig_level_ = in.trig;
  while (!ext_triggers_.empty() && ext_triggers_.front() <= k) {
    if (ext_triggers_.front() == k && (ctrl_ & kCtrlTrigExt)) trigger = true;
    ext_triggers_.pop_front();
  }
  if (trigger && !acted_) {
    if (shot_in_progress && shot_.open) {
      ++overrun_events_;
      irq_events_ |= kIrqOverrun;
    } else if (armed && !shot_.open && zero_frame_at_ < 0) {
      accept_trigger();
    }
  }

  // Pixel issue of the last transmit, on the count at the start of this cycle
  if (group_due()) issue_group();

  // End of a shot
  if (shot_.open && shot_.end == k) end_shot();

  // Outcome of a frame ended early
  if (early_end_at_ == k) {
    early_end_at_ = -1;
    if (early_end_dropped_) {
      ++dropped_events_;
      irq_events_ |= kIrqDrop;
    } else {
      ++frame_events_;
      irq_events_ |= kIrqFrameEnd;
      ++closing_waiting_;
    }
  }

  // Output FIFO
  while (!writes_.empty() && writes_.front() <= k) {
    writes_.pop_front();
    ++fifo_count_;
  }
  if (in.beat_taken) {
    if (in.closing_taken && closing_waiting_ > 0) {
      --closing_waiting_;
    } else if (fifo_count_ > 0) {
      --fifo_count_;
    }
  }

  // Register write
  uint32_t err_clear = 0;
  uint32_t irq_clear = 0;
  uint32_t ovr_clear[4] = {0, 0, 0, 0};
  bool clear_frames = false;
  bool clear_shots = false;
  bool clear_overrun = false;
  bool clear_dropped = false;
  int resp = kRespOkay;
  if (in.write) {
    const uint32_t addr = in.write_addr & 0xFFC;
    const uint32_t strb = in.write_strb & 0xF;
    const uint32_t mask = byte_mask(strb);
    const uint32_t data = in.write_data;
    switch (addr) {
      case kRegId:
      case kRegParam0:
      case kRegParam1:
      case kRegParam2:
      case kRegStatus:
        break;
      case kRegCtrl:
        ctrl_ = ((ctrl_ & ~mask) | (data & mask)) & 0x7;
        break;
      case kRegCmd:
        if (strb & 1) {
          if (data & kCmdCommit) commit_pending_ = true;
          if (data & (kCmdArm | kCmdDisarm | kCmdAbort)) {
            command_due_ = true;
            command_ = data & 0x7;
          }
        }
        break;
      case kRegErr:
        err_clear = data & mask & 0x1F;
        break;
      case kRegIrqStatus:
        irq_clear = data & mask & 0x3F;
        break;
      case kRegIrqEnable:
        irq_enable_ = ((irq_enable_ & ~mask) | (data & mask)) & 0x3F;
        break;
      case kRegOvrCh:
      case kRegOvrCh + 4:
      case kRegOvrCh + 8:
      case kRegOvrCh + 12:
        ovr_clear[(addr - kRegOvrCh) / 4] = data & mask;
        break;
      case kRegCntFrames:
        clear_frames = true;
        break;
      case kRegCntShots:
        clear_shots = true;
        break;
      case kRegCntOverrun:
        clear_overrun = true;
        break;
      case kRegCntDropped:
        clear_dropped = true;
        break;
      case kRegWdog:
        wdog_ = (wdog_ & ~mask) | (data & mask);
        break;
      default:
        resp = addr >= kRegTxList ? data_.axi_write(addr, data, strb) : kRespSlverr;
        break;
    }
  }
  if (write_resp != nullptr) *write_resp = resp;

  // Events win over a clearing write of the same cycle.
  err_ = (err_ & ~err_clear) | err_events_;
  irq_status_ = (irq_status_ & ~irq_clear) | irq_events_;
  for (int w = 0; w < 4; ++w) ovr_ch_[w] = (ovr_ch_[w] & ~ovr_clear[w]) | ovr_events[w];
  auto counter = [](uint32_t* value, bool clear, uint32_t events) {
    const uint64_t next = (clear ? 0 : uint64_t{*value}) + events;
    *value = next > kCounterMax ? kCounterMax : static_cast<uint32_t>(next);
  };
  counter(&cnt_frames_, clear_frames, frame_events_);
  counter(&cnt_shots_, clear_shots, shot_events_);
  counter(&cnt_overrun_, clear_overrun, overrun_events_);
  counter(&cnt_dropped_, clear_dropped, dropped_events_);
  ++cycle_;
}

}  // namespace npa_tfm
