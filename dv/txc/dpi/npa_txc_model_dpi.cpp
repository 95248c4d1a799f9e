#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <exception>
#include <string>

#include "npa_txc_model.h"

namespace {

constexpr int kPortChannels = 128;

npa_txc::Model* model_of(void* handle, const char* caller) {
  if (handle == nullptr) {
    std::fprintf(stderr, "npa_txc_model: %s called without a model\n", caller);
    std::abort();
  }
  return static_cast<npa_txc::Model*>(handle);
}

// Exceptions must not cross into the simulator, so a model fault stops the run here.
template <typename Body>
auto guarded(const char* caller, Body body) -> decltype(body()) {
  try {
    return body();
  } catch (const std::exception& error) {
    std::fprintf(stderr, "npa_txc_model: %s failed: %s\n", caller, error.what());
    std::abort();
  }
}

}  // namespace

extern "C" {

void* npa_txc_model_new(int nch, int dac_w, int wave_depth, int nwave, int nlaw, int cps) {
  npa_txc::Config config;
  config.nch = nch;
  config.dac_w = dac_w;
  config.wave_depth = wave_depth;
  config.nwave = nwave;
  config.nlaw = nlaw;
  config.cps = cps;
  const std::string problem = npa_txc::check_config(config);
  if (!problem.empty() || nch > kPortChannels) {
    std::fprintf(stderr, "npa_txc_model_new: %s\n", problem.empty() ? "NCH above 128" : problem.c_str());
    return nullptr;
  }
  return new npa_txc::Model(config);
}

void npa_txc_model_free(void* m) { delete static_cast<npa_txc::Model*>(m); }

void npa_txc_model_reset(void* m) { model_of(m, "npa_txc_model_reset")->reset(); }

// REGISTER PORT
int npa_txc_model_axi_write(void* m, int addr, int data, int strb) {
  npa_txc::Model* model = model_of(m, "npa_txc_model_axi_write");
  return guarded("npa_txc_model_axi_write", [&] {
    return model->axi_write(static_cast<uint32_t>(addr), static_cast<uint32_t>(data),
                            static_cast<uint32_t>(strb));
  });
}

// Output arguments are always written, because the simulator copies them back on every call.
int npa_txc_model_axi_read(void* m, int addr, int* data) {
  npa_txc::Model* model = model_of(m, "npa_txc_model_axi_read");
  uint32_t value = 0;
  const int resp = guarded("npa_txc_model_axi_read",
                           [&] { return model->axi_read(static_cast<uint32_t>(addr), &value); });
  *data = static_cast<int>(value);
  return resp;
}

// CYCLE
void npa_txc_model_step(void* m, int strobe, int trig_in) {
  npa_txc::Model* model = model_of(m, "npa_txc_model_step");
  guarded("npa_txc_model_step", [&] { model->step(strobe != 0, trig_in != 0); });
}

int npa_txc_model_quiet(void* m) { return model_of(m, "npa_txc_model_quiet")->quiet() ? 1 : 0; }

int npa_txc_model_trig(void* m) { return model_of(m, "npa_txc_model_trig")->outputs().trig ? 1 : 0; }

int npa_txc_model_irq(void* m) { return model_of(m, "npa_txc_model_irq")->outputs().irq ? 1 : 0; }

// Returns how many elements differ in word or enable; the first of them is reported.
int npa_txc_model_check(void* m, const int* data, const int* en, int* element, int* expected_data,
                        int* expected_en) {
  const npa_txc::Outputs& out = model_of(m, "npa_txc_model_check")->outputs();
  int mismatches = 0;
  *element = -1;
  *expected_data = 0;
  *expected_en = 0;
  for (size_t e = 0; e < out.data.size(); ++e) {
    if (data[e] == out.data[e] && (en[e] != 0) == (out.en[e] != 0)) continue;
    if (mismatches == 0) {
      *element = static_cast<int>(e);
      *expected_data = out.data[e];
      *expected_en = out.en[e];
    }
    mismatches++;
  }
  return mismatches;
}

int npa_txc_model_word(void* m, int element) {
  const npa_txc::Outputs& out = model_of(m, "npa_txc_model_word")->outputs();
  if (element < 0 || element >= static_cast<int>(out.data.size())) return 0;
  return out.data[static_cast<size_t>(element)];
}

int npa_txc_model_en(void* m, int element) {
  const npa_txc::Outputs& out = model_of(m, "npa_txc_model_en")->outputs();
  if (element < 0 || element >= static_cast<int>(out.en.size())) return 0;
  return out.en[static_cast<size_t>(element)];
}

// STATE
long long npa_txc_model_cycle(void* m) { return model_of(m, "npa_txc_model_cycle")->cycle(); }

int npa_txc_model_armed(void* m) { return model_of(m, "npa_txc_model_armed")->armed() ? 1 : 0; }

int npa_txc_model_busy(void* m) { return model_of(m, "npa_txc_model_busy")->busy() ? 1 : 0; }

int npa_txc_model_phase(void* m) { return static_cast<int>(model_of(m, "npa_txc_model_phase")->phase()); }

int npa_txc_model_position(void* m) { return model_of(m, "npa_txc_model_position")->position(); }

int npa_txc_model_next_ready(void* m) {
  return model_of(m, "npa_txc_model_next_ready")->next_ready() ? 1 : 0;
}

long long npa_txc_model_shots(void* m) {
  return static_cast<long long>(model_of(m, "npa_txc_model_shots")->shots_fired());
}

long long npa_txc_model_sweeps(void* m) {
  return static_cast<long long>(model_of(m, "npa_txc_model_sweeps")->sweeps_done());
}

long long npa_txc_model_last_fire(void* m) { return model_of(m, "npa_txc_model_last_fire")->last_fire(); }

long long npa_txc_model_last_accept(void* m) {
  return model_of(m, "npa_txc_model_last_accept")->last_accept();
}

// Timing constants of the specification by name; -1 for an unknown name.
int npa_txc_model_constant(void* m, const char* name) {
  const npa_txc::Model* model = model_of(m, "npa_txc_model_constant");
  if (std::strcmp(name, "T_SETUP") == 0) return npa_txc::kSetup;
  if (std::strcmp(name, "T_TX") == 0) return npa_txc::kTx;
  if (std::strcmp(name, "T_END") == 0) return npa_txc::kEnd;
  if (std::strcmp(name, "T_FETCH") == 0) return npa_txc::fetch_cycles(model->config());
  return -1;
}

long long npa_txc_model_shot_min(void* m, int extent, int en_lead, int en_tail) {
  return model_of(m, "npa_txc_model_shot_min")->shot_min_period(extent, en_lead, en_tail);
}

long long npa_txc_model_last_end(void* m) { return model_of(m, "npa_txc_model_last_end")->last_end(); }

int npa_txc_model_held(void* m) { return model_of(m, "npa_txc_model_held")->held() ? 1 : 0; }

long long npa_txc_model_overruns(void* m) {
  return static_cast<long long>(model_of(m, "npa_txc_model_overruns")->overruns());
}

long long npa_txc_model_accepted(void* m) {
  return static_cast<long long>(model_of(m, "npa_txc_model_accepted")->accepted());
}

int npa_txc_model_predict(void* m, int law, int select, int element, int n) {
  npa_txc::Model* model = model_of(m, "npa_txc_model_predict");
  return guarded("npa_txc_model_predict", [&] {
    const npa_txc::ElementWords words = model->predict(law, select, element);
    const int index = n + 1;
    if (index < 0 || index >= static_cast<int>(words.words.size())) return 0;
    return static_cast<int>(words.words[static_cast<size_t>(index)]);
  });
}

// Settings and times of the last accepted shot by name; -1 for an unknown name.
long long npa_txc_model_shot_value(void* m, const char* name) {
  const npa_txc::Shot& shot = model_of(m, "npa_txc_model_shot_value")->shot();
  if (std::strcmp(name, "en_lead") == 0) return shot.en_lead;
  if (std::strcmp(name, "en_tail") == 0) return shot.en_tail;
  if (std::strcmp(name, "align") == 0) return shot.align ? 1 : 0;
  if (std::strcmp(name, "extent") == 0) return shot.entry.max_extent;
  if (std::strcmp(name, "select") == 0) return shot.entry.select;
  if (std::strcmp(name, "law") == 0) return shot.entry.law;
  return -1;
}

// Faults of the event sequence, printed once each; returns how many there are.
int npa_txc_model_problems(void* m) {
  npa_txc::Model* model = model_of(m, "npa_txc_model_problems");
  static size_t printed = 0;
  const auto& problems = model->problems();
  if (printed > problems.size()) printed = 0;
  for (; printed < problems.size(); ++printed) {
    std::printf("npa_txc_model: %s\n", problems[printed].c_str());
  }
  return static_cast<int>(problems.size());
}

}  // extern "C"
