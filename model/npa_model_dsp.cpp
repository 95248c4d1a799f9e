#include <algorithm>
#include <cstdlib>
#include <stdexcept>

#include "npa_dsp.h"

namespace npa {
namespace dsp {

// INTEGER HELPERS
int64_t saturate(int64_t value, int bits) {
  const int64_t high = (int64_t{1} << (bits - 1)) - 1;
  const int64_t low = -(int64_t{1} << (bits - 1));
  return std::min(high, std::max(low, value));
}

int64_t sign_extend(uint64_t value, int bits) {
  const uint64_t mask = bits >= 64 ? ~uint64_t{0} : (uint64_t{1} << bits) - 1;
  value &= mask;
  if (bits < 64 && (value >> (bits - 1)) & 1) value |= ~mask;
  return static_cast<int64_t>(value);
}

uint64_t isqrt(uint64_t value) {
  // Digit-by-digit square root, exact for every 64-bit value.
  uint64_t root = 0;
  uint64_t bit = uint64_t{1} << 62;
  while (bit > value) bit >>= 2;
  while (bit != 0) {
    if (value >= root + bit) {
      value -= root + bit;
      root = (root >> 1) + bit;
    } else {
      root >>= 1;
    }
    bit >>= 2;
  }
  return root;
}

// CHANNEL PROCESSING
int32_t adc_to_x16(int raw, int adc_width) {
  const int64_t x = sign_extend(static_cast<uint64_t>(static_cast<int64_t>(raw)), adc_width);
  return static_cast<int32_t>(x * (int64_t{1} << (16 - adc_width)));
}

int32_t DcFilter::step(int32_t x16, int shift) {
  if (shift == 0) return x16;
  const int64_t y = int64_t{x16} - asr(estimate, 16);
  const int64_t next = int64_t{estimate} + asr(int64_t{x16} * 65536 - estimate, shift);
  estimate = static_cast<int32_t>(sign_extend(static_cast<uint64_t>(next), 32));
  return static_cast<int32_t>(y);
}

int16_t gain_trim(int32_t y, uint16_t gain) {
  return static_cast<int16_t>(saturate(asr(int64_t{y} * gain + 8192, 14), 16));
}

// KNOT WORD
Knot decode_knot(uint64_t word) {
  Knot knot;
  knot.delay = static_cast<uint32_t>(word & 0x3FFFF);
  knot.slope = static_cast<int32_t>(sign_extend(word >> 18, 21));
  knot.slope_inc = static_cast<int32_t>(sign_extend(word >> 39, 25));
  return knot;
}

uint64_t encode_knot(const Knot& knot) {
  return (uint64_t{knot.delay} & 0x3FFFF) |
         ((static_cast<uint64_t>(static_cast<int64_t>(knot.slope)) & 0x1FFFFF) << 18) |
         ((static_cast<uint64_t>(static_cast<int64_t>(knot.slope_inc)) & 0x1FFFFFF) << 39);
}

// DELAY ACCUMULATORS
namespace {
constexpr int kDelayAccW = 56;
constexpr int kSlopeAccW = 41;
}  // namespace

void DelayGen::start(int channels, const std::array<uint16_t, kKnots>& positions,
                     const std::vector<uint64_t>& knots) {
  channels_ = channels;
  positions_ = positions;
  knots_.resize(knots.size());
  for (size_t idx = 0; idx < knots.size(); idx++) knots_[idx] = decode_knot(knots[idx]);
  delay_.assign(channels, 0);
  slope_.assign(channels, 0);
  for (int i = 0; i < channels; i++) delay_[i] = int64_t{knots_[i].delay} << 25;
  next_ = 0;
  last_ = -1;
}

void DelayGen::load(int n) {
  if (next_ >= kKnots || n != static_cast<int>(positions_[next_])) return;
  for (int i = 0; i < channels_; i++) {
    const Knot& knot = knots_[next_ * channels_ + i];
    delay_[i] = int64_t{knot.delay} << 25;
    slope_[i] = int64_t{knot.slope} * 4096;
  }
  last_ = next_;
  next_++;
}

void DelayGen::advance() {
  if (last_ < 0) return;
  for (int i = 0; i < channels_; i++) {
    delay_[i] = sign_extend(static_cast<uint64_t>(delay_[i] + slope_[i]), kDelayAccW);
    slope_[i] = sign_extend(
        static_cast<uint64_t>(slope_[i] + knots_[last_ * channels_ + i].slope_inc), kSlopeAccW);
  }
}

int64_t delay16(int64_t delay_acc) { return asr(delay_acc + (int64_t{1} << 26), 27); }

// APERTURE
Aperture decode_aperture(uint32_t word4, uint32_t word5, uint32_t word6, uint32_t word7) {
  Aperture aperture;
  aperture.center = word4 & 0xFFF;
  aperture.half_start = (word4 >> 16) & 0xFFF;
  aperture.taper_log2 = (word4 >> 28) & 0x7;
  aperture.enable = (word4 >> 31) & 1;
  aperture.growth = word5 & 0xFFFFF;
  aperture.half_max = word6 & 0xFFF;
  aperture.growth_start = static_cast<int32_t>(sign_extend(word7, 17));
  aperture.normalize = (word7 >> 31) & 1;
  return aperture;
}

uint32_t half_width(const Aperture& aperture, int n) {
  const int64_t depth = std::max<int64_t>(int64_t{n} - aperture.growth_start, 0);
  const uint64_t grown =
      uint64_t{aperture.half_start} + ((uint64_t(depth) * aperture.growth) >> 16);
  return static_cast<uint32_t>(std::min<uint64_t>(aperture.half_max, grown));
}

uint32_t taper(const Aperture& aperture, uint32_t half, int channel) {
  const int64_t distance = std::llabs(int64_t{16} * channel - aperture.center);
  if (distance <= half) return 1024;
  const int taper_log2 = std::min<int>(aperture.taper_log2, 6);
  const int64_t value = 1024 - (distance - half) * (int64_t{1} << (6 - taper_log2));
  return static_cast<uint32_t>(std::max<int64_t>(0, value));
}

uint32_t weight(const Aperture& aperture, uint32_t apod, int channel, int n) {
  if (!aperture.enable) return apod;
  const uint32_t tau = taper(aperture, half_width(aperture, n), channel);
  return (apod * tau + 512) >> 10;
}

double weight_exact(const Aperture& aperture, uint32_t apod, int channel, int n) {
  if (!aperture.enable) return apod;
  return apod * static_cast<double>(taper(aperture, half_width(aperture, n), channel)) / 1024.0;
}

// INTERPOLATION AND SUM
namespace {

int32_t round_ratio(int64_t num, int64_t den) {
  // Round half away from zero.
  const bool negative = (num < 0) != (den < 0);
  const int64_t magnitude = (2 * std::llabs(num) + std::llabs(den)) / (2 * std::llabs(den));
  return static_cast<int32_t>(negative ? -magnitude : magnitude);
}

std::array<std::array<int32_t, 4>, 16> build_table() {
  // Nodes -2, -1, 0, 1 scaled by 16, evaluated at -phase.
  std::array<std::array<int32_t, 4>, 16> table{};
  const int64_t nodes[4] = {-32, -16, 0, 16};
  for (int phase = 0; phase < 16; phase++) {
    const int64_t x = -phase;
    for (int j = 0; j < 4; j++) {
      int64_t num = 1;
      int64_t den = 1;
      for (int k = 0; k < 4; k++) {
        if (k == j) continue;
        num *= x - nodes[k];
        den *= nodes[j] - nodes[k];
      }
      table[phase][j] = round_ratio(num * 16384, den);
    }
  }
  return table;
}

}  // namespace

const std::array<std::array<int32_t, 4>, 16>& interp_table() {
  static const std::array<std::array<int32_t, 4>, 16> table = build_table();
  return table;
}

int32_t interpolate(int phase, const int32_t taps[4]) {
  const auto& row = interp_table()[phase];
  int64_t sum = 0;
  for (int j = 0; j < 4; j++) sum += int64_t{row[j]} * taps[j];
  return static_cast<int32_t>(asr(sum + 2048, 12));
}

double interpolate_exact(int phase, const int32_t taps[4]) {
  const double x = -phase / 16.0;
  const double nodes[4] = {-2.0, -1.0, 0.0, 1.0};
  double sum = 0.0;
  for (int j = 0; j < 4; j++) {
    double basis = 1.0;
    for (int k = 0; k < 4; k++) {
      if (k != j) basis *= (x - nodes[k]) / (nodes[j] - nodes[k]);
    }
    sum += basis * taps[j];
  }
  return sum;
}

int32_t beam_normalize(int64_t sum, int norm_shift) {
  return static_cast<int32_t>(
      saturate(asr(sum + (int64_t{1} << (5 + norm_shift)), 6 + norm_shift), 22));
}

// APERTURE GAIN
namespace {

std::array<uint32_t, 129> build_recip() {
  // T[j] = floor(2^32 / D + 1/2) = floor((2^33 + D) / 2D) with D = 2^16 + 512 j
  std::array<uint32_t, 129> table{};
  for (int j = 0; j <= 128; j++) {
    const uint64_t den = (uint64_t{1} << 16) + 512 * uint64_t(j);
    table[j] = static_cast<uint32_t>(((uint64_t{1} << 33) + den) / (2 * den));
  }
  return table;
}

}  // namespace

const std::array<uint32_t, 129>& recip_table() {
  static const std::array<uint32_t, 129> table = build_recip();
  return table;
}

int recip_exponent(uint32_t wsum) {
  int e = -1;
  while (wsum >> (e + 1)) e++;
  return e;
}

uint32_t recip(uint32_t wsum) {
  if (wsum == 0) return 0;
  const int e = recip_exponent(wsum);
  const uint64_t m = uint64_t{wsum} << (16 - e);
  const uint64_t offset = m - (uint64_t{1} << 16);
  const uint64_t j = offset >> kRecipFracW;
  const uint64_t t = offset & ((1u << kRecipFracW) - 1);
  const auto& table = recip_table();
  const uint64_t step = uint64_t{table[j]} - table[j + 1];
  return static_cast<uint32_t>(table[j] - ((step * t + 256) >> kRecipFracW));
}

int32_t aperture_gain(int32_t beam, uint32_t wsum, int norm_shift) {
  if (wsum == 0) return 0;
  const int64_t product = int64_t{beam} * recip(wsum);
  const int shift = 6 + recip_exponent(wsum) - norm_shift;
  const int64_t scaled =
      shift <= 0 ? product * (int64_t{1} << -shift) : asr(product + (int64_t{1} << (shift - 1)), shift);
  return static_cast<int32_t>(saturate(scaled, 22));
}

int32_t post_norm(int32_t beam, uint32_t wsum, int norm_shift, bool norm) {
  return norm ? aperture_gain(beam, wsum, norm_shift) : beam;
}

// ECHO PROCESSING
ChainOut echo_chain(const std::vector<int32_t>& x, int length, const EchoCoefs& coefs) {
  const int taps = static_cast<int>(coefs.hilbert.size());
  if (taps != 8 && taps != 16 && taps != 32) {
    throw std::logic_error("echo_chain: Hilbert table is not 8, 16 or 32 coefficients");
  }
  const int hil_delay = 2 * taps - 1;
  const int roll = kFirHalf + hil_delay;
  if (static_cast<int>(x.size()) != length + 2 * roll) {
    throw std::logic_error("echo_chain: beam length does not match the record");
  }
  auto b = [&](int n) -> int64_t { return x[n + roll]; };

  // FIR over k = 63 - R .. L + R - 1
  const int first_k = 2 * kFirHalf - 1 - roll;
  const int last_k = length + roll - 1;
  std::vector<int32_t> y(last_k - first_k + 1);
  for (int k = first_k; k <= last_k; k++) {
    int64_t acc = 0;
    for (int j = 0; j < kFirHalf; j++) {
      const int64_t near = b(k - j);
      const int64_t far = b(k - 63 + j);
      acc += int64_t{coefs.fir_a[j]} * (near + far) + int64_t{coefs.fir_b[j]} * (near - far);
    }
    y[k - first_k] = static_cast<int32_t>(saturate(asr(acc + 16384, 15), 22));
  }
  auto y_at = [&](int k) -> int64_t { return y[k - first_k]; };

  // HILBERT AND MAGNITUDE
  ChainOut out;
  out.in_phase.resize(length);
  out.quadrature.resize(length);
  out.magnitude.resize(length);
  for (int n = 0; n < length; n++) {
    const int centre = n + roll - 1 - hil_delay;
    int64_t acc = 0;
    for (int k = 0; k < taps; k++) {
      const int m = 2 * k + 1;
      acc += int64_t{coefs.hilbert[k]} * (y_at(centre - m) - y_at(centre + m));
    }
    const int64_t in_phase = y_at(centre);
    const int64_t quadrature = saturate(asr(acc + 16384, 15), 22);
    out.in_phase[n] = static_cast<int32_t>(in_phase);
    out.quadrature[n] = static_cast<int32_t>(quadrature);
    out.magnitude[n] = static_cast<uint32_t>(
        isqrt(static_cast<uint64_t>(in_phase * in_phase + quadrature * quadrature)));
  }
  return out;
}

std::vector<uint32_t> tcg_gain(const Tcg& tcg, int length) {
  std::vector<uint32_t> gain(length);
  int64_t acc = int64_t{tcg.gain[0]} << 16;
  int next = 0;
  int last = -1;
  for (int n = 0; n < length; n++) {
    if (next < kTcgPoints && n == static_cast<int>(tcg.position[next])) {
      acc = int64_t{tcg.gain[next]} << 16;
      last = next;
      next++;
    }
    gain[n] = static_cast<uint32_t>(acc >> 12);
    if (last >= 0) acc = std::min<int64_t>(0xFFFFFFFFLL, std::max<int64_t>(0, acc + tcg.slope[last]));
  }
  return gain;
}

uint32_t gained_envelope(uint32_t magnitude, uint32_t gain) {
  const uint64_t value = (uint64_t{magnitude} * gain + 2048) >> 12;
  return static_cast<uint32_t>(std::min<uint64_t>((1u << 22) - 1, value));
}

int32_t gained_rf(int32_t in_phase, uint32_t gain) {
  return static_cast<int32_t>(saturate(asr(int64_t{in_phase} * gain + 2048, 12), 22));
}

uint16_t output_rf(int32_t rf) {
  return static_cast<uint16_t>(static_cast<int16_t>(saturate(asr(int64_t{rf} + 32, 6), 16)));
}

uint16_t output_envelope(uint32_t envelope) {
  return static_cast<uint16_t>(std::min<uint64_t>(65535, (uint64_t{envelope} + 32) >> 6));
}

uint32_t amp16(uint32_t envelope) { return output_envelope(envelope); }

std::vector<uint16_t> decimate(const std::vector<uint16_t>& samples, int decim, bool envelope) {
  const int length = static_cast<int>(samples.size());
  std::vector<uint16_t> out;
  for (int base = 0; base < length; base += decim) {
    const int end = std::min(base + decim, length);
    int best = base;
    for (int n = base + 1; n < end; n++) {
      bool larger;
      if (envelope) {
        larger = samples[n] > samples[best];
      } else {
        const int magnitude = std::abs(static_cast<int>(static_cast<int16_t>(samples[n])));
        const int best_magnitude = std::abs(static_cast<int>(static_cast<int16_t>(samples[best])));
        larger = magnitude > best_magnitude;
      }
      if (larger) best = n;
    }
    out.push_back(samples[best]);
  }
  return out;
}

}  // namespace dsp
}  // namespace npa
