#ifndef NPA_TXC_DSP_H
#define NPA_TXC_DSP_H

#include <array>
#include <cstdint>
#include <vector>

namespace npa_txc {

// Cubic Lagrange coefficients on the nodes -2, -1, 0, 1 at -phase / 16, scaled by 2^14
const std::array<std::array<int32_t, 4>, 16>& interp_table();

inline int64_t asr(int64_t value, int shift) { return value >> shift; }

// Symmetric saturation to -M .. M with M = 2^(bits - 1) - 1
inline int32_t saturate(int64_t value, int bits, bool* clipped) {
  const int64_t top = (int64_t{1} << (bits - 1)) - 1;
  if (value > top || value < -top) {
    if (clipped) *clipped = true;
    return static_cast<int32_t>(value > top ? top : -top);
  }
  return static_cast<int32_t>(value);
}

// Words n = -1 .. L + 1 of one element for samples s[0 .. L - 1], phase and weight.
struct ElementWords {
  std::vector<int32_t> words;  // words[n + 1]
  bool clipped = false;
  int first_clip = -1;         // index into words of the first clipped word
};
ElementWords element_words(const std::vector<int32_t>& samples, int phase, int weight, int dac_w);

// One word at sample position n, with samples outside 0 .. L - 1 read as zero.
int32_t element_word(const std::vector<int32_t>& samples, int phase, int weight, int dac_w, int n,
                     bool* clipped);

// Double-precision word before rounding, in DAC LSBs.
double element_word_exact(const std::vector<int32_t>& samples, int phase, int weight, int n);

}  // namespace npa_txc

#endif
