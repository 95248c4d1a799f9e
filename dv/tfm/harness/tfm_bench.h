#ifndef NPA_TFM_BENCH_H
#define NPA_TFM_BENCH_H

#include <cstdint>
#include <memory>
#include <string>
#include <vector>

#include "echo.h"

class Vnpa_tfm_top;
class VerilatedContext;

namespace npa_tfm_sim {

struct Build {
  int nch = 64;
  int cps = 4;
  int adc_w = 12;
  int depth = 2048;
  int npix_max = 65536;
};

struct Beat {
  uint64_t data = 0;
  uint32_t user = 0;
  bool last = false;
};

struct Fire {
  int element = 0;
  uint64_t wall = 0;   // fire index F
  uint64_t cycle = 0;  // first cycle of the fire strobe
};

// Receives every strobe and every fire in order, for the model and the dump.
class Listener {
 public:
  virtual ~Listener() = default;
  virtual void strobe(uint64_t wall, const std::vector<int>& adc, const std::vector<int>& ovr) = 0;
  virtual void fire(const Fire& fire) = 0;
};

constexpr int kTTx = 2;
constexpr int kHilbertDelay = 31;
constexpr int kTSetup = 64;

// Verilated npa_tfm_top with a one-transaction AXI4-Lite master, regular ADC
// strobes from the echo synthesis and an image sink with random stalls.
class RtlBench {
 public:
  RtlBench(const Build& build, uint64_t seed, double ready, npa_sim::EchoSynth* synth, Listener* listener);
  ~RtlBench();

  void reset();
  int write(uint32_t addr, uint32_t data, uint32_t strb = 0xF);
  uint32_t read(uint32_t addr, int* resp = nullptr);
  void start_strobes();
  void tick();
  void set_fire_width(int cycles) { fire_width_ = cycles < 1 ? 1 : cycles; }
  void set_stall(uint64_t cycles) { stall_cycles_ = cycles; }

  uint64_t cycle() const { return cycle_; }
  bool irq() const { return irq_; }
  const std::vector<Beat>& beats() const { return beats_; }
  uint64_t frames_ended() const { return frames_ended_; }
  uint64_t longest_wait() const { return longest_wait_; }
  const std::vector<Fire>& fires() const { return fires_; }
  const std::vector<std::string>& faults() const { return faults_; }

 private:
  void fault(const std::string& message);
  void stopped();
  void observe();
  void drive();
  bool axi_busy_wait(uint64_t budget);

  Build build_;
  npa_sim::EchoSynth* synth_;
  Listener* listener_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vnpa_tfm_top> top_;
  npa_sim::Random random_;
  double ready_;

  uint64_t cycle_ = 0;
  bool strobing_ = false;
  uint64_t first_strobe_ = 0;
  uint64_t wall_ = 0;
  std::vector<int> adc_;
  std::vector<int> ovr_;
  bool irq_ = false;

  // AXI master
  enum class Axi { kIdle, kWrite, kResponse, kRead, kData };
  Axi axi_ = Axi::kIdle;
  uint32_t axi_addr_ = 0;
  uint32_t axi_data_ = 0;
  uint32_t axi_strb_ = 0;
  bool aw_done_ = false;
  bool w_done_ = false;
  int axi_resp_ = 0;

  // fires
  int fire_width_ = 8;
  std::vector<int> fire_high_;  // cycles high of the pulse under way, per element
  std::vector<Fire> fires_;

  // image sink
  bool ready_now_ = false;
  bool held_ = false;
  Beat held_beat_;
  std::vector<Beat> beats_;
  uint64_t frames_ended_ = 0;
  uint64_t stall_cycles_ = 0;  // tready held low from the first offered beat of each frame
  uint64_t stall_left_ = 0;
  bool frame_open_ = false;
  uint64_t wait_ = 0;  // cycles the offered beat has waited
  uint64_t longest_wait_ = 0;

  std::vector<std::string> faults_;
};

}  // namespace npa_tfm_sim

#endif
