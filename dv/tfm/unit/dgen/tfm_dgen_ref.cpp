#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>

#include "svdpi.h"

namespace {

struct Grid {
  int nch = 16;
  int depth = 512;
  int nx = 16;
  int nz = 1;
  int m = 1;
  int64_t x_off = 0;
  int64_t z0 = 0;
  int64_t dx = 1024;
  int64_t dz = 1024;
  int64_t aperture = 4095;
  int64_t t0 = 0;
  int64_t start = 0;
  int64_t length = 512;
};

struct Lane {
  int index;
  int zero;  // bit 0 sample k, bit 1 sample k + 1
  int phase;
  int active;
  int64_t k;
};

// COVER POINTS
enum Cover {
  kInside,
  kBeforeFirst,  // k = -1, only sample k + 1 is read
  kAtLast,  // k = L - 1, only sample k is read
  kAtLastPhase15,  // k = L - 1 with phase 15
  kHalfBeforeLast,  // p = L - 1.5
  kOutside,
  kActive,
  kInactive,
  kCoverCount
};

const char* const kCoverNames[kCoverCount] = {
    "window inside the capture", "k = -1", "k = L - 1", "k = L - 1 with phase 15",
    "p = L - 1.5", "window outside the capture", "active lane", "inactive lane"};

Grid grid;
long cover[kCoverCount] = {};
long pairs_checked = 0;
long failures = 0;
double worst_error = 0.0;
const long kMaxPrinted = 20;
const double kBound = 1.0 / 32.0 + 1.0 / 128.0;

int64_t floor_shift(int64_t value, int shift) {
  int64_t scale = int64_t(1) << shift;
  int64_t quotient = value / scale;
  if (value % scale != 0 && value < 0) {
    quotient -= 1;
  }
  return quotient;
}

uint64_t exact_root(uint64_t value) {
  uint64_t root = static_cast<uint64_t>(std::sqrt(static_cast<long double>(value)));
  while (root > 0 && root * root > value) {
    root--;
  }
  while ((root + 1) * (root + 1) <= value) {
    root++;
  }
  return root;
}

int64_t lateral(int64_t lattice) { return grid.x_off + lattice * grid.dx; }

int64_t depth_of(int row) { return grid.z0 + int64_t(row) * grid.dz; }

int64_t one_way(int64_t lattice, int row) {
  int64_t x = lateral(lattice);
  int64_t z = depth_of(row);
  return static_cast<int64_t>(exact_root(uint64_t(x * x) + uint64_t(z * z)));
}

int aperture_bit(int64_t lattice, int row) {
  int64_t x = lateral(lattice);
  return std::llabs(x) * 1024 <= grid.aperture * depth_of(row) ? 1 : 0;
}

Lane integer_lane(int element, int column, int row, int lane) {
  int64_t tx = column - int64_t(grid.m) * element;
  int64_t rx = column - int64_t(grid.m) * lane;
  int64_t position = one_way(tx, row) + one_way(rx, row) + grid.t0 - 1024 * grid.start;
  int64_t p16 = floor_shift(position + 32, 6);
  Lane result;
  result.k = floor_shift(p16, 4);
  result.phase = static_cast<int>(p16 & 15);
  result.index = static_cast<int>(result.k & (grid.depth - 1));
  bool zero_k = result.k < 0 || result.k > grid.length - 1;
  bool zero_next = result.k + 1 < 0 || result.k + 1 > grid.length - 1;
  result.zero = (zero_k ? 1 : 0) | (zero_next ? 2 : 0);
  result.active = aperture_bit(tx, row) & aperture_bit(rx, row);
  return result;
}

double geometric_position(int element, int column, int row, int lane) {
  double z = static_cast<double>(depth_of(row)) / 1024.0;
  double xt = static_cast<double>(lateral(column - int64_t(grid.m) * element)) / 1024.0;
  double xr = static_cast<double>(lateral(column - int64_t(grid.m) * lane)) / 1024.0;
  return std::sqrt(xt * xt + z * z) + std::sqrt(xr * xr + z * z)
      + static_cast<double>(grid.t0) / 1024.0 - static_cast<double>(grid.start);
}

void print_grid() {
  std::printf("  grid: NCH %d depth %d NX %d NZ %d M %d X_OFF %lld Z0 %lld DX %lld DZ %lld "
              "APERTURE %lld T0 %lld S %lld L %lld\n",
              grid.nch, grid.depth, grid.nx, grid.nz, grid.m, (long long)grid.x_off,
              (long long)grid.z0, (long long)grid.dx, (long long)grid.dz,
              (long long)grid.aperture, (long long)grid.t0, (long long)grid.start,
              (long long)grid.length);
}

}  // namespace

