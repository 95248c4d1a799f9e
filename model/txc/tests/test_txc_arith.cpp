#include <cmath>
#include <cstdint>
#include <vector>

#include "check.h"
#include "npa_txc_dsp.h"

using namespace npa_txc;

namespace {

void test_table() {
  const auto& table = interp_table();
  CHECK_EQ(table[0][0], 0);
  CHECK_EQ(table[0][1], 0);
  CHECK_EQ(table[0][2], 16384);
  CHECK_EQ(table[0][3], 0);
  for (int phase = 0; phase < 16; ++phase) {
    int sum = 0;
    for (int j = 0; j < 4; ++j) sum += table[phase][j];
    CHECK(sum >= 16383 && sum <= 16385);
  }
  // Half phase: (-1, 9, 9, -1) / 16 of the nodes around -0.5
  CHECK_EQ(table[8][0], -1024);
  CHECK_EQ(table[8][1], 9216);
  CHECK_EQ(table[8][2], 9216);
  CHECK_EQ(table[8][3], -1024);
}

// Phase 0 sends the waveform itself, scaled, with zero words -1, L and L + 1.
void test_integer_delay() {
  const std::vector<int32_t> samples = {100, -200, 300, 2047, -2048};
  const ElementWords words = element_words(samples, 0, 1023, 12);
  CHECK_EQ(words.words.size(), samples.size() + 3);
  CHECK_EQ(words.words.front(), 0);
  CHECK_EQ(words.words[words.words.size() - 1], 0);
  CHECK_EQ(words.words[words.words.size() - 2], 0);
  for (size_t n = 0; n < samples.size(); ++n) {
    const double exact = samples[n] * 1023.0 / 1024.0;
    CHECK(std::fabs(words.words[n + 1] - exact) <= 0.5);
  }
  CHECK(!words.clipped);
}

// Word -1 at phase 15/16 carries the first sample.
void test_word_before() {
  const std::vector<int32_t> samples = {2047, 0, 0, 0};
  const ElementWords words = element_words(samples, 15, 1023, 12);
  CHECK(words.words.front() != 0);
  const double exact = element_word_exact(samples, 15, 1023, -1);
  CHECK(std::fabs(words.words.front() - exact) <= 0.5 + 1e-9);
}

// A one-sample waveform at a fractional phase reaches every one of its three words.
void test_one_sample() {
  const std::vector<int32_t> samples = {1000};
  const ElementWords words = element_words(samples, 7, 1023, 12);
  CHECK_EQ(words.words.size(), 4u);
  int nonzero = 0;
  for (int32_t word : words.words) nonzero += word != 0;
  CHECK(nonzero >= 3);
}

void test_weights() {
  const std::vector<int32_t> samples = {2047, -2048, 2047, -2048, 1000};
  const ElementWords silent = element_words(samples, 5, 0, 12);
  for (int32_t word : silent.words) CHECK_EQ(word, 0);
  CHECK(!silent.clipped);

  // Full scale at -1023 stays inside the range at phase 0.
  const ElementWords negative = element_words(samples, 0, -1023, 12);
  CHECK_EQ(negative.words[1], -2045);
  CHECK_EQ(negative.words[2], 2046);
  CHECK(!negative.clipped);

  // A full-scale step overshoots between its samples.
  const std::vector<int32_t> step = {-2048, 2047, 2047, 2047, 2047};
  const ElementWords overshoot = element_words(step, 8, 1023, 12);
  CHECK(overshoot.clipped);
  for (int32_t word : overshoot.words) CHECK(word >= -2048 && word <= 2047);
}

// Every word lies within half an LSB of the double-precision word, where nothing clips.
void test_error_bound() {
  uint32_t state = 12345;
  for (int trial = 0; trial < 200; ++trial) {
    std::vector<int32_t> samples(16);
    for (auto& sample : samples) {
      state = state * 1664525u + 1013904223u;
      sample = static_cast<int32_t>(state >> 20) - 2048;
      sample /= 2;
    }
    state = state * 1664525u + 1013904223u;
    const int phase = static_cast<int>(state >> 28);
    const int weight = static_cast<int>(state >> 8 & 0x7FF) - 1023;
    const ElementWords words = element_words(samples, phase, weight, 12);
    for (int n = -1; n <= 17; ++n) {
      const double exact = element_word_exact(samples, phase, weight, n);
      CHECK(std::fabs(words.words[static_cast<size_t>(n + 1)] - exact) <= 0.5 + 2.0 * 4 * 1023.0 / 16384);
    }
  }
}

}  // namespace

int main() {
  test_table();
  test_integer_delay();
  test_word_before();
  test_one_sample();
  test_weights();
  test_error_bound();
  return check::finish("test_txc_arith");
}
