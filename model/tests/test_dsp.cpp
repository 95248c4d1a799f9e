#include <cmath>
#include <cstdint>
#include <algorithm>
#include <random>
#include <stdexcept>
#include <vector>

#include "check.h"
#include "npa_dsp.h"
#include "npa_hilbert_table.h"

using namespace npa;

namespace {

// The longest roll, at CLK_PER_SAMPLE 2.
constexpr int kRollMax = 95;

// BUILD-DEPENDENT NUMBERS
void test_build_numbers() {
  const int coefs[9] = {0, 0, 32, 32, 16, 16, 16, 16, 8};
  const int rolls[9] = {0, 0, 95, 95, 63, 63, 63, 63, 47};
  for (int cps = 2; cps <= 8; cps++) {
    CHECK_EQ(hil_coefs(cps), coefs[cps]);
    CHECK_EQ(hil_delay(cps), 2 * coefs[cps] - 1);
    CHECK_EQ(roll(cps), rolls[cps]);
    CHECK_EQ(start_min(cps), rolls[cps]);
  }
  static_assert(roll(4) == 63, "roll must be usable in constant expressions");
  CHECK_EQ(roll(2), kRollMax);
}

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
  for (int n = -kRollMax; n <= last_n; n++) {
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
    check_generator(positions, knots, kRecLenMax + kRollMax - 1);
  }

