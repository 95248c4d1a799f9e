#include <vector>

#include "check.h"
#include "npa_dsp.h"

using namespace npa;

namespace {

std::vector<uint32_t> padded(std::initializer_list<uint32_t> head, size_t length) {
  std::vector<uint32_t> values(head);
  values.resize(length, 0);
  return values;
}

// The cases below were worked with a fit span of k = 1 unless they say otherwise.
dsp::GateResult evaluate(const std::vector<uint32_t>& envelope, const std::vector<uint32_t>& ungained,
                         const std::array<dsp::GateCfg, kGates>& cfg, int span_log2 = 0) {
  return dsp::evaluate_gates(envelope, ungained, cfg, span_log2);
}

dsp::GateCfg gate(uint32_t start, uint32_t length, uint32_t threshold, bool follow = false) {
  dsp::GateCfg cfg;
  cfg.start = start;
  cfg.length = length;
  cfg.threshold = threshold;
  cfg.enable = true;
  cfg.follow = follow;
  return cfg;
}

void test_echo() {
  const std::vector<uint32_t> echo = padded({0, 0, 100, 300, 500, 400, 200, 100}, 16);
  std::array<dsp::GateCfg, kGates> cfg{};
  cfg[0] = gate(0, 16, 3);
  cfg[1] = gate(6, 4, 3);
  cfg[2] = gate(2, 3, 0, true);
  const dsp::GateResult result = evaluate(echo, echo, cfg);

  // gate A: peak 500 at 4, fit (300, 500, 400), crossing of 192 between 100 and 300
  const dsp::GateOut& a = result.gate[0];
  CHECK(a.open);
  CHECK_EQ(a.peak_index, 4u);
  CHECK_EQ(a.amplitude, 8u);
  CHECK(a.fit_valid);
  CHECK_EQ(a.position, 67u);
  CHECK(a.crossed);
  CHECK_EQ(a.crossing, 39u);
  CHECK_EQ(result.maxima, 1);
  CHECK_EQ(result.max_amplitude[0], 8u);
  CHECK_EQ(result.max_index[0], 4u);
  CHECK_EQ(result.max_index[1], 0u);

  // gate B starts on the falling edge, so the fit goes back to sample 4
  const dsp::GateOut& b = result.gate[1];
  CHECK(b.open);
  CHECK_EQ(b.peak_index, 6u);
  CHECK_EQ(b.amplitude, 3u);
  CHECK_EQ(b.position, 67u);
  CHECK(b.fit_valid);
  CHECK(b.crossed);
  CHECK_EQ(b.crossing, 96u);

  // gate C follows A's crossing sample 3, window 5 .. 7
  const dsp::GateOut& c = result.gate[2];
  CHECK(c.open);
  CHECK_EQ(c.peak_index, 5u);
  CHECK_EQ(c.position, 67u);
  CHECK(c.crossed);
  CHECK_EQ(c.crossing, 80u);

  // gate D disabled
  const dsp::GateOut& d = result.gate[3];
  CHECK(!d.open);
  CHECK_EQ(d.amplitude + d.position + d.crossing + d.peak_index, 0u);
}

void test_fit_edges() {
  // a ramp has no local maximum, so the position is 16 p
  std::vector<uint32_t> ramp(16);
  for (int n = 0; n < 16; n++) ramp[n] = 64 * n;
  std::array<dsp::GateCfg, kGates> cfg{};
  cfg[0] = gate(0, 16, 0xFFFF);
  dsp::GateResult result = evaluate(ramp, ramp, cfg);
  CHECK_EQ(result.gate[0].peak_index, 15u);
  CHECK_EQ(result.gate[0].position, 240u);
  CHECK(!result.gate[0].fit_valid);
  CHECK(!result.gate[0].crossed);
  CHECK_EQ(result.gate[0].crossing, 0u);
  CHECK_EQ(result.maxima, 0);

  // falling U with no maximum below p
  std::vector<uint32_t> falling(16);
  for (int n = 0; n < 16; n++) falling[n] = 64 * (16 - n);
  cfg[0] = gate(3, 5, 0);
  result = evaluate(falling, falling, cfg);
  CHECK_EQ(result.gate[0].peak_index, 3u);
  CHECK_EQ(result.gate[0].position, 48u);
  CHECK(!result.gate[0].fit_valid);
  CHECK_EQ(result.gate[0].crossing, 48u);

  // fit on U differs from the peak on E, and a negative offset
  const std::vector<uint32_t> envelope = padded({0, 0, 0, 0, 0, 900, 0}, 12);
  const std::vector<uint32_t> ungained = padded({0, 0, 10, 16, 20, 10, 0}, 12);
  cfg[0] = gate(0, 12, 0xFFFF);
  result = evaluate(envelope, ungained, cfg);
  CHECK_EQ(result.gate[0].peak_index, 5u);
  // U[5] < U[4], so c = 4 with a = 16, b = 20, e = 10: den = 28, q = floor((192 + 28) / 56) = 3
  CHECK_EQ(result.gate[0].position, 61u);
  CHECK(result.gate[0].fit_valid);

  // plateau: U[i-1] <= U[i] > U[i+1] takes the last sample of a flat top
  const std::vector<uint32_t> flat = padded({0, 50, 50, 50, 20}, 8);
  cfg[0] = gate(1, 2, 0xFFFF);
  result = evaluate(flat, flat, cfg);
  CHECK_EQ(result.gate[0].peak_index, 1u);
  // c = 3 with a = 50, b = 50, e = 20: den = 60, q = floor((960 + 60) / 120) = 8
  CHECK_EQ(result.gate[0].position, 40u);
}

void test_crossing() {
  // crossing that lands exactly on a sample
  const std::vector<uint32_t> step = padded({0, 100, 192, 400}, 8);
  std::array<dsp::GateCfg, kGates> cfg{};
  cfg[0] = gate(0, 8, 3);
  dsp::GateResult result = evaluate(step, step, cfg);
  CHECK_EQ(result.gate[0].crossing, 32u);
  CHECK_EQ(result.gate[0].cross_sample, 2);

  // crossing one above the lower sample
  const std::vector<uint32_t> gentle = padded({0, 191, 1000}, 8);
  result = evaluate(gentle, gentle, cfg);
  CHECK_EQ(result.gate[0].crossing, 16u);

  // threshold 0 crosses on the first sample of the window
  cfg[0] = gate(5, 3, 0);
  result = evaluate(gentle, gentle, cfg);
  CHECK_EQ(result.gate[0].crossing, 80u);
}

void test_windows() {
  const std::vector<uint32_t> echo = padded({0, 0, 100, 300, 500, 400, 200, 100}, 16);
  std::array<dsp::GateCfg, kGates> cfg{};

  // A never crosses, so a following gate stays shut
  cfg[0] = gate(0, 16, 100);
  cfg[1] = gate(0, 4, 0, true);
  cfg[2] = gate(20, 4, 0);
  cfg[3] = gate(14, 10, 0);
  dsp::GateResult result = evaluate(echo, echo, cfg);
  CHECK(result.gate[0].open);
  CHECK(!result.gate[0].crossed);
  CHECK(!result.gate[1].open);
  CHECK(!result.gate[2].open);
  CHECK(result.gate[3].open);
  CHECK_EQ(result.gate[3].peak_index, 14u);
  CHECK_EQ(result.gate[3].crossing, 224u);

  // a following gate with A disabled, and a zero-length gate
  cfg[0].enable = false;
  cfg[1] = gate(0, 4, 0, true);
  cfg[2] = gate(3, 0, 0);
  result = evaluate(echo, echo, cfg);
  CHECK(!result.gate[0].open);
  CHECK_EQ(result.maxima, 0);
  CHECK(!result.gate[1].open);
  CHECK(!result.gate[2].open);

  // follow bit on a gate that does not follow starts at its own start
  cfg[0] = gate(0, 16, 3);
  cfg[1] = gate(4, 2, 0, false);
  result = evaluate(echo, echo, cfg);
  CHECK_EQ(result.gate[1].peak_index, 4u);

  // a following window running past the record is clipped
  cfg[1] = gate(10, 100, 0, true);
  result = evaluate(echo, echo, cfg);
  CHECK(result.gate[1].open);
  CHECK_EQ(result.gate[1].peak_index, 13u);
  cfg[1] = gate(13, 100, 0, true);
  result = evaluate(echo, echo, cfg);
  CHECK(!result.gate[1].open);
}

void test_maxima() {
  const std::vector<uint32_t> peaks = {0, 5 * 64, 0, 9 * 64, 0, 7 * 64, 0, 9 * 64, 0, 3 * 64, 0, 8 * 64, 0};
  std::array<dsp::GateCfg, kGates> cfg{};
  cfg[0] = gate(0, 13, 0xFFFF);
  dsp::GateResult result = evaluate(peaks, peaks, cfg);
  CHECK_EQ(result.maxima, 4);
  const uint32_t amplitude[4] = {9, 9, 8, 7};
  const uint32_t index[4] = {3, 7, 11, 5};
  for (int k = 0; k < 4; k++) {
    CHECK_EQ(result.max_amplitude[k], amplitude[k]);
    CHECK_EQ(result.max_index[k], index[k]);
  }

  // a maximum on the window edge does not count
  cfg[0] = gate(3, 5, 0xFFFF);
  result = evaluate(peaks, peaks, cfg);
  CHECK_EQ(result.maxima, 1);
  CHECK_EQ(result.max_index[0], 5u);
  CHECK_EQ(result.max_index[1], 0u);
  CHECK_EQ(result.max_amplitude[1], 0u);
}

// FIT SPAN
// A parabola U[n] = 20000 - 9 (n - 20.3)^2 sampled with rounding. Every span sees
// the same curvature, so the vertex comes out at 20.3 for each k.
void test_fit_span() {
  std::vector<uint32_t> parabola(48);
  for (int n = 0; n < 48; n++) {
    const double value = 20000.0 - 9.0 * (n - 20.3) * (n - 20.3);
    parabola[n] = static_cast<uint32_t>(value > 0 ? value + 0.5 : 0);
  }
  std::array<dsp::GateCfg, kGates> cfg{};
  cfg[0] = gate(0, 48, 0xFFFF);
  // With b = U[20] = 19999:
  //   k = 1: a = 19985, e = 19996, den = 34,   q = floor((352 + 34) / 68) = 5
  //   k = 2: a = 19952, e = 19974, den = 144,  q = floor((1408 + 144) / 288) = 5
  //   k = 4: a = 19834, e = 19877, den = 574,  q = floor((5504 + 574) / 1148) = 5
  //   k = 8: a = 19380, e = 19466, den = 2304, q = floor((22016 + 2304) / 4608) = 5
  const uint32_t expected[4] = {325, 325, 325, 325};
  for (int span_log2 = 0; span_log2 < 4; span_log2++) {
    const dsp::GateResult result = evaluate(parabola, parabola, cfg, span_log2);
    CHECK_EQ(result.gate[0].peak_index, 20u);
    CHECK(result.gate[0].fit_valid);
    CHECK_EQ(result.gate[0].position, expected[span_log2]);
  }
  CHECK_EQ(parabola[12], 19380u);
  CHECK_EQ(parabola[28], 19466u);

  // span conditions: c - k below 0 and c + k past L - 1
  cfg[0] = gate(0, 48, 0xFFFF);
  std::vector<uint32_t> early(48, 0);
  early[2] = 100;
  early[3] = 300;
  early[4] = 200;
  dsp::GateResult result = evaluate(early, early, cfg, 2);
  CHECK_EQ(result.gate[0].peak_index, 3u);
  CHECK(!result.gate[0].fit_valid);
  CHECK_EQ(result.gate[0].position, 48u);
  result = evaluate(early, early, cfg, 1);
  CHECK(result.gate[0].fit_valid);
  // k = 2: a = U[1] = 0, b = 300, e = U[5] = 0, q = 0
  CHECK_EQ(result.gate[0].position, 48u);

  std::vector<uint32_t> late(48, 0);
  late[42] = 100;
  late[43] = 300;
  late[44] = 250;
  late[45] = 200;
  late[46] = 150;
  late[47] = 100;
  result = evaluate(late, late, cfg, 3);
  CHECK_EQ(result.gate[0].peak_index, 43u);
  CHECK(!result.gate[0].fit_valid);
  CHECK_EQ(result.gate[0].position, 16u * 43);
  result = evaluate(late, late, cfg, 2);
  CHECK(result.gate[0].fit_valid);
  // k = 4: a = U[39] = 0, b = 300, e = U[47] = 100, den = 1000, q = floor((12800 + 1000) / 2000) = 6
  CHECK_EQ(result.gate[0].position, 16u * 43 + 6);

  // failing span condition: a second, larger echo lies k samples after the first maximum
  std::vector<uint32_t> pair(48, 0);
  pair[10] = 200;
  pair[11] = 400;
  pair[12] = 300;
  pair[13] = 380;
  pair[14] = 500;
  pair[15] = 450;
  cfg[0] = gate(9, 4, 0xFFFF);
  result = evaluate(pair, pair, cfg, 0);
  CHECK_EQ(result.gate[0].peak_index, 11u);
  CHECK(result.gate[0].fit_valid);
  // k = 1: a = 200, b = 400, e = 300, den = 600, q = floor((3200 + 600) / 1200) = 3
  CHECK_EQ(result.gate[0].position, 16u * 11 + 3);
  result = evaluate(pair, pair, cfg, 1);
  CHECK(result.gate[0].fit_valid);
  // k = 2: a = U[9] = 0, e = U[13] = 380, den = 840, q = floor((24320 + 840) / 1680) = 14
  CHECK_EQ(result.gate[0].position, 16u * 11 + 14);
  result = evaluate(pair, pair, cfg, 2);
  // k = 4: U[15] = 450 > U[11] = 400
  CHECK(!result.gate[0].fit_valid);
  CHECK_EQ(result.gate[0].position, 16u * 11);
  CHECK_EQ(result.gate[0].amplitude, 6u);

  // U[c-k] above U[c] fails as well, on the latest maximum below a falling p
  std::vector<uint32_t> tail(48, 0);
  tail[20] = 900;
  tail[21] = 300;
  tail[22] = 500;
  tail[23] = 400;
  tail[24] = 350;
  cfg[0] = gate(23, 4, 0xFFFF);
  result = evaluate(tail, tail, cfg, 1);
  CHECK_EQ(result.gate[0].peak_index, 23u);
  CHECK(!result.gate[0].fit_valid);
  CHECK_EQ(result.gate[0].position, 16u * 22);
  result = evaluate(tail, tail, cfg, 0);
  CHECK(result.gate[0].fit_valid);
  // k = 1: a = 300, b = 500, e = 400, den = 600, q = floor((3200 + 600) / 1200) = 3
  CHECK_EQ(result.gate[0].position, 16u * 22 + 3);

  // flat top a = b = e at k = 2: den is zero, the sign is zero, the fit stays valid at 16 c
  std::vector<uint32_t> level(48, 0);
  level[28] = 800;
  level[29] = 800;
  level[30] = 800;
  level[31] = 600;
  level[32] = 800;
  level[33] = 100;
  cfg[0] = gate(25, 10, 0xFFFF);
  result = evaluate(level, level, cfg, 1);
  CHECK_EQ(result.gate[0].peak_index, 28u);
  CHECK(result.gate[0].fit_valid);
  CHECK_EQ(result.gate[0].position, 16u * 30);

  // q reaches 8k: e = b and a = 0 at k = 8
  std::vector<uint32_t> edge(48, 0);
  edge[22] = 1000;
  edge[23] = 999;
  edge[30] = 1000;
  edge[31] = 0;
  for (int n = 24; n < 30; n++) edge[n] = 10;
  cfg[0] = gate(20, 4, 0xFFFF);
  result = evaluate(edge, edge, cfg, 3);
  CHECK(result.gate[0].fit_valid);
  // a = U[14] = 0, b = 1000, e = U[30] = 1000, den = 2000, q = floor((256000 + 2000) / 4000) = 64
  CHECK_EQ(result.gate[0].position, 16u * 22 + 64);
}

void test_decode() {
  const dsp::GateCfg a = dsp::decode_gate(0x00200010u, 0x00030080u, false);
  CHECK_EQ(a.start, 0x10u);
  CHECK_EQ(a.length, 0x20u);
  CHECK_EQ(a.threshold, 0x80u);
  CHECK(a.enable);
  CHECK(!a.follow);
  const dsp::GateCfg b = dsp::decode_gate(0x00200010u, 0x00030080u, true);
  CHECK(b.follow);
}

}  // namespace

int main() {
  test_echo();
  test_fit_edges();
  test_crossing();
  test_windows();
  test_maxima();
  test_fit_span();
  test_decode();
  return check::finish("test_gate");
}
