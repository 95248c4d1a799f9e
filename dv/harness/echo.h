#ifndef NPA_ECHO_H
#define NPA_ECHO_H

#include <cstdint>
#include <vector>

#include "law_table.h"
#include "scene.h"

namespace npa_sim {

// Seeded generator with its own normal draw, so that runs repeat across compilers.
class Random {
 public:
  explicit Random(uint64_t seed);
  uint64_t next();
  double uniform();
  double normal();

 private:
  uint64_t state_[4];
  bool spare_valid_ = false;
  double spare_ = 0.0;
};

class EchoSynth {
 public:
  EchoSynth(const Scene& scene, int channels, int cps, int adc_width, double sample_rate, uint64_t seed);

  // TIME BASE
  // Strobe of wall index k falls in cycle first_cycle + k * cps.
  void start_strobes(uint64_t first_cycle);
  double strobe_cycle(uint64_t wall) const { return double(first_cycle_) + double(wall) * cps_; }

  // PULSER AND RECEIVER
  void begin_shot(int firing);
  void fire(int channel, uint64_t cycle);
  void sample(uint64_t wall, int* adc, int* ovr);

  // GEOMETRY
  int elements() const { return elements_; }
  double element_x(int channel) const { return x_[channel]; }
  double sample_mm() const { return sample_mm_; }
  double lag_samples() const { return lag_samples_; }
  double pulse_sigma_samples() const { return sigma_samples_; }
  double pulse_frequency() const { return frequency_ / sample_rate_; }  // cycles per sample
  const std::vector<Reflector>& reflectors() const { return reflectors_; }
  void echo_path(const Reflector& reflector, double tx_x, int receiver, double* path, double* amplitude) const;
  // Pulse at the given samples from its envelope peak, zero beyond the cut.
  double pulse_at(double samples) const;
  uint64_t clipped() const { return clipped_; }

 private:
  void add_echo(int receiver, double arrival_cycle, double amplitude, uint64_t after_cycle);
  double pulse(double cycles) const;

  int channels_;
  int cps_;
  int adc_width_;
  int elements_;
  double sample_rate_;
  double sample_mm_;
  double sigma_samples_;
  double lag_samples_;
  double frequency_;
  double noise_rms_;
  double dc_offset_;
  bool directivity_;
  std::vector<Reflector> reflectors_;
  std::vector<double> x_;
  int firing_ = 1;

  uint64_t first_cycle_ = 0;
  uint64_t wall_ = 0;  // next sample to be drawn
  size_t ring_mask_ = 0;
  std::vector<std::vector<double>> ring_;
  Random random_;
  uint64_t clipped_ = 0;
};

}  // namespace npa_sim

#endif
