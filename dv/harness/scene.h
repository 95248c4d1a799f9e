#ifndef NPA_SCENE_H
#define NPA_SCENE_H

#include <cstdint>
#include <map>
#include <string>
#include <vector>

namespace npa_sim {

enum class ReflectorKind { kPoint, kHole, kBackwall };

struct Reflector {
  ReflectorKind kind = ReflectorKind::kPoint;
  double x = 0.0;          // mm, across the array, from its centre
  double z = 0.0;          // mm, depth
  double radius = 0.0;     // mm, side-drilled hole
  double amplitude = 0.0;  // dBFS at an element, all elements firing in phase
  double gate_width = 0.0;       // samples, 0 takes the scene default
  double gate_threshold = 1.0;   // dBFS, above 0 takes the scene default
  std::string label;
};

struct GateSpec {
  bool enable = false;
  bool follow = false;
  bool automatic = false;  // gate A only: placed around the reflector of the law
  int start = 0;
  int length = 0;
  double threshold_db = -40.0;
};

struct Scene {
  std::string name;
  std::string path;

  // material and array
  double velocity = 5900.0;  // m/s
  int elements = 0;          // 0 is every channel of the build
  double pitch = 0.6;        // mm
  double sample_rate = 0.0;  // Hz, 0 is 384 MHz over CLK_PER_SAMPLE

  // pulser and receiver
  double frequency = 5e6;
  double bandwidth = 0.6;  // -6 dB, relative to the centre frequency
  double noise_db = -200.0;
  double dc_offset = 0.0;  // ADC codes
  bool directivity = true;

  // settings
  double range_near = 5.0;
  double range_far = 40.0;
  int start_delay = -1;  // samples, -1 takes the law table's
  int record_length = -1;
  int decimation = 1;
  bool envelope = false;
  int dc_shift = 0;
  int norm_shift = -1;
  int fit_span_log2 = -1;  // -1 keeps the reset span
  int pulse_width = 8;
  double tcg_ramp_db = 0.0;
  double fir_low = 0.0;  // MHz, 0 keeps the reset delay line
  double fir_high = 0.0;

  // gates
  GateSpec gates[4];
  double gate_width = 64.0;
  double gate_threshold_db = -40.0;

  // sequencing
  std::string laws = "sector";
  std::map<std::string, std::string> law_sets;
  bool all_shots = false;
  int sweeps = 1;
  double ready_record = 0.8;
  double ready_gate = 0.8;
  uint64_t seed = 1;
  std::vector<double> levels{0.0};  // echo level steps in dB, the first is the scene's own

  std::vector<Reflector> reflectors;

  // TFM grid and frame settings, keys given as tfm.NAME; a scene with any of them needs no law set
  std::map<std::string, std::string> tfm;
};

// Throws std::runtime_error with the file and line of the first fault.
Scene load_scene(const std::string& path);

}  // namespace npa_sim

#endif
