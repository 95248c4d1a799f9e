#include "tfm_bench.h"

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <stdexcept>
#include <type_traits>

#include "Vnpa_tfm_top.h"
#include "verilated.h"

// PORT NAMES
// The top's port spelling is kept here alone.
#define P_AWADDR s_axil_awaddr_i
#define P_AWVALID s_axil_awvalid_i
#define P_AWREADY s_axil_awready_o
#define P_WDATA s_axil_wdata_i
#define P_WSTRB s_axil_wstrb_i
#define P_WVALID s_axil_wvalid_i
#define P_WREADY s_axil_wready_o
#define P_BRESP s_axil_bresp_o
#define P_BVALID s_axil_bvalid_o
#define P_BREADY s_axil_bready_i
#define P_ARADDR s_axil_araddr_i
#define P_ARVALID s_axil_arvalid_i
#define P_ARREADY s_axil_arready_o
#define P_RDATA s_axil_rdata_o
#define P_RRESP s_axil_rresp_o
#define P_RVALID s_axil_rvalid_o
#define P_RREADY s_axil_rready_i
#define P_TDATA m_img_tdata_o
#define P_TUSER m_img_tuser_o
#define P_TLAST m_img_tlast_o
#define P_TVALID m_img_tvalid_o
#define P_TREADY m_img_tready_i

namespace npa_tfm_sim {

namespace {

template <std::size_t N>
void put_bits(VlWide<N>& target, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; i++) {
    const int bit = lsb + i;
    const uint32_t mask = 1u << (bit % 32);
    if ((value >> i) & 1) {
      target[bit / 32] |= mask;
    } else {
      target[bit / 32] &= ~mask;
    }
  }
}

template <typename T, typename = std::enable_if_t<std::is_integral<T>::value>>
void put_bits(T& target, int lsb, int width, uint64_t value) {
  const uint64_t mask = (width >= 64 ? ~0ull : (1ull << width) - 1) << lsb;
  target = static_cast<T>((uint64_t(target) & ~mask) | ((value << lsb) & mask));
}

template <std::size_t N>
int get_bit(const VlWide<N>& source, int bit) {
  return (source[bit / 32] >> (bit % 32)) & 1;
}

template <typename T, typename = std::enable_if_t<std::is_integral<T>::value>>
int get_bit(const T& source, int bit) {
  return int((uint64_t(source) >> bit) & 1);
}

}  // namespace

RtlBench::RtlBench(const Build& build, uint64_t seed, double ready, npa_sim::EchoSynth* synth, Listener* listener)
    : build_(build),
      synth_(synth),
      listener_(listener),
      context_(new VerilatedContext),
      random_(seed ^ 0x5DEECE66Dull),
      ready_(ready),
      adc_(build.nch, 0),
      ovr_(build.nch, 0),
      fire_high_(build.nch, 0) {
  context_->randReset(2);
  context_->randSeed(int(seed & 0x7FFFFFFF));
  context_->fatalOnError(false);
  top_.reset(new Vnpa_tfm_top(context_.get()));
  top_->clk_i = 0;
  top_->rst_ni = 1;
  top_->adc_strobe_i = 0;
  top_->trig_i = 0;
  top_->P_AWVALID = 0;
  top_->P_WVALID = 0;
  top_->P_BREADY = 0;
  top_->P_ARVALID = 0;
  top_->P_RREADY = 0;
  top_->P_TREADY = 0;
  top_->eval();
}

RtlBench::~RtlBench() { top_->final(); }

void RtlBench::fault(const std::string& message) {
  char text[64];
  std::snprintf(text, sizeof text, "cycle %" PRIu64 ": ", cycle_);
  faults_.push_back(text + message);
}

