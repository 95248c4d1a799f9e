#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <random>
#include <set>
#include <sstream>

#include "dgen_tb.h"

namespace dgentb {

uint64_t pack_knot(int64_t delay, int64_t slope, int64_t slope_inc) {
  return (static_cast<uint64_t>(delay) & 0x3FFFF) |
         ((static_cast<uint64_t>(slope) & 0x1FFFFF) << 18) |
         ((static_cast<uint64_t>(slope_inc) & 0x1FFFFFF) << 39);
}

const std::map<std::string, std::vector<std::string>>& test_goals() {
  static const std::map<std::string, std::vector<std::string>> goals = {
      {"smoke", {"record_clean", "aperture_off"}},
      {"long",
       {"segment_16384", "slope_sign_change", "clamp_low", "clamp_high", "h_max_reached",
        "knot_last_sample", "knot_unreached"}},
      {"knots",
       {"knot_adjacent", "knot_stop", "knot_unreached", "knot_last_sample", "pre_knot",
        "slope_sign_change"}},
      {"clamp",
       {"clamp_low", "clamp_high", "top_exact", "zero_exact", "tie", "record_clamp",
        "record_clean", "clamp_roll_only", "clamp_outside_aperture"}},
      {"prefire", {"mask_1", "mask_3", "mask_7", "mask_15", "addr_below_zero"}},
      {"aperture",
       {"one_element", "taper_t0", "taper_t1", "taper_t2", "taper_t3", "taper_t4", "taper_t5",
        "taper_t6", "taper_t7", "taper_partial", "taper_zero", "h_max_reached", "growth_large",
        "aperture_off", "wsum_zero", "wsum_one"}},
      {"sequence",
       {"abort", "setup_abort", "marker_abort", "marker_sweep_end", "start_change",
        "back_to_back", "wsum_marker"}},
      {"reset", {"reset"}},
      {"random", {"phase_all"}},
      {"bigstart", {"start_wrap"}},
      {"repeat", {"law_repeat", "back_to_back"}},
      {"growth",
       {"growth_before", "growth_inside", "growth_after", "growth_wide", "growth_large",
        "h_max_reached", "taper_partial", "taper_zero", "norm_set", "norm_clear"}},
  };
  return goals;
}

namespace {

// RAW FIELD LIMITS
constexpr int64_t kDelayRawMax = (int64_t{1} << 18) - 1;
constexpr int64_t kSlopeRawMax = (int64_t{1} << 20) - 1;
constexpr int64_t kSlopeRawMin = -(int64_t{1} << 20);
constexpr int64_t kIncRawMax = (int64_t{1} << 24) - 1;
constexpr int64_t kIncRawMin = -(int64_t{1} << 24);
constexpr int64_t kSlopeOne = int64_t{1} << 19;
constexpr uint16_t kUnreached = 0xFFFF;

struct Segment {
  int64_t delay = 0;
  int64_t slope = 0;
  int64_t inc = 0;
};

struct ApertureSpec {
  bool enable = false;
  bool normalize = false;
  int center = 0;
  int half_start = 0;
  int growth = 0;
  int half_max = 0;
  int growth_start = 0;  // n_g, signed 17 bits
  int taper = 0;
};

using Positions = std::array<uint16_t, npa::kKnots>;
using SegmentFn = std::function<Segment(int knot, int lane)>;
using ApodFn = std::function<int(int lane)>;

int64_t clip(int64_t value, int64_t low, int64_t high) {
  return std::max(low, std::min(high, value));
}

class Builder {
 public:
  Builder(Scenario& scenario, uint64_t seed)
      : scenario_(scenario), config_(scenario.config), rng_(seed) {}

  int64_t uniform(int64_t low, int64_t high) {
    return std::uniform_int_distribution<int64_t>(low, high)(rng_);
  }
  double real(double low, double high) {
    return std::uniform_real_distribution<double>(low, high)(rng_);
  }
  bool chance(double probability) { return real(0.0, 1.0) < probability; }

  int last_sample(int length) const { return length + config_.roll() - 1; }

  // SHOTS
  // With same_laws the shot uses the laws of the previous shot as they stand,
  // as a sweep of one entry does.
  Shot& new_shot(const std::string& test, int length, int start_delay, bool same_laws = false) {
    snapshot();
    Shot shot;
    shot.test = test;
    shot.length = length;
    shot.start_delay = start_delay;
    shot.fire_wall = static_cast<int>(uniform(0, 0xFFFF));
    shot.fire_offset = static_cast<int>(uniform(0, config_.cps - 1));
    shot.gap = static_cast<int>(uniform(1, 12));
    shot.ovr = chance(0.5);
    if (same_laws && !scenario_.shots.empty()) {
      shot.law = scenario_.shots.back().law;
      shot.tx_law = scenario_.shots.back().tx_law;
    } else {
      allocate_laws(shot);
    }
    random_events(shot, chance(0.3));
    if (start_delay != current_start_) shot.gap = 0;
    current_start_ = start_delay;
    scenario_.shots.push_back(shot);
    return scenario_.shots.back();
  }

