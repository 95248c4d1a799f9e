#ifndef NPA_TFM_CYCLE_H
#define NPA_TFM_CYCLE_H

#include <cstdint>
#include <deque>
#include <string>
#include <vector>

#include "npa_tfm_model.h"

namespace npa_tfm {

// PIPELINE CONSTANTS OF THE PROCESSING SCHEDULE
int d_setup(const Config& config);
int t_cap(const Config& config);
int t_proc(const Config& config);
int t_proc_last(const Config& config);
int row_cycles(const Config& config, const Settings& settings);

// What the ports show in one cycle. A write or read is given in the cycle in
// which the block serves it.
struct CycleInputs {
  bool strobe = false;
  const int* adc = nullptr;       // NCH raw words, with the strobe
  const int* ovr = nullptr;       // NCH overrange bits, with the strobe
  bool trig = false;              // trig_i level
  bool beat_taken = false;        // image stream handshake
  bool closing_taken = false;     // that beat was a closing beat
  bool write = false;
  uint32_t write_addr = 0;
  uint32_t write_data = 0;
  uint32_t write_strb = 0;
  bool read = false;
  uint32_t read_addr = 0;
};

struct ReadResult {
  int resp = kRespOkay;
  uint32_t data = 0;
  uint32_t known = 0xFFFFFFFFu;   // bits that the model predicts exactly
};

// CYCLE MODEL
// Arming, triggers, shots, frames, commits and every control and status
// register, cycle by cycle as the specification gives them. The data path and
// the image stream come from the transaction model inside.
class CycleModel {
 public:
  explicit CycleModel(const Config& config);

  void reset();

  // One cycle. The read, when given, sees the state of this cycle.
  void step(const CycleInputs& in, ReadResult* read, int* write_resp);

  // Outputs in the cycle after the last step
  int fire_element() const;       // -1 when no element fires
  bool trig_out() const;
  bool irq() const { return (irq_status_ & irq_enable_) != 0; }

  // Credit gate in the cycle after the last step
  int committed_beats() const;
  bool group_due() const;       // a group of the last transmit issues in that cycle
  int groups_left() const;      // groups of the last transmit not issued yet

  int64_t cycle() const { return cycle_; }
  int64_t wall_index() const { return wall_; }
  bool armed() const { return armed_; }
  bool in_frame() const { return in_frame_; }
  Model& data() { return data_; }
  const Model& data() const { return data_; }

 private:
  struct Shot {
    bool open = false;
    int64_t t = -1;               // accepted trigger
    int64_t fire = -1;            // t_F
    int64_t fire_index = -1;      // F
    int64_t capture_end = -1;     // d
    int64_t first_pixel = -1;     // g_0
    int64_t end = -1;             // t_end, once the last group has issued
    int position = 0;
    bool last = false;
  };

  uint32_t status_word() const;
  int phase() const;
  bool shot_in_progress() const { return shot_.open; }
  void read_register(uint32_t addr, ReadResult* result);
  void act_on_command(uint32_t command);
  void arm_now();
  void abort_now(bool watchdog);
  void accept_trigger();
  void schedule_processing();
  void end_shot();
  void set_error(uint32_t bits);
  void issue_group();

  Config config_;
  Model data_;
  int64_t cycle_ = 0;
  int64_t wall_ = 0;

  // Registers
  uint32_t ctrl_ = 0;
  uint32_t wdog_ = 4096;
  uint32_t irq_enable_ = 0;
  uint32_t err_ = 0;
  uint32_t irq_status_ = 0;
  uint32_t ovr_ch_[4] = {0, 0, 0, 0};
  uint32_t cnt_frames_ = 0;
  uint32_t cnt_shots_ = 0;
  uint32_t cnt_overrun_ = 0;
  uint32_t cnt_dropped_ = 0;
  bool commit_pending_ = false;

  // Events of the cycle being stepped
  uint32_t err_events_ = 0;
  uint32_t irq_events_ = 0;
  uint32_t frame_events_ = 0;
  uint32_t shot_events_ = 0;
  uint32_t overrun_events_ = 0;
  uint32_t dropped_events_ = 0;

  // Commands
  bool command_due_ = false;      // acted on in the next cycle
  uint32_t command_ = 0;
  int64_t held_arm_at_ = -1;      // a held arm is acted on in this cycle
  bool arm_held_ = false;
  bool acted_ = false;            // an arm, disarm or abort is acted on in this cycle
  bool armed_now_ = false;        // an arm is acted on in this cycle

  // Sequencing
  bool armed_ = false;
  bool in_frame_ = false;
  bool disarm_at_end_ = false;
  int64_t disarm_from_ = -1;      // ARMED clears from this cycle
  int position_ = 0;
  Settings frame_;                // settings of the frame in progress
  Shot shot_;
  int64_t zero_frame_at_ = -1;    // t + 1 of a frame with a TX_COUNT of 0
  int64_t cut_from_ = -1;         // fire_o and trig_o low from this cycle
  int64_t fire_from_ = -1;
  int64_t fire_to_ = -1;
  int fire_element_ = -1;
  int64_t trig_to_ = -1;

  // Trigger sources
  uint32_t timer_ = 0;
  bool timer_stopped_ = false;
  bool trig_level_ = false;
  std::deque<int64_t> ext_triggers_;

  // Watchdog and strobes
  int64_t watchdog_at_ = -1;
  int64_t last_strobe_ = -1;

  // Pixel issue of the last transmit
  bool issuing_ = false;
  int group_row_ = 0;
  int group_column_ = 0;          // first column of the next group
  int64_t group_earliest_ = -1;
  int64_t row_start_ = -1;        // issue cycle of column 0 of the current row
  int64_t groups_issued_ = 0;

  // Output FIFO, closing slot and the end of a cut frame
  std::deque<int64_t> writes_;    // write cycles of issued beats not yet written
  int64_t fifo_count_ = 0;
  int64_t closing_waiting_ = 0;
  int64_t out_empty_open_until_ = -1;
  int64_t early_end_at_ = -1;     // x + 2
  bool early_end_dropped_ = false;
};

}  // namespace npa_tfm

#endif