// RESET
// Power comes up with the reset released for two cycles of random state, with
// the design's assertions off. Verilator acts on the first fall of rst_ni only
// once the model has been clocked, so a reset held from the first evaluation
// would reach the flops only at the first clock edge. While the internal reset
// holds, no port may offer or accept a transfer.
void RtlBench::reset() {
  context_->assertOn(false);
  for (int i = 0; i < 2; i++) {
    context_->time(2 * cycle_);
    top_->clk_i = 0;
    top_->eval();
    context_->time(2 * cycle_ + 1);
    top_->clk_i = 1;
    top_->eval();
    cycle_++;
  }
  context_->time(2 * cycle_);
  top_->clk_i = 0;
  top_->eval();
  context_->assertOn(true);
  top_->rst_ni = 0;
  for (int i = 0; i < 8; i++) {
    context_->time(2 * cycle_);
    top_->clk_i = 0;
    top_->eval();
    if (top_->P_AWREADY || top_->P_WREADY || top_->P_ARREADY || top_->P_BVALID || top_->P_RVALID ||
        top_->P_TVALID || top_->irq_o || top_->trig_o) {
      fault("a port is active while reset is asserted");
    }
    for (int ch = 0; ch < build_.nch; ch++) {
      if (get_bit(top_->fire_o, ch)) fault("fire_o is high while reset is asserted");
    }
    context_->time(2 * cycle_ + 1);
    top_->clk_i = 1;
    top_->eval();
    stopped();
    cycle_++;
  }
  context_->time(2 * cycle_);
  top_->clk_i = 0;
  top_->rst_ni = 1;
  top_->eval();
  for (int i = 0; i < 2; i++) tick();
}

void RtlBench::start_strobes() {
  strobing_ = true;
  first_strobe_ = cycle_;
  wall_ = 0;
  synth_->start_strobes(cycle_);
}

// CYCLE
// Outputs depend on state alone, so they are read before this cycle's inputs
// are driven, and a fire reaches the listener before the next strobe does.
void RtlBench::observe() {
  irq_ = top_->irq_o;

  int rising = -1;
  int high = 0;
  for (int ch = 0; ch < build_.nch; ch++) {
    const int level = get_bit(top_->fire_o, ch);
    high += level;
    if (level) {
      if (fire_high_[ch] == 0) rising = ch;
      fire_high_[ch]++;
    } else if (fire_high_[ch] > 0) {
      if (fire_high_[ch] != fire_width_) {
        fault("fire_o[" + std::to_string(ch) + "] was high for " + std::to_string(fire_high_[ch]) +
              " cycles, FIRE_WIDTH is " + std::to_string(fire_width_));
      }
      fire_high_[ch] = 0;
    }
  }
  if (high > 1) fault("more than one element fires");
  if (rising < 0) return;

  const int64_t strobe_cycle = int64_t(cycle_) - kTTx;
  if (!strobing_ || strobe_cycle < int64_t(first_strobe_) ||
      (uint64_t(strobe_cycle) - first_strobe_) % build_.cps != 0) {
    fault("fire_o rose T_TX cycles after a cycle without a strobe");
    return;
  }
  Fire fire;
  fire.element = rising;
  fire.wall = (uint64_t(strobe_cycle) - first_strobe_) / build_.cps;
  fire.cycle = cycle_;
  fires_.push_back(fire);
  synth_->begin_shot(1);
  synth_->fire(rising, cycle_);
  listener_->fire(fire);
}

void RtlBench::drive() {
  // ADC
  const bool strobe = strobing_ && (cycle_ - first_strobe_) % build_.cps == 0;
  top_->adc_strobe_i = strobe;
  if (strobe) {
    synth_->sample(wall_, adc_.data(), ovr_.data());
    const uint64_t mask = (1ull << build_.adc_w) - 1;
    for (int ch = 0; ch < build_.nch; ch++) {
      put_bits(top_->adc_data_i, ch * build_.adc_w, build_.adc_w, uint64_t(int64_t(adc_[ch])) & mask);
      put_bits(top_->adc_ovr_i, ch, 1, uint64_t(ovr_[ch]));
    }
    listener_->strobe(wall_, adc_, ovr_);
    wall_++;
  }

  // AXI
  const bool writing = axi_ == Axi::kWrite;
  top_->P_AWVALID = writing && !aw_done_;
  top_->P_WVALID = writing && !w_done_;
  top_->P_AWADDR = axi_addr_;
  top_->P_WDATA = axi_data_;
  top_->P_WSTRB = axi_strb_;
  top_->P_BREADY = axi_ == Axi::kResponse;
  top_->P_ARVALID = axi_ == Axi::kRead;
  top_->P_ARADDR = axi_addr_;
  top_->P_RREADY = axi_ == Axi::kData;

  // image sink
  if (top_->P_TVALID && !frame_open_) {
    frame_open_ = true;
    stall_left_ = stall_cycles_;
  }
  ready_now_ = random_.uniform() < ready_;
  if (stall_left_ > 0) {
    ready_now_ = false;
    stall_left_--;
  }
  top_->P_TREADY = ready_now_;
}

