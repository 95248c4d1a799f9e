#ifndef NPA_LAW_TABLE_H
#define NPA_LAW_TABLE_H

#include <array>
#include <cstdint>
#include <string>
#include <vector>

namespace npa_sim {

constexpr int kKnots = 8;
constexpr int kLawHeaderWords = 8;  // knot positions, aperture and growth start, as model/laws.py writes them

struct Law {
  int number = 0;
  double angle = 0.0;   // degrees
  double origin = 0.0;  // mm
  double focus = 0.0;   // mm along the beam, 0 for a plane wave
  double t0 = 0.0;      // samples from the fire strobe to the transmit wave at the origin
  std::array<uint32_t, kLawHeaderWords> header{};
  std::vector<uint32_t> txap;
  std::vector<double> tx_ideal;  // cycles, negative when the channel does not fire
  std::vector<std::array<uint64_t, kKnots>> knots;
};

struct LawTable {
  int elements = 0;
  int channels = 0;
  double pitch = 0.0;
  double velocity = 0.0;
  double sample_rate = 0.0;
  int cps = 0;
  int start_delay = 0;
  int record_length = 0;
  double delay_offset = 0.0;
  double time_offset = 0.0;  // record sample n is the echo at S + n - time_offset from the fire strobe
  double probe_delay = 0.0;
  double fir_delay = 0.0;
  std::vector<Law> laws;

  const Law* find(int number) const;
};

// Throws std::runtime_error naming the line of the first fault.
LawTable load_law_table(const std::string& path, int channels);

}  // namespace npa_sim

#endif
