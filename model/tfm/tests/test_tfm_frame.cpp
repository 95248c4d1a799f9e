#include <cmath>
#include <cstdint>
#include <random>
#include <string>
#include <vector>

#include "check.h"
#include "npa_tfm_model.h"

using namespace npa_tfm;

namespace {

// REFERENCE
// A second, plain implementation of the spec's formulas on whole arrays.
struct Reference {
  int nch = 0;
  int adc_w = 0;
  std::vector<std::vector<int64_t>> z;  // z[c][W]
};

int64_t floor_div(int64_t value, int64_t divisor) {
  int64_t quotient = value / divisor;
  if ((value % divisor != 0) && ((value < 0) != (divisor < 0))) --quotient;
  return quotient;
}

int64_t clamp16(int64_t value) { return std::max<int64_t>(-32768, std::min<int64_t>(32767, value)); }

int64_t root(int64_t value) {
  int64_t r = static_cast<int64_t>(std::sqrt(static_cast<double>(value)));
  while (r * r > value) --r;
  while ((r + 1) * (r + 1) <= value) ++r;
  return r;
}

struct Stimulus {
  Config config;
  std::vector<std::vector<int>> adc;   // adc[W][c]
  std::vector<std::vector<int>> ovr;
};

std::vector<std::vector<int64_t>> reference_z(const Stimulus& stimulus, int dc_shift,
                                              const std::vector<int>& gain) {
  const Config& config = stimulus.config;
  std::vector<std::vector<int64_t>> z(config.nch);
  for (int c = 0; c < config.nch; ++c) {
    int64_t mean = 0;
    for (const auto& word : stimulus.adc) {
      int64_t x = word[c] & ((1 << config.adc_w) - 1);
      if (x >= (1 << (config.adc_w - 1))) x -= 1 << config.adc_w;
      const int64_t x16 = x << (16 - config.adc_w);
      int64_t y = x16;
      if (dc_shift) {
        y = x16 - floor_div(mean, 65536);
        mean += floor_div(x16 * 65536 - mean, int64_t{1} << dc_shift);
      }
      z[c].push_back(clamp16(floor_div(y * gain[c] + 8192, 16384)));
    }
  }
  return z;
}

std::vector<uint16_t> reference_frame(const Stimulus& stimulus, const Settings& s,
                                      const std::vector<int64_t>& fires, bool* overrange) {
  const Config& config = stimulus.config;
  const auto z = reference_z(stimulus, s.dc_shift, s.gain_trim);
  const int64_t walls = static_cast<int64_t>(stimulus.adc.size());
  auto z_at = [&](int c, int64_t w) { return (w < 0 || w >= walls) ? int64_t{0} : z[c][w]; };
  std::vector<int64_t> image_i(static_cast<size_t>(s.nx) * s.nz, 0);
  std::vector<int64_t> image_q(image_i.size(), 0);
  *overrange = false;
  for (size_t n = 0; n < fires.size(); ++n) {
    const int e = s.tx_first + static_cast<int>(n) * s.tx_stride;
    const int64_t first = fires[n] + s.start;
    for (int64_t w = first; w < first + s.length; ++w) {
      for (int c = 0; c < config.nch; ++c) *overrange = *overrange || stimulus.ovr[w][c];
    }
    auto sample = [&](int c, int64_t j, bool quadrature) -> int64_t {
      if (j < 0 || j >= s.length) return 0;
      const int64_t w = first + j;
      if (!quadrature) return z_at(c, w);
      int64_t sum = 0;
      for (int k = 0; k < 16; ++k) {
        sum += static_cast<int64_t>(static_cast<int16_t>(s.hilbert[k])) *
               (z_at(c, w - 2 * k - 1) - z_at(c, w + 2 * k + 1));
      }
      return clamp16(floor_div(sum + 16384, 32768));
    };
    auto delay = [&](int64_t element, int j, int y, bool* inside) {
      const int64_t x = s.x_off + (j - s.pitch_m * element) * static_cast<int64_t>(s.dx);
      const int64_t depth = s.z0 + static_cast<int64_t>(y) * s.dz;
      *inside = std::llabs(x) * 1024 <= s.aperture * depth;
      return root(x * x + depth * depth);
    };
    for (int y = 0; y < s.nz; ++y) {
      for (int j = 0; j < s.nx; ++j) {
        bool tx_inside = false;
        const int64_t tx_delay = delay(e, j, y, &tx_inside);
        int64_t sum[2] = {0, 0};
        for (int r = 0; r < config.nch; ++r) {
          bool rx_inside = false;
          const int64_t rx_delay = delay(r, j, y, &rx_inside);
          if (!tx_inside || !rx_inside) continue;
          const int64_t p = tx_delay + rx_delay + s.t0 - 1024 * static_cast<int64_t>(s.start);
          const int64_t p16 = floor_div(p + 32, 64);
          const int64_t k = floor_div(p16, 16);
          const int64_t f = p16 - 16 * k;
          for (int part = 0; part < 2; ++part) {
            const int64_t v = (16 - f) * sample(r, k, part) + f * sample(r, k + 1, part);
            sum[part] += floor_div(v * s.rx_weight[r] + 8192, 16384);
          }
        }
        const size_t pixel = static_cast<size_t>(y) * s.nx + j;
        image_i[pixel] += floor_div(sum[0] * s.tx_weight[e] + 512, 1024);
        image_q[pixel] += floor_div(sum[1] * s.tx_weight[e] + 512, 1024);
      }
    }
  }
  std::vector<uint16_t> pixels;
  for (size_t p = 0; p < image_i.size(); ++p) {
    const int64_t magnitude = root(image_i[p] * image_i[p] + image_q[p] * image_q[p]);
    int64_t pixel = s.out_shift ? (magnitude + (int64_t{1} << (s.out_shift - 1))) >> s.out_shift : magnitude;
    pixels.push_back(static_cast<uint16_t>(std::min<int64_t>(pixel, 65535)));
  }
  return pixels;
}

// STIMULUS
// Noise, a decaying echo per channel, a DC offset and some overrange bits.
Stimulus make_stimulus(const Config& config, int walls, unsigned seed) {
  Stimulus stimulus;
  stimulus.config = config;
  std::mt19937 random(seed);
  std::normal_distribution<double> noise(0.0, 20.0);
  const int top = (1 << (config.adc_w - 1)) - 1;
  for (int w = 0; w < walls; ++w) {
    std::vector<int> word(config.nch);
    std::vector<int> ovr(config.nch, 0);
    for (int c = 0; c < config.nch; ++c) {
      const double phase = (w % 300) - 60.0 - 1.5 * c;
      const double echo = 0.6 * top * std::exp(-phase * phase / 80.0) * std::cos(0.9 * phase);
      long value = std::lround(echo + noise(random) + 37);
      value = std::max<long>(-top - 1, std::min<long>(top, value));
      word[c] = static_cast<int>(value) & ((1 << config.adc_w) - 1);
    }
    stimulus.adc.push_back(word);
    stimulus.ovr.push_back(ovr);
  }
  return stimulus;
}

void write(Model& model, uint32_t addr, uint32_t data) { CHECK_EQ(model.axi_write(addr, data, 0xF), kRespOkay); }

// One frame of three transmits at the CI corner, checked pixel by pixel.
void test_frame_against_reference() {
  Config config;
  config.nch = 16;
  config.cps = 2;
  config.adc_w = 14;
  config.ascan_depth = 512;
  config.npix_max = 4096;
  Stimulus stimulus = make_stimulus(config, 1400, 5);
  const std::vector<int64_t> fires = {200, 610, 1005};
  stimulus.ovr[610 + 3 + 20][7] = 1;  // inside the second shot's capture
  stimulus.ovr[100][2] = 1;           // before any shot

  Model model(config);
  write(model, kRegTxList, 1u | 3u << 8 | 5u << 16);
  write(model, kRegStart, 3);
  write(model, kRegLength, 128);
  write(model, kRegT0, static_cast<uint32_t>(-700) & 0xFFFFFF);
  write(model, kRegGridNx, 20);
  write(model, kRegGridNz, 6);
  write(model, kRegPitchM, 2);
  write(model, kRegXOff, static_cast<uint32_t>(-5000) & 0xFFFFFF);
  write(model, kRegZ0, 30000);
  write(model, kRegDx, 700);
  write(model, kRegDz, 1900);
  write(model, kRegAperture, 700);
  write(model, kRegOutShift, 3);
  write(model, kRegDcShift, 5);
  std::mt19937 random(11);
  for (int c = 0; c < config.nch; ++c) {
    write(model, kRegRxWeight + 4 * c, 500 + random() % 524);
    write(model, kRegTxWeight + 4 * c, 800 + random() % 224);
    write(model, kRegGainTrim + 4 * c, 0x3000 + random() % 0x3000);
  }
  write(model, kRegHilbert + 4 * 3, 2000);
  write(model, kRegCmd, kCmdCommit | kCmdArm);
  CHECK(model.armed());
  const Settings settings = model.active();

  size_t next_fire = 0;
  for (size_t w = 0; w < stimulus.adc.size(); ++w) {
    if (next_fire < fires.size() && static_cast<int64_t>(w) == fires[next_fire] + 2) {
      model.fire(tx_element(settings, static_cast<int>(next_fire)), fires[next_fire]);
      ++next_fire;
    }
    model.strobe(stimulus.adc[w].data(), stimulus.ovr[w].data());
  }
  CHECK_EQ(model.problems().size(), size_t{0});
  for (const auto& problem : model.problems()) std::printf("model: %s\n", problem.c_str());
  CHECK(!model.armed());
  CHECK_EQ(model.frames().size(), size_t{1});
  if (model.frames().size() != 1) return;
  const Frame& frame = model.frames().front();
  CHECK(frame.complete);

  bool overrange = false;
  const std::vector<uint16_t> expected = reference_frame(stimulus, settings, fires, &overrange);
  CHECK(overrange);
  CHECK(frame.overrange);
  int differ = 0;
  int lit = 0;
  for (size_t p = 0; p < expected.size(); ++p) {
    if (frame.pixels[p] != expected[p]) ++differ;
    if (expected[p] > 4) ++lit;
  }
  CHECK_EQ(differ, 0);
  CHECK(lit > 20);

  // Beats, TUSER and TLAST
  CHECK_EQ(frame.beats.size(), size_t{30});
  CHECK_EQ(frame.beats[0].user, kUserFrameStart | kUserRowStart);
  CHECK_EQ(frame.beats[5].user, kUserRowStart);
  CHECK_EQ(frame.beats[6].user, 0u);
  CHECK_EQ(frame.beats[29].user, kUserOverrange);
  CHECK(frame.beats[29].last);
  CHECK(!frame.beats[28].last);
  CHECK_EQ(frame.beats[1].data, static_cast<uint64_t>(expected[4]) | static_cast<uint64_t>(expected[5]) << 16 |
                                    static_cast<uint64_t>(expected[6]) << 32 |
                                    static_cast<uint64_t>(expected[7]) << 48);

  // Popped beats follow the frame, and nothing waits after it.
  {
    Model copy = model;
    Beat beat;
    size_t popped = 0;
    bool same = true;
    while (copy.pop_beat(&beat)) {
      same = same && popped < frame.beats.size() && beat.data == frame.beats[popped].data &&
             beat.user == frame.beats[popped].user && beat.last == frame.beats[popped].last;
      ++popped;
    }
    CHECK_EQ(popped, frame.beats.size());
    CHECK(same);
  }

  // The stream drains the frame.
  std::string reason;
  Beat seen_expected;
  int matched = 0;
  const std::vector<Beat> beats = frame.beats;
  for (const Beat& beat : beats) {
    if (model.check_beat(beat, &seen_expected, &reason) == BeatCheck::kMatch) ++matched;
  }
  CHECK_EQ(matched, 30);
  CHECK_EQ(model.beats_outstanding(), 0);
  uint32_t count = 0;
  model.axi_read(kRegCntFrames, &count);
  CHECK_EQ(count, 1u);
  model.axi_read(kRegCntShots, &count);
  CHECK_EQ(count, 3u);
}

// Frames cut short: a prefix and a closing beat, or nothing.
void test_cut_frames() {
  Config config;
  config.nch = 16;
  config.cps = 2;
  config.adc_w = 14;
  config.ascan_depth = 512;
  config.npix_max = 4096;
  const Stimulus stimulus = make_stimulus(config, 700, 9);
  Model model(config);
  write(model, kRegTxList, 0u | 1u << 8 | 1u << 16);
  write(model, kRegLength, 64);
  write(model, kRegZ0, 20000);
  write(model, kRegCtrl, kCtrlContinuous);
  write(model, kRegCmd, kCmdCommit | kCmdArm);
  for (int w = 0; w < 200; ++w) {
    if (w == 12) model.fire(0, 10);
    model.strobe(stimulus.adc[w].data(), stimulus.ovr[w].data());
  }
  CHECK_EQ(model.frames().size(), size_t{1});
  CHECK(model.armed());
  const std::vector<Beat> beats = model.frames().front().beats;

  // Abort after the frame's pixels were formed: three beats, then a closing beat.
  write(model, kRegCmd, kCmdAbort);
  CHECK(!model.armed());
  Beat expected;
  std::string reason;
  for (int b = 0; b < 3; ++b) CHECK(model.check_beat(beats[b], &expected, &reason) == BeatCheck::kMatch);
  Beat closing;
  closing.user = kUserTruncated;
  closing.last = true;
  Beat wrong = beats[5];
  CHECK(model.check_beat(wrong, &expected, &reason) == BeatCheck::kMismatch);
  CHECK(model.check_beat(closing, &expected, &reason) == BeatCheck::kMatch);
  CHECK_EQ(model.beats_outstanding(), 0);

  // Abort in capture: the frame is dropped, and a closing beat alone is wrong.
  write(model, kRegCmd, kCmdArm);
  for (int w = 200; w < 300; ++w) {
    if (w == 232) model.fire(0, 230);
    model.strobe(stimulus.adc[w].data(), stimulus.ovr[w].data());
  }
  model.end_early(true);
  CHECK_EQ(model.frames().size(), size_t{1});
  CHECK(model.check_beat(closing, &expected, &reason) == BeatCheck::kUnexpected);
  model.settle();
  uint32_t value = 0;
  model.axi_read(kRegCntDropped, &value);
  CHECK_EQ(value, 1u);
  model.axi_read(kRegCntFrames, &value);
  CHECK_EQ(value, 1u);
  model.axi_read(kRegErr, &value);
  CHECK((value & kErrWdog) != 0);
  model.axi_read(kRegIrqStatus, &value);
  CHECK_EQ(value & (kIrqDrop | kIrqFrameEnd | kIrqAbortEnd), kIrqDrop | kIrqFrameEnd | kIrqAbortEnd);

  // Abort in setup, before the fire: a frame dropped with no beat.
  write(model, kRegCmd, kCmdArm);
  model.trigger_accepted();
  write(model, kRegCmd, kCmdAbort);
  model.settle();
  model.axi_read(kRegCntDropped, &value);
  CHECK_EQ(value, 2u);
  CHECK(model.frames().empty());

  // A disarm between a frame's trigger and its fire lets that frame run.
  write(model, kRegCmd, kCmdArm);
  write(model, kRegCmd, kCmdDisarm);
  CHECK(!model.armed());
  for (int w = 300; w < 450; ++w) {
    if (w == 312) model.fire(0, 310);
    model.strobe(stimulus.adc[w].data(), stimulus.ovr[w].data());
  }
  CHECK_EQ(model.problems().size(), size_t{0});
  CHECK_EQ(model.frames().size(), size_t{1});
  CHECK(!model.armed());
  while (model.pop_beat(&expected)) {
  }

  // A fire while disarmed is a fault of the event sequence.
  model.fire(0, 600);
  CHECK_EQ(model.problems().size(), size_t{1});
}

}  // namespace

int main() {
  test_frame_against_reference();
  test_cut_frames();
  return check::finish("test_tfm_frame");
}
