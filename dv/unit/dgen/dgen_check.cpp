#include <algorithm>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <string>
#include <vector>

#include "dgen_tb.h"
#include "svdpi.h"

namespace dgentb {
namespace {

constexpr int kMaxReports = 40;
constexpr int kMaxLaneReports = 4;
constexpr int kNoSample = -1000000;
constexpr int kMinLatency = 1;
constexpr int kMaxLatency = 8;
constexpr int kClampTail = 8;  // cycles after a shot's last output in which ev_clamp may come
constexpr int kSlotData = 0;
constexpr int kSlotAbort = 1;
constexpr int kSlotSweepEnd = 2;

// COVERAGE GOALS
enum Goal : int {
  kClampLow, kClampHigh, kTopExact, kZeroExact, kTie, kMask1, kMask3, kMask7, kMask15,
  kAddrBelowZero, kSegment16384, kSlopeSignChange, kKnotAdjacent, kKnotStop, kKnotUnreached,
  kKnotLastSample, kPreKnot, kTaperPartial, kTaperZero, kOneElement, kTaperT0, kTaperT1, kTaperT2,
  kTaperT3, kTaperT4, kTaperT5, kTaperT6, kTaperT7, kHMaxReached, kGrowthLarge, kApertureOff,
  kRecordClamp, kRecordClean, kClampRollOnly, kAbort, kSetupAbort, kReset, kMarkerAbort,
  kMarkerSweepEnd, kStartChange, kBackToBack, kPhaseAll, kClampOutsideAperture, kStartWrap,
  kLawRepeat, kGrowthBefore, kGrowthInside, kGrowthAfter, kGrowthWide, kNormSet, kNormClear,
  kWsumZero, kWsumOne, kWsumMarker, kGoalCount
};

const char* const kGoalNames[kGoalCount] = {
    "clamp_low", "clamp_high", "top_exact", "zero_exact", "tie", "mask_1", "mask_3", "mask_7",
    "mask_15", "addr_below_zero", "segment_16384", "slope_sign_change", "knot_adjacent",
    "knot_stop", "knot_unreached", "knot_last_sample", "pre_knot", "taper_partial", "taper_zero",
    "one_element", "taper_t0", "taper_t1", "taper_t2", "taper_t3", "taper_t4", "taper_t5",
    "taper_t6", "taper_t7", "h_max_reached", "growth_large", "aperture_off", "record_clamp",
    "record_clean", "clamp_roll_only", "abort", "setup_abort", "reset", "marker_abort",
    "marker_sweep_end", "start_change", "back_to_back", "phase_all", "clamp_outside_aperture",
    "start_wrap", "law_repeat", "growth_before", "growth_inside", "growth_after", "growth_wide",
    "norm_set", "norm_clear", "wsum_zero", "wsum_one", "wsum_marker"};

// SLOT TAG (npa_pkg::slot_tag_t, kind in the top bits)
struct Tag {
  int kind = 0;
  int beam = 0;
  int n = 0;
  bool first = false;
  bool last = false;
  bool ovr = false;
  bool clamp = false;
  bool norm = false;
};

Tag decode_tag(uint32_t bits) {
  Tag tag;
  tag.norm = bits & 1;
  tag.clamp = (bits >> 1) & 1;
  tag.ovr = (bits >> 2) & 1;
  tag.last = (bits >> 3) & 1;
  tag.first = (bits >> 4) & 1;
  tag.n = static_cast<int16_t>((bits >> 5) & 0xFFFF);
  tag.beam = (bits >> 21) & 7;
  tag.kind = (bits >> 24) & 3;
  return tag;
}

std::string show_tag(const Tag& tag) {
  char text[160];
  std::snprintf(text, sizeof text,
                "{kind %d beam %d n %d first %d last %d ovr %d clamp %d norm %d}", tag.kind,
                tag.beam, tag.n, tag.first, tag.last, tag.ovr, tag.clamp, tag.norm);
  return text;
}

// KNOT FIELDS, decoded here apart from the model
struct Fields {
  int64_t delay = 0;
  int64_t slope = 0;
  int64_t inc = 0;
};

Fields fields_of(uint64_t word) {
  Fields f;
  f.delay = static_cast<int64_t>(word & 0x3FFFF);
  f.slope = static_cast<int64_t>((word >> 18) & 0x1FFFFF);
  if (f.slope >= (int64_t{1} << 20)) f.slope -= int64_t{1} << 21;
  f.inc = static_cast<int64_t>((word >> 39) & 0x1FFFFFF);
  if (f.inc >= (int64_t{1} << 24)) f.inc -= int64_t{1} << 25;
  return f;
}

__int128 floor_div(__int128 num, __int128 den) {
  __int128 quotient = num / den;
  if ((num % den != 0) && ((num < 0) != (den < 0))) quotient--;
  return quotient;
}

int64_t floor_mod(int64_t value, int64_t modulus) {
  const int64_t rest = value % modulus;
  return rest < 0 ? rest + modulus : rest;
}

uint32_t bits_at(const svBitVecVal* vec, int lsb, int width) {
  uint64_t word = vec[lsb / 32];
  if ((lsb % 32) + width > 32) word |= static_cast<uint64_t>(vec[lsb / 32 + 1]) << 32;
  return static_cast<uint32_t>((word >> (lsb % 32)) & ((uint64_t{1} << width) - 1));
}

struct OwnAperture {
  bool enable = false;
  bool normalize = false;
  int64_t center = 0;
  int64_t half_start = 0;
  int64_t growth = 0;
  int64_t half_max = 0;
  int64_t growth_start = 0;
  int taper = 0;
};

// PER BEAM STATE OF A SHOT
struct BeamRun {
  int law = -1;
  std::array<uint16_t, npa::kKnots> position{};
  std::vector<uint64_t> knot;
  std::vector<int> apod;
  OwnAperture aperture;
  npa::dsp::Aperture model_aperture;
  npa::dsp::DelayGen gen;
  std::array<bool, npa::kKnots> read{};
  int last_n = kNoSample;
  int next_n = 0;
  bool clamp = false;
  bool clamp_body = false;
  bool clamp_weighted = false;  // a clamped lane had a nonzero weight
  bool finished = false;
};

struct ShotRun {
  int id = -1;
  bool fired = false;
  int start = 0;
  int fire_wall = 0;
  int length = 0;
  std::vector<BeamRun> beam;
  long first_clamp_cycle = -1;
  long last_out_cycle = -1;
  int pending = 0;
  int pulses = 0;
};

struct Expect {
  std::shared_ptr<ShotRun> shot;
  uint32_t tag_bits = 0;
  Tag tag;
  long cycle = 0;
  bool clamp = false;  // expected dg_tag.clamp
  bool norm = false;   // expected dg_tag.norm
  std::vector<int> addr, zero, phase, weight, knot;
  std::vector<int64_t> d16, m;
};

struct WsumExpect {
  uint32_t tag_bits = 0;
  int64_t wsum = 0;
  long cycle = 0;  // dg_valid_o cycle
};

struct LaneValue {
  int64_t d16_raw = 0;
  int64_t d16 = 0;
  bool clamped = false;
  bool tie = false;
  int knot = -1;
  int64_t m = 0;
  int64_t slope_now = 0;
  int64_t slope_before = 0;
  int addr = 0;
  int zero = 0;
  int phase = 0;
  int weight = 0;
  int64_t below = 0;  // fire_wall + m0 - 2 before the modulo
};

class Monitor {
 public:
  Scenario scenario;

