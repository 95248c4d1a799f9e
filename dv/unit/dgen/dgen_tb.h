#ifndef DGEN_TB_H
#define DGEN_TB_H

#include <array>
#include <cstdint>
#include <map>
#include <string>
#include <utility>
#include <vector>

#include "npa_dsp.h"

namespace dgentb {

constexpr int kHeaderWords = 16;
constexpr int kSlotBeams = 8;  // entries of the receive law vector
constexpr int kFieldMask = 0xFFFF;

struct Config {
  int nch = 0;
  int nbeam = 0;
  int cps = 0;
  int dly_depth = 0;
  int nlaw = 0;
  int addr_bits = 0;

  int dly_max() const { return dly_depth - npa::kGuard; }
  int roll() const { return npa::roll(cps); }
  int start_min() const { return npa::start_min(cps); }
  int64_t max16() const { return int64_t{16} * dly_max() + 15; }
};

struct Law {
  std::array<uint16_t, npa::kKnots> position{};
  std::vector<uint64_t> knot;  // knot k of lane i at k * nch + i
  std::array<uint32_t, kHeaderWords> header{};
  std::vector<uint32_t> txap;
};

enum class Port { Header = 0, Txap = 1 };

struct SetupEvent {
  int cycle = 0;  // cycles after setup_start
  Port port = Port::Header;
  int beam = 0;  // -1 is the transmit row
};

struct Shot {
  std::string test;
  int start_delay = 0;
  int length = npa::kRecLenMin;
  int fire_wall = 0;
  std::array<int, kSlotBeams> law{};
  int tx_law = 0;
  int gap = 1;          // cycles from the last slot or marker to setup_start, 0 drains first
  int fire_offset = 0;  // strobe phase, 0 .. cps - 1
  std::vector<SetupEvent> events;
  int slots = -1;         // data slots issued before an abort, -1 for the whole record
  int setup_abort = -1;   // setup cycle at which an aborted setup stops
  int reset_after = -1;   // data slots issued before a reset
  int reset_cycles = 0;
  bool abort_marker = false;
  int sweep_end_markers = 0;
  bool ovr = false;
  std::vector<std::pair<int, Law>> content;  // laws as the shot finds them in memory
};

struct Scenario {
  Config config;
  std::vector<Law> laws;
  std::vector<Shot> shots;
  std::vector<std::string> tests;
};

// Raw field values: delay in 2^-6, slope in 2^-19, slope increment in 2^-31.
uint64_t pack_knot(int64_t delay, int64_t slope, int64_t slope_inc);

// Writes the laws of a shot into the law memory, as firmware would before it.
void load_shot(Scenario& scenario, int index);

// Builds the shots of the named tests ("all" or a comma separated list).
bool build_scenario(Scenario& scenario, const std::string& tests, uint64_t seed);

// Test names and the coverage goals that each must reach.
const std::map<std::string, std::vector<std::string>>& test_goals();

}  // namespace dgentb

#endif
