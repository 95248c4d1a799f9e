#ifndef NPA_TXC_MODEL_H
#define NPA_TXC_MODEL_H

#include <array>
#include <cstdint>
#include <deque>
#include <string>
#include <vector>

#include "npa_txc_dsp.h"
#include "npa_txc_regs_map.h"

namespace npa_txc {

// BUILD PARAMETERS
struct Config {
  int nch = 64;
  int dac_w = 12;
  int wave_depth = 1024;
  int nwave = 8;
  int nlaw = 256;
  int cps = 4;
};

// Empty when the configuration lies inside the build ranges.
std::string check_config(const Config& config);

int log2_of(int value);

constexpr int kRespOkay = 0;
constexpr int kRespSlverr = 2;

// TIMING CONSTANTS
constexpr int kSetup = 4;   // T_SETUP
constexpr int kTx = 12;     // T_TX
constexpr int kEnd = 1;     // T_END
constexpr uint32_t kWdogReset = 4096;
inline int fetch_cycles(const Config& config) { return config.nch / 4 + 11; }  // T_FETCH

// LAWS, SEQUENCE AND DESCRIPTORS
struct LawEntry {
  int delay = 0;   // 12.4 cycles
  int weight = 0;  // -1024 .. 1023
  int wave = 0;    // 4-bit waveform index
};

struct SeqEntry {
  int law = 0;
  int select = 0;
};

struct Descriptor {
  int start_row = 0;
  int length = 0;
};

// Shadowed or active settings
struct Settings {
  uint32_t prf_period = 0;
  bool align = true;
  int en_lead = 0;
  int en_tail = 0;
  uint32_t wdog = kWdogReset;
  std::vector<Descriptor> descriptors;
};

// Sweep configuration, as SWEEP_NEXT holds it
struct Sweep {
  int table = 0;
  int banks = 3;  // bit 0 bank A, bit 1 bank B
  int seq_len = 1;
};

// Outputs of one cycle
struct Outputs {
  std::vector<int32_t> data;
  std::vector<uint8_t> en;
  bool trig = false;
  bool irq = false;
};

// An entry as the next-shot registers hold it
struct Entry {
  int position = 0;
  int law = 0;
  int select = 0;
  std::vector<int> delay_int;      // D_i per element
  std::vector<uint8_t> silent;     // weight zero
  std::vector<ElementWords> words; // words -1 .. L + 1 per element
  int max_extent = -1;             // W, the largest D_i + L of the non-silent elements
  bool allowed = true;             // the law's bank is allowed by the configuration
};

// The shot in progress or the last one
struct Shot {
  bool active = false;     // accepted and not yet ended
  bool played = false;     // fired, with outputs until E or an abort
  Entry entry;
  int64_t t = -1;          // accepted trigger
  int64_t fire = -1;       // F, -1 until known
  int64_t end = -1;        // E, -1 until known
  int64_t quiet_from = -1; // first cycle of zero outputs after an abort
  int64_t first_clip = -1; // cycle of the first clipped word
  bool align = true;
  int en_lead = 0;
  int en_tail = 0;
  uint32_t wdog = kWdogReset;
};

enum class Phase { kIdle = 0, kSetup = 1, kWait = 2, kPlay = 3 };

// TRANSACTION MODEL
// The state describes one cycle. Register accesses served in that cycle are
// given first, then step() takes the cycle's strobe and trig_i and moves on.
// A write served in a cycle changes the registers at the end of it, after the
// cycle's own events have been formed but before they are recorded, so an
// event wins over a clearing write.
class Model {
 public:
  explicit Model(const Config& config);

  const Config& config() const { return config_; }
  void reset();

  int axi_write(uint32_t addr, uint32_t data, uint32_t strb);
  int axi_read(uint32_t addr, uint32_t* data);

  const Outputs& outputs() const { return out_; }
  bool quiet() const { return quiet_; }
  void step(bool strobe, bool trig_in);

  // State of the current cycle
  int64_t cycle() const { return cycle_; }
  bool armed() const { return armed_; }
  bool busy() const { return in_progress() || fetch_busy(); }
  bool in_progress() const;
  bool fetch_busy() const;
  Phase phase() const;
  int position() const { return position_; }
  bool next_ready() const { return next_ready_; }
  bool held() const { return held_; }
  uint64_t shots_fired() const { return shots_fired_; }
  uint64_t sweeps_done() const { return sweeps_done_; }
  uint64_t overruns() const { return overruns_; }
  uint64_t accepted() const { return accepted_; }
  int64_t last_fire() const { return shot_.fire; }
  int64_t last_accept() const { return shot_.t; }
  int64_t last_end() const { return shot_.end; }
  const Shot& shot() const { return shot_; }
  const Settings& active() const { return active_; }
  const Sweep& sweep_active() const { return sweep_active_; }