// An assertion or $stop of the design ends the run.
void RtlBench::stopped() {
  if (!context_->gotFinish()) return;
  fault("the design stopped, on a failed assertion or $stop");
  throw std::runtime_error(faults_.back());
}

// Time advances by one unit a half cycle, so that assertions sample each edge apart.
void RtlBench::tick() {
  context_->time(2 * cycle_);
  top_->clk_i = 0;
  top_->eval();
  stopped();
  observe();
  drive();
  top_->eval();

  // handshakes at the coming edge
  switch (axi_) {
    case Axi::kWrite:
      if (top_->P_AWVALID && top_->P_AWREADY) aw_done_ = true;
      if (top_->P_WVALID && top_->P_WREADY) w_done_ = true;
      if (aw_done_ && w_done_) axi_ = Axi::kResponse;
      break;
    case Axi::kResponse:
      if (top_->P_BVALID) {
        axi_resp_ = top_->P_BRESP;
        axi_ = Axi::kIdle;
      }
      break;
    case Axi::kRead:
      if (top_->P_ARREADY) axi_ = Axi::kData;
      break;
    case Axi::kData:
      if (top_->P_RVALID) {
        axi_data_ = top_->P_RDATA;
        axi_resp_ = top_->P_RRESP;
        axi_ = Axi::kIdle;
      }
      break;
    default:
      break;
  }

  const bool valid = top_->P_TVALID;
  Beat beat;
  beat.data = top_->P_TDATA;
  beat.user = top_->P_TUSER & 0xF;
  beat.last = top_->P_TLAST;
  if (!valid && beat.last) fault("m_img tlast is high while tvalid is low");
  if (held_ && !valid) fault("m_img tvalid fell before the beat was taken");
  if (held_ && valid && (beat.data != held_beat_.data || beat.user != held_beat_.user || beat.last != held_beat_.last)) {
    fault("m_img beat changed before it was taken");
  }
  if (valid && !ready_now_) {
    wait_++;
    longest_wait_ = std::max(longest_wait_, wait_);
  } else {
    wait_ = 0;
  }
  if (valid && ready_now_) {
    beats_.push_back(beat);
    frames_ended_ += beat.last;
    if (beat.last) frame_open_ = false;
    held_ = false;
  } else {
    held_ = valid;
    held_beat_ = beat;
  }

  context_->time(2 * cycle_ + 1);
  top_->clk_i = 1;
  top_->eval();
  stopped();
  cycle_++;
}

// REGISTER PORT
bool RtlBench::axi_busy_wait(uint64_t budget) {
  for (uint64_t i = 0; i < budget && axi_ != Axi::kIdle; i++) tick();
  if (axi_ == Axi::kIdle) return true;
  fault("AXI4-Lite transfer did not complete in " + std::to_string(budget) + " cycles");
  throw std::runtime_error(faults_.back());
}

int RtlBench::write(uint32_t addr, uint32_t data, uint32_t strb) {
  axi_ = Axi::kWrite;
  axi_addr_ = addr;
  axi_data_ = data;
  axi_strb_ = strb;
  aw_done_ = false;
  w_done_ = false;
  axi_busy_wait(1000);
  return axi_resp_;
}

uint32_t RtlBench::read(uint32_t addr, int* resp) {
  axi_ = Axi::kRead;
  axi_addr_ = addr;
  axi_busy_wait(1000);
  if (resp) *resp = axi_resp_;
  return axi_data_;
}

}  // namespace npa_tfm_sim