  // Law numbers come back in later shots, so each shot keeps its own copy.
  void snapshot() {
    if (scenario_.shots.empty()) return;
    Shot& shot = scenario_.shots.back();
    shot.content.clear();
    for (int beam = 0; beam < config_.nbeam; beam++) {
      shot.content.emplace_back(shot.law[beam], scenario_.laws[shot.law[beam]]);
    }
    shot.content.emplace_back(shot.tx_law, scenario_.laws[shot.tx_law]);
  }

  void allocate_laws(Shot& shot) {
    const int half = config_.nlaw / 2;
    for (int attempt = 0; attempt < 10000; attempt++) {
      const int bank = static_cast<int>(uniform(0, 1)) * half;
      const int first = static_cast<int>(uniform(0, half - 1));
      std::set<int> used;
      for (int beam = 0; beam < config_.nbeam; beam++) used.insert(bank + (first + beam) % half);
      const int tx = bank + static_cast<int>(uniform(0, half - 1));
      bool clash = used.count(tx) != 0;
      for (int law : previous_laws_) clash = clash || used.count(law) != 0 || law == tx;
      if (clash) continue;
      for (int beam = 0; beam < kSlotBeams; beam++) {
        if (beam < config_.nbeam) {
          shot.law[beam] = bank + (first + beam) % half;
        } else {
          int other = 0;
          do {
            other = static_cast<int>(uniform(0, config_.nlaw - 1));
          } while (used.count(other) != 0);
          shot.law[beam] = other;
        }
      }
      shot.tx_law = tx;
      previous_laws_.assign(used.begin(), used.end());
      previous_laws_.push_back(tx);
      fill_txap(tx, [&](int) { return static_cast<int>(uniform(0, 1023)); });
      return;
    }
    std::fprintf(stderr, "dgen scenario: no free laws for a shot\n");
    std::abort();
  }

  // Events of one port never share a cycle. Early events start two cycles after
  // setup_start, when the previous shot can still be in the pipeline.
  void random_events(Shot& shot, bool early) {
    shot.events.clear();
    std::vector<int> headers;
    std::vector<int> rows = {-1};
    for (int beam = 0; beam < config_.nbeam; beam++) {
      headers.push_back(beam);
      rows.push_back(beam);
    }
    std::shuffle(headers.begin(), headers.end(), rng_);
    std::shuffle(rows.begin(), rows.end(), rng_);
    auto place = [&](const std::vector<int>& beams, Port port) {
      std::vector<int> cycles;
      for (int cycle = 2; cycle <= npa::kTSetup; cycle++) cycles.push_back(cycle);
      if (!early) std::shuffle(cycles.begin(), cycles.end(), rng_);
      for (size_t idx = 0; idx < beams.size(); idx++) {
        shot.events.push_back({cycles[idx], port, beams[idx]});
      }
    };
    place(headers, Port::Header);
    place(rows, Port::Txap);
  }

  // LAW CONTENTS
  void fill_law(int law, const Positions& positions, const SegmentFn& segment,
                const ApertureSpec& aperture, const ApodFn& apod) {
    Law& target = scenario_.laws[law];
    target.position = positions;
    target.knot.assign(static_cast<size_t>(npa::kKnots) * config_.nch, 0);
    for (int knot = 0; knot < npa::kKnots; knot++) {
      for (int lane = 0; lane < config_.nch; lane++) {
        const Segment seg = segment(knot, lane);
        target.knot[static_cast<size_t>(knot) * config_.nch + lane] =
            pack_knot(clip(seg.delay, 0, kDelayRawMax), clip(seg.slope, kSlopeRawMin, kSlopeRawMax),
                      clip(seg.inc, kIncRawMin, kIncRawMax));
      }
    }
    for (int word = 0; word < kHeaderWords; word++) {
      target.header[word] = static_cast<uint32_t>(uniform(0, 0xFFFFFFFFLL));
    }
    for (int word = 0; word < 4; word++) {
      target.header[word] = positions[2 * word] | (uint32_t{positions[2 * word + 1]} << 16);
    }
    // Unused bits of the aperture words carry noise.
    const uint32_t noise = static_cast<uint32_t>(uniform(0, 0xFFFFFFFFLL));
    target.header[4] = (aperture.center & 0xFFF) | (noise & 0xF000) |
                       (uint32_t(aperture.half_start & 0xFFF) << 16) |
                       (uint32_t(aperture.taper & 7) << 28) | (uint32_t(aperture.enable) << 31);
    target.header[5] = (aperture.growth & 0xFFFFF) | (noise & 0xFFF00000);
    target.header[6] = (aperture.half_max & 0xFFF) | (noise & 0xFFFFF000);
    target.header[7] = (uint32_t(aperture.growth_start) & 0x1FFFF) | (noise & 0x7FFE0000) |
                       (uint32_t(aperture.normalize) << 31);
    fill_txap(law, apod);
  }

