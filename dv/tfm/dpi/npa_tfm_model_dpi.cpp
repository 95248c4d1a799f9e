#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <exception>
#include <string>

#include "npa_tfm_model.h"

namespace {

constexpr int kPortChannels = 128;

npa_tfm::Model* model_of(void* handle, const char* caller) {
  if (handle == nullptr) {
    std::fprintf(stderr, "npa_tfm_model: %s called without a model\n", caller);
    std::abort();
  }
  return static_cast<npa_tfm::Model*>(handle);
}

// Exceptions must not cross into the simulator, so a model fault stops the run here.
template <typename Body>
auto guarded(const char* caller, Body body) -> decltype(body()) {
  try {
    return body();
  } catch (const std::exception& error) {
    std::fprintf(stderr, "npa_tfm_model: %s failed: %s\n", caller, error.what());
    std::abort();
  }
}

}  // namespace

extern "C" {

void* npa_tfm_model_new(int nch, int cps, int adc_w, int ascan_depth, int npix_max) {
  npa_tfm::Config config;
  config.nch = nch;
  config.cps = cps;
  config.adc_w = adc_w;
  config.ascan_depth = ascan_depth;
  config.npix_max = npix_max;
  const std::string problem = npa_tfm::check_config(config);
  if (!problem.empty() || nch > kPortChannels) {
    std::fprintf(stderr, "npa_tfm_model_new: %s\n", problem.empty() ? "NCH above 128" : problem.c_str());
    return nullptr;
  }
  return new npa_tfm::Model(config);
}

void npa_tfm_model_free(void* m) { delete static_cast<npa_tfm::Model*>(m); }

void npa_tfm_model_reset(void* m) { model_of(m, "npa_tfm_model_reset")->reset(); }

// REGISTER PORT
int npa_tfm_model_axi_write(void* m, int addr, int data, int strb) {
  npa_tfm::Model* model = model_of(m, "npa_tfm_model_axi_write");
  return guarded("npa_tfm_model_axi_write", [&] {
    return model->axi_write(static_cast<uint32_t>(addr), static_cast<uint32_t>(data),
                            static_cast<uint32_t>(strb));
  });
}

// Output arguments are always written, because the simulator copies them back on every call.
int npa_tfm_model_axi_read(void* m, int addr, int* data) {
  npa_tfm::Model* model = model_of(m, "npa_tfm_model_axi_read");
  uint32_t value = 0;
  const int resp = guarded("npa_tfm_model_axi_read",
                           [&] { return model->axi_read(static_cast<uint32_t>(addr), &value); });
  *data = static_cast<int>(value);
  return resp;
}

// ADC AND PULSER
void npa_tfm_model_strobe(void* m, const int* adc, const int* ovr) {
  npa_tfm::Model* model = model_of(m, "npa_tfm_model_strobe");
  guarded("npa_tfm_model_strobe", [&] { model->strobe(adc, ovr); });
}

void npa_tfm_model_fire(void* m, int element, long long fire_index) {
  npa_tfm::Model* model = model_of(m, "npa_tfm_model_fire");
  guarded("npa_tfm_model_fire", [&] { model->fire(element, fire_index); });
}

void npa_tfm_model_trigger_accepted(void* m) {
  model_of(m, "npa_tfm_model_trigger_accepted")->trigger_accepted();
}

void npa_tfm_model_trigger_lost(void* m) { model_of(m, "npa_tfm_model_trigger_lost")->trigger_lost(); }

void npa_tfm_model_strobe_too_soon(void* m) {
  model_of(m, "npa_tfm_model_strobe_too_soon")->strobe_too_soon();
}

void npa_tfm_model_end_early(void* m, int watchdog) {
  model_of(m, "npa_tfm_model_end_early")->end_early(watchdog != 0);
}

void npa_tfm_model_settle(void* m) { model_of(m, "npa_tfm_model_settle")->settle(); }

// IMAGE STREAM
int npa_tfm_model_check_beat(void* m, long long tdata, int tuser, int tlast, long long* expected_data,
                             int* expected_user, int* expected_last, int* frame, int* beat) {
  npa_tfm::Model* model = model_of(m, "npa_tfm_model_check_beat");
  npa_tfm::Beat seen;
  seen.data = static_cast<uint64_t>(tdata);
  seen.user = static_cast<uint32_t>(tuser) & 0xF;
  seen.last = tlast != 0;
  npa_tfm::Beat expected;
  std::string reason;
  *frame = model->frames().empty() ? -1 : static_cast<int>(model->frames().front().number);
  const npa_tfm::BeatCheck result =
      guarded("npa_tfm_model_check_beat", [&] { return model->check_beat(seen, &expected, &reason); });
  *expected_data = static_cast<long long>(expected.data);
  *expected_user = static_cast<int>(expected.user);
  *expected_last = expected.last ? 1 : 0;
  *beat = 0;
  if (result != npa_tfm::BeatCheck::kMatch) {
    std::printf("npa_tfm_model: %s\n", reason.c_str());
    *beat = -1;
  }
  return static_cast<int>(result);
}

int npa_tfm_model_beats_outstanding(void* m) {
  return model_of(m, "npa_tfm_model_beats_outstanding")->beats_outstanding();
}

// STATE
int npa_tfm_model_armed(void* m) { return model_of(m, "npa_tfm_model_armed")->armed() ? 1 : 0; }

int npa_tfm_model_in_frame(void* m) { return model_of(m, "npa_tfm_model_in_frame")->in_frame() ? 1 : 0; }

int npa_tfm_model_irq(void* m) { return model_of(m, "npa_tfm_model_irq")->irq() ? 1 : 0; }

int npa_tfm_model_tx_position(void* m) { return model_of(m, "npa_tfm_model_tx_position")->tx_position(); }

long long npa_tfm_model_wall_index(void* m) { return model_of(m, "npa_tfm_model_wall_index")->wall_index(); }

int npa_tfm_model_frames_closed(void* m) {
  return static_cast<int>(model_of(m, "npa_tfm_model_frames_closed")->frames_closed());
}

int npa_tfm_model_frames_dropped(void* m) {
  return static_cast<int>(model_of(m, "npa_tfm_model_frames_dropped")->frames_dropped());
}

// Pixels of the frame that the stream finished last, as the model formed them.
int npa_tfm_model_last_pixel(void* m, int index) {
  const npa_tfm::Frame& frame = model_of(m, "npa_tfm_model_last_pixel")->last_frame();
  if (index < 0 || index >= static_cast<int>(frame.pixels.size())) return -1;
  return frame.pixels[static_cast<size_t>(index)];
}

// Faults of the event sequence, printed once each; returns how many there are.
int npa_tfm_model_problems(void* m) {
  npa_tfm::Model* model = model_of(m, "npa_tfm_model_problems");
  static size_t printed = 0;
  const auto& problems = model->problems();
  if (printed > problems.size()) printed = 0;
  for (; printed < problems.size(); ++printed) {
    std::printf("npa_tfm_model: %s\n", problems[printed].c_str());
  }
  return static_cast<int>(problems.size());
}

// Read position of one pair under the active settings.
void npa_tfm_model_read_position(void* m, int tx, int rx, int column, int row, long long* p16,
                                 int* active) {
  npa_tfm::Model* model = model_of(m, "npa_tfm_model_read_position");
  const npa_tfm::ReadPosition position = npa_tfm::read_position(model->active(), tx, rx, column, row);
  *p16 = position.p16;
  *active = position.active ? 1 : 0;
}

}  // extern "C"
