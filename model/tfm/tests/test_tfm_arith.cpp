#include <cmath>
#include <cstdint>
#include <random>

#include "check.h"
#include "npa_tfm_model.h"

using namespace npa_tfm;

namespace {

// Grid with the elements on the pixels' columns and one-sample steps.
Settings plain_grid(const Config& config) {
  Settings settings = reset_settings(config);
  settings.nx = 16;
  settings.nz = 4;
  settings.length = 64;
  settings.pitch_m = 1;
  settings.x_off = 0;
  settings.z0 = 0;
  settings.dx = 1024;
  settings.dz = 1024;
  return settings;
}

void test_isqrt() {
  CHECK_EQ(isqrt(0), 0ull);
  CHECK_EQ(isqrt(1), 1ull);
  CHECK_EQ(isqrt(3), 1ull);
  CHECK_EQ(isqrt(4), 2ull);
  CHECK_EQ(isqrt(1048575), 1023ull);
  CHECK_EQ(isqrt(1048576), 1024ull);
  const uint64_t top = (uint64_t{1} << 60) - 1;
  CHECK_EQ(isqrt(top), 1073741823ull);
  CHECK_EQ(isqrt(uint64_t{1} << 60), 1073741824ull);

  // Squares and their neighbours near the top of the 60-bit range
  std::mt19937_64 random(7);
  int wrong = 0;
  for (int n = 0; n < 20000; ++n) {
    const uint64_t root = random() >> 34;
    const uint64_t square = root * root;
    if (isqrt(square) != root) ++wrong;
    if (square > 0 && isqrt(square - 1) != root - 1) ++wrong;
    if (isqrt(square + 2 * root) != root) ++wrong;
  }
  CHECK_EQ(wrong, 0);
}

// P = T0 at the pixel under element 0 for transmit and receive element 0, row 0.
void test_rounding() {
  const Config config;
  Settings settings = plain_grid(config);
  const int cases[][4] = {
      // T0, p16, k, f
      {0, 0, 0, 0},       {31, 0, 0, 0},       {32, 1, 0, 1},     {-32, 0, 0, 0},
      {-33, -1, -1, 15},  {-96, -1, -1, 15},   {-97, -2, -1, 14}, {-1024, -16, -1, 0},
      {-1025, -16, -1, 0}, {-1057, -17, -2, 15}, {1535, 24, 1, 8},  {16383, 256, 16, 0},
  };
  for (const auto& entry : cases) {
    settings.t0 = entry[0];
    const ReadPosition position = read_position(settings, 0, 0, 0, 0);
    CHECK_EQ(position.p, static_cast<int64_t>(entry[0]));
    CHECK_EQ(position.p16, static_cast<int64_t>(entry[1]));
    CHECK_EQ(position.k, static_cast<int64_t>(entry[2]));
    CHECK_EQ(position.f, entry[3]);
  }

  // S moves the position back by 1024 per sample.
  settings.t0 = 0;
  settings.start = 3;
  CHECK_EQ(read_position(settings, 0, 0, 0, 0).p16, int64_t{-48});
}

// Lattice entries worked by hand: a 3-4-5 triangle and the aperture edge.
void test_lattice() {
  const Config config;
  Settings settings = plain_grid(config);
  settings.x_off = 3 * 1024;
  settings.z0 = 4 * 1024;
  settings.aperture = 768;  // |X| <= 0.75 Z
  Lattice entry = lattice(settings, 0, 0);
  CHECK_EQ(entry.x, int64_t{3072});
  CHECK_EQ(entry.z, int64_t{4096});
  CHECK_EQ(entry.t, int64_t{5120});
  CHECK(entry.aperture);
  entry = lattice(settings, 1, 0);
  CHECK(!entry.aperture);
  CHECK_EQ(entry.t, static_cast<int64_t>(isqrt(4096ull * 4096 + 4096ull * 4096)));
  entry = lattice(settings, -6, 0);
  CHECK_EQ(entry.x, int64_t{-3072});
  CHECK(entry.aperture);
  entry = lattice(settings, -7, 0);
  CHECK(!entry.aperture);

  // Pitch of two columns: element 2 sits under column 4.
  settings.pitch_m = 2;
  settings.x_off = 0;
  const ReadPosition position = read_position(settings, 2, 2, 4, 0);
  CHECK_EQ(position.p, int64_t{2 * 4096});

  // The spec's bound on every pair against the double-precision round trip
  Settings odd = reset_settings(config);
  odd.nx = 64;
  odd.nz = 8;
  odd.pitch_m = 2;
  odd.x_off = -123457;
  odd.z0 = 987654;
  odd.dx = 1531;
  odd.dz = 3001;
  odd.t0 = -777;
  odd.start = 5;
  double worst = 0;
  for (int y = 0; y < odd.nz; ++y) {
    for (int j = 0; j < odd.nx; ++j) {
      for (int t = 0; t < config.nch; t += 7) {
        for (int r = 0; r < config.nch; ++r) {
          const double exact = exact_round_trip(odd, t, r, j, y);
          const double seen = static_cast<double>(read_position(odd, t, r, j, y).p16) / 16.0;
          worst = std::fmax(worst, std::fabs(seen - exact));
        }
      }
    }
  }
  CHECK(worst <= 1.0 / 32 + 1.0 / 512);
}

// Hand-worked channel samples at ADC_W 12.
void test_channel() {
  ChannelState state;
  CHECK_EQ(channel_sample(&state, 0xFFF, 12, 0, 0x4000), -16);
  CHECK_EQ(channel_sample(&state, 0xFFF, 12, 0, 0x6000), -24);
  CHECK_EQ(channel_sample(&state, 0x7FF, 12, 0, 0x8000), 32767);
  CHECK_EQ(channel_sample(&state, 0x800, 12, 0, 0xFFFF), -32768);
  CHECK_EQ(channel_sample(&state, 1, 12, 0, 0x2000), 8);
  CHECK_EQ(channel_sample(&state, 5, 16, 0, 0x4000), 5);
  CHECK_EQ(channel_sample(&state, 0x3FF, 10, 0, 0x4000), -64);
  CHECK_EQ(state.mean, 0);

  // DC estimate with k = 1: y uses the estimate before the update.
  CHECK_EQ(channel_sample(&state, 100, 12, 1, 0x4000), 1600);
  CHECK_EQ(state.mean, 1600 * 65536 / 2);
  CHECK_EQ(channel_sample(&state, 100, 12, 1, 0x4000), 800);
  CHECK_EQ(state.mean, 1600 * 65536 / 2 + 1600 * 65536 / 4);

  // The update floors toward minus infinity.
  ChannelState negative;
  CHECK_EQ(channel_sample(&negative, 0xFFF, 12, 3, 0x4000), -16);
  CHECK_EQ(negative.mean, -131072);
  CHECK_EQ(channel_sample(&negative, 0xFFF, 12, 3, 0x4000), -14);
}

void test_hilbert() {
  const Config config;
  const Settings settings = reset_settings(config);
  int32_t window[63] = {};
  window[31 + 1] = 32767;
  CHECK_EQ(hilbert_q(window, settings.hilbert), -20804);
  window[31 + 1] = 0;
  window[31 - 1] = 1;
  CHECK_EQ(hilbert_q(window, settings.hilbert), 1);
  window[31 - 1] = 0;
  window[31 + 31] = -32768;
  CHECK_EQ(hilbert_q(window, settings.hilbert), 25);

  // A full-scale alternating input saturates Q.
  for (int n = 0; n < 63; ++n) window[n] = 0;
  for (int k = 0; k < 16; ++k) {
    window[31 - 2 * k - 1] = 32767;
    window[31 + 2 * k + 1] = -32768;
  }
  CHECK_EQ(hilbert_q(window, settings.hilbert), 32767);
  for (int k = 0; k < 16; ++k) {
    window[31 - 2 * k - 1] = -32768;
    window[31 + 2 * k + 1] = 32767;
  }
  CHECK_EQ(hilbert_q(window, settings.hilbert), -32768);
}

void test_output() {
  CHECK_EQ(output_pixel(3, 4, 0), uint16_t{5});
  CHECK_EQ(output_pixel(-3, 4, 1), uint16_t{3});
  CHECK_EQ(output_pixel(6, 0, 2), uint16_t{2});
  CHECK_EQ(output_pixel(5, 0, 2), uint16_t{1});
  CHECK_EQ(output_pixel(1 << 20, 0, 0), uint16_t{65535});
  CHECK_EQ(output_pixel(1048568, 0, 4), uint16_t{65535});
  CHECK_EQ(output_pixel(1048567, 0, 4), uint16_t{65535});
  CHECK_EQ(output_pixel(1048551, 0, 4), uint16_t{65534});
  CHECK_EQ(output_pixel(-134217728, 0, 31), uint16_t{0});
  CHECK_EQ(output_pixel(-134217728, 0, 27), uint16_t{1});
}

// TF4: every lane and transmit at full scale and every weight at its largest, at NCH 64.
void test_full_scale() {
  Config config;
  config.nch = 64;
  Settings settings = reset_settings(config);
  settings.nx = 16;
  settings.nz = 1;
  settings.length = 64;
  settings.z0 = 100000;
  settings.x_off = 0;
  settings.dx = 128;
  settings.t0 = -180 * 1024;
  settings.pitch_m = 1;
  settings.aperture = 4095;

  for (int sign = 0; sign < 2; ++sign) {
    Capture capture;
    capture.element = 0;
    capture.samples.assign(static_cast<size_t>(config.nch) * settings.length,
                           Analytic{sign ? -32768 : 32767, sign ? 32767 : -32768});
    int64_t image_i = 0;
    int64_t image_q = 0;
    for (int transmit = 0; transmit < 64; ++transmit) {
      capture.element = 0;
      const ComplexImage terms = shot_terms(config, settings, capture);
      image_i += terms.i[0];
      image_q += terms.q[0];
      if (transmit == 0) {
        CHECK_EQ(terms.i[0], sign ? int64_t{-2093058} : int64_t{2092994});
        CHECK_EQ(terms.q[0], sign ? int64_t{2092994} : int64_t{-2093058});
      }
    }
    CHECK_EQ(image_i, sign ? int64_t{-133955712} : int64_t{133951616});
    const int64_t limit = int64_t{1} << 27;
    CHECK(image_i < limit && image_i >= -limit);
    CHECK(image_q < limit && image_q >= -limit);
    CHECK_EQ(output_pixel(image_i, image_q, 13), uint16_t{23125});
  }
}

void test_grid_check() {
  const Config config;
  const Settings good = reset_settings(config);
  CHECK(check_grid(config, good).empty());
  auto refused = [&](auto change) {
    Settings settings = good;
    change(settings);
    return !check_grid(config, settings).empty();
  };
  CHECK(refused([](Settings& s) { s.nx = 18; }));
  CHECK(refused([](Settings& s) { s.nx = 12; }));
  CHECK(refused([](Settings& s) { s.nx = 260; }));
  CHECK(!refused([](Settings& s) { s.nx = 20; }));
  CHECK(!refused([](Settings& s) { s.nx = 256; s.nz = 256; }));
  CHECK(refused([](Settings& s) { s.nx = 256; s.nz = 257; }));
  CHECK(refused([](Settings& s) { s.nz = 0; }));
  CHECK(refused([](Settings& s) { s.pitch_m = 3; }));
  CHECK(refused([](Settings& s) { s.pitch_m = 0; }));
  CHECK(!refused([](Settings& s) { s.pitch_m = 4; }));
  CHECK(refused([](Settings& s) { s.length = 65; }));
  CHECK(refused([](Settings& s) { s.length = 2046; }));
  CHECK(refused([](Settings& s) { s.length = 60; }));
  CHECK(refused([](Settings& s) { s.length = 2052; }));
  CHECK(!refused([](Settings& s) { s.length = 64; }));
  CHECK(!refused([](Settings& s) { s.length = 68; }));
  CHECK(refused([](Settings& s) { s.tx_first = 1; }));
  CHECK(refused([](Settings& s) { s.tx_first = 60; s.tx_count = 3; s.tx_stride = 2; }));
  CHECK(!refused([](Settings& s) { s.tx_first = 59; s.tx_count = 3; s.tx_stride = 2; }));
  CHECK(!refused([](Settings& s) { s.tx_first = 200; s.tx_count = 0; }));
  CHECK(refused([](Settings& s) { s.tx_first = 5; s.tx_count = 65; s.tx_stride = 0; }));
  CHECK(!refused([](Settings& s) { s.tx_first = 5; s.tx_count = 64; s.tx_stride = 0; }));
}

}  // namespace

int main() {
  test_isqrt();
  test_rounding();
  test_lattice();
  test_channel();
  test_hilbert();
  test_output();
  test_full_scale();
  test_grid_check();
  return check::finish("test_tfm_arith");
}
