#include <cstdio>
#include <cstdlib>
#include <exception>

#include "npa_model.h"

namespace {

npa::Model* model_of(void* handle, const char* caller) {
  if (handle == nullptr) {
    std::fprintf(stderr, "npa_model: %s called without a model\n", caller);
    std::abort();
  }
  return static_cast<npa::Model*>(handle);
}

// Exceptions must not cross into the simulator, so a model fault stops the run here.
template <typename Body>
auto guarded(const char* caller, Body body) -> decltype(body()) {
  try {
    return body();
  } catch (const std::exception& error) {
    std::fprintf(stderr, "npa_model: %s failed: %s\n", caller, error.what());
    std::abort();
  }
}

// Output arguments are always written, because the simulator copies them back on every call.
void write_beat(const npa::Beat& beat, long long* tdata, int* tuser, int* tlast) {
  *tdata = static_cast<long long>(beat.data);
  *tuser = static_cast<int>(beat.user);
  *tlast = beat.last ? 1 : 0;
}

}  // namespace

extern "C" {

void* npa_model_new(int nch, int cps, int nbeam, int adc_w, int dly_depth, int nlaw) {
  npa::Config config;
  config.nch = nch;
  config.cps = cps;
  config.nbeam = nbeam;
  config.adc_w = adc_w;
  config.dly_depth = dly_depth;
  config.nlaw = nlaw;
  const std::string problem = npa::check_config(config);
  if (!problem.empty()) {
    std::fprintf(stderr, "npa_model_new: %s\n", problem.c_str());
    return nullptr;
  }
  return new npa::Model(config);
}

void npa_model_free(void* m) { delete static_cast<npa::Model*>(m); }

void npa_model_reset(void* m) { model_of(m, "npa_model_reset")->reset(); }

int npa_model_axi_write(void* m, int addr, int data, int strb) {
  npa::Model* model = model_of(m, "npa_model_axi_write");
  return guarded("npa_model_axi_write", [&] {
    return model->axi_write(static_cast<uint32_t>(addr), static_cast<uint32_t>(data),
                            static_cast<uint32_t>(strb));
  });
}

int npa_model_axi_read(void* m, int addr, int* data) {
  npa::Model* model = model_of(m, "npa_model_axi_read");
  uint32_t value = 0;
  const int resp =
      guarded("npa_model_axi_read", [&] { return model->axi_read(static_cast<uint32_t>(addr), &value); });
  *data = static_cast<int>(value);
  return resp;
}

void npa_model_strobe(void* m, const int* adc, const int* ovr) {
  npa::Model* model = model_of(m, "npa_model_strobe");
  guarded("npa_model_strobe", [&] { model->strobe(adc, ovr); });
}

int npa_model_fire(void* m) {
  npa::Model* model = model_of(m, "npa_model_fire");
  return guarded("npa_model_fire", [&] { return model->fire(); });
}

void npa_model_abort(void* m) {
  npa::Model* model = model_of(m, "npa_model_abort");
  guarded("npa_model_abort", [&] { model->abort(); });
}

void npa_model_sync(void* m) {
  npa::Model* model = model_of(m, "npa_model_sync");
  guarded("npa_model_sync", [&] { model->sync(); });
}

// TIMED PORT EVENTS
int npa_model_axi_write_at(void* m, long long cycle, int addr, int data, int strb) {
  npa::Model* model = model_of(m, "npa_model_axi_write_at");
  return guarded("npa_model_axi_write_at", [&] {
    return model->axi_write_at(cycle, static_cast<uint32_t>(addr), static_cast<uint32_t>(data),
                               static_cast<uint32_t>(strb));
  });
}

int npa_model_axi_read_at(void* m, long long cycle, int addr, int* data) {
  npa::Model* model = model_of(m, "npa_model_axi_read_at");
  uint32_t value = 0;
  const int resp = guarded("npa_model_axi_read_at",
                           [&] { return model->axi_read_at(cycle, static_cast<uint32_t>(addr), &value); });
  *data = static_cast<int>(value);
  return resp;
}

void npa_model_strobe_at(void* m, long long cycle, const int* adc, const int* ovr) {
  npa::Model* model = model_of(m, "npa_model_strobe_at");
  guarded("npa_model_strobe_at", [&] { model->strobe_at(cycle, adc, ovr); });
}

void npa_model_commit_at(void* m, long long cycle) {
  npa::Model* model = model_of(m, "npa_model_commit_at");
  guarded("npa_model_commit_at", [&] { model->commit_at(cycle); });
}

void npa_model_swap_at(void* m, long long cycle) {
  npa::Model* model = model_of(m, "npa_model_swap_at");
  guarded("npa_model_swap_at", [&] { model->swap_at(cycle); });
}

int npa_model_trigger_at(void* m, long long cycle) {
  npa::Model* model = model_of(m, "npa_model_trigger_at");
  return guarded("npa_model_trigger_at", [&] { return model->trigger_at(cycle); });
}

int npa_model_rec_avail(void* m, int beam) { return model_of(m, "npa_model_rec_avail")->rec_avail(beam); }

int npa_model_rec_pop(void* m, int beam, long long* tdata, int* tuser, int* tlast) {
  npa::Beat beat;
  const bool found = model_of(m, "npa_model_rec_pop")->rec_pop(beam, &beat);
  write_beat(beat, tdata, tuser, tlast);
  return found ? 1 : 0;
}

int npa_model_gate_avail(void* m, int beam) {
  return model_of(m, "npa_model_gate_avail")->gate_avail(beam);
}

int npa_model_gate_pop(void* m, int beam, long long* tdata, int* tuser, int* tlast) {
  npa::Beat beat;
  const bool found = model_of(m, "npa_model_gate_pop")->gate_pop(beam, &beat);
  write_beat(beat, tdata, tuser, tlast);
  return found ? 1 : 0;
}

int npa_model_fire_times(void* m, int ch, int* start, int* width) {
  *start = 0;
  *width = 0;
  return model_of(m, "npa_model_fire_times")->fire_times(ch, start, width) ? 1 : 0;
}

// APERTURE GAIN
// The sample is the low 22 bits, taken as two's complement, and W the low 17 bits.
int npa_model_post_norm(int sample, int wsum, int norm_shift, int norm) {
  const int32_t beam = static_cast<int32_t>(npa::dsp::sign_extend(static_cast<uint32_t>(sample), 22));
  const uint32_t weight_sum = static_cast<uint32_t>(wsum) & ((1u << npa::dsp::kWsumW) - 1);
  return npa::dsp::post_norm(beam, weight_sum, norm_shift & 7, norm & 1);
}

int npa_model_recip(int wsum) {
  return static_cast<int>(npa::dsp::recip(static_cast<uint32_t>(wsum) & ((1u << npa::dsp::kWsumW) - 1)));
}

}  // extern "C"
