#include "bench.h"

#include <cinttypes>
#include <cstdio>
#include <type_traits>

#include "Vnpa_top.h"
#include "verilated.h"

namespace npa_sim {

namespace {

constexpr int kTTx = 2;
constexpr int kTSetup = 64;
constexpr int kTxWindow = 4096;
constexpr uint64_t kAxiTimeout = 4000;
constexpr int kPrintLimit = 20;

// PACKED PORT ACCESS
template <typename T>
void put_bits(T& target, int lsb, int width, uint64_t value) {
  static_assert(std::is_integral<T>::value, "scalar port");
  const uint64_t mask = (width >= 64 ? ~0ull : ((1ull << width) - 1)) << lsb;
  target = static_cast<T>((uint64_t(target) & ~mask) | ((value << lsb) & mask));
}

template <std::size_t N>
void put_bits(VlWide<N>& target, int lsb, int width, uint64_t value) {
  for (int bit = 0; bit < width; bit++) {
    const int index = lsb + bit;
    const uint32_t mask = 1u << (index % 32);
    if ((value >> bit) & 1) {
      target[index / 32] |= mask;
    } else {
      target[index / 32] &= ~mask;
    }
  }
}

template <typename T>
int get_bit(const T& source, int bit) {
  return static_cast<int>((uint64_t(source) >> bit) & 1);
}

template <std::size_t N>
int get_bit(const VlWide<N>& source, int bit) {
  return static_cast<int>((source[bit / 32] >> (bit % 32)) & 1);
}

std::string hex64(uint64_t value) {
  char text[32];
  std::snprintf(text, sizeof text, "%016" PRIx64, value);
  return text;
}

}  // namespace

// CHECK COUNTS
void Checks::fail(const std::string& message) {
  failed_++;
  if (printed_ < kPrintLimit) {
    std::printf("FAIL %s\n", message.c_str());
  } else if (printed_ == kPrintLimit) {
    std::printf("FAIL (further failures are counted, not printed)\n");
  }
  printed_++;
}

// SET-UP
Bench::Bench(const BuildConfig& build, bool model_only, uint64_t seed, double ready_record, double ready_gate,
             EchoSynth* synth, Checks* checks)
    : build_(build),
      model_only_(model_only),
      synth_(synth),
      checks_(checks),
      model_([&] {
        npa::Config config;
        config.nch = build.nch;
        config.cps = build.cps;
        config.nbeam = build.nbeam;
        config.adc_w = build.adc_w;
        config.dly_depth = build.dly_depth;
        config.nlaw = build.nlaw;
        return config;
      }()),
      random_(seed ^ 0x5EEDBA5Eull),
      ready_record_(ready_record),
      ready_gate_(ready_gate) {
  adc_.assign(npa::kMaxChannels, 0);
  ovr_.assign(npa::kMaxChannels, 0);
  fire_last_.assign(build.nch, 0);
  fire_rise_.assign(build.nch, -1);
  fire_fall_.assign(build.nch, -1);
  fire_pulses_.assign(build.nch, 0);
  rec_seen_.resize(build.nbeam);
  gate_seen_.resize(build.nbeam);
  rec_open_.assign(build.nbeam, -1);
  rec_count_.assign(build.nbeam, 0);
  gate_open_.assign(build.nbeam, -1);
  gate_count_.assign(build.nbeam, 0);
  gate_beat_.assign(build.nbeam, 0);
  rec_compare_.assign(build.nbeam, 0);
  gate_compare_.assign(build.nbeam, 0);
  model_.set_trace_depth(1 << 20);
  if (!model_only_) {
    // Registers and memories start from random values, so nothing may lean on an initial state.
    context_ = std::make_unique<VerilatedContext>();
    context_->randReset(2);
    context_->randSeed(static_cast<int>(seed & 0x7FFFFFFF));
    context_->assertOn(true);
    // A failed assertion ends the run through the checks, so that the log tells
    // the cycle and shot. Simulation time counts clock cycles.
    context_->fatalOnError(false);
    top_ = std::make_unique<Vnpa_top>(context_.get(), "npa_top");
  }
}

Bench::~Bench() {
  if (top_) top_->final();
}

void Bench::reset() {
  model_.reset();
  if (!top_) return;
  // An assertion that fires around reset is told apart by phase, because the
  // cycle count starts only after reset.
  auto settle = [&](const std::string& phase) {
    top_->eval();
    if (context_->gotFinish() && !broken_) {
      checks_->fail("the design called $finish or $stop " + phase);
      broken_ = true;
    }
  };
  auto clock = [&](const std::string& phase) {
    top_->clk_i = 1;
    settle(phase);
    top_->clk_i = 0;
    settle(phase);
  };

  // The first evaluation only settles the random start state, so reset is
  // asserted after it: an edge on rst_ni is what resets the flops at once.
  top_->rst_ni = 1;
  top_->clk_i = 0;
  settle("while the random start state settled, before reset");
  top_->rst_ni = 0;
  top_->adc_strobe_i = 0;
  top_->trig_i = 0;
  top_->s_axil_awvalid_i = 0;
  top_->s_axil_wvalid_i = 0;
  top_->s_axil_bready_i = 0;
  top_->s_axil_arvalid_i = 0;
  top_->s_axil_rready_i = 0;
  top_->m_rec_tready_i = 0;
  top_->m_gate_tready_i = 0;
  settle("as rst_ni fell");
  for (int i = 0; i < 8; i++) clock("in reset cycle " + std::to_string(i));
  checks_->check(!top_->m_rec_tvalid_o && !top_->m_gate_tvalid_o && !top_->irq_o && !top_->trig_o &&
                     !top_->s_axil_awready_o && !top_->s_axil_wready_o && !top_->s_axil_arready_o,
                 "outputs not quiet during reset");
  top_->rst_ni = 1;
  // The internal reset ends on the second rising edge after rst_ni rises.
  for (int i = 0; i < 2; i++) clock("in cycle " + std::to_string(i) + " after rst_ni rose");
}

void Bench::start_strobes() {
  strobing_ = true;
  next_strobe_ = cycle_;
  synth_->start_strobes(cycle_);
}

// AXI
int Bench::write(uint32_t addr, uint32_t data, uint32_t strb) {
  if (model_only_) return model_.axi_write(addr, data, strb);
  axi_state_ = AxiState::kWrite;
  axi_addr_ = addr;
  axi_data_ = data;
  axi_strb_ = strb;
  aw_done_ = false;
  w_done_ = false;
  const uint64_t start = cycle_;
  while (axi_state_ != AxiState::kIdle) {
    tick();
    if (cycle_ - start > kAxiTimeout) {
      char text[96];
      std::snprintf(text, sizeof text, "AXI write to 0x%06x got no response in %" PRIu64 " cycles", addr, kAxiTimeout);
      checks_->fail(text);
      broken_ = true;
      axi_state_ = AxiState::kIdle;
      return -1;
    }
  }
  axi_cycles_ += cycle_ - start;
  const int expected = model_.axi_write(addr, data, strb);
  if (axi_resp_ != expected) {
    char text[128];
    std::snprintf(text, sizeof text, "AXI write 0x%06x data 0x%08x strb 0x%x: expected resp %d, seen %d", addr,
                  data, strb, expected, axi_resp_);
    checks_->fail(text);
  }
  return axi_resp_;
}

uint32_t Bench::read(uint32_t addr, bool compare) {
  uint32_t expected = 0;
  const int expected_resp = model_.axi_read(addr, &expected);
  if (model_only_) return expected;
  axi_state_ = AxiState::kRead;
  axi_addr_ = addr;
  const uint64_t start = cycle_;
  while (axi_state_ != AxiState::kIdle) {
    tick();
    if (cycle_ - start > kAxiTimeout) {
      char text[96];
      std::snprintf(text, sizeof text, "AXI read of 0x%06x got no data in %" PRIu64 " cycles", addr, kAxiTimeout);
      checks_->fail(text);
      broken_ = true;
      axi_state_ = AxiState::kIdle;
      return 0;
    }
  }
  axi_cycles_ += cycle_ - start;
  if (compare) {
    char text[128];
    std::snprintf(text, sizeof text, "AXI read 0x%06x: expected 0x%08x resp %d, seen 0x%08x resp %d", addr, expected,
                  expected_resp, axi_data_, axi_resp_);
    checks_->check(axi_data_ == expected && axi_resp_ == expected_resp, text);
  }
  return axi_data_;
}

bool Bench::poll_clear(uint32_t addr, uint32_t mask, uint64_t budget) {
  const uint64_t start = cycle_;
  while (cycle_ - start < budget && !broken_) {
    if ((read(addr, false) & mask) == 0) return true;
  }
  return false;
}

void Bench::drive_axi() {
  const bool writing = axi_state_ == AxiState::kWrite;
  top_->s_axil_awvalid_i = writing && !aw_done_;
  top_->s_axil_wvalid_i = writing && !w_done_;
  top_->s_axil_awaddr_i = axi_addr_;
  top_->s_axil_wdata_i = axi_data_;
  top_->s_axil_wstrb_i = axi_strb_;
  top_->s_axil_bready_i = axi_state_ == AxiState::kWriteResponse;
  top_->s_axil_arvalid_i = axi_state_ == AxiState::kRead;
  top_->s_axil_araddr_i = axi_addr_;
  top_->s_axil_rready_i = axi_state_ == AxiState::kReadData;
}

// CLOCK
bool Bench::draw_ready(double probability, int& stall) {
  if (stall > 0) {
    stall--;
    return false;
  }
  // Now and then a stall of up to 400 cycles, well inside what the FIFOs absorb.
  if (random_.uniform() < 1.0 / 4096) stall = static_cast<int>(random_.next() % 400);
  return random_.uniform() < probability;
}

void Bench::tick() {
  const bool strobe = strobing_ && cycle_ == next_strobe_;
  if (strobe) {
    synth_->sample(wall_, adc_.data(), ovr_.data());
    next_strobe_ += build_.cps;
  }

  if (top_) {
    if (strobe) {
      const uint64_t mask = (1ull << build_.adc_w) - 1;
      for (int ch = 0; ch < build_.nch; ch++) {
        put_bits(top_->adc_data_i, ch * build_.adc_w, build_.adc_w, uint64_t(int64_t(adc_[ch])) & mask);
        put_bits(top_->adc_ovr_i, ch, 1, uint64_t(ovr_[ch]));
      }
    }
    top_->adc_strobe_i = strobe;
    top_->m_rec_tready_i = draw_ready(ready_record_, stall_record_);
    top_->m_gate_tready_i = draw_ready(ready_gate_, stall_gate_);
    drive_axi();
    top_->clk_i = 0;
    top_->eval();
    observe();
  } else {
    emulate();
  }

  // The fire strobe reaches the model before the strobe of this cycle.
  if (strobe) {
    model_.strobe(adc_.data(), ovr_.data());
    last_strobe_cycle_ = cycle_;
    wall_++;
    if (model_only_ && pending_fire_ >= 0 && uint64_t(pending_fire_) == cycle_) {
      pending_fire_ = -1;
      on_fire_strobe(cycle_);
    }
  }
  if (fire_pending_ && cycle_ >= fire_cycle_ + kTTx + kTxWindow + 2) check_fires(false);

  if (top_) {
    context_->time(cycle_);
    top_->clk_i = 1;
    top_->eval();
    if (context_->gotFinish() && !broken_) {
      checks_->fail("the design called $finish or $stop in cycle " + std::to_string(cycle_) + ", after " +
                    std::to_string(shots_.size()) + " shots");
      broken_ = true;
    }
  }
  cycle_++;
}

void Bench::observe() {
  // TRIGGER OUT AND FIRE STROBES
  const bool trig = top_->trig_o;
  if (trig && !trig_last_) on_fire_strobe(cycle_ - kTTx);
  trig_last_ = trig;

  for (int ch = 0; ch < build_.nch; ch++) {
    const int level = get_bit(top_->fire_o, ch);
    if (level && !fire_last_[ch]) {
      if (!fire_pending_) {
        char text[96];
        std::snprintf(text, sizeof text, "cycle %" PRIu64 ": fire_o[%d] rose outside a shot", cycle_, ch);
        checks_->fail(text);
      } else {
        if (fire_pulses_[ch]++ == 0) fire_rise_[ch] = int64_t(cycle_);
        synth_->fire(ch, cycle_);
      }
    }
    if (!level && fire_last_[ch] && fire_pending_ && fire_fall_[ch] < 0) fire_fall_[ch] = int64_t(cycle_);
    fire_last_[ch] = static_cast<uint8_t>(level);
  }

  // STREAMS
  auto follow = [&](Held& held, bool valid, bool ready, uint64_t data, uint32_t user, bool last, const char* name) {
    if (held.valid && (!valid || data != held.data || user != held.user || last != held.last)) {
      char text[128];
      std::snprintf(text, sizeof text, "cycle %" PRIu64 ": %s beat withdrawn or changed before tready", cycle_, name);
      checks_->fail(text);
    }
    held.valid = valid && !ready;
    held.data = data;
    held.user = user;
    held.last = last;
  };
  const bool rec_valid = top_->m_rec_tvalid_o;
  const bool rec_ready = top_->m_rec_tready_i;
  follow(rec_held_, rec_valid, rec_ready, top_->m_rec_tdata_o, top_->m_rec_tuser_o, top_->m_rec_tlast_o, "record");
  if (rec_valid && rec_ready) {
    npa::Beat beat;
    beat.data = top_->m_rec_tdata_o;
    beat.user = top_->m_rec_tuser_o;
    beat.last = top_->m_rec_tlast_o;
    record_beat(beat);
  }
  const bool gate_valid = top_->m_gate_tvalid_o;
  const bool gate_ready = top_->m_gate_tready_i;
  follow(gate_held_, gate_valid, gate_ready, top_->m_gate_tdata_o, top_->m_gate_tuser_o, top_->m_gate_tlast_o,
         "gate");
  if (gate_valid && gate_ready) {
    npa::Beat beat;
    beat.data = top_->m_gate_tdata_o;
    beat.user = top_->m_gate_tuser_o;
    beat.last = top_->m_gate_tlast_o;
    gate_beat(beat);
  }
  compare_streams();

  // AXI HANDSHAKES
  switch (axi_state_) {
    case AxiState::kWrite:
      if (top_->s_axil_awvalid_i && top_->s_axil_awready_o) aw_done_ = true;
      if (top_->s_axil_wvalid_i && top_->s_axil_wready_o) w_done_ = true;
      if (aw_done_ && w_done_) axi_state_ = AxiState::kWriteResponse;
      break;
    case AxiState::kWriteResponse:
      if (top_->s_axil_bvalid_o) {
        axi_resp_ = top_->s_axil_bresp_o;
        axi_state_ = AxiState::kIdle;
      }
      break;
    case AxiState::kRead:
      if (top_->s_axil_arready_o) axi_state_ = AxiState::kReadData;
      break;
    case AxiState::kReadData:
      if (top_->s_axil_rvalid_o) {
        axi_data_ = top_->s_axil_rdata_o;
        axi_resp_ = top_->s_axil_rresp_o;
        axi_state_ = AxiState::kIdle;
      }
      break;
    default:
      break;
  }
  irq_ = top_->irq_o;
}

// MODEL-ONLY SEQUENCING
void Bench::arm_emulation(bool armed) {
  emulated_armed_ = armed;
  next_trigger_ = cycle_ + prf_period_;
}

void Bench::emulate() {
  if (emulated_armed_ && prf_period_ > 0 && cycle_ >= next_trigger_) {
    next_trigger_ += prf_period_;
    if (model_.armed() && !model_.shot_active() && pending_fire_ < 0) {
      // The shot fires on the first strobe at least T_SETUP + 1 cycles after the trigger.
      uint64_t fire = next_strobe_;
      while (fire < cycle_ + kTSetup + 1) fire += build_.cps;
      pending_fire_ = int64_t(fire);
    }
  }
  for (int b = 0; b < build_.nbeam; b++) {
    npa::Beat beat;
    while (model_.rec_pop(b, &beat)) record_beat(beat);
    while (model_.gate_pop(b, &beat)) gate_beat(beat);
  }
  uint32_t status = 0;
  uint32_t enable = 0;
  model_.axi_read(0x020, &status);
  model_.axi_read(0x024, &enable);
  irq_ = (status & enable) != 0;
}

// SHOTS AND FIRE STROBES
void Bench::on_fire_strobe(uint64_t fire_cycle) {
  if (fire_pending_) check_fires(false);
  if (!model_only_ && last_strobe_cycle_ != fire_cycle) {
    char text[128];
    std::snprintf(text, sizeof text, "cycle %" PRIu64 ": trig_o rose but no strobe came T_TX cycles earlier",
                  fire_cycle + kTTx);
    checks_->fail(text);
  }
  const uint64_t serial = model_.shots_fired();
  const int entry = model_.fire();
  if (entry < 0) {
    char text[128];
    std::snprintf(text, sizeof text, "cycle %" PRIu64 ": the block fired a shot that the model does not expect",
                  fire_cycle);
    checks_->fail(text);
    return;
  }
  Shot shot;
  shot.serial = serial;
  shot.entry = entry;
  shot.fire_cycle = fire_cycle;
  shot.fire_wall = wall_ - 1;
  shots_.push_back(shot);
  synth_->begin_shot(entry < static_cast<int>(sequence_.size()) ? sequence_[entry].firing : build_.nch);

  fire_pending_ = true;
  fire_cycle_ = fire_cycle;
  for (int ch = 0; ch < build_.nch; ch++) {
    fire_rise_[ch] = -1;
    fire_fall_[ch] = -1;
    fire_pulses_[ch] = 0;
  }
  if (model_only_) {
    for (int ch = 0; ch < build_.nch; ch++) {
      int start = 0;
      int width = 0;
      if (model_.fire_times(ch, &start, &width)) {
        fire_rise_[ch] = int64_t(fire_cycle + start);
        fire_fall_[ch] = int64_t(fire_cycle + start + width);
        fire_pulses_[ch] = 1;
        synth_->fire(ch, fire_cycle + start);
      }
    }
  }
}

void Bench::check_fires(bool final_check) {
  fire_pending_ = false;
  if (model_only_) return;
  int wrong = 0;
  char text[192] = "";
  for (int ch = 0; ch < build_.nch; ch++) {
    int start = 0;
    int width = 0;
    const bool expected = model_.fire_times(ch, &start, &width);
    bool good = true;
    if (expected) {
      good = fire_pulses_[ch] == 1 && fire_rise_[ch] == int64_t(fire_cycle_ + start) &&
             fire_fall_[ch] == fire_rise_[ch] + width;
    } else {
      good = fire_pulses_[ch] == 0;
    }
    if (!good && wrong++ == 0) {
      std::snprintf(text, sizeof text,
                    "shot fired in cycle %" PRIu64 ": fire_o[%d] expected %s start +%d width %d, seen %d pulses, "
                    "first rise +%" PRId64 ", fall +%" PRId64 "%s",
                    fire_cycle_, ch, expected ? "" : "no pulse,", start, width, fire_pulses_[ch],
                    fire_rise_[ch] - int64_t(fire_cycle_), fire_fall_[ch] - int64_t(fire_cycle_),
                    final_check ? " (run ended)" : "");
    }
  }
  if (wrong) {
    checks_->fail(std::string(text) + " (" + std::to_string(wrong) + " channels wrong)");
  } else {
    checks_->pass();
  }
}

// STREAM BEATS
void Bench::record_beat(const npa::Beat& beat) {
  const int beam = static_cast<int>((beat.user >> 10) & 7);
  if (beam >= build_.nbeam) {
    checks_->fail("record beat with BEAM " + std::to_string(beam) + " outside the build");
    return;
  }
  const bool start = (beat.user >> 8) & 1;
  if (rec_open_[beam] < 0) {
    if (!start) checks_->fail("record beat of beam " + std::to_string(beam) + " without START after a closing beat");
    Record record;
    record.beam = beam;
    record.shot = rec_count_[beam];
    record.user = beat.user;
    records_.push_back(record);
    rec_open_[beam] = static_cast<int>(records_.size()) - 1;
  } else if (start) {
    checks_->fail("record beat of beam " + std::to_string(beam) + " with START inside a record");
  }
  const int index = rec_open_[beam];
  Record& record = records_[index];
  if (beat.last) {
    record.closing = beat.data;
    rec_open_[beam] = -1;
    rec_count_[beam]++;
  } else {
    for (int lane = 0; lane < 4; lane++) record.samples.push_back(static_cast<uint16_t>(beat.data >> (16 * lane)));
  }
  if (!model_only_) {
    npa::Beat tagged = beat;
    tagged.user |= uint32_t(index) << 16;
    rec_seen_[beam].push_back(tagged);
  }
}

void Bench::gate_beat(const npa::Beat& beat) {
  const int beam = static_cast<int>((beat.user >> 10) & 7);
  if (beam >= build_.nbeam) {
    checks_->fail("gate beat with BEAM " + std::to_string(beam) + " outside the build");
    return;
  }
  if (gate_open_[beam] < 0) {
    if (!((beat.user >> 8) & 1)) checks_->fail("gate result of beam " + std::to_string(beam) + " without START");
    GateResult result;
    result.beam = beam;
    result.shot = gate_count_[beam];
    gates_.push_back(result);
    gate_open_[beam] = static_cast<int>(gates_.size()) - 1;
    gate_beat_[beam] = 0;
  }
  const int index = gate_open_[beam];
  GateResult& result = gates_[index];
  const int position = gate_beat_[beam]++;
  if (position < 8) {
    result.data[position] = beat.data;
    result.user[position] = beat.user;
  }
  if (beat.last || position >= 7) {
    if (!beat.last || position != 7) {
      checks_->fail("gate result of beam " + std::to_string(beam) + " with TLAST on beat " + std::to_string(position));
    }
    gate_open_[beam] = -1;
    gate_count_[beam]++;
  }
  if (!model_only_) {
    npa::Beat tagged = beat;
    tagged.user |= uint32_t(index) << 16;
    gate_seen_[beam].push_back(tagged);
  }
}

// A record or gate result counts as one check, passed when every beat matched the model.
void Bench::compare_streams() {
  for (int b = 0; b < build_.nbeam; b++) {
    npa::Beat expected;
    while (!rec_seen_[b].empty() && model_.rec_avail(b) > 0) {
      model_.rec_pop(b, &expected);
      const npa::Beat seen = rec_seen_[b].front();
      rec_seen_[b].pop_front();
      Record& record = records_[seen.user >> 16];
      const uint32_t user = seen.user & 0xFFFF;
      if (seen.data != expected.data || user != expected.user || seen.last != expected.last) {
        if (record.matched && mismatches_printed_++ < kPrintLimit) {
          std::printf("  record beam %d shot %d beat %zu: expected %s user 0x%04x last %d, seen %s user 0x%04x last %d\n",
                      b, record.shot, record.samples.size() / 4, hex64(expected.data).c_str(), expected.user,
                      expected.last, hex64(seen.data).c_str(), user, seen.last);
        }
        record.matched = false;
      }
      if (seen.last || expected.last) {
        checks_->check(record.matched, "record of beam " + std::to_string(b) + " shot " + std::to_string(record.shot) +
                                           " differs from the model");
      }
    }
    while (!gate_seen_[b].empty() && model_.gate_avail(b) > 0) {
      model_.gate_pop(b, &expected);
      const npa::Beat seen = gate_seen_[b].front();
      gate_seen_[b].pop_front();
      GateResult& result = gates_[seen.user >> 16];
      const uint32_t user = seen.user & 0xFFFF;
      if (seen.data != expected.data || user != expected.user || seen.last != expected.last) {
        if (result.matched && mismatches_printed_++ < kPrintLimit) {
          std::printf("  gate beam %d shot %d: expected %s user 0x%04x last %d, seen %s user 0x%04x last %d\n", b,
                      result.shot, hex64(expected.data).c_str(), expected.user, expected.last,
                      hex64(seen.data).c_str(), user, seen.last);
        }
        result.matched = false;
      }
      if (seen.last || expected.last) {
        checks_->check(result.matched, "gate result of beam " + std::to_string(b) + " shot " +
                                           std::to_string(result.shot) + " differs from the model");
      }
    }
  }
}

bool Bench::streams_idle() const {
  for (int b = 0; b < build_.nbeam; b++) {
    if (!rec_seen_[b].empty() || !gate_seen_[b].empty()) return false;
    if (model_.rec_avail(b) > 0 || model_.gate_avail(b) > 0) return false;
    if (rec_open_[b] >= 0 || gate_open_[b] >= 0) return false;
  }
  return !rec_held_.valid && !gate_held_.valid;
}

void Bench::finish() {
  if (fire_pending_) check_fires(true);
  for (int b = 0; b < build_.nbeam; b++) {
    if (!rec_seen_[b].empty()) {
      checks_->fail(std::to_string(rec_seen_[b].size()) + " record beats of beam " + std::to_string(b) +
                    " that the model does not predict");
    }
    if (model_.rec_avail(b) > 0) {
      checks_->fail(std::to_string(model_.rec_avail(b)) + " predicted record beats of beam " + std::to_string(b) +
                    " never came");
    }
    if (!gate_seen_[b].empty()) {
      checks_->fail(std::to_string(gate_seen_[b].size()) + " gate beats of beam " + std::to_string(b) +
                    " that the model does not predict");
    }
    if (model_.gate_avail(b) > 0) {
      checks_->fail(std::to_string(model_.gate_avail(b)) + " predicted gate beats of beam " + std::to_string(b) +
                    " never came");
    }
  }
}

}  // namespace npa_sim