  // one segment of 16,430 samples with extreme slope and increment
  std::array<uint16_t, kKnots> single{};
  single.fill(0xFFFF);
  single[0] = 0;
  std::vector<dsp::Knot> extreme(kKnots, dsp::Knot{0, 0, 0});
  extreme[0] = dsp::Knot{0x3FFFF, (1 << 20) - 1, -(1 << 24)};
  check_generator(single, extreme, kRecLenMax + kRollMax - 1);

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
  for (int n = -kRollMax; n <= 100; n++) {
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
  for (int n = -kRollMax; n < 500; n++) {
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
  CHECK_EQ(decoded.growth_start, 0);
  CHECK_EQ(decoded.normalize, false);

  // header word 0x221C: 16:0 signed growth start, 31 NORM, other bits ignored
  dsp::Aperture word7 = dsp::decode_aperture(0, 0, 0, 0x8001FFFFu);
  CHECK_EQ(word7.growth_start, -1);
  CHECK_EQ(word7.normalize, true);
  word7 = dsp::decode_aperture(0, 0, 0, 0x7FFE0123u);
  CHECK_EQ(word7.growth_start, 0x123);
  CHECK_EQ(word7.normalize, false);
  word7 = dsp::decode_aperture(0, 0, 0, 0x00010000u);
  CHECK_EQ(word7.growth_start, -65536);
  word7 = dsp::decode_aperture(0, 0, 0, 0x0000FFFFu);
  CHECK_EQ(word7.growth_start, 65535);
}

// h(n) = min(h_max, h0 + ((max(n - n_g, 0) * gr) >> 16)), worked by hand
void test_growth_start() {
  dsp::Aperture aperture;
  aperture.enable = true;
  aperture.half_start = 8;
  aperture.growth = 0x18000;  // 1.5 per sample
  aperture.half_max = 200;

  // growth start before the record, as for a contact probe (n_g = -S)
  aperture.growth_start = -63;
  CHECK_EQ(dsp::half_width(aperture, -63), 8u);
  CHECK_EQ(dsp::half_width(aperture, -64), 8u);
  CHECK_EQ(dsp::half_width(aperture, -62), 9u);
  CHECK_EQ(dsp::half_width(aperture, 0), 8u + 94u);
  CHECK_EQ(dsp::half_width(aperture, 70), 200u);

  // growth start inside the record, behind a wedge
  aperture.growth_start = 40;
  CHECK_EQ(dsp::half_width(aperture, -95), 8u);
  CHECK_EQ(dsp::half_width(aperture, 0), 8u);
  CHECK_EQ(dsp::half_width(aperture, 40), 8u);
  CHECK_EQ(dsp::half_width(aperture, 41), 9u);
  CHECK_EQ(dsp::half_width(aperture, 43), 12u);
  CHECK_EQ(dsp::half_width(aperture, 100), 98u);
  CHECK_EQ(dsp::half_width(aperture, 1000), 200u);

  // growth start after the record: the aperture never grows
  aperture.growth_start = 30000;
  CHECK_EQ(dsp::half_width(aperture, 16383 + 95), 8u);

  // the most negative growth start and the largest growth reach h_max
  aperture.growth_start = -65536;
  aperture.growth = 0xFFFFF;
  aperture.half_max = 0xFFF;
  CHECK_EQ(dsp::half_width(aperture, -95), 0xFFFu);
  aperture.growth = 1;
  // (65536 - 95) >> 16 = 0 and 65536 >> 16 = 1
  CHECK_EQ(dsp::half_width(aperture, -95), 8u);
  CHECK_EQ(dsp::half_width(aperture, 0), 9u);

  // n_g = 0 gives the behaviour of the first build
  aperture.growth_start = 0;
  aperture.growth = 0x8000;
  aperture.half_max = 40;
  aperture.half_start = 0;
  CHECK_EQ(dsp::half_width(aperture, -5), 0u);
  CHECK_EQ(dsp::half_width(aperture, 10), 5u);

  // the weight follows the grown half-width, with the taper edge at e - h
  aperture.growth_start = 10;
  aperture.center = 0;
  aperture.half_start = 16;
  aperture.half_max = 64;
  aperture.taper_log2 = 0;
  CHECK_EQ(dsp::weight(aperture, 1000, 2, 10), 0u);
  // n = 42: h = 16 + 16 = 32, channel 2 at e = 32 is inside
  CHECK_EQ(dsp::weight(aperture, 1000, 2, 42), 1000u);
  // n = 26: h = 24, e - h = 8, tau = 1024 - 512 = 512
  CHECK_EQ(dsp::weight(aperture, 1000, 2, 26), 500u);
}

// APERTURE GAIN
// T[j] = floor(2^32 / (2^16 + 512 j) + 1/2), checked in exact integers
void test_recip_table() {
  const auto& table = dsp::recip_table();
  CHECK_EQ(table[0], 65536u);
  CHECK_EQ(table[128], 32768u);
  CHECK_EQ(table[1], 65028u);
  CHECK_EQ(table[64], 43691u);
  int bad = 0;
  for (int j = 0; j <= 128; j++) {
    const unsigned __int128 den = (uint64_t{1} << 16) + 512u * j;
    const unsigned __int128 t = table[j];
    // t - 1/2 <= 2^32 / den < t + 1/2
    const unsigned __int128 num = static_cast<unsigned __int128>(1) << 33;
    if (!((2 * t - 1) * den <= num && num < (2 * t + 1) * den)) bad++;
  }
  CHECK_EQ(bad, 0);
}

// |m r - 2^32| <= 2^18 for every W, which is |W r(W) - 1| <= 2^-14
void test_recip_bound() {
  int bad = 0;
  int64_t worst = 0;
  uint32_t previous_m = 0;
  uint32_t previous_r = 0;
  int rising = 0;
  for (uint32_t w = 1; w < (1u << dsp::kWsumW); w++) {
    int e = 0;
    while ((w >> (e + 1)) != 0) e++;
    if (dsp::recip_exponent(w) != e) bad++;
    const uint64_t m = uint64_t{w} << (16 - e);
    const int64_t error = static_cast<int64_t>(m * dsp::recip(w)) - (int64_t{1} << 32);
    worst = std::max<int64_t>(worst, error < 0 ? -error : error);
    if (error > (1 << 18) || error < -(1 << 18)) bad++;
    if (w >= (1u << 16)) {
      if (previous_m != 0 && m > previous_m && dsp::recip(w) > previous_r) rising++;
      previous_m = static_cast<uint32_t>(m);
      previous_r = dsp::recip(w);
    }
  }
  CHECK_EQ(bad, 0);
  CHECK_EQ(rising, 0);
  // The spec gives 3.2e-5 at worst, so about 2^32 * 3.2e-5 = 137,400.
  CHECK(worst > 130000 && worst < 140000);
  CHECK_EQ(dsp::recip(0), 0u);
  CHECK_EQ(dsp::recip(1), 65536u);
  CHECK_EQ(dsp::recip(1u << 16), 65536u);
  // W = 2^17 - 1: j = 127, t = 511, r = 32897 - floor((129 * 511 + 256) / 512) = 32768
  CHECK_EQ(dsp::recip((1u << 17) - 1), 32768u);
}

void test_aperture_gain() {
  // W = 0 gives a zero sample, and a clear NORM bit passes b
  CHECK_EQ(dsp::aperture_gain(123456, 0, 6), 0);
  CHECK_EQ(dsp::post_norm(123456, 0, 6, true), 0);
  CHECK_EQ(dsp::post_norm(123456, 0, 6, false), 123456);
  CHECK_EQ(dsp::post_norm(-5, 77, 3, false), -5);

  // W a power of two: r = 2^16 and x = b 2^(10 + N - e) exactly
  CHECK_EQ(dsp::aperture_gain(1000, 1024, 6), 64000);
  CHECK_EQ(dsp::aperture_gain(-1000, 1024, 6), -64000);
  CHECK_EQ(dsp::aperture_gain(1000, 1u << 16, 6), 1000);
  CHECK_EQ(dsp::aperture_gain(1000, 1u << 16, 0), 16);
  CHECK_EQ(dsp::aperture_gain(1000, 1u << 16, 7), 2000);
  // s = 6 + 16 - 0 = 22, so x = b / 64 rounded half up
  CHECK_EQ(dsp::aperture_gain(32, 1u << 16, 0), 1);
  CHECK_EQ(dsp::aperture_gain(31, 1u << 16, 0), 0);
  CHECK_EQ(dsp::aperture_gain(-32, 1u << 16, 0), 0);
  CHECK_EQ(dsp::aperture_gain(-33, 1u << 16, 0), -1);

  // W = 1 and N = 7 shifts left (s = -1), and saturates to 22 bits
  CHECK_EQ(dsp::aperture_gain(1, 1, 7), 131072);
  CHECK_EQ(dsp::aperture_gain(15, 1, 7), 1966080);
  CHECK_EQ(dsp::aperture_gain(16, 1, 7), (1 << 21) - 1);
  CHECK_EQ(dsp::aperture_gain(-16, 1, 7), -(1 << 21));
  CHECK_EQ(dsp::aperture_gain(-(1 << 21), 1, 6), -(1 << 21));

  // one element of full apodization, NORM_SHIFT 6: x = b 2^16 / 1023
  // m = 1023 << 7 = 130944, j = 127, t = 384, T[127] = 32897, T[128] = 32768,
  // r = 32897 - floor((129 * 384 + 256) / 512) = 32897 - 97 = 32800
  CHECK_EQ(dsp::recip(1023), 32800u);
  // P = 4000 * 32800 = 131,200,000, s = 6 + 9 - 6 = 9, x = (P + 256) >> 9 = 256,250
  CHECK_EQ(dsp::aperture_gain(4000, 1023, 6), 256250);

  // 16 elements of 1,000 with weight 1,023 and NORM_SHIFT 6: b is about 250 LSB and
  // x about 1,000 LSB
  const int64_t sum = int64_t{16} * 4000 * 1023;
  const int32_t beam = dsp::beam_normalize(sum, 6);
  CHECK_EQ(beam, 15984);
  const int32_t gained = dsp::aperture_gain(beam, 16 * 1023, 6);
  CHECK(gained >= 63990 && gained <= 64000);

  // against b 2^(10 + N) / W over random samples and sums, inside the 22-bit range
  std::mt19937 random(17);
  std::uniform_int_distribution<uint32_t> wsum(1, (1u << 17) - 1);
  std::uniform_int_distribution<int32_t> sample(-(1 << 21), (1 << 21) - 1);
  int bad = 0;
  int checked = 0;
  for (int trial = 0; trial < 200000; trial++) {
    const uint32_t w = wsum(random);
    const int shift = trial % 8;
    const int32_t b = sample(random) >> (trial % 22);
    const double exact = double(b) * double(int64_t{1} << (10 + shift)) / double(w);
    const int32_t x = dsp::aperture_gain(b, w, shift);
    if (exact > (1 << 21) - 1) {
      if (x != (1 << 21) - 1) bad++;
    } else if (exact < -(1 << 21)) {
      if (x != -(1 << 21)) bad++;
    } else {
      checked++;
      if (std::fabs(x - exact) > 0.5 + std::fabs(exact) * 3.3e-5 + 1e-9) bad++;
    }
  }
  CHECK_EQ(bad, 0);
  CHECK(checked > 100000);
}

// ECHO PROCESSING
// Reset Hilbert tables as the specification lists them.
std::vector<int16_t> spec_hilbert(int count) {
  switch (count) {
    case 8:
      return {20688, 6450, 3377, 1952, 1128, 618, 305, 138};
    case 16:
      return {20805, 6788, 3902, 2612, 1861, 1362, 1006, 741, 540, 386, 269, 182, 118, 72, 40, 25};
    default:
      return {20847, 6912, 4104, 2885, 2197, 1750, 1434, 1196, 1011, 861, 737,
              633,   544,  468,  402,  345,  294,  251,  212,  179,  150, 124,
              102,   83,   67,   54,   42,   32,   24,   18,   13,   15};
  }
}

dsp::EchoCoefs reset_coefs(int count) {
  dsp::EchoCoefs coefs;
  coefs.fir_a[31] = 16384;
  coefs.fir_b[31] = 16384;
  coefs.hilbert = spec_hilbert(count);
  return coefs;
}

void test_hilbert_defaults() {
  for (int count : {8, 16, 32}) {
    CHECK(hilbert_default(count) == spec_hilbert(count));
    CHECK_EQ(hilbert_default(count).size(), size_t(count));
  }
  CHECK(hilbert_default(12).empty());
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

void test_fir(int count) {
  const int length = 64;
  const int roll = 31 + 2 * count;
  std::vector<int32_t> beam(length + 2 * roll, 0);
  beam[10 + roll] = 32768;

  dsp::EchoCoefs coefs;
  coefs.hilbert.assign(count, 0);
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
  std::vector<int32_t> noise(length + 2 * roll);
  std::uniform_int_distribution<int32_t> value(-(1 << 20), (1 << 20));
  for (auto& sample : noise) sample = value(random);
  const dsp::ChainOut through = dsp::echo_chain(noise, length, reset_coefs(count));
  bad = 0;
  for (int n = 0; n < length; n++) {
    if (through.in_phase[n] != noise[n + roll]) bad++;
  }
  CHECK_EQ(bad, 0);

  // a beam of the wrong length is refused
  bool refused = false;
  try {
    dsp::echo_chain(std::vector<int32_t>(length + 2 * roll - 2, 0), length, reset_coefs(count));
  } catch (const std::logic_error&) {
    refused = true;
  }
  CHECK(refused);

  // saturation at 22 bits
  std::vector<int32_t> full(length + 2 * roll, (1 << 21) - 1);
  dsp::EchoCoefs loud;
  loud.hilbert.assign(count, 0);
  loud.fir_a.fill(32767);
  CHECK_EQ(dsp::echo_chain(full, length, loud).in_phase[5], (1 << 21) - 1);
  loud.fir_a.fill(-32768);
  CHECK_EQ(dsp::echo_chain(full, length, loud).in_phase[5], -(1 << 21));
}

// An impulse at record sample c shows the taps as Q[c + m] = q_m and Q[c - m] = -q_m.
void test_hilbert(int count) {
  const int length = 160;
  const int roll = 31 + 2 * count;
  const int centre = 70;
  std::vector<int32_t> beam(length + 2 * roll, 0);
  beam[centre + roll] = 32768;
  const dsp::ChainOut out = dsp::echo_chain(beam, length, reset_coefs(count));
  const std::vector<int16_t> q = spec_hilbert(count);
  CHECK_EQ(out.in_phase[centre], 32768);
  CHECK_EQ(out.quadrature[centre], 0);
  CHECK_EQ(out.magnitude[centre], 32768u);
  int bad = 0;
  for (int k = 0; k < count; k++) {
    const int m = 2 * k + 1;
    if (centre - m < 0) break;
    if (out.quadrature[centre + m] != q[k]) bad++;
    if (out.quadrature[centre - m] != -q[k]) bad++;
    if (out.magnitude[centre + m] != static_cast<uint32_t>(q[k])) bad++;
    if (out.quadrature[centre + m + 1] != 0) bad++;
  }
  CHECK_EQ(bad, 0);
  if (centre + 2 * count + 1 < length) CHECK_EQ(out.quadrature[centre + 2 * count + 1], 0);

  // an impulse in the roll before the record reaches the first samples through the taps
  std::vector<int32_t> before(length + 2 * roll, 0);
  before[roll - 1] = 32768;
  const dsp::ChainOut early = dsp::echo_chain(before, length, reset_coefs(count));
  CHECK_EQ(early.quadrature[0], q[0]);
  CHECK_EQ(early.quadrature[2 * count - 2], q[count - 1]);
  CHECK_EQ(early.in_phase[0], 0);

  // rounding of Q: q_1 = 1 on an impulse of 16384 gives (16384 + 16384) >> 15 = 1
  dsp::EchoCoefs small = reset_coefs(count);
  small.hilbert.assign(count, 0);
  small.hilbert[0] = 1;
  std::vector<int32_t> half(length + 2 * roll, 0);
  half[30 + roll] = 16384;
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
  test_build_numbers();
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
  test_growth_start();
  test_recip_table();
  test_recip_bound();
  test_aperture_gain();
  test_isqrt();
  test_hilbert_defaults();
  for (int count : {8, 16, 32}) {
    test_fir(count);
    test_hilbert(count);
  }
  test_tcg();
  test_output();
  test_decimate();
  return check::finish("test_dsp");
}
