#include <algorithm>
#include <cmath>
#include <cstdio>
#include <string>
#include <vector>

#include "das_reference.h"
#include "echo.h"
#include "law_table.h"
#include "scene.h"

namespace {

using npa_sim::DasReference;
using npa_sim::EchoSynth;
using npa_sim::Law;
using npa_sim::LawTable;
using npa_sim::Reflector;
using npa_sim::Scene;

constexpr double kOnFocusLimit = 1.0 / 64.0;
constexpr double kPeakLimit = 1.0 / 256.0;
constexpr int kTTx = 2;

int failures = 0;
FILE* beams = nullptr;  // exact beams for the SciPy check

void expect(bool good, const std::string& text) {
  std::printf("%s: %s\n", good ? "PASS" : "FAIL", text.c_str());
  failures += !good;
}

// An envelope of known peak between samples.
void check_peak_finder() {
  const double sigma = 12.0;
  const double frequency = 5.0 / 96.0;
  for (double peak : {128.0, 128.3, 127.61, 130.875}) {
    std::vector<double> beam(256);
    for (int n = 0; n < 256; n++) {
      const double t = n - peak;
      beam[n] = std::exp(-0.5 * t * t / (sigma * sigma)) * std::cos(2.0 * M_PI * frequency * t + 0.7);
    }
    const double found = DasReference::envelope_peak(beam, 0);
    char text[160];
    std::snprintf(text, sizeof text, "envelope peak at %.4f found at %.4f, limit %.4f", peak, found, kPeakLimit);
    expect(std::fabs(found - peak) <= kPeakLimit, text);
  }
}

// One point on the axis at the transmit focus of a 0 degree law, fired at the
// block's cycle steps.
void check_on_focus(int elements, int cps, double focus) {
  Scene scene;
  scene.elements = elements;
  scene.noise_db = -200.0;
  Reflector point;
  point.z = focus;
  point.amplitude = -12.0;
  scene.reflectors.push_back(point);
  const double sample_rate = 384e6 / cps;
  const EchoSynth synth(scene, elements, cps, 12, sample_rate, 1);
  const double lambda = synth.sample_mm();

  LawTable table;
  table.elements = elements;
  table.channels = elements;
  table.pitch = scene.pitch;
  table.velocity = scene.velocity;
  table.sample_rate = sample_rate;
  table.cps = cps;
  table.delay_offset = 40.0;
  table.time_offset = 40.0;

  Law law;
  law.focus = focus;
  law.txap.assign(elements, 0);
  law.tx_ideal.assign(elements, 0.0);
  law.knots.assign(elements, {});
  double lead = 0.0;
  for (int i = 0; i < elements; i++) lead = std::max(lead, std::hypot(synth.element_x(i), focus));
  for (int i = 0; i < elements; i++) {
    const double cycles = (lead - std::hypot(synth.element_x(i), focus)) / lambda * cps;
    law.tx_ideal[i] = cycles;
    law.txap[i] = uint32_t(std::lround(cycles)) | 1u << 12 | 1023u << 16;
  }
  law.t0 = double(kTTx) / cps + synth.lag_samples() + (lead - focus) / lambda;
  table.laws.push_back(law);

  const DasReference reference(synth, table, 100, 63);
  const double error = reference.exact_error(point, law, law);
  if (beams) {
    int first = 0;
    const std::vector<double> beam = reference.exact_beam(point, law, law, &first);
    std::fprintf(beams, "%d %d %.6f %d", elements, cps, DasReference::envelope_peak(beam, first), first);
    for (double value : beam) std::fprintf(beams, " %.12e", value);
    std::fprintf(beams, "\n");
  }
  char text[200];
  std::snprintf(text, sizeof text,
                "%d elements at CLK_PER_SAMPLE %d, point on the axis at the %.0f mm focus: error %+.4f sample, "
                "limit %.4f",
                elements, cps, focus, error, kOnFocusLimit);
  expect(std::fabs(error) <= kOnFocusLimit, text);
}

}  // namespace

int main(int argc, char** argv) {
  if (argc == 3 && std::string(argv[1]) == "--beams") {
    beams = std::fopen(argv[2], "w");
    if (!beams) {
      std::printf("FAIL: cannot write %s\n", argv[2]);
      return 1;
    }
  } else if (argc != 1) {
    std::printf("usage: das_test [--beams FILE]\n");
    return 2;
  }
  check_peak_finder();
  check_on_focus(64, 4, 20.0);
  check_on_focus(64, 4, 8.0);
  check_on_focus(16, 2, 15.0);
  if (beams) std::fclose(beams);
  std::printf("%d failed\n", failures);
  return failures == 0 ? 0 : 1;
}
