#ifndef NPA_TFM_MODEL_H
#define NPA_TFM_MODEL_H

#include <array>
#include <cstdint>
#include <deque>
#include <string>
#include <vector>

namespace npa_tfm {

// BUILD PARAMETERS
struct Config {
  int nch = 64;
  int cps = 4;
  int adc_w = 12;
  int ascan_depth = 2048;
  int npix_max = 65536;
};

// Empty when the configuration lies inside the build ranges.
std::string check_config(const Config& config);

constexpr int kHilbertDelay = 31;
constexpr int kHilbertTaps = 16;
constexpr int kSetupCycles = 64;
constexpr int kFireToStrobe = 2;
constexpr int kOutFifoBeats = 512;
constexpr uint32_t kId = 0x4E505401u;

constexpr int kRespOkay = 0;
constexpr int kRespSlverr = 2;

// REGISTER OFFSETS
enum Reg : uint32_t {
  kRegId = 0x000,
  kRegParam0 = 0x004,
  kRegParam1 = 0x008,
  kRegParam2 = 0x00C,
  kRegCtrl = 0x010,
  kRegCmd = 0x014,
  kRegStatus = 0x018,
  kRegErr = 0x01C,
  kRegIrqStatus = 0x020,
  kRegIrqEnable = 0x024,
  kRegOvrCh = 0x030,
  kRegCntFrames = 0x040,
  kRegCntShots = 0x044,
  kRegCntOverrun = 0x048,
  kRegCntDropped = 0x04C,
  kRegWdog = 0x064,
  kRegTxList = 0x100,
  kRegStart = 0x104,
  kRegLength = 0x108,
  kRegT0 = 0x10C,
  kRegGridNx = 0x110,
  kRegGridNz = 0x114,
  kRegPitchM = 0x118,
  kRegXOff = 0x11C,
  kRegZ0 = 0x120,
  kRegDx = 0x124,
  kRegDz = 0x128,
  kRegAperture = 0x12C,
  kRegOutShift = 0x130,
  kRegFireWidth = 0x134,
  kRegShotPeriod = 0x138,
  kRegDcShift = 0x13C,
  kRegRxWeight = 0x400,
  kRegTxWeight = 0x600,
  kRegGainTrim = 0x800,
  kRegHilbert = 0xA00,
};

// Register fields
constexpr uint32_t kCtrlTrigExt = 1u << 0;
constexpr uint32_t kCtrlContinuous = 1u << 1;
constexpr uint32_t kCtrlTrigOutEn = 1u << 2;
constexpr uint32_t kCmdArm = 1u << 0;
constexpr uint32_t kCmdDisarm = 1u << 1;
constexpr uint32_t kCmdAbort = 1u << 2;
constexpr uint32_t kCmdCommit = 1u << 3;
constexpr uint32_t kStatusArmed = 1u << 0;
constexpr uint32_t kStatusInFrame = 1u << 3;
constexpr uint32_t kStatusCommitPending = 1u << 4;
constexpr uint32_t kStatusOutEmpty = 1u << 5;
constexpr uint32_t kErrStrobe = 1u << 0;
constexpr uint32_t kErrOverrange = 1u << 1;
constexpr uint32_t kErrWdog = 1u << 2;
constexpr uint32_t kErrCommitRefused = 1u << 3;
constexpr uint32_t kErrArmRefused = 1u << 4;
constexpr uint32_t kIrqFrameEnd = 1u << 0;
constexpr uint32_t kIrqError = 1u << 1;
constexpr uint32_t kIrqOverrun = 1u << 2;
constexpr uint32_t kIrqDrop = 1u << 3;
constexpr uint32_t kIrqCommit = 1u << 4;
constexpr uint32_t kIrqAbortEnd = 1u << 5;
constexpr uint32_t kUserFrameStart = 1u << 0;
constexpr uint32_t kUserRowStart = 1u << 1;
constexpr uint32_t kUserOverrange = 1u << 2;
constexpr uint32_t kUserTruncated = 1u << 3;

// FRAME SETTINGS
// One set of shadowed or committed settings, fields as the registers hold them.
struct Settings {
  int tx_first = 0;
  int tx_count = 0;
  int tx_stride = 1;
  int start = 0;               // S
  int length = 0;              // L
  int32_t t0 = 0;              // signed Q.10
  int nx = 16;
  int nz = 16;
  int pitch_m = 1;             // M
  int32_t x_off = 0;           // signed Q.10
  int32_t z0 = 0;              // Q.10
  int32_t dx = 1024;           // Q.10
  int32_t dz = 1024;           // Q.10
  int32_t aperture = 4095;     // G, ten fraction bits
  int out_shift = 0;
  int fire_width = 8;
  uint32_t shot_period = 0;
  int dc_shift = 0;
  std::vector<int> rx_weight;  // NCH entries
  std::vector<int> tx_weight;  // NCH entries
  std::vector<int> gain_trim;  // NCH entries
  std::array<int, kHilbertTaps> hilbert{};
};

// Reset values of every shadowed setting and table.
Settings reset_settings(const Config& config);

// Empty when a commit would apply the settings, else the first failed rule.
std::string check_grid(const Config& config, const Settings& settings);

// Element of transmit n of the frame.
inline int tx_element(const Settings& settings, int n) {
  return settings.tx_first + n * settings.tx_stride;
}

// ARITHMETIC OF THE SPECIFICATION
// floor(sqrt(value)), exact for every 64-bit value.
uint64_t isqrt(uint64_t value);

// Floor division by 2^shift, for a signed value.
inline int64_t asr(int64_t value, int shift) { return value >> shift; }

inline int32_t sat16(int64_t value) {
  return value > 32767 ? 32767 : (value < -32768 ? -32768 : static_cast<int32_t>(value));
}

// Lattice entry of index i in row y: one-way delay T and aperture bit A.
struct Lattice {
  int64_t x = 0;      // Q.10
  int64_t z = 0;      // Q.10
  int64_t t = 0;      // Q.10
  bool aperture = false;
};
Lattice lattice(const Settings& settings, int64_t i, int y);

// Read position of one pair, rounded once to 1/16 sample.
struct ReadPosition {
  int64_t p = 0;      // P in Q.10
  int64_t p16 = 0;
  int64_t k = 0;      // first sample of the window
  int f = 0;          // phase in 1/16 sample
  bool active = false;
};
ReadPosition read_position(const Settings& settings, int tx, int rx, int column, int row);

// Double-precision round trip of the programmed grid, in samples.
double exact_round_trip(const Settings& settings, int tx, int rx, int column, int row);

// Channel processing of one lane: DC estimate and gain trim.
struct ChannelState {
  int32_t mean = 0;   // m, signed 32-bit accumulator
};
int32_t channel_sample(ChannelState* state, int raw, int adc_w, int dc_shift, int gain);

// Q of the sample in the middle of 63 processed samples z[W - 31 .. W + 31].
int32_t hilbert_q(const int32_t* window63, const std::array<int, kHilbertTaps>& coefficients);

// One captured sample of one lane.
struct Analytic {
  int32_t i = 0;
  int32_t q = 0;
};

// Capture of one shot, lane-major: capture[r * L + n].
struct Capture {
  int element = 0;
  int64_t fire_index = 0;
  std::vector<Analytic> samples;
  bool overrange = false;
};

// Complex image sums, one entry per pixel, row-major.
struct ComplexImage {
  std::vector<int64_t> i;
  std::vector<int64_t> q;
};

// Terms t of one shot for every pixel, as the spec's pixel sum forms them.
ComplexImage shot_terms(const Config& config, const Settings& settings, const Capture& capture);

// Output pixel of one complex sum.
uint16_t output_pixel(int64_t i, int64_t q, int out_shift);

// Beats of a whole frame, with TUSER and TLAST.
struct Beat {
  uint64_t data = 0;
  uint32_t user = 0;
  bool last = false;
};
std::vector<Beat> frame_beats(const Settings& settings, const std::vector<uint16_t>& pixels,
                              bool overrange);

constexpr size_t kAnyPrefix = static_cast<size_t>(-1);

// A frame as the model predicts it.
struct Frame {
  uint64_t number = 0;
  Settings settings;
  ComplexImage sums;
  std::vector<uint16_t> pixels;
  std::vector<Beat> beats;
  bool overrange = false;
  bool cut = false;          // ended early, so a prefix and a closing beat or nothing
  size_t prefix = kAnyPrefix;  // beats before the closing beat of a cut frame, when known
  bool complete = false;     // every transmit captured
};

// Result of one beat comparison.
enum class BeatCheck { kMatch, kMismatch, kUnexpected };

// TRANSACTION MODEL
// Events are given in the order of the cycles in which the block acts on them.
// Within one cycle, a strobe is given before a register access.
class Model {
 public:
  explicit Model(const Config& config);

