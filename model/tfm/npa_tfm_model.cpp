#include <sstream>
#include <stdexcept>

#include "npa_tfm_model.h"

namespace npa_tfm {

namespace {

constexpr int kRing = 128;
constexpr uint32_t kCounterMax = 0xFFFFFFFFu;

// Shadowed registers from 0x100, field masks in offset order
constexpr std::array<uint32_t, 16> kShadowMask = {
    0x00FFFFFF, 0x0000FFFF, 0x00001FFF, 0x00FFFFFF, 0x000001FF, 0x00001FFF, 0x00000007, 0x00FFFFFF,
    0x007FFFFF, 0x0000FFFF, 0x0000FFFF, 0x00000FFF, 0x0000001F, 0x000000FF, 0xFFFFFFFF, 0x0000000F};

int log2_of(int value) {
  int bits = 0;
  while ((1 << bits) < value) ++bits;
  return bits;
}

int32_t sign24(uint32_t word) {
  return static_cast<int32_t>(word << 8) >> 8;
}

uint32_t byte_mask(uint32_t strb) {
  uint32_t mask = 0;
  for (int b = 0; b < 4; ++b) {
    if (strb & (1u << b)) mask |= 0xFFu << (8 * b);
  }
  return mask;
}

bool closing_beat(const Beat& beat) {
  return beat.data == 0 && beat.user == kUserTruncated && beat.last;
}

bool same_beat(const Beat& a, const Beat& b) {
  return a.data == b.data && a.user == b.user && a.last == b.last;
}

}  // namespace

Model::Model(const Config& config) : config_(config) {
  const std::string problem = check_config(config);
  if (!problem.empty()) throw std::invalid_argument(problem);
  reset();
}

// RESET
void Model::reset() {
  shadow_ = reset_settings(config_);
  shadow_words_ = {};
  shadow_words_[0] = static_cast<uint32_t>(config_.nch) << 8 | 1u << 16;
  shadow_words_[2] = static_cast<uint32_t>(config_.ascan_depth);
  shadow_words_[4] = 16;
  shadow_words_[5] = 16;
  shadow_words_[6] = 1;
  shadow_words_[9] = 1024;
  shadow_words_[10] = 1024;
  shadow_words_[11] = 4095;
  shadow_words_[13] = 8;
  decode_shadow();
  active_ = shadow_;

  ctrl_ = 0;
  err_ = 0;
  irq_status_ = 0;
  irq_enable_ = 0;
  wdog_ = 4096;
  ovr_ch_.assign(4, 0);
  cnt_frames_ = 0;
  cnt_shots_ = 0;
  cnt_overrun_ = 0;
  cnt_dropped_ = 0;
  commit_pending_ = false;
  arm_pending_ = false;

  armed_ = false;
  in_frame_ = false;
  disarm_at_end_ = false;
  tx_position_ = 0;
  shot_open_ = false;
  trigger_pending_ = false;
  disarm_grace_ = -1;

  wall_ = 0;
  channels_.assign(config_.nch, ChannelState{});
  z_history_.assign(config_.nch, std::vector<int32_t>(kRing, 0));
  analytic_.assign(config_.nch, std::vector<Analytic>(kRing));
  ovr_history_.assign(kRing, 0);
  formed_ = -1;

  capture_ = Capture{};
  frames_.clear();
  stream_position_ = 0;
}

void Model::decode_shadow() {
  const auto& w = shadow_words_;
  shadow_.tx_first = static_cast<int>(w[0] & 0xFF);
  shadow_.tx_count = static_cast<int>(w[0] >> 8 & 0xFF);
  shadow_.tx_stride = static_cast<int>(w[0] >> 16 & 0xFF);
  shadow_.start = static_cast<int>(w[1]);
  shadow_.length = static_cast<int>(w[2]);
  shadow_.t0 = sign24(w[3]);
  shadow_.nx = static_cast<int>(w[4]);
  shadow_.nz = static_cast<int>(w[5]);
  shadow_.pitch_m = static_cast<int>(w[6]);
  shadow_.x_off = sign24(w[7]);
  shadow_.z0 = static_cast<int32_t>(w[8]);
  shadow_.dx = static_cast<int32_t>(w[9]);
  shadow_.dz = static_cast<int32_t>(w[10]);
  shadow_.aperture = static_cast<int32_t>(w[11]);
  shadow_.out_shift = static_cast<int>(w[12]);
  shadow_.fire_width = static_cast<int>(w[13]);
  shadow_.shot_period = w[14];
  shadow_.dc_shift = static_cast<int>(w[15]);
}

// EVENTS AND COUNTERS
void Model::set_error(uint32_t bits) {
  if (bits & ~err_) set_irq(kIrqError);
  err_ |= bits;
}

void Model::set_irq(uint32_t bits) { irq_status_ |= bits; }

void Model::count(uint32_t* counter) {
  if (*counter != kCounterMax) ++*counter;
}

// REGISTER PORT
int Model::axi_write(uint32_t addr, uint32_t data, uint32_t strb) {
  addr &= 0xFFC;
  strb &= 0xF;
  const uint32_t mask = byte_mask(strb);

  // Tables
  if (addr >= kRegRxWeight) {
    std::vector<int>* table = nullptr;
    uint32_t field = 0;
    uint32_t base = 0;
    int entries = config_.nch;
    if (addr < kRegTxWeight) {
      table = &shadow_.rx_weight;
      field = 0x3FF;
      base = kRegRxWeight;
    } else if (addr < kRegGainTrim) {
      table = &shadow_.tx_weight;
      field = 0x3FF;
      base = kRegTxWeight;
    } else if (addr < kRegHilbert) {
      table = &shadow_.gain_trim;
      field = 0xFFFF;
      base = kRegGainTrim;
    } else {
      field = 0xFFFF;
      base = kRegHilbert;
      entries = kHilbertTaps;
    }
    const uint32_t index = (addr - base) / 4;
    if (index >= static_cast<uint32_t>(entries) || strb != 0xF) return kRespSlverr;
    if (table != nullptr) {
      (*table)[index] = static_cast<int>(data & field);
    } else {
      shadow_.hilbert[index] = static_cast<int16_t>(data & field);
    }
    return kRespOkay;
  }

  // Shadowed settings
  if (addr >= kRegTxList && addr <= kRegDcShift) {
    const int index = static_cast<int>((addr - kRegTxList) / 4);
    uint32_t word = ((shadow_words_[index] & ~mask) | (data & mask)) & kShadowMask[index];
    if (addr == kRegFireWidth && word == 0) word = 1;
    shadow_words_[index] = word;
    decode_shadow();
    return kRespOkay;
  }

  switch (addr) {
    case kRegId:
    case kRegParam0:
    case kRegParam1:
    case kRegParam2:
    case kRegStatus:
      return kRespOkay;
    case kRegCtrl:
      ctrl_ = ((ctrl_ & ~mask) | (data & mask)) & 0x7;
      return kRespOkay;
    case kRegCmd:
      act_on_command(data & mask & 0xF);
      return kRespOkay;
    case kRegErr:
      err_ &= ~(data & mask & 0x1F);
      return kRespOkay;
    case kRegIrqStatus:
      irq_status_ &= ~(data & mask & 0x3F);
      return kRespOkay;
    case kRegIrqEnable:
      irq_enable_ = ((irq_enable_ & ~mask) | (data & mask)) & 0x3F;
      return kRespOkay;
    case kRegOvrCh:
    case kRegOvrCh + 4:
    case kRegOvrCh + 8:
    case kRegOvrCh + 12:
      ovr_ch_[(addr - kRegOvrCh) / 4] &= ~(data & mask);
      return kRespOkay;
    case kRegCntFrames:
      cnt_frames_ = 0;
      return kRespOkay;
    case kRegCntShots:
      cnt_shots_ = 0;
      return kRespOkay;
    case kRegCntOverrun:
      cnt_overrun_ = 0;
      return kRespOkay;
    case kRegCntDropped:
      cnt_dropped_ = 0;
      return kRespOkay;
    case kRegWdog:
      wdog_ = (wdog_ & ~mask) | (data & mask);
      return kRespOkay;
    default:
      return kRespSlverr;
  }
}

int Model::axi_read(uint32_t addr, uint32_t* data) {
  addr &= 0xFFC;
  *data = 0;

  // Tables
  if (addr >= kRegRxWeight) {
    if (addr < kRegTxWeight) {
      const uint32_t index = (addr - kRegRxWeight) / 4;
      if (index >= static_cast<uint32_t>(config_.nch)) return kRespSlverr;
      *data = static_cast<uint32_t>(shadow_.rx_weight[index]);
    } else if (addr < kRegGainTrim) {
      const uint32_t index = (addr - kRegTxWeight) / 4;
      if (index >= static_cast<uint32_t>(config_.nch)) return kRespSlverr;
      *data = static_cast<uint32_t>(shadow_.tx_weight[index]);
    } else if (addr < kRegHilbert) {
      const uint32_t index = (addr - kRegGainTrim) / 4;
      if (index >= static_cast<uint32_t>(config_.nch)) return kRespSlverr;
      *data = static_cast<uint32_t>(shadow_.gain_trim[index]);
    } else {
      const uint32_t index = (addr - kRegHilbert) / 4;
      if (index >= static_cast<uint32_t>(kHilbertTaps)) return kRespSlverr;
      *data = static_cast<uint32_t>(shadow_.hilbert[index]) & 0xFFFF;
    }
    return kRespOkay;
  }

  if (addr >= kRegTxList && addr <= kRegDcShift) {
    *data = shadow_words_[(addr - kRegTxList) / 4];
    return kRespOkay;
  }

  switch (addr) {
    case kRegId:
      *data = kId;
      return kRespOkay;
    case kRegParam0:
      *data = static_cast<uint32_t>(config_.nch | config_.cps << 8 | config_.adc_w << 12);
      return kRespOkay;
    case kRegParam1:
      *data = static_cast<uint32_t>(log2_of(config_.ascan_depth) | log2_of(config_.npix_max) << 8);
      return kRespOkay;
    case kRegParam2:
      *data = static_cast<uint32_t>(kHilbertDelay | kSetupCycles << 8);
      return kRespOkay;
    case kRegCtrl:
      *data = ctrl_;
      return kRespOkay;
    case kRegCmd:
      return kRespOkay;
    case kRegStatus:
      *data = (armed_ ? kStatusArmed : 0) | (in_frame_ ? kStatusInFrame : 0) |
              (commit_pending_ ? kStatusCommitPending : 0) |
              (beats_outstanding() == 0 ? kStatusOutEmpty : 0) |
              static_cast<uint32_t>(tx_position_ & 0xFF) << 16;
      return kRespOkay;
    case kRegErr:
      *data = err_;
      return kRespOkay;
    case kRegIrqStatus:
      *data = irq_status_;
      return kRespOkay;
    case kRegIrqEnable:
      *data = irq_enable_;
      return kRespOkay;
    case kRegOvrCh:
    case kRegOvrCh + 4:
    case kRegOvrCh + 8:
    case kRegOvrCh + 12:
      *data = ovr_ch_[(addr - kRegOvrCh) / 4];
      return kRespOkay;
    case kRegCntFrames:
      *data = cnt_frames_;
      return kRespOkay;
    case kRegCntShots:
      *data = cnt_shots_;
      return kRespOkay;
    case kRegCntOverrun:
      *data = cnt_overrun_;
      return kRespOkay;
    case kRegCntDropped:
      *data = cnt_dropped_;
      return kRespOkay;
    case kRegWdog:
      *data = wdog_;
      return kRespOkay;
    default:
      return kRespSlverr;
  }
}

// COMMANDS
// A commit is acted on first, so an arm in the same write waits for it. ABORT wins
// over DISARM and DISARM over ARM.
void Model::act_on_command(uint32_t command) {
  if (command & kCmdCommit) {
    commit_pending_ = true;
    if (!in_frame_) commit_now();
  }
  if (command & kCmdAbort) {
    disarm_grace_ = -1;
    cut_frame();
    armed_ = false;
    arm_pending_ = false;
    disarm_at_end_ = false;
    set_irq(kIrqAbortEnd);
    if (commit_pending_) commit_now();
  } else if (command & kCmdDisarm) {
    arm_pending_ = false;
    if (in_frame_) {
      disarm_at_end_ = true;
    } else {
      // A trigger accepted before the disarm starts a frame that the model sees
      // only at its fire, at most T_SETUP + CPS cycles later.
      if (armed_) disarm_grace_ = wall_ + (kSetupCycles + config_.cps) / config_.cps + 1;
      armed_ = false;
    }
  } else if (command & kCmdArm) {
    if (commit_pending_) {
      arm_pending_ = true;
    } else {
      arm_now();
    }
  }
}

void Model::commit_now() {
  commit_pending_ = false;
  if (check_grid(config_, shadow_).empty()) {
    active_ = shadow_;
  } else {
    set_error(kErrCommitRefused);
  }
  set_irq(kIrqCommit);
  if (arm_pending_) {
    arm_pending_ = false;
    arm_now();
  }
}

void Model::arm_now() {
  if (active_.tx_count == 0) {
    set_error(kErrArmRefused);
    return;
  }
  armed_ = true;
}

// ADC PORT
void Model::strobe(const int* adc, const int* ovr) {
  const int64_t wall = wall_;
  const size_t slot = static_cast<size_t>(wall & (kRing - 1));
  bool any_ovr = false;
  for (int c = 0; c < config_.nch; ++c) {
    z_history_[c][slot] = channel_sample(&channels_[c], adc[c], config_.adc_w, active_.dc_shift,
                                         active_.gain_trim[c]);
    if (ovr[c]) {
      ovr_ch_[c / 32] |= 1u << (c % 32);
      any_ovr = true;
    }
  }
  ovr_history_[slot] = any_ovr ? 1 : 0;
  if (any_ovr) set_error(kErrOverrange);
  ++wall_;
  if (wall >= kHilbertDelay) form_sample(wall - kHilbertDelay);
}

void Model::form_sample(int64_t wall) {
  std::array<int32_t, 2 * kHilbertDelay + 1> window{};
  const size_t slot = static_cast<size_t>(wall & (kRing - 1));
  for (int c = 0; c < config_.nch; ++c) {
    for (int k = -kHilbertDelay; k <= kHilbertDelay; ++k) {
      const int64_t index = wall + k;
      window[static_cast<size_t>(k + kHilbertDelay)] =
          index < 0 ? 0 : z_history_[c][static_cast<size_t>(index & (kRing - 1))];
    }
    Analytic& sample = analytic_[c][slot];
    sample.i = window[kHilbertDelay];
    sample.q = hilbert_q(window.data(), active_.hilbert);
  }
  formed_ = wall;

  if (!shot_open_) return;
  const Settings& settings = frames_.back().settings;
  const int64_t first = capture_.fire_index + settings.start;
  const int64_t n = wall - first;
  if (n < 0 || n >= settings.length) return;
  for (int c = 0; c < config_.nch; ++c) {
    capture_.samples[static_cast<size_t>(c) * settings.length + static_cast<size_t>(n)] = analytic_[c][slot];
  }
  if (ovr_history_[slot]) capture_.overrange = true;
  if (n == settings.length - 1) finish_shot();
}

// SHOTS AND FRAMES
Frame& Model::open_frame() {
  if (!in_frame_) {
    Frame frame;
    frame.number = frame_number_++;
    frame.settings = active_;
    frames_.push_back(frame);
    in_frame_ = true;
    tx_position_ = 0;
  }
  return frames_.back();
}

void Model::trigger_accepted() {
  if (!armed_) problems_.push_back("trigger accepted while disarmed");
  open_frame();
  trigger_pending_ = true;
}

void Model::trigger_lost() {
  count(&cnt_overrun_);
  set_irq(kIrqOverrun);
}

void Model::strobe_too_soon() { set_error(kErrStrobe); }

void Model::fire(int element, int64_t fire_index) {
  if (!armed_ && !in_frame_ && fire_index <= disarm_grace_) {
    armed_ = true;
    disarm_at_end_ = true;
  }
  disarm_grace_ = -1;
  if (!armed_) {
    std::ostringstream text;
    text << "fire of element " << element << " at wall index " << fire_index << " while disarmed";
    problems_.push_back(text.str());
    return;
  }
  if (shot_open_) {
    problems_.push_back("fire while the previous shot is still capturing");
    return;
  }
  trigger_pending_ = false;
  open_frame();
  begin_shot(tx_position_, fire_index);
  const int expected = tx_element(frames_.back().settings, tx_position_);
  if (element != expected) {
    std::ostringstream text;
    text << "transmit " << tx_position_ << " fired element " << element << ", expected " << expected;
    problems_.push_back(text.str());
  }
  count(&cnt_shots_);
}

void Model::begin_shot(int position, int64_t fire_index) {
  Frame& frame = frames_.back();
  tx_position_ = position;
  const Settings& settings = frame.settings;
  capture_ = Capture{};
  capture_.element = tx_element(settings, position);
  capture_.fire_index = fire_index;
  capture_.samples.assign(static_cast<size_t>(config_.nch) * settings.length, Analytic{});
  shot_open_ = true;

  // Samples formed before the fire was reported come from the rings.
  const int64_t first = fire_index + settings.start;
  const int64_t last = first + settings.length - 1;
  for (int64_t wall = first; wall <= formed_ && wall <= last && shot_open_; ++wall) {
    if (formed_ - wall >= kRing - 2 * kHilbertDelay) {
      problems_.push_back("fire reported too late for its first capture samples");
      continue;
    }
    const size_t slot = static_cast<size_t>(wall & (kRing - 1));
    const int64_t n = wall - first;
    for (int c = 0; c < config_.nch; ++c) {
      capture_.samples[static_cast<size_t>(c) * settings.length + static_cast<size_t>(n)] = analytic_[c][slot];
    }
    if (ovr_history_[slot]) capture_.overrange = true;
    if (wall == last) finish_shot();
  }
}

void Model::finish_shot() {
  Frame& frame = frames_.back();
  const ComplexImage terms = shot_terms(config_, frame.settings, capture_);
  if (tx_position_ == 0) {
    frame.sums = terms;
  } else {
    const int width = 16 + 2 * log2_of(config_.nch);
    const int64_t limit = int64_t{1} << (width - 1);
    for (size_t p = 0; p < terms.i.size(); ++p) {
      frame.sums.i[p] += terms.i[p];
      frame.sums.q[p] += terms.q[p];
      if (frame.sums.i[p] >= limit || frame.sums.i[p] < -limit || frame.sums.q[p] >= limit ||
          frame.sums.q[p] < -limit) {
        problems_.push_back("image sum beyond the image component width");
      }
    }
  }
  frame.overrange = frame.overrange || capture_.overrange;
  shot_open_ = false;
  ++tx_position_;
  if (tx_position_ < frame.settings.tx_count) return;
  close_frame();
}

bool Model::commit_shadow() {
  if (!check_grid(config_, shadow_).empty()) return false;
  active_ = shadow_;
  return true;
}

void Model::begin_frame() {
  in_frame_ = false;
  open_frame();
}

void Model::end_frame_early(size_t prefix) {
  shot_open_ = false;
  in_frame_ = false;
  tx_position_ = 0;
  if (frames_.empty()) return;
  if (prefix == 0) {
    ++frames_dropped_;
    frames_.pop_back();
    if (frames_.empty()) stream_position_ = 0;
    return;
  }
  frames_.back().cut = true;
  frames_.back().prefix = prefix;
}

void Model::close_frame() {
  Frame& frame = frames_.back();
  frame.pixels.resize(frame.sums.i.size());
  for (size_t p = 0; p < frame.pixels.size(); ++p) {
    frame.pixels[p] = output_pixel(frame.sums.i[p], frame.sums.q[p], frame.settings.out_shift);
  }
  frame.beats = frame_beats(frame.settings, frame.pixels, frame.overrange);
  frame.complete = true;
  in_frame_ = false;
  tx_position_ = 0;
  if (cycle_mode_) return;
  if (!(ctrl_ & kCtrlContinuous) || disarm_at_end_) armed_ = false;
  disarm_at_end_ = false;
  if (commit_pending_) commit_now();
}

// A frame in progress, or the newest one still leaving on the stream, ends early.
void Model::cut_frame() {
  if (in_frame_) {
    frames_.back().cut = true;
  } else if (!frames_.empty() && frames_.back().complete) {
    frames_.back().cut = true;
  }
  in_frame_ = false;
  shot_open_ = false;
  trigger_pending_ = false;
  tx_position_ = 0;
}

void Model::end_early(bool watchdog) {
  if (watchdog) set_error(kErrWdog);
  cut_frame();
  armed_ = false;
  arm_pending_ = false;
  disarm_at_end_ = false;
  if (commit_pending_) commit_now();
}

// IMAGE STREAM
void Model::resolve_front(bool dropped) {
  if (dropped) {
    count(&cnt_dropped_);
    ++frames_dropped_;
    set_irq(kIrqDrop);
  } else {
    count(&cnt_frames_);
    ++frames_closed_;
    set_irq(kIrqFrameEnd);
  }
  last_frame_ = frames_.front();
  frames_.pop_front();
  stream_position_ = 0;
}

BeatCheck Model::check_beat(const Beat& seen, Beat* expected, std::string* reason) {
  Beat closing;
  closing.user = kUserTruncated;
  closing.last = true;
  while (!frames_.empty()) {
    Frame& frame = frames_.front();
    const bool more = stream_position_ < frame.beats.size();
    if (!frame.cut) {
      if (!frame.complete) break;
      // A wrong beat still takes its place, so the beats after it stay aligned.
      *expected = frame.beats[stream_position_];
      const bool match = same_beat(seen, *expected);
      if (!match) {
        std::ostringstream text;
        text << "frame " << frame.number << " beat " << stream_position_;
        *reason = text.str();
      }
      if (++stream_position_ == frame.beats.size()) resolve_front(false);
      return match ? BeatCheck::kMatch : BeatCheck::kMismatch;
    }

    // A cut frame shows a prefix of its beats, then a closing beat, or nothing.
    if (frame.prefix != kAnyPrefix) {
      const bool closing_due = stream_position_ >= frame.prefix;
      *expected = closing_due ? closing : frame.beats[stream_position_];
      const bool match = same_beat(seen, *expected);
      if (!match) {
        std::ostringstream text;
        text << "cut frame " << frame.number << " beat " << stream_position_ << " of a prefix of "
             << frame.prefix;
        *reason = text.str();
      }
      if (closing_due) {
        resolve_front(false);
      } else {
        ++stream_position_;
      }
      return match ? BeatCheck::kMatch : BeatCheck::kMismatch;
    }
    if (closing_beat(seen) && stream_position_ > 0) {
      *expected = seen;
      resolve_front(false);
      return BeatCheck::kMatch;
    }
    if (frame.complete && more && same_beat(seen, frame.beats[stream_position_])) {
      *expected = seen;
      if (++stream_position_ == frame.beats.size()) resolve_front(false);
      return BeatCheck::kMatch;
    }
    if (stream_position_ == 0) {
      resolve_front(true);
      continue;
    }
    *expected = more ? frame.beats[stream_position_] : closing;
    std::ostringstream text;
    text << "cut frame " << frame.number << " beat " << stream_position_
         << ", expected the frame's next beat or a closing beat";
    *reason = text.str();
    return BeatCheck::kMismatch;
  }
  *expected = Beat{};
  *reason = "beat with no frame expected";
  return BeatCheck::kUnexpected;
}

bool Model::pop_beat(Beat* beat) {
  settle();
  if (frames_.empty() || !frames_.front().complete) return false;
  Frame& frame = frames_.front();
  *beat = frame.beats[stream_position_];
  if (++stream_position_ == frame.beats.size()) resolve_front(false);
  return true;
}

int Model::beats_outstanding() const {
  int outstanding = 0;
  bool front = true;
  for (const Frame& frame : frames_) {
    const size_t position = front ? stream_position_ : 0;
    front = false;
    if (frame.cut && frame.prefix != kAnyPrefix) {
      outstanding += static_cast<int>(frame.prefix + 1 - position);
    } else if (frame.cut) {
      if (position > 0) outstanding += 1;
    } else if (frame.complete) {
      outstanding += static_cast<int>(frame.beats.size() - position);
    }
  }
  return outstanding;
}

void Model::settle() {
  while (!frames_.empty() && frames_.front().cut && stream_position_ == 0) resolve_front(true);
}

}  // namespace npa_tfm