  int setup(long cycle, uint64_t laws);
  int fire(long cycle, int fire_wall, int start_delay);
  int slot(long cycle, uint32_t tag_bits);
  int knot_read(long cycle, int law, int idx);
  int output(long cycle, int rd_valid, uint32_t tag_bits, const svBitVecVal* addr,
             const svBitVecVal* zero, const svBitVecVal* phase, const svBitVecVal* weight);
  int clamp_event(long cycle);
  int wsum(long cycle, uint32_t tag_bits, int64_t seen);
  void reset(long cycle);
  int finish(long cycle);

 private:
  int fail(const char* format, ...);
  int retire(const std::shared_ptr<ShotRun>& shot);
  void close_shot(const std::shared_ptr<ShotRun>& shot);
  LaneValue lane_value(const ShotRun& shot, const BeamRun& beam, int lane, int n, int64_t model_d16,
                       int& errors);
  static int loaded_knot(const std::array<uint16_t, npa::kKnots>& position, int n);
  static bool chain_ok(const std::array<uint16_t, npa::kKnots>& position, int knot);
  void goal(Goal name) { goals_[name]++; }
  std::string describe(const Expect& e) const;

  std::shared_ptr<ShotRun> current_;
  std::shared_ptr<ShotRun> previous_;
  std::deque<Expect> expect_;
  std::deque<WsumExpect> wsum_expect_;
  int shot_index_ = -1;
  int errors_ = 0;
  int last_start_ = -1;
  std::array<long, kGoalCount> goals_{};
  uint32_t phases_seen_ = 0;
  long slots_checked_ = 0;
  long lanes_checked_ = 0;
  long markers_checked_ = 0;
  long reads_seen_ = 0;
  long pulses_seen_ = 0;
  long wsums_checked_ = 0;
};

int Monitor::fail(const char* format, ...) {
  errors_++;
  if (errors_ <= kMaxReports) {
    std::va_list args;
    va_start(args, format);
    std::printf("DGEN FAIL: ");
    std::vprintf(format, args);
    std::printf("\n");
    va_end(args);
  } else if (errors_ == kMaxReports + 1) {
    std::printf("DGEN FAIL: further failures are counted, not printed\n");
  }
  std::fflush(stdout);
  return 1;
}

int Monitor::loaded_knot(const std::array<uint16_t, npa::kKnots>& position, int n) {
  int loaded = -1;
  for (int k = 0; k < npa::kKnots; k++) {
    if (k > 0 && position[k] <= position[k - 1]) break;
    if (position[k] > n) break;
    loaded = k;
  }
  return loaded;
}

bool Monitor::chain_ok(const std::array<uint16_t, npa::kKnots>& position, int knot) {
  for (int k = 1; k <= knot; k++) {
    if (position[k] <= position[k - 1]) return false;
  }
  return true;
}

std::string Monitor::describe(const Expect& e) const {
  char text[160];
  const int id = e.shot ? e.shot->id : -1;
  const std::string test = (id >= 0) ? scenario.shots[id].test : "none";
  std::snprintf(text, sizeof text, "shot %d (%s) slot cycle %ld tag %s", id, test.c_str(), e.cycle,
                show_tag(e.tag).c_str());
  return text;
}

int Monitor::retire(const std::shared_ptr<ShotRun>& shot) {
  if (!shot) return 0;
  if (shot->first_clamp_cycle >= 0 && shot->pulses == 0) {
    return fail("shot %d (%s): delays were clamped from slot cycle %ld on, but ev_clamp_o never "
                "pulsed",
         shot->id, scenario.shots[shot->id].test.c_str(), shot->first_clamp_cycle);
  }
  return 0;
}

// Counts what an ended shot covered.
void Monitor::close_shot(const std::shared_ptr<ShotRun>& shot) {
  if (!shot) return;
  if (!shot->fired) {
    goal(kSetupAbort);
    return;
  }
  for (const BeamRun& beam : shot->beam) {
    if (!beam.finished) {
      goal(kAbort);
      break;
    }
  }
}

int Monitor::setup(long cycle, uint64_t laws) {
  int errors = 0;
  shot_index_++;
  if (shot_index_ >= static_cast<int>(scenario.shots.size())) {
    return fail("setup_start in cycle %ld beyond the planned shots", cycle);
  }
  const Shot& plan = scenario.shots[shot_index_];
  const Config& config = scenario.config;
  if (!expect_.empty()) goal(kBackToBack);
  if (current_ && current_->id + 1 == shot_index_ && !current_->beam.empty() &&
      current_->beam[0].law == plan.law[0]) {
    goal(kLawRepeat);
  }
  close_shot(current_);
  errors += retire(previous_);
  previous_ = current_;
  current_ = std::make_shared<ShotRun>();
  current_->id = shot_index_;
  current_->length = plan.length;
  current_->beam.resize(config.nbeam);
  for (int b = 0; b < config.nbeam; b++) {
    BeamRun& beam = current_->beam[b];
    const int seen_law = static_cast<int>((laws >> (8 * b)) & 0xFF);
    if (seen_law != plan.law[b]) {
      errors += fail("testbench: setup law of beam %d is %d, planned %d", b, seen_law, plan.law[b]);
    }
    beam.law = plan.law[b];
    const Law& law = scenario.laws[beam.law];
    beam.position = law.position;
    beam.knot = law.knot;
    beam.apod.resize(config.nch);
    for (int lane = 0; lane < config.nch; lane++) beam.apod[lane] = (law.txap[lane] >> 16) & 0x3FF;
    const uint32_t word4 = law.header[4];
    beam.aperture.enable = (word4 >> 31) & 1;
    beam.aperture.center = word4 & 0xFFF;
    beam.aperture.half_start = (word4 >> 16) & 0xFFF;
    beam.aperture.taper = (word4 >> 28) & 7;
    beam.aperture.growth = law.header[5] & 0xFFFFF;
    beam.aperture.half_max = law.header[6] & 0xFFF;
    beam.aperture.growth_start = law.header[7] & 0x1FFFF;
    if (beam.aperture.growth_start >= 0x10000) beam.aperture.growth_start -= 0x20000;
    beam.aperture.normalize = (law.header[7] >> 31) & 1;
    beam.model_aperture =
        npa::dsp::decode_aperture(law.header[4], law.header[5], law.header[6], law.header[7]);
    if (beam.model_aperture.normalize != beam.aperture.normalize ||
        beam.model_aperture.growth_start != beam.aperture.growth_start) {
      errors += fail("reference: law %d, model header word 7 gives n_g %d NORM %d, field decode "
                     "n_g %lld NORM %d",
                     beam.law, beam.model_aperture.growth_start, beam.model_aperture.normalize,
                     static_cast<long long>(beam.aperture.growth_start), beam.aperture.normalize);
    }
    beam.next_n = -config.roll();
    beam.gen.start(config.nch, law.position, law.knot);
    beam.read.fill(false);
    if (!beam.aperture.enable) {
      goal(kApertureOff);
    } else {
      goal(static_cast<Goal>(kTaperT0 + beam.aperture.taper));
      const OwnAperture& ap = beam.aperture;
      if (ap.half_start == 0 && ap.half_max == 0 && ap.taper == 0 && ap.center % 16 == 0 &&
          ap.center / 16 < config.nch) {
        goal(kOneElement);
      }
    }
  }
  return errors;
}

int Monitor::fire(long cycle, int fire_wall, int start_delay) {
  if (!current_ || current_->fired) return fail("fire in cycle %ld without a setup", cycle);
  const Shot& plan = scenario.shots[current_->id];
  current_->fired = true;
  current_->fire_wall = fire_wall;
  current_->start = start_delay;
  if (last_start_ >= 0 && start_delay != last_start_) goal(kStartChange);
  last_start_ = start_delay;
  if (fire_wall != plan.fire_wall || start_delay != plan.start_delay) {
    return fail("testbench: fire of shot %d with F %d S %d, planned F %d S %d", current_->id,
                fire_wall, start_delay, plan.fire_wall, plan.start_delay);
  }
  return 0;
}

LaneValue Monitor::lane_value(const ShotRun& shot, const BeamRun& beam, int lane, int n,
                              int64_t model_d16, int& errors) {
  const Config& config = scenario.config;
  LaneValue v;

  // Delay from the segment polynomial
  v.knot = loaded_knot(beam.position, n);
  __int128 d = 0;
  if (v.knot < 0) {
    d = static_cast<__int128>(fields_of(beam.knot[lane]).delay) << 25;
  } else {
    const Fields f = fields_of(beam.knot[static_cast<size_t>(v.knot) * config.nch + lane]);
    v.m = n - beam.position[v.knot];
    const __int128 m = v.m;
    d = (static_cast<__int128>(f.delay) << 25) + (static_cast<__int128>(f.slope) << 12) * m +
        static_cast<__int128>(f.inc) * (m * (m - 1) / 2);
    v.slope_now = (f.slope << 12) + f.inc * v.m;
    v.slope_before = (f.slope << 12) + f.inc * (v.m - 1);
  }
  const __int128 half = static_cast<__int128>(1) << 26;
  v.d16_raw = static_cast<int64_t>(floor_div(d + half, static_cast<__int128>(1) << 27));
  v.tie = ((d + half) % (static_cast<__int128>(1) << 27)) == 0;
  v.clamped = v.d16_raw < 0 || v.d16_raw > config.max16();
  v.d16 = std::min<int64_t>(config.max16(), std::max<int64_t>(0, v.d16_raw));
  if (model_d16 != v.d16_raw) {
    errors += fail("reference: lane %d n %d of shot %d, model delay %lld and segment polynomial "
                   "%lld disagree",
                   lane, n, shot.id, static_cast<long long>(model_d16),
                   static_cast<long long>(v.d16_raw));
  }

  // Tap address and mask
  const int64_t whole = v.d16 >> 4;
  v.phase = static_cast<int>(v.d16 & 15);
  const int64_t m0 = int64_t{shot.start} + n - whole;
  v.below = int64_t{shot.fire_wall} + m0 - 2;
  v.addr = static_cast<int>(floor_mod(v.below, config.dly_depth));
  for (int j = 0; j < 4; j++) {
    if (m0 - 2 + j < 0) v.zero |= 1 << j;
  }

  // Weight, as the taper ratio (width - over) / width rounded half up
  const OwnAperture& ap = beam.aperture;
  const int apod = beam.apod[lane];
  if (!ap.enable) {
    v.weight = apod;
  } else {
    const int64_t depth = std::max<int64_t>(int64_t{n} - ap.growth_start, 0);
    const int64_t grown = ap.half_start + ((depth * ap.growth) >> 16);
    const int64_t half_width = std::min(ap.half_max, grown);
    const int64_t distance = std::llabs(int64_t{16} * lane - ap.center);
    const int64_t width = int64_t{16} << std::min(ap.taper, 6);
    const int64_t over = distance - half_width;
    if (over <= 0) {
      v.weight = apod;
    } else if (over >= width) {
      v.weight = 0;
      goal(kTaperZero);
    } else {
      v.weight = static_cast<int>((2 * apod * (width - over) + width) / (2 * width));
      goal(kTaperPartial);
    }
    if (grown > ap.half_max) goal(kHMaxReached);
    if (depth * ap.growth >= (int64_t{1} << 32)) goal(kGrowthLarge);
    if (depth * ap.growth >= (int64_t{1} << 36)) goal(kGrowthWide);
  }
  const uint32_t model_weight =
      npa::dsp::weight(beam.model_aperture, static_cast<uint32_t>(apod), lane, n);
  if (model_weight != static_cast<uint32_t>(v.weight)) {
    errors += fail("reference: lane %d n %d of shot %d, model weight %u and taper ratio %d "
                   "disagree",
                   lane, n, shot.id, model_weight, v.weight);
  }
  return v;
}

int Monitor::slot(long cycle, uint32_t tag_bits) {
  const Config& config = scenario.config;
  int errors = 0;
  Expect e;
  e.tag_bits = tag_bits;
  e.tag = decode_tag(tag_bits);
  e.cycle = cycle;
  e.shot = current_;
  e.clamp = false;
  if (e.tag.kind != kSlotData) {
    goal(e.tag.kind == kSlotAbort ? kMarkerAbort : kMarkerSweepEnd);
    expect_.push_back(e);
    return 0;
  }
  if (!current_ || !current_->fired) {
    return fail("testbench: data slot in cycle %ld before a fire", cycle);
  }
  ShotRun& shot = *current_;
  if (e.tag.beam >= config.nbeam) return fail("testbench: slot of beam %d", e.tag.beam);
  BeamRun& beam = shot.beam[e.tag.beam];
  const int n = e.tag.n;
  const int roll = config.roll();
  const int last = shot.length + roll - 1;
  if (n != beam.next_n || e.tag.first != (n == -roll) || e.tag.last != (n == last)) {
    return fail("testbench: slot %s out of order, next n %d", show_tag(e.tag).c_str(), beam.next_n);
  }

  // Knot reads that this sample needs
  if (n == -roll && !beam.read[0]) {
    errors += fail("shot %d (%s) beam %d: knot 0 of law %d was not read before the first slot "
                   "(cycle %ld)",
                   shot.id, scenario.shots[shot.id].test.c_str(), e.tag.beam, beam.law, cycle);
  }
  for (int k = 1; k < npa::kKnots; k++) {
    if (chain_ok(beam.position, k) && beam.position[k] == n) {
      if (!beam.read[k]) {
        errors += fail("shot %d (%s) beam %d: knot %d (P = %d) of law %d was not read in the slot "
                       "of sample %d; its slot n = %d came in cycle %ld",
                       shot.id, scenario.shots[shot.id].test.c_str(), e.tag.beam, k, n, beam.law,
                       n - 1, n, cycle);
      }
      if (beam.position[k - 1] == n - 1) goal(kKnotAdjacent);
      if (n == last) goal(kKnotLastSample);
    }
  }
  if (beam.position[0] == n && chain_ok(beam.position, 0) && n == last) goal(kKnotLastSample);

  // Growth start and aperture gain bit
  const OwnAperture& ap = beam.aperture;
  if (ap.enable && ap.growth != 0) {
    if (n == -roll && ap.growth_start < -roll) goal(kGrowthBefore);
    if (n == ap.growth_start && n > -roll) goal(kGrowthInside);
    if (n == last && ap.growth_start > last) goal(kGrowthAfter);
  }
  goal(ap.normalize ? kNormSet : kNormClear);
  e.norm = ap.normalize;

  // Expected values from the model and from the segment polynomial
  beam.gen.load(n);
  e.addr.resize(config.nch);
  e.zero.resize(config.nch);
  e.phase.resize(config.nch);
  e.weight.resize(config.nch);
  e.knot.resize(config.nch);
  e.d16.resize(config.nch);
  e.m.resize(config.nch);
  bool clamped = false;
  for (int lane = 0; lane < config.nch; lane++) {
    const int64_t model_d16 = npa::dsp::delay16(beam.gen.delay_acc(lane));
    const LaneValue v = lane_value(shot, beam, lane, n, model_d16, errors);
    e.addr[lane] = v.addr;
    e.zero[lane] = v.zero;
    e.phase[lane] = v.phase;
    e.weight[lane] = v.weight;
    e.knot[lane] = v.knot;
    e.d16[lane] = v.d16_raw;
    e.m[lane] = v.m;
    clamped = clamped || v.clamped;
    if (v.clamped && v.weight != 0) beam.clamp_weighted = true;
    if (int64_t{shot.start} + n > 0xFFFF && (v.d16 >> 4) > ((int64_t{shot.start} + n) & 0xFFFF)) {
      goal(kStartWrap);
    }
    if (v.d16_raw < 0) goal(kClampLow);
    if (v.d16_raw > config.max16()) goal(kClampHigh);
    if (v.d16_raw == config.max16()) goal(kTopExact);
    if (v.d16_raw == 0) goal(kZeroExact);
    if (v.tie) goal(kTie);
    if (v.zero == 1) goal(kMask1);
    if (v.zero == 3) goal(kMask3);
    if (v.zero == 7) goal(kMask7);
    if (v.zero == 15) goal(kMask15);
    if (v.below < 0) goal(kAddrBelowZero);
    if (v.knot >= 0 && v.m >= 16383) goal(kSegment16384);
    if (v.knot >= 0 && v.m >= 1 && ((v.slope_now > 0 && v.slope_before < 0) ||
                                    (v.slope_now < 0 && v.slope_before > 0))) {
      goal(kSlopeSignChange);
    }
    if (!v.clamped) phases_seen_ |= 1u << v.phase;
  }
  beam.gen.advance();
  if (n >= 0 && loaded_knot(beam.position, n) < 0) goal(kPreKnot);
  if (clamped) {
    beam.clamp = true;
    if (n >= 0 && n < shot.length) beam.clamp_body = true;
    if (shot.first_clamp_cycle < 0) shot.first_clamp_cycle = cycle;
  }
  if (e.tag.last) {
    e.clamp = beam.clamp;
    beam.finished = true;
    goal(beam.clamp ? kRecordClamp : kRecordClean);
    if (beam.clamp && !beam.clamp_body) goal(kClampRollOnly);
    if (beam.clamp && !beam.clamp_weighted) goal(kClampOutsideAperture);
    const int loaded = loaded_knot(beam.position, n);
    if (loaded + 1 < npa::kKnots) {
      if (loaded >= 0 && !chain_ok(beam.position, loaded + 1)) goal(kKnotStop);
      if (chain_ok(beam.position, loaded + 1) && beam.position[loaded + 1] > n) {
        goal(kKnotUnreached);
      }
    }
  }
  beam.last_n = n;
  beam.next_n = n + 1;
  shot.pending++;
  expect_.push_back(std::move(e));
  return errors;
}

// A read of knot k >= 1 belongs to the slot of sample P_k - 1 of its beam, that
// is to the cycles from that slot up to the beam's next slot.
int Monitor::knot_read(long cycle, int law, int idx) {
  reads_seen_++;
  for (const auto& shot : {current_, previous_}) {
    if (!shot) continue;
    for (size_t b = 0; b < shot->beam.size(); b++) {
      BeamRun& beam = shot->beam[b];
      if (beam.law != law) continue;
      const std::string test = scenario.shots[shot->id].test;
      if (beam.last_n == kNoSample) {
        if (idx != 0 || beam.read[0]) {
          return fail("shot %d (%s) beam %zu: read of knot %d of law %d in cycle %ld before the "
                      "first slot; only one read of knot 0 belongs there",
                      shot->id, test.c_str(), b, idx, law, cycle);
        }
        beam.read[0] = true;
        return 0;
      }
      const bool allowed = idx >= 1 && chain_ok(beam.position, idx) &&
                           beam.position[idx] - 1 == beam.last_n && !beam.read[idx];
      if (!allowed) {
        return fail("shot %d (%s) beam %zu: read of knot %d of law %d in cycle %ld, in the slot "
                    "window of sample %d; positions %d %d %d %d %d %d %d %d; expected only the "
                    "knot with P = %d, once",
                    shot->id, test.c_str(), b, idx, law, cycle, beam.last_n, beam.position[0],
                    beam.position[1], beam.position[2], beam.position[3], beam.position[4],
                    beam.position[5], beam.position[6], beam.position[7], beam.last_n + 1);
      }
      beam.read[idx] = true;
      return 0;
    }
  }
  return fail("read of knot %d of law %d in cycle %ld, which no beam of the current or previous "
              "shot uses",
              idx, law, cycle);
}

int Monitor::output(long cycle, int rd_valid, uint32_t tag_bits, const svBitVecVal* addr,
                    const svBitVecVal* zero, const svBitVecVal* phase, const svBitVecVal* weight) {
  const Config& config = scenario.config;
  const Tag seen = decode_tag(tag_bits);
  if (expect_.empty()) {
    return fail("dg_valid_o in cycle %ld with no slot outstanding, tag %s", cycle,
                show_tag(seen).c_str());
  }
  Expect e = std::move(expect_.front());
  expect_.pop_front();
  int errors = 0;
  const long latency = cycle - e.cycle;
  if (latency < kMinLatency || latency > kMaxLatency) {
    errors += fail("%s: output in cycle %ld, %ld cycles after the slot (1 to 8 expected)",
                   describe(e).c_str(), cycle, latency);
  }
  const bool data = e.tag.kind == kSlotData;
  Tag want = e.tag;
  want.clamp = data ? e.clamp : false;
  want.norm = data ? e.norm : false;
  if (seen.kind != want.kind || seen.beam != want.beam || seen.n != want.n ||
      seen.first != want.first || seen.last != want.last || seen.ovr != want.ovr ||
      seen.clamp != want.clamp || seen.norm != want.norm) {
    errors += fail("%s: dg_tag_o expected %s seen %s (cycle %ld)", describe(e).c_str(),
                   show_tag(want).c_str(), show_tag(seen).c_str(), cycle);
  }
  if (rd_valid != (data ? 1 : 0)) {
    errors += fail("%s: rd_valid_o expected %d seen %d with dg_valid_o (cycle %ld)",
                   describe(e).c_str(), data ? 1 : 0, rd_valid, cycle);
  }
  if (e.shot) {
    e.shot->last_out_cycle = cycle;
    if (data) e.shot->pending--;
  }

  // Weight sum that npa_sum must give for this slot
  WsumExpect w;
  w.tag_bits = tag_bits;
  w.cycle = cycle;
  int nonzero = 0;
  int nonzero_lane = -1;
  if (data) {
    for (int lane = 0; lane < config.nch; lane++) {
      w.wsum += e.weight[lane];
      if (e.weight[lane] != 0) {
        nonzero++;
        nonzero_lane = lane;
      }
    }
    if (w.wsum == 0) goal(kWsumZero);
    const OwnAperture& ap = e.shot->beam[e.tag.beam].aperture;
    if (ap.enable && nonzero == 1 && ap.half_start == 0 && ap.half_max == 0 && ap.taper == 0 &&
        ap.center == 16 * nonzero_lane) {
      goal(kWsumOne);
    }
  }
  wsum_expect_.push_back(w);
  if (!data) {
    markers_checked_++;
    return errors;
  }
  slots_checked_++;
  int lane_reports = 0;
  for (int lane = 0; lane < config.nch; lane++) {
    lanes_checked_++;
    const int width = config.addr_bits;
    const int seen_addr = static_cast<int>(bits_at(addr, lane * width, width));
    const int seen_zero = static_cast<int>(bits_at(zero, lane * 4, 4));
    const int seen_phase = static_cast<int>(bits_at(phase, lane * 4, 4));
    const int seen_weight = static_cast<int>(bits_at(weight, lane * 10, 10));
    if (seen_addr == e.addr[lane] && seen_zero == e.zero[lane] && seen_phase == e.phase[lane] &&
        seen_weight == e.weight[lane]) {
      continue;
    }
    errors++;
    errors_++;
    if (lane_reports++ < kMaxLaneReports && errors_ <= kMaxReports) {
      const BeamRun& beam = e.shot->beam[e.tag.beam];
      const int k = std::max(e.knot[lane], 0);
      const Fields f = fields_of(beam.knot[static_cast<size_t>(k) * config.nch + lane]);
      std::printf("DGEN FAIL: %s lane %d (cycle %ld)\n"
                  "  stimulus: law %d S %d F %d, knot %d (P %d) D %lld s %lld c %lld, m %lld, "
                  "apod %d, aperture en %d c %lld h0 %lld gr %lld hmax %lld T %d n_g %lld\n"
                  "  expected: addr %d zero 0x%x phase %d weight %d (d16 %lld before the clamp)\n"
                  "  seen:     addr %d zero 0x%x phase %d weight %d\n",
                  describe(e).c_str(), lane, cycle, beam.law, e.shot->start, e.shot->fire_wall,
                  e.knot[lane], e.knot[lane] >= 0 ? beam.position[k] : -1,
                  static_cast<long long>(f.delay), static_cast<long long>(f.slope),
                  static_cast<long long>(f.inc), static_cast<long long>(e.m[lane]), beam.apod[lane],
                  beam.aperture.enable, static_cast<long long>(beam.aperture.center),
                  static_cast<long long>(beam.aperture.half_start),
                  static_cast<long long>(beam.aperture.growth),
                  static_cast<long long>(beam.aperture.half_max), beam.aperture.taper,
                  static_cast<long long>(beam.aperture.growth_start), e.addr[lane],
                  e.zero[lane], e.phase[lane], e.weight[lane], static_cast<long long>(e.d16[lane]),
                  seen_addr, seen_zero, seen_phase, seen_weight);
      std::fflush(stdout);
    }
  }
  return errors;
}

// A pulse belongs to a shot that has issued a clamped slot and whose outputs
// are still running or ended at most kClampTail cycles ago.
int Monitor::clamp_event(long cycle) {
  pulses_seen_++;
  for (const auto& shot : {previous_, current_}) {
    if (!shot || shot->first_clamp_cycle < 0 || cycle <= shot->first_clamp_cycle) continue;
    if (shot->pending > 0 || cycle <= shot->last_out_cycle + kClampTail) {
      shot->pulses++;
      return 0;
    }
  }
  return fail("ev_clamp_o in cycle %ld, but no delay of a shot in flight was clamped", cycle);
}

int Monitor::wsum(long cycle, uint32_t tag_bits, int64_t seen) {
  if (wsum_expect_.empty()) {
    return fail("npa_sum beam_valid_o in cycle %ld with no delay output outstanding", cycle);
  }
  const WsumExpect w = wsum_expect_.front();
  wsum_expect_.pop_front();
  wsums_checked_++;
  const Tag tag = decode_tag(tag_bits);
  if (tag.kind != kSlotData) goal(kWsumMarker);
  if (tag_bits != w.tag_bits || seen != w.wsum) {
    return fail("npa_sum output in cycle %ld for the delay output of cycle %ld: expected tag %s "
                "W %lld, seen tag %s W %lld",
                cycle, w.cycle, show_tag(decode_tag(w.tag_bits)).c_str(),
                static_cast<long long>(w.wsum), show_tag(tag).c_str(),
                static_cast<long long>(seen));
  }
  return 0;
}

void Monitor::reset(long cycle) {
  (void)cycle;
  goal(kReset);
  expect_.clear();
  wsum_expect_.clear();
  current_.reset();
  previous_.reset();
}

int Monitor::finish(long cycle) {
  int errors = 0;
  if (!expect_.empty()) {
    errors += fail("%zu slots got no output by cycle %ld; the first is %s", expect_.size(), cycle,
                   describe(expect_.front()).c_str());
  }
  if (!wsum_expect_.empty()) {
    errors += fail("%zu delay outputs got no weight sum by cycle %ld", wsum_expect_.size(), cycle);
  }
  if (shot_index_ + 1 != static_cast<int>(scenario.shots.size())) {
    errors += fail("testbench: %d of %zu shots were run", shot_index_ + 1, scenario.shots.size());
  }
  close_shot(current_);
  errors += retire(previous_);
  errors += retire(current_);
  if (phases_seen_ == 0xFFFF) goal(kPhaseAll);

  std::printf("dgen: %ld data slots (%ld lane checks), %ld markers, %ld knot reads, %ld clamp "
              "pulses, %ld weight sums, %zu shots\n",
              slots_checked_, lanes_checked_, markers_checked_, reads_seen_, pulses_seen_,
              wsums_checked_, scenario.shots.size());
  if (slots_checked_ == 0) errors += fail("no slot was checked");
  if (wsums_checked_ == 0) errors += fail("no weight sum was checked");
  for (const std::string& test : scenario.tests) {
    for (const std::string& name : test_goals().at(test)) {
      long count = 0;
      for (int g = 0; g < kGoalCount; g++) {
        if (name == kGoalNames[g]) count = goals_[g];
      }
      std::printf("dgen: cover %-8s %-18s %ld\n", test.c_str(), name.c_str(), count);
      if (count == 0) errors += fail("test %s did not reach %s", test.c_str(), name.c_str());
    }
  }
  std::fflush(stdout);
  return errors;
}

Monitor* monitor = nullptr;

Monitor& the_monitor() {
  if (monitor == nullptr) {
    std::fprintf(stderr, "dgen: reference called before dgen_tb_init\n");
    std::abort();
  }
  return *monitor;
}

}  // namespace
}  // namespace dgentb

