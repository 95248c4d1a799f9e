#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <exception>
#include <string>

#include "npa_tfm_cycle.h"

namespace {

constexpr int kPortChannels = 128;

npa_tfm::CycleModel* cycle_of(void* handle, const char* caller) {
  if (handle == nullptr) {
    std::fprintf(stderr, "npa_tfm_model: %s called without a model\n", caller);
    std::abort();
  }
  return static_cast<npa_tfm::CycleModel*>(handle);
}

npa_tfm::Model* model_of(void* handle, const char* caller) { return &cycle_of(handle, caller)->data(); }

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
  return new npa_tfm::CycleModel(config);
}

void npa_tfm_model_free(void* m) { delete static_cast<npa_tfm::CycleModel*>(m); }

void npa_tfm_model_reset(void* m) { cycle_of(m, "npa_tfm_model_reset")->reset(); }

// ONE CYCLE
// The write and the read are those that the block serves in this cycle.
void npa_tfm_model_step(void* m, int strobe, const int* adc, const int* ovr, int trig, int beat_taken,
                        int closing_taken, int write, int write_addr, int write_data, int write_strb,
                        int read, int read_addr, int* read_resp, int* read_data, int* read_known,
                        int* write_resp) {
  npa_tfm::CycleModel* model = cycle_of(m, "npa_tfm_model_step");
  npa_tfm::CycleInputs in;
  in.strobe = strobe != 0;
  in.adc = adc;
  in.ovr = ovr;
  in.trig = trig != 0;
  in.beat_taken = beat_taken != 0;
  in.closing_taken = closing_taken != 0;
  in.write = write != 0;
  in.write_addr = static_cast<uint32_t>(write_addr);
  in.write_data = static_cast<uint32_t>(write_data);
  in.write_strb = static_cast<uint32_t>(write_strb);
  in.read = read != 0;
  in.read_addr = static_cast<uint32_t>(read_addr);
  npa_tfm::ReadResult result;
  int resp = npa_tfm::kRespOkay;
  guarded("npa_tfm_model_step", [&] { model->step(in, &result, &resp); });
  *read_resp = result.resp;
  *read_data = static_cast<int>(result.data);
  *read_known = static_cast<int>(result.known);
  *write_resp = resp;
}

// Outputs of the cycle after the last step
int npa_tfm_model_fire_element(void* m) { return cycle_of(m, "npa_tfm_model_fire_element")->fire_element(); }

int npa_tfm_model_trig_out(void* m) { return cycle_of(m, "npa_tfm_model_trig_out")->trig_out() ? 1 : 0; }

// Credit gate in the cycle after the last step
int npa_tfm_model_committed_beats(void* m) {
  return cycle_of(m, "npa_tfm_model_committed_beats")->committed_beats();
}

int npa_tfm_model_group_due(void* m) { return cycle_of(m, "npa_tfm_model_group_due")->group_due() ? 1 : 0; }

int npa_tfm_model_groups_left(void* m) { return cycle_of(m, "npa_tfm_model_groups_left")->groups_left(); }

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
int npa_tfm_model_armed(void* m) { return cycle_of(m, "npa_tfm_model_armed")->armed() ? 1 : 0; }

int npa_tfm_model_in_frame(void* m) { return cycle_of(m, "npa_tfm_model_in_frame")->in_frame() ? 1 : 0; }

int npa_tfm_model_irq(void* m) { return cycle_of(m, "npa_tfm_model_irq")->irq() ? 1 : 0; }

long long npa_tfm_model_wall_index(void* m) { return cycle_of(m, "npa_tfm_model_wall_index")->wall_index(); }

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