  void fill_txap(int law, const ApodFn& apod) {
    Law& target = scenario_.laws[law];
    target.txap.assign(config_.nch, 0);
    for (int lane = 0; lane < config_.nch; lane++) {
      const uint32_t noise = static_cast<uint32_t>(uniform(0, 0xFFFFFFFFLL));
      target.txap[lane] = (noise & ~(uint32_t{0x3FF} << 16)) | (uint32_t(apod(lane) & 0x3FF) << 16);
    }
  }

  // SEGMENT SHAPES
  // A segment that stays well inside the delay range over len samples.
  Segment moderate(int len) {
    const double dly_max = config_.dly_max();
    const double span = std::max(len, 1);
    Segment seg;
    seg.delay = static_cast<int64_t>(real(0.3, 0.7) * dly_max * 64);
    const double slope = real(-1.0, 1.0) * std::min(1.0, 0.15 * dly_max / span);
    const double inc = real(-1.0, 1.0) * std::min(1.0 / 128, 0.2 * dly_max / (span * span));
    seg.slope = static_cast<int64_t>(std::llround(slope * kSlopeOne));
    seg.inc = static_cast<int64_t>(std::llround(inc * 2147483648.0));
    return seg;
  }

  Segment full_random() {
    Segment seg;
    seg.delay = uniform(0, kDelayRawMax);
    seg.slope = uniform(kSlopeRawMin, kSlopeRawMax);
    seg.inc = chance(0.5) ? uniform(kIncRawMin, kIncRawMax) : uniform(-4096, 4096);
    return seg;
  }

  ApertureSpec random_aperture() {
    ApertureSpec ap;
    ap.enable = chance(0.7);
    ap.center = static_cast<int>(uniform(0, 16 * config_.nch - 1));
    ap.half_start = static_cast<int>(uniform(0, 8 * config_.nch));
    ap.growth = static_cast<int>(chance(0.5) ? uniform(0, 4096) : uniform(0, 0xFFFFF));
    ap.half_max = static_cast<int>(uniform(0, 0xFFF));
    ap.taper = static_cast<int>(uniform(0, 7));
    ap.normalize = chance(0.5);
    const int pick = static_cast<int>(uniform(0, 4));
    if (pick == 1) ap.growth_start = static_cast<int>(uniform(-2000, 0));
    if (pick == 2) ap.growth_start = static_cast<int>(uniform(0, 400));
    if (pick == 3) ap.growth_start = static_cast<int>(uniform(-65536, 65535));
    return ap;
  }

  ApodFn random_apod() {
    return [this](int) {
      const int pick = static_cast<int>(uniform(0, 9));
      if (pick == 0) return 0;
      if (pick == 1) return 1023;
      return static_cast<int>(uniform(0, 1023));
    };
  }

  // Receive delays of a linear array focused along a steered line, fitted by
  // quadratic segments through three points of each segment.
  void focal_law(int law, int length, int start_delay, const Positions& positions,
                 const ApertureSpec& aperture) {
    const double pitch = real(0.3, 0.6);  // mm
    const double per_mm = 96.0 / 5.9;     // samples per mm, one way
    const double angle = real(-0.7, 0.7);
    const int lanes = config_.nch;
    auto excess = [&](int lane, double n) {
      const double depth = std::max(0.5, (start_delay + n) / (2.0 * per_mm));
      const double x = (lane - (lanes - 1) / 2.0) * pitch;
      const double dx = depth * std::sin(angle) - x;
      const double dz = depth * std::cos(angle);
      return (std::sqrt(dx * dx + dz * dz) - depth) * per_mm;
    };
    double offset = 0;
    for (int lane = 0; lane < lanes; lane++) {
      for (int n = -config_.roll(); n <= last_sample(length); n += 7) {
        offset = std::max(offset, excess(lane, n));
      }
    }
    const double scale = std::min(1.0, 0.8 * config_.dly_max() / std::max(offset, 1.0));
    auto curve = [&](int lane, double n) { return scale * (offset - excess(lane, n)) + 1.0; };
    int segments = 0;
    while (segments < npa::kKnots && positions[segments] <= last_sample(length) &&
           (segments == 0 || positions[segments] > positions[segments - 1])) {
      segments++;
    }
    fill_law(
        law, positions,
        [&](int knot, int lane) {
          Segment seg;
          if (knot >= segments) {
            seg.delay = static_cast<int64_t>(curve(lane, 0) * 64);
            return seg;
          }
          const int start = positions[knot];
          const int end = knot + 1 < segments ? positions[knot + 1] : last_sample(length) + 1;
          const double half = std::max(1.0, std::floor((end - start) / 2.0));
          const double f0 = curve(lane, start);
          const double a = curve(lane, start + half) - f0;
          const double b = curve(lane, start + 2 * half) - f0;
          const double inc = (b - 2 * a) / (half * half);
          const double slope = (a - inc * half * (half - 1) / 2) / half;
          seg.delay = std::llround(f0 * 64);
          seg.slope = std::llround(slope * kSlopeOne);
          seg.inc = std::llround(inc * 2147483648.0);
          return seg;
        },
        aperture, random_apod());
  }

