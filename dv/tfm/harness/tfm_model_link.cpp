#include "tfm_model_link.h"

#include <deque>
#include <set>

#include "npa_tfm_model.h"

namespace npa_tfm_sim {

struct ModelLink::State {
  explicit State(const npa_tfm::Config& config) : model(config) {}
  npa_tfm::Model model;
  std::set<uint64_t> taken;  // frames whose beats were handed out
  std::deque<Beat> queue;
};

namespace {

npa_tfm::Config config_of(const Build& build) {
  npa_tfm::Config config;
  config.nch = build.nch;
  config.cps = build.cps;
  config.adc_w = build.adc_w;
  config.ascan_depth = build.depth;
  config.npix_max = build.npix_max;
  return config;
}

}  // namespace

ModelLink::ModelLink(const Build& build) : state_(new State(config_of(build))) {}

ModelLink::~ModelLink() = default;

int ModelLink::write(uint32_t addr, uint32_t data, uint32_t strb) { return state_->model.axi_write(addr, data, strb); }

uint32_t ModelLink::read(uint32_t addr, int* resp) {
  uint32_t data = 0;
  const int answer = state_->model.axi_read(addr, &data);
  if (resp) *resp = answer;
  return data;
}

void ModelLink::strobe(const std::vector<int>& adc, const std::vector<int>& ovr) {
  state_->model.strobe(adc.data(), ovr.data());
}

void ModelLink::fire(int element, uint64_t wall) { state_->model.fire(element, int64_t(wall)); }

// Frames are handed out whole once every transmit of theirs is captured.
bool ModelLink::pop(Beat* beat) {
  for (const npa_tfm::Frame& frame : state_->model.frames()) {
    if (!frame.complete || state_->taken.count(frame.number)) continue;
    state_->taken.insert(frame.number);
    for (const npa_tfm::Beat& out : frame.beats) {
      Beat copy;
      copy.data = out.data;
      copy.user = out.user;
      copy.last = out.last;
      state_->queue.push_back(copy);
    }
  }
  if (state_->queue.empty()) return false;
  *beat = state_->queue.front();
  state_->queue.pop_front();
  return true;
}

const std::vector<std::string>& ModelLink::problems() const { return state_->model.problems(); }

}  // namespace npa_tfm_sim
