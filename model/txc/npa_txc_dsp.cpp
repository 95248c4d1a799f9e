#include "npa_txc_dsp.h"

#include <cstddef>

namespace npa_txc {

namespace {

// Rounds num / den half away from zero.
int64_t round_ratio(int64_t num, int64_t den) {
  if (den < 0) {
    num = -num;
    den = -den;
  }
  const int64_t magnitude = num < 0 ? -num : num;
  const int64_t rounded = (2 * magnitude + den) / (2 * den);
  return num < 0 ? -rounded : rounded;
}

std::array<std::array<int32_t, 4>, 16> build_table() {
  std::array<std::array<int32_t, 4>, 16> table{};
  const int64_t nodes[4] = {-32, -16, 0, 16};
  for (int phase = 0; phase < 16; ++phase) {
    const int64_t x = -phase;
    for (int j = 0; j < 4; ++j) {
      int64_t num = 1;
      int64_t den = 1;
      for (int k = 0; k < 4; ++k) {
        if (k == j) continue;
        num *= x - nodes[k];
        den *= nodes[j] - nodes[k];
      }
      table[phase][j] = static_cast<int32_t>(round_ratio(num * 16384, den));
    }
  }
  return table;
}

int32_t sample_at(const std::vector<int32_t>& samples, int64_t index) {
  if (index < 0 || index >= static_cast<int64_t>(samples.size())) return 0;
  return samples[static_cast<size_t>(index)];
}

}  // namespace

const std::array<std::array<int32_t, 4>, 16>& interp_table() {
  static const std::array<std::array<int32_t, 4>, 16> table = build_table();
  return table;
}

// ARITHMETIC
// Word n interpolates at n - phase / 16 from the taps at n - 2 .. n + 1.
int32_t element_word(const std::vector<int32_t>& samples, int phase, int weight, int dac_w, int n,
                     bool* clipped) {
  const auto& row = interp_table()[phase];
  int64_t sum = 0;
  for (int j = 0; j < 4; ++j) sum += int64_t{row[j]} * sample_at(samples, int64_t{n} - 2 + j);
  const int64_t product = sum * weight;
  return saturate(asr(product + (int64_t{1} << 23), 24), dac_w, clipped);
}

ElementWords element_words(const std::vector<int32_t>& samples, int phase, int weight, int dac_w) {
  ElementWords result;
  const int length = static_cast<int>(samples.size());
  result.words.resize(static_cast<size_t>(length + 3));
  for (int n = -1; n <= length + 1; ++n) {
    bool clipped = false;
    result.words[static_cast<size_t>(n + 1)] = element_word(samples, phase, weight, dac_w, n, &clipped);
    if (clipped && !result.clipped) result.first_clip = n + 1;
    result.clipped = result.clipped || clipped;
  }
  return result;
}

double element_word_exact(const std::vector<int32_t>& samples, int phase, int weight, int n) {
  const double x = -phase / 16.0;
  const double nodes[4] = {-2.0, -1.0, 0.0, 1.0};
  double sum = 0.0;
  for (int j = 0; j < 4; ++j) {
    double basis = 1.0;
    for (int k = 0; k < 4; ++k) {
      if (k != j) basis *= (x - nodes[k]) / (nodes[j] - nodes[k]);
    }
    sum += basis * sample_at(samples, int64_t{n} - 2 + j);
  }
  return sum * weight / 1024.0;
}

}  // namespace npa_txc