  const Config& config() const { return config_; }
  void reset();

  // Register port. A write is given once the block serves it, a read with its
  // data phase. Both return the response (kRespOkay or kRespSlverr).
  int axi_write(uint32_t addr, uint32_t data, uint32_t strb);
  int axi_read(uint32_t addr, uint32_t* data);

  // ADC port: one accepted strobe, raw ADC words and overrange bits of every channel.
  void strobe(const int* adc, const int* ovr);

  // Pulser: the shot of this element fired on the strobe of wall index fire_index.
  void fire(int element, int64_t fire_index);

  // The shot and frame in progress end early (watchdog). CMD.ABORT needs no call.
  void end_early(bool watchdog);

  // Events that only the testbench can time: a trigger accepted ahead of its fire
  // strobe, a trigger lost while a shot was in progress, a strobe too soon.
  void trigger_accepted();
  void trigger_lost();
  void strobe_too_soon();

  // Image stream: compare one seen beat with the prediction.
  BeatCheck check_beat(const Beat& seen, Beat* expected, std::string* reason);
  // Image stream without a design: the next predicted beat of a whole frame, in
  // stream order. A frame cut short counts as dropped. Returns false when no
  // finished frame waits.
  bool pop_beat(Beat* beat);
  // Beats still expected; a cut frame counts only its closing beat.
  int beats_outstanding() const;
  // With the engine idle and the stream drained, a cut frame with no beat seen
  // was dropped.
  void settle();
  // Predicted frames that the stream has not finished, completed first.
  const std::deque<Frame>& frames() const { return frames_; }
  // The last frame that the stream finished.
  const Frame& last_frame() const { return last_frame_; }

