#include <cmath>
#include <cstdint>
#include <random>
#include <vector>

#include "check.h"
#include "npa_dsp.h"

using namespace npa;

namespace {

// CHANNEL PROCESSING
void test_adc() {
  CHECK_EQ(dsp::adc_to_x16(0x3FF, 10), -64);
  CHECK_EQ(dsp::adc_to_x16(-512, 10), -32768);
  CHECK_EQ(dsp::adc_to_x16(511, 10), 32704);
  CHECK_EQ(dsp::adc_to_x16(100, 12), 1600);
  CHECK_EQ(dsp::adc_to_x16(-32768, 16), -32768);
  CHECK_EQ(dsp::adc_to_x16(0xFFFF, 16), -1);
}

void test_dc_filter() {
  dsp::DcFilter bypass;
  bypass.estimate = 12345;
  CHECK_EQ(bypass.step(-700, 0), -700);
  CHECK_EQ(bypass.estimate, 12345);

  // x = 100 at 12 bits, k = 1
  dsp::DcFilter halving;
  CHECK_EQ(halving.step(1600, 1), 1600);
  CHECK_EQ(halving.estimate, 52428800);
  CHECK_EQ(halving.step(1600, 1), 800);
  CHECK_EQ(halving.estimate, 78643200);
  CHECK_EQ(halving.step(1600, 1), 400);
  CHECK_EQ(halving.estimate, 91750400);

  // x = -1 at 12 bits, k = 3, floors toward minus infinity
  dsp::DcFilter negative;
  CHECK_EQ(negative.step(-16, 3), -16);
  CHECK_EQ(negative.estimate, -131072);
  CHECK_EQ(negative.step(-16, 3), -14);
  CHECK_EQ(negative.estimate, -245760);
  CHECK_EQ(negative.step(-16, 3), -12);
  CHECK_EQ(negative.estimate, -346112);

  dsp::DcFilter small;
  small.estimate = 5;
  CHECK_EQ(small.step(0, 2), 0);
  CHECK_EQ(small.estimate, 3);

  // widest y and an update that needs 33 bits
  dsp::DcFilter extreme;
  extreme.estimate = INT32_MIN;
  CHECK_EQ(extreme.step(32767, 1), 65535);
  CHECK_EQ(extreme.estimate, -32768);
}

void test_gain_trim() {
  CHECK_EQ(dsp::gain_trim(1000, 0x4000), 1000);
  CHECK_EQ(dsp::gain_trim(3, 0x6000), 5);
  CHECK_EQ(dsp::gain_trim(-3, 0x6000), -4);
  CHECK_EQ(dsp::gain_trim(1, 0x2000), 1);
  CHECK_EQ(dsp::gain_trim(-1, 0x2000), 0);
  CHECK_EQ(dsp::gain_trim(65535, 0x4000), 32767);
  CHECK_EQ(dsp::gain_trim(-65535, 0x4000), -32768);
  CHECK_EQ(dsp::gain_trim(32767, 0xFFFF), 32767);
  CHECK_EQ(dsp::gain_trim(-40000, 0x0000), 0);
}

// INTERPOLATOR
long double lagrange(int phase, int tap) {
  const long double nodes[4] = {-2.0L, -1.0L, 0.0L, 1.0L};
  const long double x = -static_cast<long double>(phase) / 16.0L;
  long double value = 1.0L;
  for (int k = 0; k < 4; k++) {
    if (k != tap) value *= (x - nodes[k]) / (nodes[tap] - nodes[k]);
  }
  return value;
}

void test_interp_table() {
  const auto& table = dsp::interp_table();
  for (int phase = 0; phase < 16; phase++) {
    int sum = 0;
    for (int j = 0; j < 4; j++) {
      const long double scaled = lagrange(phase, j) * 16384.0L;
      const long double rounded = scaled < 0 ? -std::floor(-scaled + 0.5L) : std::floor(scaled + 0.5L);
      CHECK_EQ(table[phase][j], static_cast<int32_t>(rounded));
      sum += table[phase][j];
    }
    CHECK_EQ(sum, 16384);
    if (phase > 0) {
      for (int j = 0; j < 4; j++) CHECK_EQ(table[phase][j], table[16 - phase][3 - j]);
    }
  }

  const std::array<int32_t, 4> phase0 = {0, 0, 16384, 0};
  const std::array<int32_t, 4> phase1 = {-170, 1054, 15810, -310};
  const std::array<int32_t, 4> phase3 = {-494, 3306, 14326, -754};
  const std::array<int32_t, 4> phase4 = {-640, 4480, 13440, -896};
  const std::array<int32_t, 4> phase8 = {-1024, 9216, 9216, -1024};
  const std::array<int32_t, 4> phase15 = {-310, 15810, 1054, -170};
  CHECK(table[0] == phase0);
  CHECK(table[1] == phase1);
  CHECK(table[3] == phase3);
  CHECK(table[4] == phase4);
  CHECK(table[8] == phase8);
  CHECK(table[15] == phase15);
}

void test_interpolate() {
  const int32_t centre[4] = {0, 1000, 0, 0};
  const int32_t early[4] = {1000, 0, 0, 0};
  const int32_t ramp[4] = {-7, 3, 11, 19};
  CHECK_EQ(dsp::interpolate(8, centre), 2250);
  CHECK_EQ(dsp::interpolate(8, early), -250);
  CHECK_EQ(dsp::interpolate(0, ramp), 44);
  CHECK_EQ(dsp::interpolate(15, early), -76);
  CHECK_EQ(dsp::interpolate(15, centre), 3860);
  CHECK_NEAR(dsp::interpolate_exact(8, centre), 562.5, 1e-12);
  CHECK_NEAR(dsp::interpolate_exact(0, ramp), 11.0, 1e-12);
  // A cubic is interpolated exactly: p(x) = x^3 - 2x + 5 at nodes -2..1, read at x = -phase/16.
  const int32_t cubic[4] = {1, 6, 5, 4};
  for (int phase = 0; phase < 16; phase++) {
    const double x = -phase / 16.0;
    CHECK_NEAR(dsp::interpolate_exact(phase, cubic), x * x * x - 2 * x + 5, 1e-12);
  }
}

void test_normalize() {
  CHECK_EQ(dsp::beam_normalize(4092000, 0), 63938);
  CHECK_EQ(dsp::beam_normalize(-255750, 0), -3996);
  CHECK_EQ(dsp::beam_normalize(int64_t{1} << 40, 0), (1 << 21) - 1);
  CHECK_EQ(dsp::beam_normalize(-(int64_t{1} << 40), 0), -(1 << 21));
  CHECK_EQ(dsp::beam_normalize(12288 - 4096, 7), 1);
  CHECK_EQ(dsp::beam_normalize(4095, 7), 0);
  CHECK_EQ(dsp::beam_normalize(-4097, 7), -1);
}

// KNOTS AND DELAY ACCUMULATORS
void test_knot_word() {
  std::mt19937_64 random(11);
  for (int trial = 0; trial < 1000; trial++) {
    const uint64_t word = random();
    CHECK_EQ(dsp::encode_knot(dsp::decode_knot(word)), word);
  }
  const uint64_t word = (uint64_t{0x1FFFFFF} << 39) | (uint64_t{0x100000} << 18) | 0x3FFFF;
  const dsp::Knot knot = dsp::decode_knot(word);
  CHECK_EQ(knot.delay, 0x3FFFFu);
  CHECK_EQ(knot.slope, -(1 << 20));
  CHECK_EQ(knot.slope_inc, -1);
}

void test_delay16() {
  CHECK_EQ(dsp::delay16((int64_t{1} << 26) - 1), 0);
  CHECK_EQ(dsp::delay16(int64_t{1} << 26), 1);
  CHECK_EQ(dsp::delay16(-(int64_t{1} << 26)), 0);
  CHECK_EQ(dsp::delay16(-(int64_t{1} << 26) - 1), -1);
  // D = 224 (3.5 samples) gives 56/16
  CHECK_EQ(dsp::delay16(int64_t{224} << 25), 56);
  CHECK_EQ(dsp::delay16(int64_t{14396} << 25), 3599);
}

// Exact segment polynomial at sample n, in 2^-31 sample.
__int128 exact_delay(const std::array<uint16_t, kKnots>& positions, const std::vector<dsp::Knot>& knots,
                     int64_t n) {
  int loaded = -1;
  int next = 0;
  for (int k = 0; k < kKnots; k++) {
    if (next == k && positions[k] <= n && (k == 0 || positions[k] > positions[k - 1])) {
      loaded = k;
      next = k + 1;
    }
  }
  if (loaded < 0) return static_cast<__int128>(knots[0].delay) << 25;
  const __int128 m = n - positions[loaded];
  const dsp::Knot& knot = knots[loaded];
  return (static_cast<__int128>(knot.delay) << 25) + static_cast<__int128>(knot.slope) * 4096 * m +
         static_cast<__int128>(knot.slope_inc) * m * (m - 1) / 2;
}

void check_generator(const std::array<uint16_t, kKnots>& positions, const std::vector<dsp::Knot>& knots,
                     int last_n) {
  std::vector<uint64_t> words;
  for (const dsp::Knot& knot : knots) words.push_back(dsp::encode_knot(knot));
  dsp::DelayGen generator;
  generator.start(1, positions, words);
  int mismatches = 0;
  for (int n = -kRoll; n <= last_n; n++) {
    generator.load(n);
    if (static_cast<__int128>(generator.delay_acc(0)) != exact_delay(positions, knots, n)) mismatches++;
    generator.advance();
  }
  CHECK_EQ(mismatches, 0);
}

void test_delay_generator() {
  std::mt19937 random(5);
  std::uniform_int_distribution<int> delay(0, (1 << 18) - 1);
  std::uniform_int_distribution<int> slope(-(1 << 20), (1 << 20) - 1);
  std::uniform_int_distribution<int> inc(-(1 << 24), (1 << 24) - 1);

  // random increasing knots over the longest record
  for (int trial = 0; trial < 20; trial++) {
    std::array<uint16_t, kKnots> positions{};
    std::vector<dsp::Knot> knots(kKnots);
    int at = trial % 3 == 0 ? 0 : trial * 7;
    for (int k = 0; k < kKnots; k++) {
      positions[k] = static_cast<uint16_t>(at);
      at += 1 + static_cast<int>(random() % 2400);
      knots[k] = dsp::Knot{static_cast<uint32_t>(delay(random)), slope(random), inc(random)};
    }
    check_generator(positions, knots, kRecLenMax + kRoll - 1);
  }

  // one segment of 16,430 samples with extreme slope and increment
  std::array<uint16_t, kKnots> single{};
  single.fill(0xFFFF);
  single[0] = 0;
  std::vector<dsp::Knot> extreme(kKnots, dsp::Knot{0, 0, 0});
  extreme[0] = dsp::Knot{0x3FFFF, (1 << 20) - 1, -(1 << 24)};
  check_generator(single, extreme, kRecLenMax + kRoll - 1);

  // slope changes sign at m = 64
  std::vector<dsp::Knot> turning(kKnots, dsp::Knot{0, 0, 0});
  turning[0] = dsp::Knot{64 * 100, 1 << 18, -(1 << 24)};
  std::vector<uint64_t> words;
  for (const dsp::Knot& knot : turning) words.push_back(dsp::encode_knot(knot));
  dsp::DelayGen generator;
  generator.start(1, single, words);
  int64_t previous = 0;
  int peak = -1;
  for (int n = 0; n < 200; n++) {
    generator.load(n);
    if (n > 0 && generator.delay_acc(0) < previous && peak < 0) peak = n - 1;
    previous = generator.delay_acc(0);
    generator.advance();
  }
  CHECK_EQ(peak, 65);

  // positions not increasing: knot 2 and later never load
  std::array<uint16_t, kKnots> stuck = {5, 9, 9, 20, 30, 40, 50, 60};
  std::vector<dsp::Knot> knots(kKnots);
  for (int k = 0; k < kKnots; k++) knots[k] = dsp::Knot{static_cast<uint32_t>(64 * (k + 1)), 1 << 19, 0};
  words.clear();
  for (const dsp::Knot& knot : knots) words.push_back(dsp::encode_knot(knot));
  generator.start(1, stuck, words);
  for (int n = -kRoll; n <= 100; n++) {
    generator.load(n);
    if (n < 5) CHECK_EQ(generator.delay_acc(0), int64_t{64} << 25);
    if (n == 5) CHECK_EQ(generator.delay_acc(0), int64_t{64} << 25);
    if (n == 9) CHECK_EQ(generator.delay_acc(0), int64_t{128} << 25);
    if (n == 100) CHECK_EQ(generator.delay_acc(0), (int64_t{128} << 25) + (int64_t{1} << 31) * 91);
    generator.advance();
  }
  CHECK_EQ(generator.last_knot(), 1);

  // no knot reached: the delay holds D_0 whatever the slopes
  std::array<uint16_t, kKnots> never{};
  never.fill(0xFFFF);
  words.clear();
  for (const dsp::Knot& knot : knots) words.push_back(dsp::encode_knot(knot));
  generator.start(1, never, words);
  for (int n = -kRoll; n < 500; n++) {
    generator.load(n);
    generator.advance();
  }
  CHECK_EQ(generator.delay_acc(0), int64_t{64} << 25);
  CHECK_EQ(generator.last_knot(), -1);
}

// APERTURE
void test_aperture() {
  dsp::Aperture aperture;
  aperture.enable = true;
  aperture.center = 80;
  aperture.half_start = 16;
  aperture.half_max = 100;
  aperture.taper_log2 = 2;
  CHECK_EQ(dsp::taper(aperture, 16, 5), 1024u);
  CHECK_EQ(dsp::taper(aperture, 16, 6), 1024u);
  CHECK_EQ(dsp::taper(aperture, 16, 4), 1024u);
  CHECK_EQ(dsp::taper(aperture, 16, 7), 768u);
  CHECK_EQ(dsp::taper(aperture, 16, 9), 256u);
  CHECK_EQ(dsp::taper(aperture, 16, 10), 0u);
  CHECK_EQ(dsp::taper(aperture, 16, 11), 0u);
  CHECK_EQ(dsp::taper(aperture, 16, 1), 256u);
  CHECK_EQ(dsp::weight(aperture, 1000, 7, 0), 750u);
  CHECK_EQ(dsp::weight(aperture, 1000, 9, 0), 250u);
  CHECK_EQ(dsp::weight(aperture, 1023, 5, 0), 1023u);
  CHECK_NEAR(dsp::weight_exact(aperture, 1000, 7, 0), 750.0, 0.0);

  dsp::Aperture growing;
  growing.enable = true;
  growing.growth = 0x8000;
  growing.half_max = 40;
  CHECK_EQ(dsp::half_width(growing, -5), 0u);
  CHECK_EQ(dsp::half_width(growing, 10), 5u);
  CHECK_EQ(dsp::half_width(growing, 11), 5u);
  CHECK_EQ(dsp::half_width(growing, 100), 40u);
  growing.growth = 0xFFFFF;
  growing.half_max = 0xFFF;
  CHECK_EQ(dsp::half_width(growing, 16383), 0xFFFu);

  dsp::Aperture steep = aperture;
  steep.taper_log2 = 7;
  CHECK_EQ(dsp::taper(steep, 16, 7), 1008u);

  dsp::Aperture single;
  single.enable = true;
  single.center = 48;
  CHECK_EQ(dsp::weight(single, 700, 3, 200), 700u);
  CHECK_EQ(dsp::weight(single, 700, 2, 200), 0u);
  CHECK_EQ(dsp::weight(single, 700, 4, 200), 0u);

  dsp::Aperture off = single;
  off.enable = false;
  CHECK_EQ(dsp::weight(off, 700, 9, 0), 700u);

  const dsp::Aperture decoded = dsp::decode_aperture(0xA123F456u, 0xFFF12345u, 0xFFFFF789u);
  CHECK_EQ(decoded.center, 0x456u);
  CHECK_EQ(decoded.half_start, 0x123u);
  CHECK_EQ(decoded.taper_log2, 2u);
  CHECK_EQ(decoded.enable, true);
  CHECK_EQ(decoded.growth, 0x12345u);
  CHECK_EQ(decoded.half_max, 0x789u);
}

// ECHO PROCESSING
dsp::EchoCoefs reset_coefs() {
  dsp::EchoCoefs coefs;
  coefs.fir_a[31] = 16384;
  coefs.fir_b[31] = 16384;
  coefs.hilbert = {20676, 6415, 3319, 1877, 1044, 539, 253, 124};
  return coefs;
}

void test_isqrt() {
  CHECK_EQ(dsp::isqrt(0), 0u);
  CHECK_EQ(dsp::isqrt(1), 1u);
  CHECK_EQ(dsp::isqrt(3), 1u);
  CHECK_EQ(dsp::isqrt(4), 2u);
  CHECK_EQ(dsp::isqrt(15), 3u);
  CHECK_EQ(dsp::isqrt(16), 4u);
  CHECK_EQ(dsp::isqrt(25), 5u);
  CHECK_EQ(dsp::isqrt((uint64_t{1} << 44) - 1), (uint64_t{1} << 22) - 1);
  const uint64_t root = (uint64_t{1} << 22) + 3;
  CHECK_EQ(dsp::isqrt(root * root - 1), root - 1);
  CHECK_EQ(dsp::isqrt(root * root), root);
  std::mt19937_64 random(3);
  int bad = 0;
  for (int trial = 0; trial < 100000; trial++) {
    const uint64_t value = random() >> (20 + trial % 20);
    const unsigned __int128 r = dsp::isqrt(value);
    if (!(r * r <= value && (r + 1) * (r + 1) > value)) bad++;
  }
  CHECK_EQ(bad, 0);
}

void test_fir() {
  const int length = 64;
  std::vector<int32_t> beam(length + 2 * kRoll, 0);
  beam[10 + kRoll] = 32768;

  dsp::EchoCoefs coefs;
  std::mt19937 random(9);
  std::uniform_int_distribution<int> coef(-16384, 16383);
  int h[64];
  for (int j = 0; j < 32; j++) {
    coefs.fir_a[j] = static_cast<int16_t>(coef(random));
    coefs.fir_b[j] = static_cast<int16_t>(coef(random));
    h[j] = coefs.fir_a[j] + coefs.fir_b[j];
    h[63 - j] = coefs.fir_a[j] - coefs.fir_b[j];
  }
  const dsp::ChainOut out = dsp::echo_chain(beam, length, coefs);
  int bad = 0;
  for (int n = 0; n < length; n++) {
    const int expected = n + 21 <= 63 ? h[n + 21] : 0;
    if (out.in_phase[n] != expected) bad++;
    if (out.quadrature[n] != 0) bad++;
    if (out.magnitude[n] != static_cast<uint32_t>(std::abs(expected))) bad++;
  }
  CHECK_EQ(bad, 0);

  // reset filters pass b through
  std::vector<int32_t> noise(length + 2 * kRoll);
  std::uniform_int_distribution<int32_t> value(-(1 << 20), (1 << 20));
  for (auto& sample : noise) sample = value(random);
  const dsp::ChainOut through = dsp::echo_chain(noise, length, reset_coefs());
  bad = 0;
  for (int n = 0; n < length; n++) {
    if (through.in_phase[n] != noise[n + kRoll]) bad++;
  }
  CHECK_EQ(bad, 0);

  // saturation at 22 bits
  std::vector<int32_t> full(length + 2 * kRoll, (1 << 21) - 1);
  dsp::EchoCoefs loud;
  loud.fir_a.fill(32767);
  CHECK_EQ(dsp::echo_chain(full, length, loud).in_phase[5], (1 << 21) - 1);
  loud.fir_a.fill(-32768);
  CHECK_EQ(dsp::echo_chain(full, length, loud).in_phase[5], -(1 << 21));
}

void test_hilbert() {
  const int length = 64;
  std::vector<int32_t> beam(length + 2 * kRoll, 0);
  beam[20 + kRoll] = 32768;
  const dsp::ChainOut out = dsp::echo_chain(beam, length, reset_coefs());
  const int q[8] = {20676, 6415, 3319, 1877, 1044, 539, 253, 124};
  CHECK_EQ(out.in_phase[20], 32768);
  CHECK_EQ(out.quadrature[20], 0);
  CHECK_EQ(out.magnitude[20], 32768u);
  for (int k = 0; k < 8; k++) {
    const int m = 2 * k + 1;
    CHECK_EQ(out.quadrature[20 + m], q[k]);
    CHECK_EQ(out.quadrature[20 - m], -q[k]);
    CHECK_EQ(out.magnitude[20 + m], static_cast<uint32_t>(q[k]));
  }
  CHECK_EQ(out.quadrature[22], 0);
  CHECK_EQ(out.quadrature[4], 0);
  CHECK_EQ(out.quadrature[36], 0);

  // rounding of Q: q_1 = 1 on an impulse of 16384 gives (16384 + 16384) >> 15 = 1
  dsp::EchoCoefs small = reset_coefs();
  small.hilbert = {1, 0, 0, 0, 0, 0, 0, 0};
  std::vector<int32_t> half(length + 2 * kRoll, 0);
  half[30 + kRoll] = 16384;
  const dsp::ChainOut rounded = dsp::echo_chain(half, length, small);
  CHECK_EQ(rounded.quadrature[31], 1);
  CHECK_EQ(rounded.quadrature[29], 0);
}

// TCG AND OUTPUT
void test_tcg() {
  dsp::Tcg flat;
  flat.position.fill(0xFFFF);
  flat.position[0] = 0;
  flat.gain.fill(256);
  const std::vector<uint32_t> unity = dsp::tcg_gain(flat, 100);
  CHECK_EQ(unity[0], 4096u);
  CHECK_EQ(unity[99], 4096u);

  dsp::Tcg ramp = flat;
  ramp.slope[0] = 1 << 20;
  const std::vector<uint32_t> rising = dsp::tcg_gain(ramp, 10);
  CHECK_EQ(rising[0], 4096u);
  CHECK_EQ(rising[1], 4352u);
  CHECK_EQ(rising[9], 4096u + 9 * 256u);

  dsp::Tcg two = flat;
  two.position[0] = 3;
  two.gain[0] = 512;
  two.slope[0] = 1 << 20;
  two.position[1] = 6;
  two.gain[1] = 128;
  two.slope[1] = -(1 << 22);
  const std::vector<uint32_t> gain = dsp::tcg_gain(two, 12);
  const uint32_t expected[12] = {8192, 8192, 8192, 8192, 8448, 8704, 2048, 1024, 0, 0, 0, 0};
  for (int n = 0; n < 12; n++) CHECK_EQ(gain[n], expected[n]);

  dsp::Tcg high = flat;
  high.gain[0] = 65535;
  high.slope[0] = INT32_MAX;
  const std::vector<uint32_t> top = dsp::tcg_gain(high, 3);
  CHECK_EQ(top[0], 0xFFFF0u);
  CHECK_EQ(top[1], 0xFFFFFu);
  CHECK_EQ(top[2], 0xFFFFFu);

  CHECK_EQ(dsp::gained_envelope(1000, 4096), 1000u);
  CHECK_EQ(dsp::gained_envelope((1u << 22) - 1, (1u << 20) - 1), (1u << 22) - 1);
  CHECK_EQ(dsp::gained_envelope(3, 2048), 2u);
  CHECK_EQ(dsp::gained_rf(-1000, 6144), -1500);
  CHECK_EQ(dsp::gained_rf(-1, 2048), 0);
  CHECK_EQ(dsp::gained_rf(1, 2048), 1);
  CHECK_EQ(dsp::gained_rf((1 << 21) - 1, 8192), (1 << 21) - 1);
  CHECK_EQ(dsp::gained_rf(-(1 << 21), 8192), -(1 << 21));
}

void test_output() {
  CHECK_EQ(dsp::output_rf(-33), 0xFFFF);
  CHECK_EQ(dsp::output_rf(-32), 0);
  CHECK_EQ(dsp::output_rf(31), 0);
  CHECK_EQ(dsp::output_rf(32), 1);
  CHECK_EQ(dsp::output_rf((1 << 21) - 1), 0x7FFF);
  CHECK_EQ(dsp::output_rf(-(1 << 21)), 0x8000);
  CHECK_EQ(dsp::output_envelope(31), 0);
  CHECK_EQ(dsp::output_envelope(32), 1);
  CHECK_EQ(dsp::output_envelope((1u << 22) - 1), 65535);
  CHECK_EQ(dsp::amp16(500), 8u);
}

std::vector<uint16_t> words(std::initializer_list<int> values) {
  std::vector<uint16_t> out;
  for (int value : values) out.push_back(static_cast<uint16_t>(static_cast<int16_t>(value)));
  return out;
}

void test_decimate() {
  CHECK(dsp::decimate(words({3, -5, 5, 1}), 2, false) == words({-5, 5}));
  CHECK(dsp::decimate(words({-5, 5, 2}), 2, false) == words({-5, 2}));
  CHECK(dsp::decimate(words({5, -5}), 2, false) == words({5}));
  CHECK(dsp::decimate(words({-32768, 32767}), 2, false) == words({-32768}));
  CHECK(dsp::decimate(words({1, 2, 3, 4, 9}), 2, true) == words({2, 4, 9}));
  CHECK(dsp::decimate(words({7, 9, 9, 2}), 4, true) == words({9}));
  CHECK(dsp::decimate(words({7, 9, 9, 2}), 1, false) == words({7, 9, 9, 2}));
  std::vector<uint16_t> long_record(100);
  for (int n = 0; n < 100; n++) long_record[n] = static_cast<uint16_t>(n % 7);
  CHECK_EQ(dsp::decimate(long_record, 16, true).size(), size_t(7));
  CHECK_EQ(dsp::decimate(long_record, 16, true)[6], 6);
}

}  // namespace

int main() {
  test_adc();
  test_dc_filter();
  test_gain_trim();
  test_interp_table();
  test_interpolate();
  test_normalize();
  test_knot_word();
  test_delay16();
  test_delay_generator();
  test_aperture();
  test_isqrt();
  test_fir();
  test_hilbert();
  test_tcg();
  test_output();
  test_decimate();
  return check::finish("test_dsp");
}
