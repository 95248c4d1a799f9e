#ifndef NPA_DAS_REFERENCE_H
#define NPA_DAS_REFERENCE_H

#include <vector>

#include "echo.h"
#include "law_table.h"
#include "scene.h"

namespace npa_sim {

// Errors of one reflector against its geometric round trip, in record samples.
struct TofBudget {
  double exact = 0.0;    // exact delays, band-limited interpolation
  double knots = 0.0;    // the law's knot polynomials, band-limited interpolation
  double rounded = 0.0;  // knot delays rounded to 1/16 sample, cubic interpolator
};

// Delay-and-sum in double precision on the scene's noise-free element signals,
// with the transmit fired at the block's cycle steps. The time axis is the
// lanes' own: record sample n reads channel time S + n - d, counted from the
// fire strobe.
class DasReference {
 public:
  DasReference(const EchoSynth& synth, const LawTable& table, int start, int roll);

  // Geometric round trip in the lanes' frame: the transmit time to the origin of
  // tx, out to the reflector and back to the origin of rx.
  double geometric(const Reflector& reflector, const Law& tx, const Law& rx) const;
  TofBudget measure(const Reflector& reflector, const Law& tx, const Law& rx) const;
  double exact_error(const Reflector& reflector, const Law& tx, const Law& rx) const;
  // The exact beam over the reference's window, which starts at record sample *first.
  std::vector<double> exact_beam(const Reflector& reflector, const Law& tx, const Law& rx, int* first) const;

  // Envelope peak of a beam over record samples first .. first + size - 1, found to
  // 1/256 sample on the analytic signal of the discrete Fourier transform.
  static double envelope_peak(const std::vector<double>& beam, int first);

 private:
  enum class Delays { kExact, kKnots, kRounded };

  struct Arrival {
    double time;  // samples from the fire strobe
    double amplitude;
  };

  std::vector<std::vector<Arrival>> arrivals(const Law& tx) const;
  double signal(const std::vector<Arrival>& lane, double time) const;
  std::vector<double> weights(const Law& rx, int n) const;
  std::vector<double> beam(const std::vector<std::vector<Arrival>>& lanes, const Law& rx, Delays mode, int first,
                           int size) const;

  const EchoSynth& synth_;
  const LawTable& table_;
  int start_;
  int roll_;
  int window_;
};

}  // namespace npa_sim

#endif
