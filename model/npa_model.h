#ifndef NPA_MODEL_H
#define NPA_MODEL_H

#include <array>
#include <cstdint>
#include <deque>
#include <string>
#include <vector>

#include "npa_dsp.h"
#include "npa_timeline.h"

namespace npa {

struct Config {
  int nch = 64;
  int cps = 4;
  int nbeam = 4;
  int adc_w = 12;
  int dly_depth = 1024;
  int nlaw = 256;
};

// Empty when the configuration lies inside the build ranges.
std::string check_config(const Config& config);

struct Beat {
  uint64_t data = 0;
  uint32_t user = 0;
  bool last = false;
};

constexpr int kRespOkay = 0;
constexpr int kRespSlverr = 2;

// Beam samples of one completed record, n = -R .. L + R - 1.
struct BeamTrace {
  uint64_t shot = 0;
  int beam = 0;
  int law = 0;
  int norm_shift = 0;
  bool normalize = false;       // NORM bit of the receive law
  std::vector<int32_t> fixed;   // b[n], 1/64 LSB
  std::vector<double> exact;    // same sum in double precision, same scale, unsaturated
  std::vector<uint32_t> wsum;   // W[n]
  std::vector<int32_t> input;   // x[n], the chain input after the aperture gain
};

class Model {
 public:
  explicit Model(const Config& config);

  const Config& config() const { return config_; }
  void reset();

  // PORT EVENTS
  // A write is given to the model when the block serves it, once both its address
  // and its data have been taken. Law memory and sequence table writes are then
  // checked against the sweep configuration active at that moment, so a swap that
  // applies while the data of a write is still to come decides its response.
  int axi_write(uint32_t addr, uint32_t data, uint32_t strb);
  int axi_read(uint32_t addr, uint32_t* data);
  void strobe(const int* adc, const int* ovr);
  int fire();
  void abort();
  void sync();

  // TIMED PORT EVENTS
  // The same events with the cycle they happen in, all on one cycle count. A write gives h, the
  // cycle in which the later of its AW and W handshakes completes, and a read the cycle of its
  // AR handshake. Strobes come in cycle order. commit_at and swap_at give the cycle c in which a
  // commit or swap applied, and commit_at must come before any strobe of cycle c + 1 or later.
  // trigger_at gives the cycle t of an accepted trigger, so that a skipped entry counts in t + 4.
  // Status words keep a history of kHistoryCycles, so an access may be given that much late.
  // A CMD.ABORT of a running shot is acted on by the first later call whose cycle reaches h + 2,
  // so every strobe before h + 2 must be given ahead of that call. An arm that waits for the
  // sequencer or for the pulses of an aborted shot takes effect in the same way.
  int axi_write_at(int64_t cycle, uint32_t addr, uint32_t data, uint32_t strb);
  int axi_read_at(int64_t cycle, uint32_t addr, uint32_t* data);
  void strobe_at(int64_t cycle, const int* adc, const int* ovr);
  void commit_at(int64_t cycle);
  void swap_at(int64_t cycle);
  int trigger_at(int64_t cycle);  // 1 when the entry is skipped, 0 when it will fire
  static constexpr int64_t kHistoryCycles = 4096;

  // EXPECTED STREAMS
  int rec_avail(int beam) const;
  bool rec_pop(int beam, Beat* beat);
  int gate_avail(int beam) const;
  bool gate_pop(int beam, Beat* beat);
  bool fire_times(int channel, int* start, int* width) const;

  // DOUBLE-PRECISION BEAM SUM
  void set_trace_depth(int shots);
  const BeamTrace* beam_trace(uint64_t shot, int beam) const;
  uint64_t shots_fired() const { return shots_fired_; }

  // STATE FOR TESTS
  uint64_t wall() const { return wall_; }
  bool armed() const { return armed_; }
  bool arm_waiting() const { return arm_waiting_; }
  bool shot_active() const { return shot_.active; }
  int position() const { return position_; }
  int16_t stored_sample(int channel, uint64_t wall) const { return ring_[channel][wall & ring_mask_]; }

