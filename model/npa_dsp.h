#ifndef NPA_DSP_H
#define NPA_DSP_H

#include <array>
#include <cstdint>
#include <vector>

namespace npa {

// FIXED NUMBERS
constexpr int kDMin = 8;
constexpr int kGuard = 32;
constexpr int kTSetup = 64;
constexpr int kTTx = 2;
constexpr int kTxWindow = 4096;
constexpr int kTDrain = 512;
constexpr int kKnots = 8;
constexpr int kGates = 4;
constexpr int kMaxima = 4;
constexpr int kTcgPoints = 16;
constexpr int kFirHalf = 32;
constexpr int kMaxChannels = 128;
constexpr int kMaxBeams = 8;
constexpr int kRecLenMin = 64;
constexpr int kRecLenMax = 16384;
constexpr int kOutFifo = 2048;
constexpr int kGateFifo = 256;
constexpr int kGateBeats = 8;

// BUILD-DEPENDENT NUMBERS
// Hilbert coefficient count N_H: 64 / cps rounded up to a power of two
constexpr int hil_coefs(int cps) {
  int count = 8;
  while (count * cps < 64) count *= 2;
  return count;
}
constexpr int hil_delay(int cps) { return 2 * hil_coefs(cps) - 1; }
constexpr int roll(int cps) { return 32 + hil_delay(cps); }
constexpr int start_min(int cps) { return roll(cps); }

namespace dsp {

// INTEGER HELPERS
inline int64_t asr(int64_t value, int shift) {
  // Floor division by a power of two, also for negative values.
  return value >= 0 ? value >> shift : -((-value + ((int64_t{1} << shift) - 1)) >> shift);
}
int64_t saturate(int64_t value, int bits);
int64_t sign_extend(uint64_t value, int bits);
uint64_t isqrt(uint64_t value);

// CHANNEL PROCESSING
int32_t adc_to_x16(int raw, int adc_width);

struct DcFilter {
  int32_t estimate = 0;
  int32_t step(int32_t x16, int shift);  // returns y
};

int16_t gain_trim(int32_t y, uint16_t gain);

// KNOT WORD
struct Knot {
  uint32_t delay;     // 2^-6 sample
  int32_t slope;      // 2^-19 sample per sample
  int32_t slope_inc;  // 2^-31 sample per sample^2
};

Knot decode_knot(uint64_t word);
uint64_t encode_knot(const Knot& knot);

// DELAY ACCUMULATORS OF ONE BEAM
class DelayGen {
 public:
  // knots[k * channels + i] is knot k of channel i
  void start(int channels, const std::array<uint16_t, kKnots>& positions,
             const std::vector<uint64_t>& knots);
  void load(int n);
  void advance();
  int64_t delay_acc(int channel) const { return delay_[channel]; }
  int64_t slope_acc(int channel) const { return slope_[channel]; }
  int next_knot() const { return next_; }
  int last_knot() const { return last_; }

 private:
  int channels_ = 0;
  std::array<uint16_t, kKnots> positions_{};
  std::vector<Knot> knots_;
  std::vector<int64_t> delay_;
  std::vector<int64_t> slope_;
  int next_ = 0;
  int last_ = -1;
};

int64_t delay16(int64_t delay_acc);  // rounded to 1/16 sample, not clamped

// APERTURE
struct Aperture {
  bool enable = false;
  bool normalize = false;    // aperture gain in the echo chain
  uint32_t center = 0;       // 1/16 element
  uint32_t half_start = 0;   // 1/16 element
  uint32_t growth = 0;       // 2^-16 of 1/16 element per sample
  uint32_t half_max = 0;     // 1/16 element
  uint32_t taper_log2 = 0;
  int32_t growth_start = 0;  // n_g, record samples
};

// Header words 4 to 7 (0x2210 .. 0x221C) of a law.
Aperture decode_aperture(uint32_t word4, uint32_t word5, uint32_t word6, uint32_t word7 = 0);
uint32_t half_width(const Aperture& aperture, int n);
uint32_t taper(const Aperture& aperture, uint32_t half, int channel);
uint32_t weight(const Aperture& aperture, uint32_t apod, int channel, int n);
double weight_exact(const Aperture& aperture, uint32_t apod, int channel, int n);

// INTERPOLATION AND SUM
const std::array<std::array<int32_t, 4>, 16>& interp_table();
int32_t interpolate(int phase, const int32_t taps[4]);
double interpolate_exact(int phase, const int32_t taps[4]);
int32_t beam_normalize(int64_t sum, int norm_shift);

// APERTURE GAIN
constexpr int kWsumW = 17;
constexpr int kRecipFracW = 9;
const std::array<uint32_t, 129>& recip_table();
uint32_t recip(uint32_t wsum);      // r, with m r close to 2^32
int recip_exponent(uint32_t wsum);  // e = floor(log2 W)
int32_t aperture_gain(int32_t beam, uint32_t wsum, int norm_shift);
// What the aperture-gain stage passes on for one beam sample.
int32_t post_norm(int32_t beam, uint32_t wsum, int norm_shift, bool norm);

// ECHO PROCESSING
struct EchoCoefs {
  std::array<int16_t, kFirHalf> fir_a{};
  std::array<int16_t, kFirHalf> fir_b{};
  std::vector<int16_t> hilbert;  // q_1, q_3 .. q_(2 N_H - 1)
};

struct ChainOut {
  std::vector<int32_t> in_phase;    // Ir[n]
  std::vector<int32_t> quadrature;  // Q[n + R - 1]
  std::vector<uint32_t> magnitude;  // Mr[n]
};

// x holds the chain input x[n] for n = -R .. L + R - 1, where R follows the
// Hilbert length (hilbert.size() = N_H).
ChainOut echo_chain(const std::vector<int32_t>& x, int length, const EchoCoefs& coefs);

struct Tcg {
  std::array<uint16_t, kTcgPoints> position{};
  std::array<uint16_t, kTcgPoints> gain{};
  std::array<int32_t, kTcgPoints> slope{};
};

std::vector<uint32_t> tcg_gain(const Tcg& tcg, int length);  // gu[n]
uint32_t gained_envelope(uint32_t magnitude, uint32_t gain);
int32_t gained_rf(int32_t in_phase, uint32_t gain);
uint16_t output_rf(int32_t rf);
uint16_t output_envelope(uint32_t envelope);
uint32_t amp16(uint32_t envelope);
std::vector<uint16_t> decimate(const std::vector<uint16_t>& samples, int decim, bool envelope);

// GATES
struct GateCfg {
  uint32_t start = 0;
  uint32_t length = 0;
  uint32_t threshold = 0;
  bool enable = false;
  bool follow = false;
};

struct GateOut {
  bool open = false;
  bool crossed = false;
  bool fit_valid = false;
  uint32_t amplitude = 0;
  uint32_t position = 0;  // 1/16 sample
  uint32_t crossing = 0;  // 1/16 sample
  uint32_t peak_index = 0;
  int64_t cross_sample = -1;
};

struct GateResult {
  std::array<GateOut, kGates> gate{};
  int maxima = 0;
  std::array<uint32_t, kMaxima> max_amplitude{};
  std::array<uint32_t, kMaxima> max_index{};
};

GateCfg decode_gate(uint32_t word0, uint32_t word1, bool may_follow);
// The peak fit runs through c - k, c and c + k with k = 2^fit_span_log2.
GateResult evaluate_gates(const std::vector<uint32_t>& envelope,
                          const std::vector<uint32_t>& ungained,
                          const std::array<GateCfg, kGates>& cfg, int fit_span_log2);

}  // namespace dsp
}  // namespace npa

#endif