extern "C" void tfm_dgen_ref_grid(int nch, int depth, int nx, int nz, int m, int x_off, int z0,
                                  int dx, int dz, int aperture, int t0, int start, int length) {
  grid.nch = nch;
  grid.depth = depth;
  grid.nx = nx;
  grid.nz = nz;
  grid.m = m;
  grid.x_off = x_off;
  grid.z0 = z0;
  grid.dx = dx;
  grid.dz = dz;
  grid.aperture = aperture;
  grid.t0 = t0;
  grid.start = start;
  grid.length = length;
}

// Returns a mask of the failed checks: 1 index, 2 zero flags, 4 phase, 8 active, 16 geometry.
extern "C" int tfm_dgen_ref_check(int element, int column, int row, int lane, int index_seen,
                                  int zero_seen, int phase_seen, int active_seen) {
  Lane expected = integer_lane(element, column, row, lane);
  int mask = 0;
  if (index_seen != expected.index) mask |= 1;
  if (zero_seen != expected.zero) mask |= 2;
  if (phase_seen != expected.phase) mask |= 4;
  if (active_seen != expected.active) mask |= 8;

  // The window start is known modulo the depth, so take the candidate nearest to the geometry.
  double exact = geometric_position(element, column, row, lane);
  double offset = std::floor((exact - index_seen) / grid.depth + 0.5);
  double seen = index_seen + offset * grid.depth + phase_seen / 16.0;
  double error = std::fabs(seen - exact);
  if (error > worst_error) worst_error = error;
  if (error > kBound) mask |= 16;

  pairs_checked++;
  int64_t last = grid.length - 1;
  if (expected.zero == 0) cover[kInside]++;
  if (expected.zero == 3) cover[kOutside]++;
  if (expected.k == -1) cover[kBeforeFirst]++;
  if (expected.k == last) cover[kAtLast]++;
  if (expected.k == last && expected.phase == 15) cover[kAtLastPhase15]++;
  if (expected.k == last - 1 && expected.phase == 8) cover[kHalfBeforeLast]++;
  cover[expected.active ? kActive : kInactive]++;
  if (mask != 0) {
    failures++;
    if (failures <= kMaxPrinted) {
      std::printf("FAIL dgen pair: transmit %d, pixel column %d row %d, lane %d (mask %d)\n",
                  element, column, row, lane, mask);
      print_grid();
      std::printf("  expected: index %d zero %d phase %d active %d, position %.6f samples\n",
                  expected.index, expected.zero, expected.phase, expected.active, exact);
      std::printf("  seen:     index %d zero %d phase %d active %d, position %.6f samples\n",
                  index_seen, zero_seen, phase_seen, active_seen, seen);
    }
  }
  return mask;
}

extern "C" void tfm_dgen_ref_report() {
  std::printf("dgen reference: %ld pairs checked, %ld failed, worst position error %.6f "
              "samples (bound %.6f)\n",
              pairs_checked, failures, worst_error, kBound);
}

extern "C" int tfm_dgen_ref_failures() { return static_cast<int>(failures); }

// Prints every cover point and returns how many were never hit.
extern "C" int tfm_dgen_ref_cover_missing() {
  int missing = 0;
  for (int point = 0; point < kCoverCount; point++) {
    std::printf("dgen cover: %-28s %ld pairs\n", kCoverNames[point], cover[point]);
    if (cover[point] == 0) {
      std::printf("FAIL dgen cover point never hit: %s\n", kCoverNames[point]);
      missing++;
    }
  }
  return missing;
}