 private:
  struct Settings {
    uint32_t start_delay = 0;
    uint32_t rec_len = kRecLenMin;
    uint32_t decim = 1;
    uint32_t mode = 0;
    uint32_t dc_shift = 0;
    uint32_t norm_shift = 0;
    uint32_t pulse_width = 8;
    uint32_t fit_span_log2 = 2;
    dsp::EchoCoefs echo;
    dsp::Tcg tcg;
    std::array<uint16_t, kMaxChannels> gain_trim{};
  };

  // DC_SHIFT and the gain trims as the strobes use them
  struct Channel {
    uint32_t dc_shift = 0;
    std::array<uint16_t, kMaxChannels> gain_trim{};
  };

  struct ChannelChange {
    int64_t key = 0;
    Channel values;
  };

  // A shadow write waits here until a commit or a read needs the shadow at a given key.
  struct ShadowWrite {
    int64_t key = 0;
    uint32_t addr = 0;
    uint32_t merged = 0;
  };

  // The last swap or commit request, for STATUS read at an earlier cycle
  struct Request {
    bool pending = false;
    bool timed = false;
    int64_t cycle = 0;
    int64_t set_key = kKeyStart;
    int64_t clear_key = kKeyStart;
  };

  struct Sweep {
    uint32_t table = 0;
    bool bank_a = false;
    bool bank_b = false;
    uint32_t seq_len = 0;
  };

  struct BeamShot {
    int law = 0;
    dsp::DelayGen delay;
    dsp::Aperture aperture;
    std::vector<uint32_t> apod;
    std::array<dsp::GateCfg, kGates> gates{};
    bool clamp = false;
    std::vector<int32_t> fixed;
    std::vector<uint32_t> wsum;
    std::vector<double> exact;
  };

  struct Shot {
    bool active = false;
    uint64_t serial = 0;
    uint64_t fire_wall = 0;
    bool fire_timed = false;
    int64_t fire_cycle = 0;  // t_F
    int entry = 0;
    bool sweep_last = false;
    bool ovr = false;
    bool tracing = false;
    Settings settings;
    std::vector<BeamShot> beams;
    int64_t next_n = 0;
  };

  // REGISTERS
  Settings default_settings() const;
  int write_access(uint32_t addr, uint32_t data, uint32_t strb);
  int read_access(uint32_t addr, uint32_t* data, int64_t limit);
  uint32_t read_register(uint32_t addr, bool* mapped, int64_t limit) const;
  bool write_register(uint32_t addr, uint32_t data, uint32_t mask);
  bool read_setting(const Settings& s, uint32_t addr, uint32_t* value) const;
  bool write_setting(Settings& s, uint32_t addr, uint32_t merged) const;
  Settings shadow_at(int64_t limit) const;
  void fold_shadow(int64_t limit);
  void command(uint32_t bits);
  void set_err(int bit);
  void bump(int word);
  void raise_irq(uint32_t bits);
  void set_err_later(int cycles, int bit);

  // TIMING
  void use_cycle(int64_t cycle);
  void use_untimed();
  Stamp stamp_at(int64_t key);
  Stamp event_stamp();
  Stamp next_event_stamp();  // status event of the cycle after the current one
  Stamp later_stamp(int cycles);
  Channel channel_of(const Settings& s) const;
  void apply_commit(const Stamp& at);
  void apply_swap(const Stamp& at);
  void take_channel_changes(int64_t limit);
  void channel_strobe(const int* adc, const int* ovr);
  void check_untimed_commit();
  void forget_history();
  bool request_seen(const Request& request, int64_t limit) const;