  // Shortest shot period of the specification for W, EN_LEAD and EN_TAIL
  int64_t shot_min_period(int extent, int en_lead, int en_tail) const;

  // Words of one element for a law and select under the active descriptors
  ElementWords predict(int law, int select, int element) const;
  LawEntry law_entry(int law, int element) const {
    return laws_[static_cast<size_t>(law * config_.nch + element)];
  }

  const std::vector<std::string>& problems() const { return problems_; }

 private:
  // Register port
  bool axi_read_mapped(uint32_t addr, uint32_t* data);
  void apply_write();
  int law_access(bool read, uint32_t data, uint32_t strb, uint32_t* read_data);
  int seq_access(bool read, uint32_t data, uint32_t strb, uint32_t* read_data);
  int wave_access(bool read, uint32_t data, uint32_t strb, uint32_t* read_data);
  void advance_law();
  void advance_seq();
  void advance_wave();
  uint32_t status() const;
  bool bank_in_use(int bank) const;
  bool table_in_use(int table) const;
  bool descriptors_valid() const;
  int law_bits() const { return log2_of(config_.nlaw); }

  // Events of the current cycle
  void error(uint32_t bits) { event_err_ |= bits; }
  void interrupt(uint32_t bits) { event_irq_ |= bits; }
  void commit_events(uint32_t err_before);

  // Sequencer
  void issue_fetch(int position);
  void resolve_fetch();
  void finish_fetch();
  void consume(int position);
  void boundary();
  void apply_requests(bool at_boundary);
  void drop_run();
  void accept();
  void fire();
  void end_shot();
  void act_on_command(uint32_t command, bool was_armed, bool was_busy);
  void compute_outputs();

  Config config_;
  int t_fetch_ = 0;

  // Memories, which a reset leaves as they are
  std::vector<std::vector<int32_t>> wave_;
  std::vector<LawEntry> laws_;
  std::array<std::vector<SeqEntry>, 2> seq_;

  // Settings
  Settings shadow_;
  Settings active_;
  Sweep sweep_next_;
  Sweep sweep_active_;
  bool commit_pending_ = false;
  bool swap_pending_ = false;

  // Registers
  uint32_t ctrl_ = 0;
  uint32_t err_ = 0;
  uint32_t irq_status_ = 0;
  uint32_t irq_enable_ = 0;
  std::array<uint32_t, 5> counters_{};
  uint32_t law_addr_ = 0;
  uint32_t seq_addr_ = 0;
  uint32_t wave_addr_ = 0;
  std::array<LawEntry, 4> law_stage_{};
  uint32_t wave_stage_ = 0;

  // A write served in this cycle, applied at its end
  bool write_pending_ = false;
  uint32_t write_addr_ = 0;
  uint32_t write_data_ = 0;
  uint32_t write_strb_ = 0;
  uint32_t command_next_ = 0;  // CMD bits acted on in the next cycle

  // Events of the current cycle
  uint32_t event_err_ = 0;
  uint32_t event_irq_ = 0;
  std::array<uint32_t, 5> event_count_{};

  // Sequencer
  int64_t cycle_ = 0;
  bool armed_ = false;
  int position_ = 0;
  int position_next_ = -1;
  bool fetch_active_ = false;
  bool fetch_valid_ = false;   // the fetch belongs to the current run
  int64_t fetch_issue_ = -1;
  int fetch_position_ = 0;
  bool fetch_resolve_ = false;
  Entry fetched_;
  bool next_ready_ = false;
  Entry next_;
  bool held_ = false;
  bool sweep_over_ = false;    // a single sweep ended in this cycle
  bool stopping_ = false;      // a disarm or abort acts in this cycle and wins over a consumption
  bool latch_pending_ = false; // a shot accepted in this cycle latches its settings
  Shot shot_;
  uint32_t timer_ = 0;
  bool timer_stopped_ = true;
  bool timer_reload_ = false;  // reload with the period active in the next cycle
  int64_t last_strobe_ = -1;
  std::deque<int64_t> trig_events_;
  bool trig_q_ = false;

  uint64_t shots_fired_ = 0;
  uint64_t sweeps_done_ = 0;
  uint64_t overruns_ = 0;
  uint64_t accepted_ = 0;

  Outputs out_;
  bool quiet_ = true;
  std::vector<std::string> problems_;
};

}  // namespace npa_txc

#endif
