#include "npa_txc_model.h"

#include <algorithm>
#include <stdexcept>

namespace npa_txc {

namespace {

constexpr uint32_t kCounterMax = 0xFFFFFFFFu;

enum Counter { kShots = 0, kOverrun = 1, kSweeps = 2, kSkipped = 3, kClipped = 4 };

bool power_of_two(int value) { return value > 0 && (value & (value - 1)) == 0; }

uint32_t byte_mask(uint32_t strb) {
  uint32_t mask = 0;
  for (int b = 0; b < 4; ++b) {
    if (strb & (1u << b)) mask |= 0xFFu << (8 * b);
  }
  return mask;
}

uint32_t merge(uint32_t old_value, uint32_t data, uint32_t mask, uint32_t field) {
  return ((old_value & ~mask) | (data & mask)) & field;
}

int32_t sign_extend(uint32_t value, int bits) {
  const uint32_t shift = 32u - static_cast<uint32_t>(bits);
  return static_cast<int32_t>(value << shift) >> shift;
}

uint32_t sweep_word(const Sweep& sweep) {
  return static_cast<uint32_t>(sweep.table) | static_cast<uint32_t>(sweep.banks) << 1 |
         static_cast<uint32_t>(sweep.seq_len) << 16;
}

Sweep sweep_of(uint32_t word) {
  Sweep sweep;
  sweep.table = static_cast<int>(word & 1);
  sweep.banks = static_cast<int>(word >> 1 & 3);
  sweep.seq_len = static_cast<int>(word >> 16 & 0x3FF);
  return sweep;
}

}  // namespace

int log2_of(int value) {
  int bits = 0;
  while ((1 << bits) < value) ++bits;
  return bits;
}

std::string check_config(const Config& config) {
  if (config.nch < 16 || config.nch > 128 || config.nch % 4 != 0) {
    return "NCH outside 16 to 128 or not a multiple of 4";
  }
  if (config.dac_w < 8 || config.dac_w > 14) return "DAC_W outside 8 to 14";
  if (!power_of_two(config.wave_depth) || config.wave_depth < 256 || config.wave_depth > 4096) {
    return "WAVE_DEPTH not a power of two from 256 to 4096";
  }
  if (!power_of_two(config.nwave) || config.nwave < 2 || config.nwave > 16) {
    return "NWAVE not a power of two from 2 to 16";
  }
  if (!power_of_two(config.nlaw) || config.nlaw < 32 || config.nlaw > 256) {
    return "NLAW not a power of two from 32 to 256";
  }
  if (config.cps < 2 || config.cps > 8) return "CLK_PER_SAMPLE outside 2 to 8";
  return "";
}

Model::Model(const Config& config) : config_(config) {
  const std::string problem = check_config(config);
  if (!problem.empty()) throw std::invalid_argument(problem);
  t_fetch_ = fetch_cycles(config_);
  wave_.assign(static_cast<size_t>(config_.nch), std::vector<int32_t>(config_.wave_depth, 0));
  laws_.assign(static_cast<size_t>(config_.nlaw * config_.nch), LawEntry{});
  for (auto& table : seq_) table.assign(static_cast<size_t>(2 * config_.nlaw), SeqEntry{});
  reset();
}

// RESET
void Model::reset() {
  shadow_ = Settings{};
  shadow_.descriptors.assign(static_cast<size_t>(config_.nwave), Descriptor{0, config_.wave_depth});
  active_ = shadow_;
  sweep_next_ = Sweep{};
  sweep_active_ = Sweep{};
  commit_pending_ = false;
  swap_pending_ = false;

  ctrl_ = 0;
  err_ = 0;
  irq_status_ = 0;
  irq_enable_ = 0;
  counters_ = {};
  law_addr_ = 0;
  seq_addr_ = 0;
  wave_addr_ = 0;
  law_stage_ = {};
  wave_stage_ = 0;
  write_pending_ = false;
  command_next_ = 0;
  event_err_ = 0;
  event_irq_ = 0;
  event_count_ = {};

  armed_ = false;
  position_ = 0;
  fetch_active_ = false;
  fetch_valid_ = false;
  fetch_issue_ = -1;
  fetch_resolve_ = false;
  next_ready_ = false;
  next_ = Entry{};
  held_ = false;
  shot_ = Shot{};
  timer_ = 0;
  timer_stopped_ = true;
  timer_reload_ = false;
  last_strobe_ = -1;
  trig_events_.clear();
  trig_q_ = false;

  out_.data.assign(static_cast<size_t>(config_.nch), 0);
  out_.en.assign(static_cast<size_t>(config_.nch), 0);
  out_.trig = false;
  out_.irq = false;
  quiet_ = true;
}

// STATE
bool Model::in_progress() const {
  return shot_.t >= 0 && cycle_ >= shot_.t + 1 && (shot_.end < 0 || cycle_ < shot_.end);
}

bool Model::fetch_busy() const {
  return fetch_active_ && cycle_ >= fetch_issue_ + 1 && cycle_ <= fetch_issue_ + t_fetch_ - 1;
}

Phase Model::phase() const {
  if (!in_progress()) return Phase::kIdle;
  if (cycle_ <= shot_.t + kSetup) return Phase::kSetup;
  if (shot_.fire < 0 || cycle_ < shot_.fire) return Phase::kWait;
  return Phase::kPlay;
}

uint32_t Model::status() const {
  uint32_t value = 0;
  if (armed_) value |= kStatusArmed;
  if (busy()) value |= kStatusBusy;
  // A fetch that ends in this cycle shows its entry ready in it, and a request
  // served in the previous cycle is pending in it.
  const bool fetch_ends = fetch_active_ && fetch_valid_ && fetched_.allowed && armed_ &&
                          cycle_ == fetch_issue_ + t_fetch_;
  if (next_ready_ || fetch_ends) value |= kStatusNextReady;
  if (held_) value |= kStatusHeld;
  if (commit_pending_ || (command_next_ & kCmdCommit)) value |= kStatusCommitPending;
  if (swap_pending_ || (command_next_ & kCmdSwap)) value |= kStatusSwapPending;
  value |= static_cast<uint32_t>(phase()) << kStatusPhaseLsb;
  value |= static_cast<uint32_t>(position_) << kStatusPosLsb;
  return value;
}

bool Model::bank_in_use(int bank) const {
  return (armed_ || busy()) && (sweep_active_.banks >> bank & 1) != 0;
}

bool Model::table_in_use(int table) const { return (armed_ || busy()) && sweep_active_.table == table; }

bool Model::descriptors_valid() const {
  for (const Descriptor& d : shadow_.descriptors) {
    if (d.length < 1 || d.length > config_.wave_depth) return false;
    if (4 * d.start_row + d.length > config_.wave_depth) return false;
  }
  return true;
}

int64_t Model::shot_min_period(int extent, int en_lead, int en_tail) const {
  return std::max<int64_t>(kSetup + kTx + en_lead + en_tail + extent + 3, kSetup + 1 + t_fetch_);
}

// REGISTER PORT
// The response is formed from the state of the serving cycle; the change
// itself is made at the end of that cycle.
int Model::axi_write(uint32_t addr, uint32_t data, uint32_t strb) {
  addr &= kAddrMask;
  strb &= 0xF;
  int resp = kRespOkay;
  if (addr == kRegLawData || addr == kRegSeqData || addr == kRegWaveData) {
    // A waveform access to an armed or busy block is flagged whatever its strobes.
    if (addr == kRegWaveData && (armed_ || busy())) {
      event_err_ |= kErrWave;
      return kRespSlverr;
    }
    if (strb != 0xF) return kRespSlverr;
    if (addr == kRegLawData) resp = law_access(false, 0, 0, nullptr);
    if (addr == kRegSeqData) resp = seq_access(false, 0, 0, nullptr);
    if (addr == kRegWaveData) resp = wave_access(false, data, strb, nullptr);
    if (resp != kRespOkay) return resp;
  } else {
    uint32_t unused = 0;
    const bool mapped = axi_read_mapped(addr, &unused);
    if (!mapped) return kRespSlverr;
  }
  write_pending_ = true;
  write_addr_ = addr;
  write_data_ = data;
  write_strb_ = strb;
  return resp;
}

bool Model::axi_read_mapped(uint32_t addr, uint32_t* data) {
  *data = 0;
  if (addr >= kRegDesc && addr < kRegDesc + 4u * static_cast<uint32_t>(config_.nwave)) {
    const Descriptor& d = shadow_.descriptors[(addr - kRegDesc) / 4];
    *data = static_cast<uint32_t>(d.length) | static_cast<uint32_t>(d.start_row) << 16;
    return true;
  }
  switch (addr) {
    case kRegId:
      *data = kId;
      return true;
    case kRegParam0:
      *data = static_cast<uint32_t>(config_.nch) | static_cast<uint32_t>(config_.cps) << 8 |
              static_cast<uint32_t>(config_.dac_w) << 12;
      return true;
    case kRegParam1:
      *data = static_cast<uint32_t>(log2_of(config_.wave_depth)) |
              static_cast<uint32_t>(log2_of(config_.nwave)) << 4 |
              static_cast<uint32_t>(log2_of(config_.nlaw)) << 8;
      return true;
    case kRegParam2:
      *data = static_cast<uint32_t>(kSetup) | static_cast<uint32_t>(kTx) << 8 |
              static_cast<uint32_t>(t_fetch_) << 16;
      return true;
    case kRegCtrl:
      *data = ctrl_;
      return true;
    case kRegCmd:
      return true;
    case kRegStatus:
      *data = status();
      return true;
    case kRegErr:
      *data = err_;
      return true;
    case kRegIrqStatus:
      *data = irq_status_;
      return true;
    case kRegIrqEnable:
      *data = irq_enable_;
      return true;
    case kRegCntShots:
    case kRegCntOverrun:
    case kRegCntSweeps:
    case kRegCntSkipped:
    case kRegCntClipped:
      *data = counters_[(addr - kRegCntShots) / 4];
      return true;
    case kRegSweepNext:
      *data = sweep_word(sweep_next_);
      return true;
    case kRegSweepActive:
      *data = sweep_word(sweep_active_);
      return true;
    case kRegPrfPeriod:
      *data = shadow_.prf_period;
      return true;
    case kRegAlign:
      *data = shadow_.align ? 1 : 0;
      return true;
    case kRegEnLead:
      *data = static_cast<uint32_t>(shadow_.en_lead);
      return true;
    case kRegEnTail:
      *data = static_cast<uint32_t>(shadow_.en_tail);
      return true;
    case kRegWdog:
      *data = shadow_.wdog;
      return true;
    case kRegLawAddr:
      *data = law_addr_;
      return true;
    case kRegSeqAddr:
      *data = seq_addr_;
      return true;
    case kRegWaveAddr:
      *data = wave_addr_;
      return true;
    case kRegLawData:
    case kRegSeqData:
    case kRegWaveData:
      return true;
    default:
      return false;
  }
}

int Model::axi_read(uint32_t addr, uint32_t* data) {
  addr &= kAddrMask;
  *data = 0;
  int resp = kRespOkay;
  if (addr == kRegLawData) {
    resp = law_access(true, 0, 0, data);
  } else if (addr == kRegSeqData) {
    resp = seq_access(true, 0, 0, data);
  } else if (addr == kRegWaveData) {
    resp = wave_access(true, 0, 0, data);
  } else if (!axi_read_mapped(addr, data)) {
    resp = kRespSlverr;
  }
  if (resp != kRespOkay) *data = 0;
  return resp;
}

// Checks one data port access; a read is carried out here, a write is only checked.
int Model::law_access(bool read, uint32_t data, uint32_t strb, uint32_t* read_data) {
  (void)data;
  (void)strb;
  const int element = static_cast<int>(law_addr_ & 0x7F);
  const int law = static_cast<int>(law_addr_ >> 8 & 0xFF);
  if (element >= config_.nch) return kRespSlverr;
  if (bank_in_use(law >> (law_bits() - 1))) return kRespSlverr;
  if (read) {
    const LawEntry& entry = laws_[static_cast<size_t>(law * config_.nch + element)];
    *read_data = static_cast<uint32_t>(entry.wave) << 27 |
                 (static_cast<uint32_t>(entry.weight) & 0x7FF) << 16 |
                 static_cast<uint32_t>(entry.delay);
    advance_law();
  }
  return kRespOkay;
}

int Model::seq_access(bool read, uint32_t data, uint32_t strb, uint32_t* read_data) {
  (void)data;
  (void)strb;
  const int table = static_cast<int>(seq_addr_ >> 16 & 1);
  const int entry = static_cast<int>(seq_addr_ & 0x1FF);
  if (table_in_use(table)) return kRespSlverr;
  if (read) {
    const SeqEntry& e = seq_[static_cast<size_t>(table)][static_cast<size_t>(entry)];
    *read_data = static_cast<uint32_t>(e.law) | static_cast<uint32_t>(e.select) << 8;
    advance_seq();
  }
  return kRespOkay;
}

int Model::wave_access(bool read, uint32_t data, uint32_t strb, uint32_t* read_data) {
  (void)data;
  (void)strb;
  const int element = static_cast<int>(wave_addr_ >> 16 & 0x7F);
  const bool broadcast = (wave_addr_ & kWaveBroadcast) != 0;
  if (armed_ || busy()) {
    event_err_ |= kErrWave;
    return kRespSlverr;
  }
  if (element >= config_.nch && !broadcast) return kRespSlverr;
  if (read) {
    if (broadcast) return kRespSlverr;
    const int word = static_cast<int>(wave_addr_ & 0x7FF);
    const auto& memory = wave_[static_cast<size_t>(element)];
    *read_data = (static_cast<uint32_t>(memory[static_cast<size_t>(2 * word)]) & 0xFFFF) |
                 static_cast<uint32_t>(memory[static_cast<size_t>(2 * word + 1)]) << 16;
    advance_wave();
  }
  return kRespOkay;
}

void Model::advance_law() {
  int element = static_cast<int>(law_addr_ & 0x7F);
  int law = static_cast<int>(law_addr_ >> 8 & 0xFF);
  if (++element >= config_.nch) {
    element = 0;
    law = (law + 1) % config_.nlaw;
  }
  law_addr_ = static_cast<uint32_t>(element) | static_cast<uint32_t>(law) << 8;
}

void Model::advance_seq() {
  const uint32_t entry = ((seq_addr_ & 0x1FF) + 1) % static_cast<uint32_t>(2 * config_.nlaw);
  seq_addr_ = (seq_addr_ & ~0x1FFu) | entry;
}

void Model::advance_wave() {
  const uint32_t word = ((wave_addr_ & 0x7FF) + 1) % static_cast<uint32_t>(config_.wave_depth / 2);
  wave_addr_ = (wave_addr_ & ~0x7FFu) | word;
}

// The write served in this cycle, at its end
void Model::apply_write() {
  if (!write_pending_) return;
  write_pending_ = false;
  const uint32_t addr = write_addr_;
  const uint32_t data = write_data_;
  const uint32_t mask = byte_mask(write_strb_);
  if (addr >= kRegDesc && addr < kRegDesc + 4u * static_cast<uint32_t>(config_.nwave)) {
    Descriptor& d = shadow_.descriptors[(addr - kRegDesc) / 4];
    const uint32_t word = merge(static_cast<uint32_t>(d.length) | static_cast<uint32_t>(d.start_row) << 16,
                                data, mask, kDescMask);
    d.length = static_cast<int>(word & 0x1FFF);
    d.start_row = static_cast<int>(word >> 16 & 0x3FF);
    return;
  }
  switch (addr) {
    case kRegCtrl:
      ctrl_ = merge(ctrl_, data, mask, kCtrlMask);
      break;
    case kRegCmd:
      if (write_strb_ & 1) command_next_ = data & 0x1F;
      break;
    case kRegErr:
      err_ &= ~(data & mask);
      break;
    case kRegIrqStatus:
      irq_status_ &= ~(data & mask);
      break;
    case kRegIrqEnable:
      irq_enable_ = merge(irq_enable_, data, mask, kIrqMask);
      break;
    case kRegCntShots:
    case kRegCntOverrun:
    case kRegCntSweeps:
    case kRegCntSkipped:
    case kRegCntClipped:
      counters_[(addr - kRegCntShots) / 4] = 0;
      break;
    case kRegSweepNext:
      sweep_next_ = sweep_of(merge(sweep_word(sweep_next_), data, mask, kSweepMask));
      break;
    case kRegPrfPeriod:
      shadow_.prf_period = merge(shadow_.prf_period, data, mask, 0xFFFFFFFFu);
      break;
    case kRegAlign:
      shadow_.align = merge(shadow_.align ? 1 : 0, data, mask, 1) != 0;
      break;
    case kRegEnLead:
      shadow_.en_lead = static_cast<int>(merge(static_cast<uint32_t>(shadow_.en_lead), data, mask, 0x3F));
      break;
    case kRegEnTail:
      shadow_.en_tail = static_cast<int>(merge(static_cast<uint32_t>(shadow_.en_tail), data, mask, 0x3F));
      break;
    case kRegWdog:
      shadow_.wdog = merge(shadow_.wdog, data, mask, 0xFFFFFFFFu);
      break;
    case kRegLawAddr: {
      const uint32_t law_mask = static_cast<uint32_t>(config_.nlaw - 1) << 8;
      law_addr_ = merge(law_addr_, data, mask, 0x7Fu | law_mask);
      break;
    }
    case kRegSeqAddr: {
      const uint32_t entry_mask = static_cast<uint32_t>(2 * config_.nlaw - 1);
      seq_addr_ = merge(seq_addr_, data, mask, entry_mask | 1u << 16);
      break;
    }
    case kRegWaveAddr: {
      const uint32_t word_mask = static_cast<uint32_t>(config_.wave_depth / 2 - 1);
      wave_addr_ = merge(wave_addr_, data, mask, word_mask | 0x7Fu << 16 | kWaveBroadcast);
      break;
    }
    case kRegLawData: {
      const int element = static_cast<int>(law_addr_ & 0x7F);
      const int law = static_cast<int>(law_addr_ >> 8 & 0xFF);
      LawEntry& slot = law_stage_[static_cast<size_t>(element % 4)];
      slot.delay = static_cast<int>(data & 0xFFFF);
      slot.weight = sign_extend(data >> 16 & 0x7FF, 11);
      slot.wave = static_cast<int>(data >> 27 & 0xF);
      if (element % 4 == 3) {
        for (int j = 0; j < 4; ++j) {
          laws_[static_cast<size_t>(law * config_.nch + element - 3 + j)] = law_stage_[static_cast<size_t>(j)];
        }
      }
      advance_law();
      break;
    }
    case kRegSeqData: {
      const int table = static_cast<int>(seq_addr_ >> 16 & 1);
      const int entry = static_cast<int>(seq_addr_ & 0x1FF);
      SeqEntry& e = seq_[static_cast<size_t>(table)][static_cast<size_t>(entry)];
      e.law = static_cast<int>(data & 0xFF) & (config_.nlaw - 1);
      e.select = static_cast<int>(data >> 8 & 0xF);
      advance_seq();
      break;
    }
    case kRegWaveData: {
      const int word = static_cast<int>(wave_addr_ & 0x7FF);
      if (word % 2 == 0) {
        wave_stage_ = data;
      } else {
        const int row = word / 2;
        const uint32_t halves[4] = {wave_stage_ & 0xFFFF, wave_stage_ >> 16, data & 0xFFFF, data >> 16};
        const bool broadcast = (wave_addr_ & kWaveBroadcast) != 0;
        const int element = static_cast<int>(wave_addr_ >> 16 & 0x7F);
        for (int e = 0; e < config_.nch; ++e) {
          if (!broadcast && e != element) continue;
          for (int j = 0; j < 4; ++j) {
            wave_[static_cast<size_t>(e)][static_cast<size_t>(4 * row + j)] =
                sign_extend(halves[j] & ((1u << config_.dac_w) - 1), config_.dac_w);
          }
        }
      }
      advance_wave();
      break;
    }
    default:
      break;
  }
}

// EVENTS
// Recorded after the write of the cycle, so an event wins over a clear.
void Model::commit_events(uint32_t err_before) {
  if (event_err_ & ~err_before) event_irq_ |= kIrqError;
  err_ |= event_err_;
  irq_status_ |= event_irq_;
  for (size_t n = 0; n < counters_.size(); ++n) {
    const uint64_t sum = uint64_t{counters_[n]} + event_count_[n];
    counters_[n] = sum > kCounterMax ? kCounterMax : static_cast<uint32_t>(sum);
  }
  event_err_ = 0;
  event_irq_ = 0;
  event_count_ = {};
}

// SEQUENCER
ElementWords Model::predict(int law, int select, int element) const {
  const LawEntry& entry = laws_[static_cast<size_t>(law * config_.nch + element)];
  const int index = (entry.wave ^ select) % config_.nwave;
  const Descriptor& d = active_.descriptors[static_cast<size_t>(index)];
  const auto& memory = wave_[static_cast<size_t>(element)];
  const auto first = memory.begin() + 4 * d.start_row;
  std::vector<int32_t> samples(first, first + d.length);
  return element_words(samples, entry.delay & 15, entry.weight, config_.dac_w);
}

void Model::issue_fetch(int position) {
  fetch_active_ = true;
  fetch_valid_ = true;
  fetch_issue_ = cycle_;
  fetch_position_ = position;
  fetch_resolve_ = true;
  position_ = position;
}

// The fetch reads the sequence entry, the law and the descriptors as they are
// at the end of its issue cycle.
void Model::resolve_fetch() {
  fetch_resolve_ = false;
  const SeqEntry& seq = seq_[static_cast<size_t>(sweep_active_.table)][static_cast<size_t>(fetch_position_)];
  Entry entry;
  entry.position = fetch_position_;
  entry.law = seq.law;
  entry.select = seq.select;
  entry.allowed = (sweep_active_.banks >> (seq.law >> (law_bits() - 1)) & 1) != 0;
  if (entry.allowed) {
    entry.delay_int.resize(static_cast<size_t>(config_.nch));
    entry.silent.resize(static_cast<size_t>(config_.nch));
    entry.words.resize(static_cast<size_t>(config_.nch));
    for (int e = 0; e < config_.nch; ++e) {
      const LawEntry& law = laws_[static_cast<size_t>(seq.law * config_.nch + e)];
      const size_t index = static_cast<size_t>(e);
      entry.silent[index] = law.weight == 0;
      entry.delay_int[index] = law.delay >> 4;
      if (law.weight == 0) continue;
      entry.words[index] = predict(seq.law, seq.select, e);
      const int length = static_cast<int>(entry.words[index].words.size()) - 3;
      entry.max_extent = std::max(entry.max_extent, entry.delay_int[index] + length);
    }
  }
  fetched_ = std::move(entry);
}

void Model::finish_fetch() {
  fetch_active_ = false;
  if (!fetch_valid_) return;
  fetch_valid_ = false;
  if (!fetched_.allowed) {
    error(kErrBank);
    event_count_[kSkipped]++;
    consume(fetched_.position);
    return;
  }
  next_ = fetched_;
  next_ready_ = true;
}

// An entry is fired, abandoned or skipped in this cycle.
void Model::consume(int position) {
  next_ready_ = false;
  if (!armed_ || stopping_) return;
  if (position + 1 >= sweep_active_.seq_len) {
    sweeps_done_++;
    event_count_[kSweeps]++;
    interrupt(kIrqSweepEnd);
    if (ctrl_ & kCtrlContinuous) {
      apply_requests(true);
      issue_fetch(0);
    } else {
      sweep_over_ = true;
      drop_run();
    }
    return;
  }
  issue_fetch(position + 1);
}

void Model::apply_requests(bool at_boundary) {
  (void)at_boundary;
  if (commit_pending_) {
    commit_pending_ = false;
    interrupt(kIrqCommit);
    if (descriptors_valid()) {
      active_ = shadow_;
    } else {
      error(kErrCommitRefused);
    }
  }
  if (swap_pending_) {
    swap_pending_ = false;
    interrupt(kIrqSwap);
    if (sweep_next_.seq_len >= 1 && sweep_next_.seq_len <= 2 * config_.nlaw && sweep_next_.banks != 0) {
      sweep_active_ = sweep_next_;
    } else {
      error(kErrSwapRefused);
    }
  }
}

// Ends the run: disarmed from the next cycle, nothing held or ready, position 0
void Model::drop_run() {
  armed_ = false;
  held_ = false;
  next_ready_ = false;
  fetch_valid_ = false;
  position_ = 0;
}

void Model::accept() {
  held_ = false;
  accepted_++;
  shot_ = Shot{};
  shot_.active = true;
  shot_.entry = next_;
  shot_.t = cycle_;
  latch_pending_ = true;
}

void Model::fire() {
  shot_.played = true;
  shots_fired_++;
  event_count_[kShots]++;
  int64_t last = shot_.fire;
  for (int e = 0; e < config_.nch; ++e) {
    const size_t index = static_cast<size_t>(e);
    if (shot_.entry.silent[index]) continue;
    const ElementWords& words = shot_.entry.words[index];
    const int64_t base = shot_.fire + kTx + shot_.en_lead + shot_.entry.delay_int[index];
    const int length = static_cast<int>(words.words.size()) - 3;
    last = std::max(last, base + length + 1 + shot_.en_tail);
    if (words.clipped) {
      const int64_t clip_cycle = base + words.first_clip - 1;
      if (shot_.first_clip < 0 || clip_cycle < shot_.first_clip) shot_.first_clip = clip_cycle;
    }
  }
  shot_.end = last + kEnd;
  consume(shot_.entry.position);
}

void Model::end_shot() {
  shot_.active = false;
  if (shot_.played && shot_.first_clip >= 0) {
    error(kErrClip);
    event_count_[kClipped]++;
  }
}

void Model::act_on_command(uint32_t command, bool was_armed, bool was_busy) {
  if (command & kCmdAbort) {
    if (shot_.active) {
      shot_.active = false;
      shot_.end = cycle_;
      if (!shot_.played) shot_.fire = -1;
      shot_.quiet_from = cycle_ + 1;
    }
    interrupt(kIrqAbortEnd);
    drop_run();
    return;
  }
  if (command & kCmdDisarm) {
    drop_run();
    return;
  }
  if (command & kCmdArm) {
    if (was_armed || was_busy) {
      error(kErrArmRefused);
      return;
    }
    armed_ = true;
    timer_reload_ = true;
    apply_requests(true);
    issue_fetch(0);
  }
}

void Model::step(bool strobe, bool trig_in) {
  const uint32_t command = command_next_;
  command_next_ = 0;
  const bool action_cycle = (command & (kCmdArm | kCmdDisarm | kCmdAbort)) != 0;
  stopping_ = (command & (kCmdDisarm | kCmdAbort)) != 0;
  const bool was_armed = armed_;
  const bool was_busy = busy();
  const uint32_t err_before = err_;
  sweep_over_ = false;
  if (command & kCmdCommit) commit_pending_ = true;
  if (command & kCmdSwap) swap_pending_ = true;

  // Strobe spacing
  if (strobe) {
    if (last_strobe_ >= 0 && cycle_ - last_strobe_ < config_.cps) error(kErrStrobe);
    last_strobe_ = cycle_;
  }

  // Trigger sources
  bool trigger = false;
  if (trig_in && !trig_q_) trig_events_.push_back(cycle_ + 3);
  trig_q_ = trig_in;
  while (!trig_events_.empty() && trig_events_.front() <= cycle_) {
    if (trig_events_.front() == cycle_ && (ctrl_ & kCtrlTrigExt)) trigger = true;
    trig_events_.pop_front();
  }
  if (armed_) {
    bool tick = false;
    if (timer_stopped_) {
      if (active_.prf_period != 0) tick = true;
    } else if (--timer_ == 0) {
      tick = true;
    }
    if (tick) {
      timer_reload_ = true;
      if ((ctrl_ & kCtrlTrigExt) == 0) trigger = true;
    }
  }

  // Fetch
  if (fetch_active_ && cycle_ == fetch_issue_ + t_fetch_) finish_fetch();

  // Shot
  if (shot_.active) {
    if (shot_.fire < 0) {
      const int64_t wait_from = shot_.t + kSetup;
      if (cycle_ >= wait_from) {
        if (shot_.align && shot_.wdog != 0 && cycle_ == wait_from + shot_.wdog) {
          error(kErrWdog);
          shot_.active = false;
          shot_.end = cycle_;
          consume(shot_.entry.position);
        } else if (strobe) {
          shot_.fire = cycle_ + 1;
        }
      }
    } else if (cycle_ == shot_.fire) {
      fire();
    }
    if (shot_.active && shot_.end >= 0 && cycle_ == shot_.end) end_shot();
  }

  // Commands acted on in this cycle
  act_on_command(command, was_armed, was_busy);

  // Triggers
  const bool shot_on = in_progress();
  if (trigger && was_armed && !action_cycle) {
    if (shot_on) {
      overruns_++;
      event_count_[kOverrun]++;
      interrupt(kIrqOverrun);
    } else if (!sweep_over_) {
      held_ = true;
    }
  }
  if (held_ && !shot_on && next_ready_ && armed_) accept();

  // Requests that wait for an idle block
  if ((commit_pending_ || swap_pending_) && !was_armed && !(shot_on || fetch_busy())) {
    apply_requests(false);
  }

  if (timer_reload_) {
    timer_reload_ = false;
    timer_ = active_.prf_period;
    timer_stopped_ = timer_ == 0;
  }
  apply_write();
  if (fetch_resolve_) resolve_fetch();
  if (latch_pending_) {
    latch_pending_ = false;
    shot_.align = active_.align;
    shot_.en_lead = active_.en_lead;
    shot_.en_tail = active_.en_tail;
    shot_.wdog = active_.wdog;
    if (!shot_.align) shot_.fire = shot_.t + kSetup + 1;
  }
  commit_events(err_before);

  cycle_++;
  compute_outputs();
}

void Model::compute_outputs() {
  out_.trig = shot_.active && !shot_.played && shot_.fire == cycle_;
  out_.irq = (irq_status_ & irq_enable_) != 0;
  const bool playing = shot_.played && cycle_ < (shot_.quiet_from >= 0 ? shot_.quiet_from : shot_.end);
  if (!playing) {
    if (!quiet_) {
      std::fill(out_.data.begin(), out_.data.end(), 0);
      std::fill(out_.en.begin(), out_.en.end(), 0);
      quiet_ = true;
    }
    return;
  }
  quiet_ = true;
  for (int e = 0; e < config_.nch; ++e) {
    const size_t index = static_cast<size_t>(e);
    int32_t word = 0;
    uint8_t en = 0;
    if (!shot_.entry.silent[index]) {
      const ElementWords& words = shot_.entry.words[index];
      const int64_t base = shot_.fire + kTx + shot_.en_lead + shot_.entry.delay_int[index];
      const int64_t n = cycle_ - base;
      const int64_t count = static_cast<int64_t>(words.words.size());
      if (n >= -1 && n + 1 < count) word = words.words[static_cast<size_t>(n + 1)];
      en = cycle_ >= base - 1 - shot_.en_lead && n + 1 < count + shot_.en_tail;
    }
    out_.data[index] = word;
    out_.en[index] = en;
    if (word != 0 || en != 0) quiet_ = false;
  }
}

}  // namespace npa_txc
