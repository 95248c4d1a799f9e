#include "echo.h"

#include <algorithm>
#include <cmath>
#include <stdexcept>

namespace npa_sim {

namespace {

constexpr double kPulseSpan = 5.0;  // pulse kept to +-5 sigma of its envelope
constexpr int kTTx = 2;
constexpr int kTxWindow = 4096;

uint64_t splitmix(uint64_t& state) {
  uint64_t value = (state += 0x9E3779B97F4A7C15ull);
  value = (value ^ (value >> 30)) * 0xBF58476D1CE4E5B9ull;
  value = (value ^ (value >> 27)) * 0x94D049BB133111EBull;
  return value ^ (value >> 31);
}

uint64_t rotate(uint64_t value, int bits) { return (value << bits) | (value >> (64 - bits)); }

}  // namespace

// RANDOM NUMBERS
Random::Random(uint64_t seed) {
  for (uint64_t& word : state_) word = splitmix(seed);
}

uint64_t Random::next() {
  const uint64_t result = rotate(state_[1] * 5, 7) * 9;
  const uint64_t shifted = state_[1] << 17;
  state_[2] ^= state_[0];
  state_[3] ^= state_[1];
  state_[1] ^= state_[2];
  state_[0] ^= state_[3];
  state_[2] ^= shifted;
  state_[3] = rotate(state_[3], 45);
  return result;
}

double Random::uniform() { return double(next() >> 11) * (1.0 / 9007199254740992.0); }

double Random::normal() {
  if (spare_valid_) {
    spare_valid_ = false;
    return spare_;
  }
  double u = 0.0;
  do {
    u = uniform();
  } while (u <= 0.0);
  const double v = uniform();
  const double radius = std::sqrt(-2.0 * std::log(u));
  spare_ = radius * std::sin(2.0 * M_PI * v);
  spare_valid_ = true;
  return radius * std::cos(2.0 * M_PI * v);
}

// SET-UP
EchoSynth::EchoSynth(const Scene& scene, int channels, int cps, int adc_width, double sample_rate, uint64_t seed)
    : channels_(channels),
      cps_(cps),
      adc_width_(adc_width),
      elements_(scene.elements > 0 ? scene.elements : channels),
      sample_rate_(sample_rate),
      random_(seed) {
  if (elements_ > channels_) throw std::runtime_error("scene has more elements than the build has channels");
  sample_mm_ = scene.velocity * 1000.0 / sample_rate_;
  frequency_ = scene.frequency;
  // Gaussian envelope whose spectrum is half its peak at +-bandwidth/2 around the centre.
  const double sigma_seconds = std::sqrt(2.0 * std::log(2.0)) / (M_PI * scene.bandwidth * scene.frequency);
  sigma_samples_ = sigma_seconds * sample_rate_;
  lag_samples_ = kPulseSpan * sigma_samples_;
  noise_rms_ = std::ldexp(std::pow(10.0, scene.noise_db / 20.0), adc_width_ - 1);
  dc_offset_ = scene.dc_offset;
  directivity_ = scene.directivity;
  reflectors_ = scene.reflectors;

  x_.assign(channels_, 0.0);
  for (int i = 0; i < elements_; i++) x_[i] = (i - (elements_ - 1) / 2.0) * scene.pitch;

  // The ring holds every sample that an echo can reach ahead of the current one.
  double longest = 0.0;
  for (const Reflector& reflector : reflectors_) {
    const double span = std::fabs(reflector.x) + x_[elements_ - 1] - x_[0];
    longest = std::max(longest, 2.0 * std::hypot(span, reflector.z + reflector.radius));
  }
  const double reach = longest / sample_mm_ + 2.0 * lag_samples_ + double(kTTx + kTxWindow) / cps_ + 64.0;
  size_t size = 1024;
  while (size < reach) size <<= 1;
  ring_mask_ = size - 1;
  ring_.assign(channels_, std::vector<double>(size, 0.0));
}

void EchoSynth::start_strobes(uint64_t first_cycle) {
  first_cycle_ = first_cycle;
  wall_ = 0;
}

void EchoSynth::begin_shot(int firing) { firing_ = std::max(1, firing); }

double EchoSynth::pulse(double cycles) const {
  const double samples = cycles / cps_;
  const double envelope = std::exp(-0.5 * samples * samples / (sigma_samples_ * sigma_samples_));
  return envelope * std::cos(2.0 * M_PI * frequency_ * samples / sample_rate_);
}

// ECHOES
// An echo is added to every future sample under its pulse, never to one at or
// before the fire edge, because the testbench has already driven those.
void EchoSynth::add_echo(int receiver, double arrival_cycle, double amplitude, uint64_t after_cycle) {
  const double half = kPulseSpan * sigma_samples_ * cps_;
  const double from = std::max(arrival_cycle - half, double(after_cycle) + 1.0);
  const double to = arrival_cycle + half;
  if (to < from) return;
  const double first = std::ceil((from - double(first_cycle_)) / cps_);
  const double last = std::floor((to - double(first_cycle_)) / cps_);
  if (last < 0) return;
  uint64_t wall = static_cast<uint64_t>(std::max(first, 0.0));
  if (wall < wall_) wall = wall_;
  const uint64_t end = static_cast<uint64_t>(last);
  if (end >= wall_ + ring_mask_) throw std::runtime_error("echo reaches past the synthesis ring");
  std::vector<double>& ring = ring_[receiver];
  for (; wall <= end; wall++) ring[wall & ring_mask_] += amplitude * pulse(strobe_cycle(wall) - arrival_cycle);
}

// Path in mm from the firing element at tx_x to the receiver, and the relative
// amplitude of its echo (spreading and directivity, not the reflector's level).
void EchoSynth::echo_path(const Reflector& reflector, double tx_x, int receiver, double* path,
                          double* amplitude) const {
  const double reference = std::hypot(reflector.x, reflector.z);
  *amplitude = 1.0;
  if (reflector.kind == ReflectorKind::kBackwall) {
    *path = std::hypot(x_[receiver] - tx_x, 2.0 * reflector.z);
    const double incidence = 2.0 * reflector.z / *path;
    *amplitude = std::sqrt(2.0 * reflector.z / *path) * (directivity_ ? incidence * incidence : 1.0);
    return;
  }
  const double out = std::hypot(reflector.x - tx_x, reflector.z);
  const double back = std::hypot(reflector.x - x_[receiver], reflector.z);
  *path = out + back - 2.0 * reflector.radius;
  if (reflector.kind == ReflectorKind::kHole) {
    *amplitude = std::sqrt(reference * reference / (out * back));
  } else {
    *amplitude = reference * reference / (out * back);
  }
  if (directivity_) *amplitude *= (reflector.z / out) * (reflector.z / back);
}

double EchoSynth::pulse_at(double samples) const {
  if (std::fabs(samples) > lag_samples_) return 0.0;
  return pulse(samples * cps_);
}

void EchoSynth::fire(int channel, uint64_t cycle) {
  if (channel >= elements_) return;
  const double tx = x_[channel];
  const double lag_cycles = lag_samples_ * cps_;
  const double per_mm = cps_ / sample_mm_;

  for (const Reflector& reflector : reflectors_) {
    const double full_scale = std::ldexp(std::pow(10.0, reflector.amplitude / 20.0), adc_width_ - 1);
    const double scale = full_scale / firing_;
    for (int rx = 0; rx < elements_; rx++) {
      double path = 0.0;
      double amplitude = 0.0;
      echo_path(reflector, tx, rx, &path, &amplitude);
      add_echo(rx, double(cycle) + lag_cycles + path * per_mm, scale * amplitude, cycle);
    }
  }
}

void EchoSynth::sample(uint64_t wall, int* adc, int* ovr) {
  if (wall != wall_) throw std::runtime_error("samples must be drawn in wall order");
  const int high = (1 << (adc_width_ - 1)) - 1;
  const int low = -(1 << (adc_width_ - 1));
  for (int i = 0; i < channels_; i++) {
    double& slot = ring_[i][wall & ring_mask_];
    double value = slot + dc_offset_;
    slot = 0.0;
    if (noise_rms_ > 0) value += noise_rms_ * random_.normal();
    const double rounded = std::nearbyint(value);
    int code = 0;
    int over = 0;
    if (rounded > high) {
      code = high;
      over = 1;
    } else if (rounded < low) {
      code = low;
      over = 1;
    } else {
      code = static_cast<int>(rounded);
    }
    if (over) clipped_++;
    adc[i] = code;
    ovr[i] = over;
  }
  wall_++;
}

}  // namespace npa_sim