  Positions spread_positions(int length) {
    Positions pos{};
    const int last = last_sample(length);
    for (int knot = 0; knot < npa::kKnots; knot++) {
      pos[knot] = static_cast<uint16_t>(std::lround(last * std::pow(knot / 8.0, 1.4)));
    }
    for (int knot = 1; knot < npa::kKnots; knot++) {
      pos[knot] = std::max<uint16_t>(pos[knot], pos[knot - 1] + 1);
    }
    return pos;
  }

  const Config& config() const { return config_; }
  int current_start() const { return current_start_; }

 private:
  Scenario& scenario_;
  const Config& config_;
  std::mt19937_64 rng_;
  std::vector<int> previous_laws_;
  int current_start_ = config_.start_min();
};

// TESTS
void smoke(Builder& b) {
  for (int idx = 0; idx < 2; idx++) {
    Shot& shot = b.new_shot("smoke", 64, b.current_start());
    const Positions pos = {0, 40, 80, 100, kUnreached, kUnreached, kUnreached, kUnreached};
    for (int beam = 0; beam < b.config().nbeam; beam++) {
      b.fill_law(shot.law[beam], pos, [&](int, int) { return b.moderate(60); }, ApertureSpec{},
                 b.random_apod());
    }
  }
}

// One segment over the longest record, with slopes and slope increments at
// the ends of their fields. Each lane takes one of seven shapes.
void long_segment(Builder& b) {
  const int length = npa::kRecLenMax;
  const Config& config = b.config();
  const int start = static_cast<int>(b.uniform(config.start_min(), 1500));
  Shot& shot = b.new_shot("long", length, start);
  const int64_t top = int64_t{config.dly_max()} * 64;
  const Positions pos = {0,
                         static_cast<uint16_t>(length),
                         static_cast<uint16_t>(b.last_sample(length)),
                         static_cast<uint16_t>(b.last_sample(length) + 1),
                         kUnreached,
                         kUnreached,
                         kUnreached,
                         kUnreached};
  for (int beam = 0; beam < config.nbeam; beam++) {
    ApertureSpec ap;
    ap.enable = true;
    ap.center = static_cast<int>(b.uniform(0, 16 * config.nch - 1));
    ap.half_start = static_cast<int>(b.uniform(0, 32));
    ap.half_max = 16 * config.nch / 3;
    ap.growth = static_cast<int>((int64_t{ap.half_max} << 16) / 8000);
    ap.taper = static_cast<int>(b.uniform(0, 6));
    b.fill_law(
        shot.law[beam], pos,
        [&](int knot, int lane) {
          Segment seg;
          const int shape = (lane + 3 * beam + knot) % 7;
          switch (shape) {
            case 0:  // falls at slope -1, turns and rises to +1
              seg = {top - b.uniform(0, 64), -kSlopeOne + 1, int64_t{1} << 18};
              break;
            case 1:
              seg = {b.uniform(0, top), kSlopeRawMax, kIncRawMin};
              break;
            case 2:
              seg = {b.uniform(0, top), kSlopeRawMin, kIncRawMax};
              break;
            case 3:  // reaches the top clamp
              seg = {b.uniform(0, 63), kSlopeOne, 0};
              break;
            case 4:  // from above the range down through zero
              seg = {kDelayRawMax, -kSlopeOne, 0};
              break;
            case 5: {  // stays inside the range over the whole segment
              const double swing = config.dly_max() / 4.0;
              seg.delay = top / 2 + b.uniform(-64, 64);
              seg.slope = std::llround(b.real(-1, 1) * swing / length * kSlopeOne);
              seg.inc = std::llround(b.real(-1, 1) * 2 * swing / (double(length) * length) *
                                     2147483648.0);
              break;
            }
            default:  // rises at slope +1, turns and falls
              seg = {b.uniform(0, 64), kSlopeOne - 1, -(int64_t{1} << 18)};
              break;
          }
          return seg;
        },
        ap, b.random_apod());
  }
}

void knots(Builder& b) {
  const Config& config = b.config();
  const int patterns = 10;
  const int shots = (patterns + config.nbeam - 1) / config.nbeam;
  for (int idx = 0; idx < shots; idx++) {
    const int length = static_cast<int>(b.uniform(64, 160));
    Shot& shot = b.new_shot("knots", length, b.current_start());
    const int last = b.last_sample(length);
    for (int beam = 0; beam < config.nbeam; beam++) {
      const int pattern = (idx * config.nbeam + beam) % patterns;
      Positions pos{};
      switch (pattern) {
        case 0:  // one sample apart from the start
          for (int k = 0; k < npa::kKnots; k++) pos[k] = static_cast<uint16_t>(k);
          break;
        case 1: {  // one sample apart, in the trailing roll
          const int first = static_cast<int>(b.uniform(length, last - 7));
          for (int k = 0; k < npa::kKnots; k++) pos[k] = static_cast<uint16_t>(first + k);
          break;
        }
        case 2: {  // late first knot, random spacing
          int at = static_cast<int>(b.uniform(1, 30));
          for (int k = 0; k < npa::kKnots; k++) {
            pos[k] = static_cast<uint16_t>(at);
            at += static_cast<int>(b.uniform(1, 25));
          }
          break;
        }
        case 3:  // a repeated position stops the knots
          pos = {0, 10, 10, 30, 40, 50, 60, 70};
          break;
        case 4:  // a falling position stops the knots
          pos = {5, 20, 15, 40, 50, 51, 52, 53};
          break;
        case 5:  // the last knots are never reached
          pos = {0, 30, static_cast<uint16_t>(last), static_cast<uint16_t>(last + 1),
                 static_cast<uint16_t>(last + 2), kUnreached, kUnreached, kUnreached};
          break;
        case 6:  // the first knot is never reached
          pos = {static_cast<uint16_t>(last + 1), static_cast<uint16_t>(last + 2), 0, 1, 2, 3, 4,
                 5};
          break;
        case 7:  // every knot loads, the last on the last sample
          for (int k = 0; k < npa::kKnots; k++) {
            pos[k] = static_cast<uint16_t>(last - 7 * (npa::kKnots - 1 - k));
          }
          break;
        case 8:
          pos = {kUnreached, kUnreached, kUnreached, kUnreached,
                 kUnreached, kUnreached, kUnreached, kUnreached};
          break;
        default:  // two knots one apart, then a wide gap
          pos = {0, 1, 60, 61, 62, 100, 101, static_cast<uint16_t>(last)};
          break;
      }
      b.fill_law(
          shot.law[beam], pos,
          [&](int knot, int) {
            // Slopes alternate in sign from knot to knot, and the increment
            // turns some of them within the segment.
            Segment seg = b.moderate(40);
            const int64_t magnitude = b.uniform(kSlopeOne / 64, kSlopeOne / 4);
            seg.slope = (knot % 2 == 0) ? magnitude : -magnitude;
            seg.inc = (knot % 2 == 0 ? -1 : 1) * b.uniform(0, int64_t{1} << 22);
            return seg;
          },
          b.random_aperture(), b.random_apod());
    }
  }
}

// Delays at both ends of the range, rounding ties, and a record whose only
// clamp lies in the trailing roll.
void clamp(Builder& b) {
  const Config& config = b.config();
  const int64_t max16 = config.max16();
  const int roles = 3;
  const int shots = (roles + config.nbeam - 1) / config.nbeam;
  for (int idx = 0; idx < shots; idx++) {
    const int length = 128;
    Shot& shot = b.new_shot("clamp", length, b.current_start());
    for (int beam = 0; beam < config.nbeam; beam++) {
      const int role = (idx * config.nbeam + beam) % roles;
      if (role == 0) {
        const int lane_out = static_cast<int>(b.uniform(0, config.nch - 1));
        ApertureSpec one;
        one.enable = true;
        one.center = 16 * ((lane_out + 1) % config.nch);
        const Positions pos = {0, static_cast<uint16_t>(length + 10), kUnreached, kUnreached,
                               kUnreached, kUnreached, kUnreached, kUnreached};
        const int64_t mid = int64_t{config.dly_max()} * 32;
        b.fill_law(
            shot.law[beam], pos,
            [&](int knot, int lane) {
              Segment seg{mid + b.uniform(-64, 64), 0, 0};
              if (knot == 1 && lane == lane_out) seg.delay = 4 * (max16 + 1) - 2;
              return seg;
            },
            one, b.random_apod());
      } else if (role == 1) {
        const Positions pos = {0, 70, kUnreached, kUnreached,
                               kUnreached, kUnreached, kUnreached, kUnreached};
        b.fill_law(shot.law[beam], pos, [&](int, int) { return b.moderate(100); },
                   b.random_aperture(), b.random_apod());
      } else {
        const Positions pos = {0, kUnreached, kUnreached, kUnreached,
                               kUnreached, kUnreached, kUnreached, kUnreached};
        b.fill_law(
            shot.law[beam], pos,
            [&](int, int lane) {
              Segment seg;
              switch ((lane + beam) % 8) {
                case 0:  // d16 = 16 DLY_MAX + 15, phase 15 at the limit
                  seg = {4 * max16 + 1 - b.uniform(0, 3), 0, 0};
                  break;
                case 1:
                  seg = {4 * max16 + 2, 0, 0};
                  break;
                case 2:  // rises through the limit one LSB of D a sample
                  seg = {4 * max16 - b.uniform(10, 60), 8192, 0};
                  break;
                case 3:  // falls through zero one LSB of D a sample
                  seg = {b.uniform(10, 60), -8192, 0};
                  break;
                case 4:  // rounding ties on both sides of zero
                  seg = {2 + 4 * b.uniform(0, 10), -8192, 0};
                  break;
                case 5:
                  seg = {0, 0, 0};
                  break;
                case 6:
                  seg = {kDelayRawMax, 0, 0};
                  break;
                default:
                  seg = {0, kSlopeRawMin, kIncRawMin};
                  break;
              }
              return seg;
            },
            b.random_aperture(), b.random_apod());
      }
    }
  }
}

// Taps before the fire: a short start delay and delays that sweep through it.
void prefire(Builder& b) {
  const Config& config = b.config();
  for (int idx = 0; idx < 3; idx++) {
    const int start = config.start_min() + static_cast<int>(b.uniform(0, 6));
    Shot& shot = b.new_shot("prefire", static_cast<int>(b.uniform(64, 100)), start);
    if (idx == 0) shot.fire_wall = static_cast<int>(b.uniform(0, 3));
    if (idx == 1) shot.fire_wall = 0xFFFF - static_cast<int>(b.uniform(0, 3));
    const Positions pos = {0, 50, kUnreached, kUnreached,
                           kUnreached, kUnreached, kUnreached, kUnreached};
    for (int beam = 0; beam < config.nbeam; beam++) {
      b.fill_law(
          shot.law[beam], pos,
          [&](int, int) {
            Segment seg;
            seg.delay = b.uniform(0, std::min<int64_t>(90, config.dly_max()) * 64);
            seg.slope = b.uniform(-kSlopeOne, kSlopeOne);
            seg.inc = b.uniform(-1024, 1024);
            return seg;
          },
          b.random_aperture(), b.random_apod());
    }
  }
}

void aperture(Builder& b) {
  const Config& config = b.config();
  const int nch = config.nch;
  std::vector<ApertureSpec> specs;
  for (int lane : {static_cast<int>(b.uniform(0, nch - 1)), 0, nch - 1}) {
    ApertureSpec ap;
    ap.enable = true;
    ap.center = 16 * lane;
    ap.growth = static_cast<int>(b.uniform(0, 0xFFFFF));
    specs.push_back(ap);
  }
  for (int taper = 0; taper < 8; taper++) {
    ApertureSpec ap;
    ap.enable = true;
    ap.center = static_cast<int>(b.uniform(0, 16 * nch - 1));
    ap.half_start = static_cast<int>(b.uniform(0, 4 * nch));
    ap.growth = static_cast<int>(b.uniform(0, 3000));
    ap.half_max = static_cast<int>(b.uniform(ap.half_start, 12 * nch));
    ap.taper = taper;
    specs.push_back(ap);
  }
  {
    ApertureSpec ap;  // grows to its maximum halfway through the record
    ap.enable = true;
    ap.center = 8 * nch + static_cast<int>(b.uniform(0, 15));
    ap.half_max = 6 * nch;
    ap.growth = static_cast<int>((int64_t{ap.half_max} << 16) / 100);
    ap.taper = 2;
    specs.push_back(ap);
  }
  {
    ApertureSpec ap;  // every field at its top
    ap.enable = true;
    ap.center = 0xFFF;
    ap.half_start = 0xFFF;
    ap.growth = 0xFFFFF;
    ap.half_max = 0xFFF;
    ap.taper = 7;
    specs.push_back(ap);
  }
  {
    ApertureSpec ap;  // largest growth from zero, maximum below the start
    ap.enable = true;
    ap.center = static_cast<int>(b.uniform(0, 16 * nch - 1));
    ap.half_start = 200;
    ap.growth = 0xFFFFF;
    ap.half_max = 100;
    ap.taper = 1;
    specs.push_back(ap);
  }
  {
    ApertureSpec ap;  // centre outside the array
    ap.enable = true;
    ap.center = 16 * nch + 40;
    ap.half_start = 16;
    ap.growth = 20000;
    ap.half_max = 0xFFF;
    ap.taper = 6;
    specs.push_back(ap);
  }
  {
    ApertureSpec ap;  // no lane inside, so every weight and W are zero
    ap.enable = true;
    ap.center = 0xFFF;
    specs.push_back(ap);
  }
  {
    ApertureSpec ap = b.random_aperture();
    ap.enable = false;
    specs.push_back(ap);
  }
  const int shots = static_cast<int>((specs.size() + config.nbeam - 1) / config.nbeam);
  const Positions pos = {0, 80, kUnreached, kUnreached,
                         kUnreached, kUnreached, kUnreached, kUnreached};
  for (int idx = 0; idx < shots; idx++) {
    Shot& shot = b.new_shot("aperture", 200, b.current_start());
    for (int beam = 0; beam < config.nbeam; beam++) {
      const int spec_idx = (idx * config.nbeam + beam) % static_cast<int>(specs.size());
      b.fill_law(
          shot.law[beam], pos, [&](int, int) { return b.moderate(200); }, specs[spec_idx],
          [&](int lane) {
            if (spec_idx % 3 == 0) return (lane % 2) ? 1023 : 0;
            return static_cast<int>(b.uniform(0, 1023));
          });
    }
  }

  // The growth product passes 32 bits near the end of this record.
  ApertureSpec wide;
  wide.enable = true;
  wide.center = static_cast<int>(b.uniform(0, 16 * nch - 1));
  wide.growth = 0xFFFFF;
  wide.half_max = 0xFFF;
  Shot& shot = b.new_shot("aperture", 4200, b.current_start());
  for (int beam = 0; beam < config.nbeam; beam++) {
    b.fill_law(shot.law[beam], pos, [&](int, int) { return b.moderate(4300); },
               beam == 0 ? wide : b.random_aperture(), b.random_apod());
  }
}

// Back-to-back shots with focal laws, aborts, markers and start delay changes.
void sequence(Builder& b) {
  const Config& config = b.config();
  for (int idx = 0; idx < 8; idx++) {
    int start = b.current_start();
    if (idx == 0) start = static_cast<int>(b.uniform(60, 300));
    if (idx == 5) start = static_cast<int>(b.uniform(800, 1200));
    const int length = static_cast<int>(b.uniform(64, 400));
    Shot& shot = b.new_shot("sequence", length, start);
    if (shot.gap != 0) shot.gap = 1;
    b.random_events(shot, idx % 2 == 1);
    shot.fire_offset = (idx % 2 == 1) ? 0 : config.cps - 1;
    if (idx == 2) {
      shot.slots = static_cast<int>(b.uniform(1, (length + 2 * config.roll()) * config.nbeam - 2));
      shot.abort_marker = true;
      shot.sweep_end_markers = 1;
    }
    if (idx == 3) shot.setup_abort = static_cast<int>(b.uniform(3, npa::kTSetup));
    if (idx == 5) shot.fire_wall = 0xFFFF - static_cast<int>(b.uniform(0, 200));
    if (idx == 6) shot.sweep_end_markers = 2;
    const Positions pos = b.spread_positions(length);
    for (int beam = 0; beam < config.nbeam; beam++) {
      ApertureSpec ap = b.random_aperture();
      b.focal_law(shot.law[beam], length, start, pos, ap);
    }
  }
}

void reset(Builder& b) {
  const Config& config = b.config();
  for (int idx = 0; idx < 4; idx++) {
    const int start = (idx == 1 || idx == 3) ? config.start_min() : b.current_start();
    const int length = static_cast<int>(b.uniform(64, 150));
    Shot& shot = b.new_shot("reset", length, start);
    if (idx == 0) {
      const int slots = (length + 2 * config.roll()) * config.nbeam;
      shot.reset_after = static_cast<int>(b.uniform(1, slots - 1));
      shot.reset_cycles = static_cast<int>(b.uniform(1, 5));
    }
    if (idx == 2) {
      shot.setup_abort = static_cast<int>(b.uniform(3, npa::kTSetup));
      shot.reset_cycles = static_cast<int>(b.uniform(1, 5));
    }
    const Positions pos = b.spread_positions(length);
    for (int beam = 0; beam < config.nbeam; beam++) {
      b.fill_law(shot.law[beam], pos, [&](int, int) { return b.moderate(40); }, b.random_aperture(),
                 b.random_apod());
    }
  }
}

// S + n past 16 bits, with delays large enough that a wrapped sum would mask taps.
void big_start(Builder& b) {
  const Config& config = b.config();
  const int start = 0xFFFF - static_cast<int>(b.uniform(40, 70));
  Shot& shot = b.new_shot("bigstart", npa::kRecLenMin, start);
  const Positions pos = {0, 60, kUnreached, kUnreached,
                         kUnreached, kUnreached, kUnreached, kUnreached};
  for (int beam = 0; beam < config.nbeam; beam++) {
    b.fill_law(shot.law[beam], pos, [&](int, int) { return b.moderate(60); }, b.random_aperture(),
               b.random_apod());
  }
}

// Shots of a sweep of one entry: the same laws back to back.
void repeat(Builder& b) {
  const Config& config = b.config();
  const int length = static_cast<int>(b.uniform(64, 200));
  for (int idx = 0; idx < 4; idx++) {
    Shot& shot = b.new_shot("repeat", length, b.current_start(), idx > 0);
    shot.gap = 1;
    b.random_events(shot, idx % 2 == 0);
    if (idx > 0) continue;
    Positions pos = b.spread_positions(length);
    pos[npa::kKnots - 1] = static_cast<uint16_t>(b.last_sample(length));
    for (int beam = 0; beam < config.nbeam; beam++) {
      b.focal_law(shot.law[beam], length, shot.start_delay, pos, b.random_aperture());
    }
  }
}

// Growth starts before, inside and after the record, at both ends of the field,
// and a product past 36 bits. Each beam cycles through the roles.
void growth(Builder& b) {
  const Config& config = b.config();
  const int nch = config.nch;
  const int roles = 8;
  const int shots = (roles + config.nbeam - 1) / config.nbeam;
  const Positions pos = {0, 90, kUnreached, kUnreached,
                         kUnreached, kUnreached, kUnreached, kUnreached};
  for (int idx = 0; idx < shots; idx++) {
    const int length = static_cast<int>(b.uniform(120, 260));
    const int start = idx == 0 ? static_cast<int>(b.uniform(config.start_min(), 400))
                               : b.current_start();
    Shot& shot = b.new_shot("growth", length, start);
    const int last = b.last_sample(length);
    for (int beam = 0; beam < config.nbeam; beam++) {
      const int role = (idx * config.nbeam + beam) % roles;
      ApertureSpec ap;
      ap.enable = true;
      ap.normalize = (role % 2) == 0;
      ap.center = static_cast<int>(b.uniform(0, 16 * nch - 1));
      ap.half_start = static_cast<int>(b.uniform(0, 24));
      ap.half_max = static_cast<int>(b.uniform(6 * nch, 12 * nch));
      ap.taper = static_cast<int>(b.uniform(0, 4));
      // Grows to h_max over about span samples from n_g.
      const auto rate = [&](int span) {
        return static_cast<int>((int64_t{ap.half_max - ap.half_start} << 16) / std::max(span, 1));
      };
      switch (role) {
        case 0:  // depth zero of a contact probe, S samples before the record
          ap.growth_start = -start;
          ap.growth = rate(start + length);
          break;
        case 1:  // inside the record
          ap.growth_start = static_cast<int>(b.uniform(length / 4, length / 2));
          ap.growth = rate(length / 2);
          break;
        case 2:  // inside the leading roll
          ap.growth_start = static_cast<int>(b.uniform(1 - config.roll(), -1));
          ap.growth = rate(length);
          break;
        case 3:  // after the record
          ap.growth_start = static_cast<int>(b.uniform(last + 1, 65535));
          ap.growth = static_cast<int>(b.uniform(1, 0xFFFFF));
          break;
        case 4:  // far before, with the product past 36 bits
          ap.growth_start = -65536;
          ap.growth = 0xFFFFF;
          ap.half_max = 0xFFF;
          break;
        case 5:  // far before, a slow rate that stays below h_max
          ap.growth_start = -65536;
          ap.growth = static_cast<int>(b.uniform(1, 16));
          ap.half_max = 0xFFF;
          break;
        case 6:  // the largest start, never reached
          ap.growth_start = 65535;
          ap.growth = 0xFFFFF;
          break;
        default:  // zero, the first record sample
          ap.growth_start = 0;
          ap.growth = rate(length);
          break;
      }
      b.fill_law(
          shot.law[beam], pos, [&](int, int) { return b.moderate(length); }, ap,
          [&](int lane) { return lane % 5 == 0 ? 1023 : static_cast<int>(b.uniform(0, 1023)); });
    }
  }
}

void random_laws(Builder& b) {
  const Config& config = b.config();
  for (int idx = 0; idx < 6; idx++) {
    const int start =
        b.chance(0.3) ? static_cast<int>(b.uniform(config.start_min(), 2000)) : b.current_start();
    const int length = static_cast<int>(b.uniform(64, 700));
    Shot& shot = b.new_shot("random", length, start);
    shot.sweep_end_markers = static_cast<int>(b.uniform(0, 1));
    for (int beam = 0; beam < config.nbeam; beam++) {
      Positions pos{};
      for (auto& p : pos) p = static_cast<uint16_t>(b.uniform(0, b.last_sample(length) + 3));
      if (b.chance(0.7)) std::sort(pos.begin(), pos.end());
      const bool wild = b.chance(0.5);
      b.fill_law(
          shot.law[beam], pos,
          [&](int, int) { return wild ? b.full_random() : b.moderate(100); },
          b.random_aperture(), b.random_apod());
    }
  }
}

}  // namespace

bool build_scenario(Scenario& scenario, const std::string& tests, uint64_t seed) {
  const std::vector<std::pair<std::string, std::function<void(Builder&)>>> order = {
      {"smoke", smoke},     {"knots", knots},       {"clamp", clamp},
      {"prefire", prefire}, {"aperture", aperture}, {"sequence", sequence},
      {"reset", reset},     {"random", random_laws}, {"bigstart", big_start},
      {"repeat", repeat},   {"growth", growth},      {"long", long_segment},
  };
  std::set<std::string> wanted;
  std::stringstream list(tests);
  std::string name;
  while (std::getline(list, name, ',')) {
    if (name == "all") {
      for (const auto& entry : order) wanted.insert(entry.first);
    } else if (test_goals().count(name) != 0) {
      wanted.insert(name);
    } else {
      std::fprintf(stderr, "dgen scenario: unknown test %s\n", name.c_str());
      return false;
    }
  }
  if (wanted.empty()) return false;
  scenario.laws.assign(scenario.config.nlaw, Law{});
  for (Law& law : scenario.laws) {
    law.knot.assign(static_cast<size_t>(npa::kKnots) * scenario.config.nch, 0);
    law.txap.assign(scenario.config.nch, 0);
  }
  Builder builder(scenario, seed);
  for (const auto& entry : order) {
    if (wanted.count(entry.first) == 0) continue;
    scenario.tests.push_back(entry.first);
    entry.second(builder);
  }
  builder.snapshot();
  return true;
}

void load_shot(Scenario& scenario, int index) {
  for (const auto& entry : scenario.shots.at(index).content) {
    scenario.laws.at(entry.first) = entry.second;
  }
}

}  // namespace dgentb
