#ifndef NPA_MODEL_H
#define NPA_MODEL_H

#include <array>
#include <cstdint>
#include <deque>
#include <string>
#include <vector>

#include "npa_dsp.h"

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
  std::vector<int32_t> fixed;  // b[n], 1/64 LSB
  std::vector<double> exact;   // same sum in double precision, same scale, unsaturated
};

class Model {
 public:
  explicit Model(const Config& config);

  const Config& config() const { return config_; }
  void reset();

  // PORT EVENTS
  int axi_write(uint32_t addr, uint32_t data, uint32_t strb);
  int axi_read(uint32_t addr, uint32_t* data);
  void strobe(const int* adc, const int* ovr);
  int fire();
  void abort();
  void sync();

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
  bool shot_active() const { return shot_.active; }
  int position() const { return position_; }

 private:
  struct Settings {
    uint32_t start_delay = kStartMin;
    uint32_t rec_len = kRecLenMin;
    uint32_t decim = 1;
    uint32_t mode = 0;
    uint32_t dc_shift = 0;
    uint32_t norm_shift = 0;
    uint32_t pulse_width = 8;
    dsp::EchoCoefs echo;
    dsp::Tcg tcg;
    std::array<uint16_t, kMaxChannels> gain_trim{};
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
    std::vector<double> exact;
  };

  struct Shot {
    bool active = false;
    uint64_t serial = 0;
    uint64_t fire_wall = 0;
    int entry = 0;
    bool sweep_last = false;
    bool ovr = false;
    bool tracing = false;
    Settings settings;
    std::vector<BeamShot> beams;
    int64_t next_n = -kRoll;
  };

  // REGISTERS
  Settings default_settings() const;
  uint32_t read_register(uint32_t addr, bool* mapped) const;
  bool write_register(uint32_t addr, uint32_t data, uint32_t mask);
  bool write_shadow(uint32_t addr, uint32_t merged);
  void command(uint32_t bits);
  void set_err(int bit);
  void bump(uint32_t& counter);

  // LAW MEMORY AND SEQUENCE TABLES
  bool decode_law(uint32_t addr, size_t* index) const;
  int law_bank(int law) const;
  bool bank_in_use(int bank) const;
  bool table_in_use(int table) const;
  uint64_t knot_word(int law, int knot, int channel) const;
  uint32_t header_word(int law, int word) const;

  // SEQUENCING
  void arm();
  void apply_pending();
  void try_boundary();
  void after_shot();
  void sweep_end();
  void advance_position();
  bool entry_valid(uint32_t raw, bool flag);
  void start_shot(uint32_t raw);
  void form_sample(int64_t n);
  void finish_shot();
  void abort_shot();
  void keep_trace(const BeamShot& beam, int index);

  Config config_;
  int law_bits_ = 8;
  int norm_reset_ = 6;

  // register state
  Settings shadow_;
  Settings active_;
  uint32_t ctrl_ = 0;
  uint32_t err_ = 0;
  uint32_t irq_status_ = 0;
  uint32_t irq_enable_ = 0;
  std::array<uint32_t, 4> ovr_ch_{};
  uint32_t cnt_overrun_ = 0;
  uint32_t cnt_trunc_ = 0;
  uint32_t cnt_lost_ = 0;
  uint32_t cnt_gate_drop_ = 0;
  uint32_t cnt_shots_ = 0;
  uint32_t cnt_sweeps_ = 0;
  uint32_t cnt_skipped_ = 0;
  uint32_t prf_period_ = 0;
  uint32_t wdog_ = 4096;
  uint32_t sweep_next_ = 0;
  Sweep active_sweep_;
  bool swap_pending_ = false;
  bool commit_pending_ = false;

  // memories, kept over reset
  std::vector<uint32_t> knots_;   // ((law * 8 + knot) * nch + channel) * 2 + half
  std::vector<uint32_t> txap_;    // law * nch + channel
  std::vector<uint32_t> header_;  // law * 16 + word
  std::array<std::vector<uint32_t>, 2> seq_;

  // sequencer
  bool armed_ = false;
  bool arm_deferred_ = false;
  int position_ = 0;
  bool abort_by_command_ = false;
  Shot shot_;
  uint64_t shots_fired_ = 0;
  std::vector<int> tx_start_;
  std::vector<int> tx_width_;

  // channels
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