  // State
  bool irq() const { return (irq_status_ & irq_enable_) != 0; }
  int64_t wall_index() const { return wall_; }
  bool armed() const { return armed_; }
  bool in_frame() const { return in_frame_; }
  int tx_position() const { return tx_position_; }
  const Settings& shadow() const { return shadow_; }
  const Settings& active() const { return active_; }
  uint64_t frames_closed() const { return frames_closed_; }
  uint64_t frames_dropped() const { return frames_dropped_; }

  // Faults of the event sequence seen by the model (an unexpected fire, for example).
  const std::vector<std::string>& problems() const { return problems_; }
  void add_problem(const std::string& text) { problems_.push_back(text); }

  // DATA PATH UNDER A CYCLE MODEL
  // The cycle model owns arming, commits and the timing of shots and frames, and
  // drives the data path through these calls only.
  void enable_cycle_mode() { cycle_mode_ = true; }
  // Applies the shadowed settings when they pass the grid check.
  bool commit_shadow();
  // A frame starts on the active settings.
  void begin_frame();
  // Transmit position of the current frame fired on the strobe of fire_index.
  void begin_shot(int position, int64_t fire_index);
  // The frame in progress ends early: dropped with no beat written, else cut
  // after the given number of beats (kAnyPrefix when not known).
  void end_frame_early(size_t prefix);
  bool capture_open() const { return shot_open_; }

 private:
  void commit_now();
  void decode_shadow();
  Frame& open_frame();
  void arm_now();
  void act_on_command(uint32_t command);
  void finish_shot();
  void close_frame();
  void cut_frame();
  void resolve_front(bool dropped);
  void set_error(uint32_t bits);
  void set_irq(uint32_t bits);
  void count(uint32_t* counter);
  void form_sample(int64_t wall);

  Config config_;
  Settings shadow_;
  Settings active_;

  // Control and status registers
  uint32_t ctrl_ = 0;
  uint32_t err_ = 0;
  uint32_t irq_status_ = 0;
  uint32_t irq_enable_ = 0;
  uint32_t wdog_ = 4096;
  std::vector<uint32_t> ovr_ch_;
  uint32_t cnt_frames_ = 0;
  uint32_t cnt_shots_ = 0;
  uint32_t cnt_overrun_ = 0;
  uint32_t cnt_dropped_ = 0;
  bool commit_pending_ = false;
  std::array<uint32_t, 16> shadow_words_{};
  bool arm_pending_ = false;

  // Sequencing
  bool armed_ = false;
  bool in_frame_ = false;
  bool disarm_at_end_ = false;
  int tx_position_ = 0;
  bool shot_open_ = false;
  bool trigger_pending_ = false;
  int64_t disarm_grace_ = -1;  // last fire index of a trigger accepted before a disarm

  // Channel processing
  int64_t wall_ = 0;
  std::vector<ChannelState> channels_;
  std::vector<std::vector<int32_t>> z_history_;    // ring per channel
  std::vector<std::vector<Analytic>> analytic_;    // ring per channel
  std::vector<uint8_t> ovr_history_;               // any overrange, ring
  int64_t formed_ = -1;                            // last wall index with Q formed

  // Frames
  Capture capture_;
  int64_t capture_filled_ = 0;
  uint64_t frame_number_ = 0;
  std::deque<Frame> frames_;
  Frame last_frame_;
  size_t stream_position_ = 0;
  uint64_t frames_closed_ = 0;
  uint64_t frames_dropped_ = 0;

  std::vector<std::string> problems_;
  bool cycle_mode_ = false;
};

}  // namespace npa_tfm

#endif
