#include <cmath>
#include <cstdlib>
#include <stdexcept>

#include "npa_hilbert_table.h"
#include "npa_tfm_model.h"

namespace npa_tfm {

namespace {

bool power_of_two(int value) { return value > 0 && (value & (value - 1)) == 0; }

// Index of a captured sample, or -1 outside the capture, which reads as zero.
int64_t capture_at(int length, int lane, int64_t index) {
  if (index < 0 || index >= length) return -1;
  return static_cast<int64_t>(lane) * length + index;
}

}  // namespace

// CONFIGURATION
std::string check_config(const Config& config) {
  if (config.nch < 16 || config.nch > 128) return "NCH outside 16 .. 128";
  if (config.cps < 2 || config.cps > 8) return "CLK_PER_SAMPLE outside 2 .. 8";
  if (config.adc_w < 10 || config.adc_w > 16) return "ADC_W outside 10 .. 16";
  if (config.ascan_depth < 512 || config.ascan_depth > 4096 || !power_of_two(config.ascan_depth)) {
    return "ASCAN_DEPTH not a power of two from 512 to 4096";
  }
  if (config.npix_max < 4096 || config.npix_max > 65536 || !power_of_two(config.npix_max)) {
    return "NPIX_MAX not a power of two from 4096 to 65536";
  }
  return "";
}

Settings reset_settings(const Config& config) {
  Settings settings;
  settings.tx_first = 0;
  settings.tx_count = config.nch;
  settings.tx_stride = 1;
  settings.start = 0;
  settings.length = config.ascan_depth;
  settings.rx_weight.assign(config.nch, 1023);
  settings.tx_weight.assign(config.nch, 1023);
  settings.gain_trim.assign(config.nch, 0x4000);
  const std::vector<int16_t> table = npa::hilbert_default(kHilbertTaps);
  for (int k = 0; k < kHilbertTaps; ++k) settings.hilbert[k] = table.at(k);
  return settings;
}

std::string check_grid(const Config& config, const Settings& settings) {
  if (settings.nx % 4 != 0 || settings.nx < 16 || settings.nx > 256) {
    return "NX not a multiple of 4 from 16 to 256";
  }
  if (settings.nz < 1) return "NZ is zero";
  if (static_cast<int64_t>(settings.nx) * settings.nz > config.npix_max) {
    return "NX * NZ above NPIX_MAX";
  }
  if (settings.pitch_m != 1 && settings.pitch_m != 2 && settings.pitch_m != 4) {
    return "M not 1, 2 or 4";
  }
  if (settings.length % 4 != 0 || settings.length < 64 || settings.length > config.ascan_depth) {
    return "L not a multiple of 4 from 64 to ASCAN_DEPTH";
  }
  if (settings.tx_count > config.nch) return "TX_COUNT above NCH";
  if (settings.tx_count >= 1 &&
      settings.tx_first + (settings.tx_count - 1) * settings.tx_stride > config.nch - 1) {
    return "transmit list beyond NCH";
  }
  return "";
}

// SQUARE ROOT
uint64_t isqrt(uint64_t value) {
  uint64_t root = static_cast<uint64_t>(std::sqrt(static_cast<long double>(value)));
  while (root > 0 && (root > 0xFFFFFFFFull || root * root > value)) --root;
  while (root < 0xFFFFFFFFull && (root + 1) * (root + 1) <= value) ++root;
  return root;
}

// DELAYS
Lattice lattice(const Settings& settings, int64_t i, int y) {
  Lattice entry;
  entry.x = static_cast<int64_t>(settings.x_off) + i * settings.dx;
  entry.z = static_cast<int64_t>(settings.z0) + static_cast<int64_t>(y) * settings.dz;
  const uint64_t radicand = static_cast<uint64_t>(entry.x * entry.x) +
                            static_cast<uint64_t>(entry.z * entry.z);
  if (radicand >> 60) throw std::runtime_error("lattice radicand beyond 60 bits");
  entry.t = static_cast<int64_t>(isqrt(radicand));
  entry.aperture = std::llabs(entry.x) * 1024 <= static_cast<int64_t>(settings.aperture) * entry.z;
  return entry;
}

ReadPosition read_position(const Settings& settings, int tx, int rx, int column, int row) {
  const Lattice transmit = lattice(settings, column - static_cast<int64_t>(settings.pitch_m) * tx, row);
  const Lattice receive = lattice(settings, column - static_cast<int64_t>(settings.pitch_m) * rx, row);
  ReadPosition position;
  position.p = transmit.t + receive.t + settings.t0 - 1024 * static_cast<int64_t>(settings.start);
  position.p16 = asr(position.p + 32, 6);
  position.k = asr(position.p16, 4);
  position.f = static_cast<int>(position.p16 & 15);
  position.active = transmit.aperture && receive.aperture;
  return position;
}

double exact_round_trip(const Settings& settings, int tx, int rx, int column, int row) {
  const double z = (static_cast<double>(settings.z0) + static_cast<double>(row) * settings.dz) / 1024.0;
  const double xt = (settings.x_off + static_cast<double>(column - settings.pitch_m * tx) * settings.dx) / 1024.0;
  const double xr = (settings.x_off + static_cast<double>(column - settings.pitch_m * rx) * settings.dx) / 1024.0;
  return std::sqrt(xt * xt + z * z) + std::sqrt(xr * xr + z * z) + settings.t0 / 1024.0 -
         settings.start;
}

// CHANNEL PROCESSING
int32_t channel_sample(ChannelState* state, int raw, int adc_w, int dc_shift, int gain) {
  const int64_t sign = int64_t{1} << (adc_w - 1);
  const int64_t word = static_cast<int64_t>(raw) & ((int64_t{1} << adc_w) - 1);
  const int64_t x = (word ^ sign) - sign;
  const int64_t x16 = x * (int64_t{1} << (16 - adc_w));
  int64_t y = x16;
  if (dc_shift != 0) {
    const int64_t mean = state->mean;
    y = x16 - asr(mean, 16);
    const int64_t next = mean + asr(x16 * 65536 - mean, dc_shift);
    if (next < INT32_MIN || next > INT32_MAX) throw std::runtime_error("DC estimate beyond 32 bits");
    state->mean = static_cast<int32_t>(next);
  }
  return sat16(asr(y * gain + 8192, 14));
}

int32_t hilbert_q(const int32_t* window63, const std::array<int, kHilbertTaps>& coefficients) {
  const int32_t* centre = window63 + kHilbertDelay;
  int64_t sum = 0;
  for (int k = 0; k < kHilbertTaps; ++k) {
    const int64_t q = static_cast<int16_t>(coefficients[k]);
    sum += q * (static_cast<int64_t>(centre[-2 * k - 1]) - centre[2 * k + 1]);
  }
  return sat16(asr(sum + 16384, 15));
}

// PIXEL SUM
ComplexImage shot_terms(const Config& config, const Settings& settings, const Capture& capture) {
  const int nx = settings.nx;
  const int nz = settings.nz;
  const int length = settings.length;
  const int64_t lowest = -static_cast<int64_t>(settings.pitch_m) * (config.nch - 1);
  const int tx = capture.element;
  if (static_cast<int64_t>(capture.samples.size()) != static_cast<int64_t>(config.nch) * length) {
    throw std::runtime_error("capture size differs from NCH x L");
  }
  ComplexImage terms;
  terms.i.assign(static_cast<size_t>(nx) * nz, 0);
  terms.q.assign(static_cast<size_t>(nx) * nz, 0);
  std::vector<Lattice> row_entries(static_cast<size_t>(nx - lowest));
  for (int y = 0; y < nz; ++y) {
    for (int64_t i = lowest; i < nx; ++i) row_entries[static_cast<size_t>(i - lowest)] = lattice(settings, i, y);
    for (int j = 0; j < nx; ++j) {
      const Lattice& transmit = row_entries[static_cast<size_t>(j - settings.pitch_m * tx - lowest)];
      int64_t sum_i = 0;
      int64_t sum_q = 0;
      if (transmit.aperture) {
        for (int r = 0; r < config.nch; ++r) {
          const Lattice& receive = row_entries[static_cast<size_t>(j - settings.pitch_m * r - lowest)];
          if (!receive.aperture) continue;
          const int64_t p = transmit.t + receive.t + settings.t0 - 1024 * static_cast<int64_t>(settings.start);
          const int64_t p16 = asr(p + 32, 6);
          const int64_t k = asr(p16, 4);
          const int64_t f = p16 & 15;
          const int64_t first = capture_at(length, r, k);
          const int64_t second = capture_at(length, r, k + 1);
          const Analytic zero;
          const Analytic& a0 = first < 0 ? zero : capture.samples[static_cast<size_t>(first)];
          const Analytic& a1 = second < 0 ? zero : capture.samples[static_cast<size_t>(second)];
          const int64_t weight = settings.rx_weight[r];
          const int64_t v_i = (16 - f) * a0.i + f * a1.i;
          const int64_t v_q = (16 - f) * a0.q + f * a1.q;
          sum_i += asr(v_i * weight + 8192, 14);
          sum_q += asr(v_q * weight + 8192, 14);
        }
      }
      const int64_t tx_weight = settings.tx_weight[tx];
      const size_t pixel = static_cast<size_t>(y) * nx + j;
      terms.i[pixel] = asr(sum_i * tx_weight + 512, 10);
      terms.q[pixel] = asr(sum_q * tx_weight + 512, 10);
    }
  }
  return terms;
}

// OUTPUT
uint16_t output_pixel(int64_t i, int64_t q, int out_shift) {
  const uint64_t magnitude = isqrt(static_cast<uint64_t>(i * i) + static_cast<uint64_t>(q * q));
  uint64_t pixel = magnitude;
  if (out_shift > 0) pixel = (magnitude + (uint64_t{1} << (out_shift - 1))) >> out_shift;
  return static_cast<uint16_t>(pixel > 65535 ? 65535 : pixel);
}

std::vector<Beat> frame_beats(const Settings& settings, const std::vector<uint16_t>& pixels,
                              bool overrange) {
  const int per_row = settings.nx / 4;
  std::vector<Beat> beats;
  beats.reserve(static_cast<size_t>(per_row) * settings.nz);
  for (int y = 0; y < settings.nz; ++y) {
    for (int b = 0; b < per_row; ++b) {
      Beat beat;
      for (int lane = 0; lane < 4; ++lane) {
        const uint64_t pixel = pixels.at(static_cast<size_t>(y) * settings.nx + 4 * b + lane);
        beat.data |= pixel << (16 * lane);
      }
      if (b == 0) beat.user |= kUserRowStart;
      if (b == 0 && y == 0) beat.user |= kUserFrameStart;
      beats.push_back(beat);
    }
  }
  beats.back().last = true;
  if (overrange) beats.back().user |= kUserOverrange;
  return beats;
}

}  // namespace npa_tfm
