#include "das_reference.h"

#include <algorithm>
#include <cmath>
#include <complex>
#include <stdexcept>

namespace npa_sim {

namespace {

constexpr int kTTx = 2;
constexpr int kFinePerSample = 256;

// Cubic Lagrange basis on the nodes -2, -1, 0 and 1.
void lagrange(double x, double* tap) {
  tap[0] = -(x + 1.0) * x * (x - 1.0) / 6.0;
  tap[1] = (x + 2.0) * x * (x - 1.0) / 2.0;
  tap[2] = -(x + 2.0) * (x + 1.0) * (x - 1.0) / 2.0;
  tap[3] = (x + 2.0) * (x + 1.0) * x / 6.0;
}

int64_t sign_extend(uint64_t value, int bits) {
  const uint64_t sign = 1ull << (bits - 1);
  return static_cast<int64_t>((value ^ sign) - sign);
}

}  // namespace

DasReference::DasReference(const EchoSynth& synth, const LawTable& table, int start, int roll)
    : synth_(synth), table_(table), start_(start), roll_(roll), window_(256) {
  while (window_ < 2.0 * (synth_.lag_samples() + 48.0)) window_ *= 2;
}

double DasReference::geometric(const Reflector& reflector, const Law& tx, const Law& rx) const {
  const double out = std::hypot(reflector.x - tx.origin, reflector.z) - reflector.radius;
  const double back = std::hypot(reflector.x - rx.origin, reflector.z) - reflector.radius;
  return tx.t0 + (out + back) / synth_.sample_mm() + table_.delay_offset - start_;
}

// ELEMENT SIGNALS
// Every firing element launches at its own cycle step, as the block fires it.
std::vector<std::vector<DasReference::Arrival>> DasReference::arrivals(const Law& tx) const {
  const int elements = synth_.elements();
  const double cps = table_.cps;
  int firing = 0;
  for (int i = 0; i < elements; i++) firing += (tx.txap[i] >> 12) & 1;
  if (firing == 0) throw std::runtime_error("the transmit law fires no element");

  std::vector<std::vector<Arrival>> lanes(elements);
  for (const Reflector& reflector : synth_.reflectors()) {
    const double level = std::pow(10.0, reflector.amplitude / 20.0) / firing;
    for (int i = 0; i < elements; i++) {
      if (!((tx.txap[i] >> 12) & 1)) continue;
      const double fire = (kTTx + double(tx.txap[i] & 0xFFF)) / cps;
      for (int j = 0; j < elements; j++) {
        double path = 0.0;
        double amplitude = 0.0;
        synth_.echo_path(reflector, synth_.element_x(i), j, &path, &amplitude);
        lanes[j].push_back({fire + synth_.lag_samples() + path / synth_.sample_mm(), level * amplitude});
      }
    }
  }
  for (auto& lane : lanes) {
    std::sort(lane.begin(), lane.end(), [](const Arrival& a, const Arrival& b) { return a.time < b.time; });
  }
  return lanes;
}

double DasReference::signal(const std::vector<Arrival>& lane, double time) const {
  const double reach = synth_.lag_samples();
  auto first = std::lower_bound(lane.begin(), lane.end(), time - reach,
                                [](const Arrival& a, double t) { return a.time < t; });
  double sum = 0.0;
  for (auto it = first; it != lane.end() && it->time <= time + reach; ++it) {
    sum += it->amplitude * synth_.pulse_at(time - it->time);
  }
  return sum;
}

// APERTURE WEIGHTS
std::vector<double> DasReference::weights(const Law& rx, int n) const {
  const int elements = synth_.elements();
  std::vector<double> weight(elements, 0.0);
  const uint32_t shape = rx.header[4];
  const bool enabled = (shape >> 31) & 1;
  const int centre = shape & 0xFFFF;
  const int64_t half_start = (shape >> 16) & 0xFFF;
  const int taper_log2 = std::min(6u, (shape >> 28) & 0x7);
  const int64_t growth = rx.header[5] & 0xFFFFF;
  const int64_t half_max = rx.header[6] & 0xFFF;
  const int64_t growth_start = sign_extend(rx.header[7] & 0x1FFFF, 17);
  const int64_t half = std::min(half_max, half_start + ((std::max<int64_t>(n - growth_start, 0) * growth) >> 16));
  for (int i = 0; i < elements; i++) {
    const int64_t apod = (rx.txap[i] >> 16) & 0x3FF;
    if (!enabled) {
      weight[i] = double(apod);
      continue;
    }
    const int64_t distance = std::abs(16 * i - centre);
    const int64_t taper = distance <= half ? 1024 : std::max<int64_t>(0, 1024 - (distance - half) * (1 << (6 - taper_log2)));
    weight[i] = double((apod * taper + 512) >> 10);
  }
  return weight;
}

// BEAM
std::vector<double> DasReference::beam(const std::vector<std::vector<Arrival>>& lanes, const Law& rx, Delays mode,
                                       int first, int size) const {
  const int elements = synth_.elements();
  const double lambda = synth_.sample_mm();
  const double angle = rx.angle * M_PI / 180.0;
  const bool normalize = (rx.header[4] >> 31) & 1 && (rx.header[7] >> 31) & 1;

  // Knot accumulators with 31 fraction bits, run from the first formed sample.
  std::vector<std::vector<int64_t>> knot_delay;
  if (mode != Delays::kExact) {
    int loads[kKnots];
    int count = 0;
    int expect = -roll_;
    for (int k = 0; k < kKnots; k++) {
      const int position = (rx.header[k / 2] >> (16 * (k % 2))) & 0xFFFF;
      if (position < expect) break;
      loads[count++] = position;
      expect = position + 1;
    }
    knot_delay.assign(elements, std::vector<int64_t>(size, 0));
    for (int i = 0; i < elements; i++) {
      int64_t d = int64_t(rx.knots[i][0] & 0x3FFFF) << 25;
      int64_t s = 0;
      int64_t c = 0;
      int next = 0;
      for (int n = -roll_; n < first + size; n++) {
        if (next < count && n == loads[next]) {
          const uint64_t word = rx.knots[i][next];
          d = int64_t(word & 0x3FFFF) << 25;
          s = sign_extend((word >> 18) & 0x1FFFFF, 21) << 12;
          c = sign_extend((word >> 39) & 0x1FFFFFF, 25);
          next++;
        }
        if (n >= first) knot_delay[i][n - first] = d;
        if (next > 0) {
          d += s;
          s += c;
        }
      }
    }
  }

  std::vector<double> out(size, 0.0);
  for (int k = 0; k < size; k++) {
    const int n = first + k;
    const std::vector<double> weight = weights(rx, n);
    const double time = start_ + n - table_.delay_offset;
    const double range = std::max(0.0, (time - rx.t0) * lambda / 2.0);
    const double point_x = rx.origin + range * std::sin(angle);
    const double point_z = range * std::cos(angle);
    double sum = 0.0;
    double total = 0.0;
    for (int i = 0; i < elements; i++) {
      if (weight[i] == 0.0) continue;
      total += weight[i];
      double value = 0.0;
      if (mode == Delays::kExact) {
        const double extra = std::hypot(point_x - synth_.element_x(i), point_z) - range;
        value = signal(lanes[i], start_ + n - (table_.delay_offset - extra / lambda));
      } else if (mode == Delays::kKnots) {
        value = signal(lanes[i], start_ + n - std::ldexp(double(knot_delay[i][k]), -31));
      } else {
        const int64_t delay16 = (knot_delay[i][k] + (int64_t(1) << 26)) >> 27;
        const int64_t whole = delay16 >> 4;
        const int phase = static_cast<int>(delay16 & 15);
        const int64_t m0 = start_ + n - whole;
        double tap[4];
        lagrange(-phase / 16.0, tap);
        for (int j = 0; j < 4; j++) {
          const int64_t position = m0 - 2 + j;
          if (position >= 0 && tap[j] != 0.0) value += tap[j] * signal(lanes[i], double(position));
        }
      }
      sum += weight[i] * value;
    }
    out[k] = normalize ? (total > 0 ? sum / total : 0.0) : sum;
  }
  return out;
}

// ENVELOPE PEAK
// The analytic signal is formed as scipy.signal.hilbert forms it, and the
// same spectrum evaluated between samples interpolates its magnitude.
double DasReference::envelope_peak(const std::vector<double>& beam, int first) {
  const int size = static_cast<int>(beam.size());
  std::vector<std::complex<double>> spectrum(size / 2 + 1);
  for (int k = 0; k <= size / 2; k++) {
    std::complex<double> sum = 0.0;
    for (int n = 0; n < size; n++) sum += beam[n] * std::polar(1.0, -2.0 * M_PI * double(k) * n / size);
    const double gain = (k == 0 || 2 * k == size) ? 1.0 : 2.0;
    spectrum[k] = gain * sum / double(size);
  }
  auto magnitude = [&](double t) {
    std::complex<double> sum = 0.0;
    const std::complex<double> step = std::polar(1.0, 2.0 * M_PI * t / size);
    std::complex<double> turn = 1.0;
    for (int k = 0; k <= size / 2; k++) {
      sum += spectrum[k] * turn;
      turn *= step;
    }
    return std::abs(sum);
  };

  // The largest sample of the middle quarter, then a search to 1/256 sample.
  int best = size / 2;
  for (int n = size / 2 - size / 8; n < size / 2 + size / 8; n++) {
    if (magnitude(n) > magnitude(best)) best = n;
  }
  double peak = best;
  double largest = magnitude(best);
  for (int f = -kFinePerSample; f <= kFinePerSample; f++) {
    const double t = best + double(f) / kFinePerSample;
    const double value = magnitude(t);
    if (value > largest) {
      largest = value;
      peak = t;
    }
  }
  return first + peak;
}

TofBudget DasReference::measure(const Reflector& reflector, const Law& tx, const Law& rx) const {
  const double expected = geometric(reflector, tx, rx);
  const int first = static_cast<int>(std::lround(expected)) - window_ / 2;
  const auto lanes = arrivals(tx);
  TofBudget budget;
  budget.exact = envelope_peak(beam(lanes, rx, Delays::kExact, first, window_), first) - expected;
  budget.knots = envelope_peak(beam(lanes, rx, Delays::kKnots, first, window_), first) - expected;
  budget.rounded = envelope_peak(beam(lanes, rx, Delays::kRounded, first, window_), first) - expected;
  return budget;
}

std::vector<double> DasReference::exact_beam(const Reflector& reflector, const Law& tx, const Law& rx,
                                             int* first) const {
  *first = static_cast<int>(std::lround(geometric(reflector, tx, rx))) - window_ / 2;
  return beam(arrivals(tx), rx, Delays::kExact, *first, window_);
}

double DasReference::exact_error(const Reflector& reflector, const Law& tx, const Law& rx) const {
  int first = 0;
  const std::vector<double> exact = exact_beam(reflector, tx, rx, &first);
  return envelope_peak(exact, first) - geometric(reflector, tx, rx);
}

}  // namespace npa_sim
