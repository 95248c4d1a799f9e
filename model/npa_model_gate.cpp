#include <algorithm>

#include "npa_dsp.h"

namespace npa {
namespace dsp {

GateCfg decode_gate(uint32_t word0, uint32_t word1, bool may_follow) {
  GateCfg cfg;
  cfg.start = word0 & 0xFFFF;
  cfg.length = word0 >> 16;
  cfg.threshold = word1 & 0xFFFF;
  cfg.enable = (word1 >> 16) & 1;
  cfg.follow = may_follow && ((word1 >> 17) & 1);
  return cfg;
}

namespace {

bool is_local_max(const std::vector<uint32_t>& values, int64_t i) {
  const int64_t length = static_cast<int64_t>(values.size());
  if (i < 1 || i > length - 2) return false;
  return values[i - 1] <= values[i] && values[i] > values[i + 1];
}

// PEAK POSITION FIT
void fit_peak(const std::vector<uint32_t>& ungained, int64_t peak, int64_t span, GateOut& out) {
  const int64_t length = static_cast<int64_t>(ungained.size());
  int64_t centre = -1;
  if (peak >= 1 && ungained[peak] < ungained[peak - 1]) {
    for (int64_t i = peak - 1; i >= 1; i--) {
      if (is_local_max(ungained, i)) {
        centre = i;
        break;
      }
    }
  } else {
    for (int64_t i = std::max<int64_t>(peak, 1); i <= length - 2; i++) {
      if (is_local_max(ungained, i)) {
        centre = i;
        break;
      }
    }
  }
  if (centre < 0) {
    out.position = static_cast<uint32_t>(16 * peak);
    out.fit_valid = false;
    return;
  }
  if (centre - span < 0 || centre + span > length - 1 || ungained[centre - span] > ungained[centre] ||
      ungained[centre + span] > ungained[centre]) {
    out.position = static_cast<uint32_t>(16 * centre);
    out.fit_valid = false;
    return;
  }
  const int64_t a = ungained[centre - span];
  const int64_t b = ungained[centre];
  const int64_t e = ungained[centre + span];
  const int64_t sign = (e > a) - (e < a);

  // A flat top (a = b = e) makes den zero, and the sign is zero then too, so the
  // position is the centre with the fit valid.
  const int64_t den = 2 * (2 * b - a - e);
  const int64_t q = sign == 0 ? 0 : (32 * span * std::llabs(e - a) + den) / (2 * den);
  out.position = static_cast<uint32_t>(16 * centre + sign * q);
  out.fit_valid = true;
}

// FIRST CROSSING
void find_crossing(const std::vector<uint32_t>& envelope, int64_t first, int64_t last,
                   uint32_t threshold, GateOut& out) {
  const int64_t level = int64_t{64} * threshold;
  for (int64_t n = first; n <= last; n++) {
    if (envelope[n] < level) continue;
    out.crossed = true;
    out.cross_sample = n;
    if (n == first) {
      out.crossing = static_cast<uint32_t>(16 * n);
    } else {
      const int64_t e0 = envelope[n - 1];
      const int64_t e1 = envelope[n];
      out.crossing = static_cast<uint32_t>(16 * (n - 1) + (16 * (level - e0)) / (e1 - e0));
    }
    return;
  }
}

}  // namespace

GateResult evaluate_gates(const std::vector<uint32_t>& envelope,
                          const std::vector<uint32_t>& ungained,
                          const std::array<GateCfg, kGates>& cfg, int fit_span_log2) {
  GateResult result;
  const int64_t length = static_cast<int64_t>(envelope.size());

  for (int g = 0; g < kGates; g++) {
    GateOut& out = result.gate[g];
    if (!cfg[g].enable) continue;

    // WINDOW
    int64_t first = cfg[g].start;
    if (g > 0 && cfg[g].follow) {
      const GateOut& gate_a = result.gate[0];
      if (!cfg[0].enable || !gate_a.crossed) continue;
      first = gate_a.cross_sample + cfg[g].start;
    }
    int64_t last = first + int64_t{cfg[g].length} - 1;
    first = std::max<int64_t>(first, 0);
    last = std::min<int64_t>(last, length - 1);
    if (cfg[g].length == 0 || first > last) continue;
    out.open = true;

    // PEAK
    int64_t peak = first;
    for (int64_t n = first + 1; n <= last; n++) {
      if (envelope[n] > envelope[peak]) peak = n;
    }
    out.peak_index = static_cast<uint32_t>(peak);
    out.amplitude = amp16(envelope[peak]);
    fit_peak(ungained, peak, int64_t{1} << (fit_span_log2 & 3), out);
    find_crossing(envelope, first, last, cfg[g].threshold, out);

    // GATE A MAXIMA
    if (g == 0) {
      std::vector<int64_t> candidates;
      for (int64_t i = first + 1; i <= last - 1; i++) {
        if (envelope[i - 1] <= envelope[i] && envelope[i] > envelope[i + 1]) candidates.push_back(i);
      }
      std::stable_sort(candidates.begin(), candidates.end(),
                       [&](int64_t x, int64_t y) { return envelope[x] > envelope[y]; });
      result.maxima = static_cast<int>(std::min<size_t>(kMaxima, candidates.size()));
      for (int k = 0; k < result.maxima; k++) {
        result.max_amplitude[k] = amp16(envelope[candidates[k]]);
        result.max_index[k] = static_cast<uint32_t>(candidates[k]);
      }
    }
  }
  return result;
}

}  // namespace dsp
}  // namespace npa