  // LAW MEMORY AND SEQUENCE TABLES
  bool decode_law(uint32_t addr, size_t* index) const;
  int law_bank(int law) const;
  bool bank_in_use(int bank) const;
  bool table_in_use(int table) const;
  uint64_t knot_word(int law, int knot, int channel) const;
  uint32_t header_word(int law, int word) const;

  // SEQUENCING
  void arm();
  void set_armed(bool value);
  bool armed_at(int64_t limit) const;
  void settle_arm(int64_t cycle);
  void apply_pending(bool at_fire);
  void try_boundary(bool at_fire = false);
  void after_shot();
  void sweep_end();
  void advance_position();
  bool entry_valid(uint32_t raw, bool flag);
  void start_shot(uint32_t raw);
  void form_sample(int64_t n);
  void finish_shot();
  void abort_shot();
  void settle_abort(int64_t cycle);
  void idle_after_abort(int64_t cycle);
  bool sequencer_busy(int64_t limit) const;
  std::vector<int32_t> chain_input(const BeamShot& beam, int norm_shift) const;
  void keep_trace(const BeamShot& beam, int index, const std::vector<int32_t>& input);

  Config config_;
  int law_bits_ = 8;
  int norm_reset_ = 6;
  int roll_ = 63;
  int hil_coefs_ = 16;

  // register state
  Settings shadow_;
  Settings active_;
  std::vector<ShadowWrite> shadow_log_;
  int64_t shadow_folded_ = kKeyStart;
  uint32_t ctrl_ = 0;
  StatusFile status_;
  uint32_t irq_enable_ = 0;
  uint32_t prf_period_ = 0;
  uint32_t wdog_ = 4096;
  uint32_t sweep_next_ = 0;
  Sweep active_sweep_;
  bool swap_pending_ = false;
  bool commit_pending_ = false;
  Request swap_request_;
  Request commit_request_;

  // memories, kept over reset
  std::vector<uint32_t> knots_;   // ((law * 8 + knot) * nch + channel) * 2 + half
  std::vector<uint32_t> txap_;    // law * nch + channel
  std::vector<uint32_t> header_;  // law * 16 + word
  std::array<std::vector<uint32_t>, 2> seq_;

  // sequencer
  bool armed_ = false;
  bool armed_before_ = false;  // ARMED as seen before armed_key_
  int64_t armed_key_ = kKeyStart;
  bool arm_deferred_ = false;
  bool arm_waiting_ = false;  // an arm that takes effect in arm_wait_cycle_
  int64_t arm_wait_cycle_ = 0;
  int64_t idle_cycle_ = kKeyStart;  // t_last + NBEAM of the last complete shot, or x + 1 of a late abort
  int64_t tx_hold_until_ = kKeyStart;  // t_F + TX_WINDOW of the last shot ended by an abort
  int position_ = 0;
  bool abort_by_command_ = false;
  bool abort_waiting_ = false;  // a CMD.ABORT not yet acted on
  int64_t abort_cycle_ = 0;  // x = h + 2
  Shot shot_;
  uint64_t shots_fired_ = 0;
  std::vector<int> tx_start_;
  std::vector<int> tx_width_;

  // timing of the call in progress
  bool timed_ = false;
  int64_t event_key_ = 0;
  int64_t write_cycle_ = 0;
  uint64_t order_ = 0;
  int64_t last_strobe_cycle_ = kKeyStart;
  bool strobes_timed_ = false;

  // channels
  Channel channel_;
  std::deque<ChannelChange> channel_changes_;
  uint64_t wall_ = 0;
  bool last_strobe_ovr_ = false;
  std::vector<dsp::DcFilter> dc_;
  std::vector<std::vector<int16_t>> ring_;
  uint64_t ring_mask_ = 0;

  // expected streams
  std::vector<std::deque<Beat>> rec_queue_;
  std::vector<std::deque<Beat>> gate_queue_;

  // traces
  size_t trace_depth_ = 0;
  std::deque<BeamTrace> traces_;
};

}  // namespace npa

#endif
