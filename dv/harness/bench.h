#ifndef NPA_BENCH_H
#define NPA_BENCH_H

#include <array>
#include <cstdint>
#include <deque>
#include <memory>
#include <string>
#include <vector>

#include "echo.h"
#include "npa_model.h"

class Vnpa_top;
class VerilatedContext;

namespace npa_sim {

struct BuildConfig {
  int nch = 64;
  int cps = 4;
  int nbeam = 4;
  int adc_w = 12;
  int dly_depth = 1024;
  int nlaw = 256;
};

struct SequenceEntry {
  int tx_law = 0;
  int rx_first = 0;
  std::vector<int> rx_laws;
  int firing = 0;
};

struct Shot {
  uint64_t serial = 0;
  int entry = 0;
  uint64_t fire_cycle = 0;
  uint64_t fire_wall = 0;
};

struct Record {
  int shot = -1;
  int beam = 0;
  uint32_t user = 0;
  uint64_t closing = 0;
  std::vector<uint16_t> samples;
  bool matched = true;
};

struct GateResult {
  int shot = -1;
  int beam = 0;
  std::array<uint64_t, 8> data{};
  std::array<uint32_t, 8> user{};
  bool matched = true;
};

class Checks {
 public:
  void pass() { passed_++; }
  void fail(const std::string& message);
  void check(bool good, const std::string& message) { good ? pass() : fail(message); }
  uint64_t passed() const { return passed_; }
  uint64_t failed() const { return failed_; }

 private:
  uint64_t passed_ = 0;
  uint64_t failed_ = 0;
  int printed_ = 0;
};

class Bench {
 public:
  Bench(const BuildConfig& build, bool model_only, uint64_t seed, double ready_record, double ready_gate,
        EchoSynth* synth, Checks* checks);
  ~Bench();

  // PORT ACTIVITY
  void reset();
  int write(uint32_t addr, uint32_t data, uint32_t strb = 0xF);
  uint32_t read(uint32_t addr, bool compare);
  bool poll_clear(uint32_t addr, uint32_t mask, uint64_t budget);
  void start_strobes();
  void tick();
  bool failed_out() const { return broken_; }

  // SEQUENCE KNOWLEDGE
  void set_sequence(const std::vector<SequenceEntry>& entries) { sequence_ = entries; }
  void set_prf(uint32_t period) { prf_period_ = period; }
  void arm_emulation(bool armed);

  // RESULTS
  uint64_t cycle() const { return cycle_; }
  bool irq() const { return irq_; }
  const std::vector<Shot>& shots() const { return shots_; }
  const std::vector<Record>& records() const { return records_; }
  const std::vector<GateResult>& gate_results() const { return gates_; }
  npa::Model& model() { return model_; }
  bool streams_idle() const;
  void finish();  // leftover beats and pending fire checks
  bool model_only() const { return model_only_; }
  uint64_t axi_cycles() const { return axi_cycles_; }

 private:
  void drive_axi();
  void observe();
  void emulate();
  void on_fire_strobe(uint64_t fire_cycle);
  void check_fires(bool final_check);
  void record_beat(const npa::Beat& beat);
  void gate_beat(const npa::Beat& beat);
  void compare_streams();
  bool draw_ready(double probability, int& stall);

  BuildConfig build_;
  bool model_only_;
  EchoSynth* synth_;
  Checks* checks_;
  npa::Model model_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vnpa_top> top_;
  Random random_;
  double ready_record_;
  double ready_gate_;
  int stall_record_ = 0;
  int stall_gate_ = 0;
  bool broken_ = false;

  uint64_t cycle_ = 0;
  uint64_t wall_ = 0;
  bool strobing_ = false;
  uint64_t next_strobe_ = 0;
  uint64_t last_strobe_cycle_ = ~0ull;
  std::vector<int> adc_;
  std::vector<int> ovr_;
  bool irq_ = false;

  // AXI master, one transaction at a time
  enum class AxiState { kIdle, kWrite, kWriteResponse, kRead, kReadData };
  AxiState axi_state_ = AxiState::kIdle;
  uint32_t axi_addr_ = 0;
  uint32_t axi_data_ = 0;
  uint32_t axi_strb_ = 0;
  bool aw_done_ = false;
  bool w_done_ = false;
  int axi_resp_ = 0;
  uint64_t axi_cycles_ = 0;

  // fires
  std::vector<SequenceEntry> sequence_;
  std::vector<Shot> shots_;
  bool trig_last_ = false;
  std::vector<uint8_t> fire_last_;
  std::vector<int64_t> fire_rise_;
  std::vector<int64_t> fire_fall_;
  std::vector<int> fire_pulses_;
  bool fire_pending_ = false;
  uint64_t fire_cycle_ = 0;

  // model-only sequencing
  uint32_t prf_period_ = 0;
  bool emulated_armed_ = false;
  uint64_t next_trigger_ = 0;
  int64_t pending_fire_ = -1;

  // streams
  struct Held {
    bool valid = false;
    uint64_t data = 0;
    uint32_t user = 0;
    bool last = false;
  };
  Held rec_held_;
  Held gate_held_;
  std::vector<std::deque<npa::Beat>> rec_seen_;
  std::vector<std::deque<npa::Beat>> gate_seen_;
  std::vector<int> rec_open_;   // index into records_ of the open record of each beam, or -1
  std::vector<int> rec_count_;  // records closed per beam
  std::vector<int> gate_open_;
  std::vector<int> gate_count_;
  std::vector<int> gate_beat_;
  std::vector<Record> records_;
  std::vector<GateResult> gates_;
  std::vector<int> rec_compare_;  // record index of the next design beat to compare, per beam
  std::vector<int> gate_compare_;
  int mismatches_printed_ = 0;
};

}  // namespace npa_sim

#endif