using dgentb::the_monitor;

extern "C" {

// STIMULUS
int dgen_tb_init(int nch, int nbeam, int cps, int dly_depth, int nlaw, int seed,
                 const char* tests) {
  delete dgentb::monitor;
  dgentb::monitor = new dgentb::Monitor();
  dgentb::Config& config = dgentb::monitor->scenario.config;
  config.nch = nch;
  config.nbeam = nbeam;
  config.cps = cps;
  config.dly_depth = dly_depth;
  config.nlaw = nlaw;
  config.addr_bits = 0;
  while ((1 << config.addr_bits) < dly_depth) config.addr_bits++;
  if (nch < 1 || nch > npa::kMaxChannels || nbeam < 1 || nbeam > cps || config.addr_bits > 12) {
    std::fprintf(stderr, "dgen: build parameters out of range\n");
    return 0;
  }
  const std::string list = tests ? tests : "all";
  const uint64_t seed_value = static_cast<uint64_t>(seed);
  return dgentb::build_scenario(dgentb::monitor->scenario, list, seed_value) ? 1 : 0;
}

void dgen_tb_load_shot(int index) { dgentb::load_shot(the_monitor().scenario, index); }

int dgen_tb_shot_count() { return static_cast<int>(the_monitor().scenario.shots.size()); }

// The field order matches the Info* indices of the testbench.
void dgen_tb_shot(int index, int* info) {
  const dgentb::Shot& shot = the_monitor().scenario.shots.at(index);
  const int fields[] = {shot.start_delay,  shot.length,      shot.fire_wall,
                        shot.tx_law,       shot.gap,         shot.fire_offset,
                        shot.slots,        shot.setup_abort, shot.reset_after,
                        shot.reset_cycles, shot.abort_marker, shot.sweep_end_markers,
                        shot.ovr};
  for (int idx = 0; idx < 32; idx++) info[idx] = 0;
  for (size_t idx = 0; idx < sizeof fields / sizeof fields[0]; idx++) info[idx] = fields[idx];
  for (int beam = 0; beam < dgentb::kSlotBeams; beam++) info[16 + beam] = shot.law[beam];
}

int dgen_tb_event_count(int index) {
  return static_cast<int>(the_monitor().scenario.shots.at(index).events.size());
}

void dgen_tb_event(int index, int event_index, int* info) {
  const dgentb::SetupEvent& ev = the_monitor().scenario.shots.at(index).events.at(event_index);
  info[0] = ev.cycle;
  info[1] = static_cast<int>(ev.port);
  info[2] = ev.beam;
  info[3] = 0;
}

int dgen_tb_header_word(int law, int word) {
  return static_cast<int>(the_monitor().scenario.laws.at(law).header.at(word));
}

int dgen_tb_txap(int law, int lane) {
  return static_cast<int>(the_monitor().scenario.laws.at(law).txap.at(lane));
}

long long dgen_tb_knot(int law, int knot, int lane) {
  const dgentb::Monitor& m = the_monitor();
  if (law < 0 || law >= m.scenario.config.nlaw || knot < 0 || knot >= npa::kKnots) return 0;
  return static_cast<long long>(
      m.scenario.laws[law].knot.at(static_cast<size_t>(knot) * m.scenario.config.nch + lane));
}

// MONITOR
int dgen_mon_setup(int cycle, long long laws) {
  return the_monitor().setup(cycle, static_cast<uint64_t>(laws));
}

int dgen_mon_fire(int cycle, int fire_wall, int start_delay) {
  return the_monitor().fire(cycle, fire_wall, start_delay);
}

int dgen_mon_slot(int cycle, int tag) {
  return the_monitor().slot(cycle, static_cast<uint32_t>(tag));
}

int dgen_mon_knot_read(int cycle, int law, int idx) {
  return the_monitor().knot_read(cycle, law, idx);
}

int dgen_mon_output(int cycle, int rd_valid, int tag, const svBitVecVal* addr,
                    const svBitVecVal* zero, const svBitVecVal* phase, const svBitVecVal* weight) {
  const uint32_t bits = static_cast<uint32_t>(tag);
  return the_monitor().output(cycle, rd_valid, bits, addr, zero, phase, weight);
}

int dgen_mon_clamp_event(int cycle) { return the_monitor().clamp_event(cycle); }

int dgen_mon_wsum(int cycle, int tag, int wsum) {
  return the_monitor().wsum(cycle, static_cast<uint32_t>(tag), wsum);
}

void dgen_mon_reset(int cycle) { the_monitor().reset(cycle); }

int dgen_mon_final(int cycle) { return the_monitor().finish(cycle); }
}
