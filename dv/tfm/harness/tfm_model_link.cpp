#include "tfm_model_link.h"

#include "npa_tfm_model.h"

namespace npa_tfm_sim {

struct ModelLink::State {
  explicit State(const npa_tfm::Params& params) : model(params) {}
  npa_tfm::Model model;
};

namespace {

npa_tfm::Params params_of(const Build& build) {
  npa_tfm::Params params;
  params.nch = build.nch;
  params.cps = build.cps;
  params.adc_w = build.adc_w;
  params.ascan_depth = build.depth;
  params.npix_max = build.npix_max;
  return params;
}

}  // namespace

ModelLink::ModelLink(const Build& build) : state_(new State(params_of(build))) {}

ModelLink::~ModelLink() = default;

void ModelLink::write(uint32_t addr, uint32_t data, uint32_t strb) { state_->model.write(addr, data, strb); }

void ModelLink::strobe(const std::vector<int>& adc, const std::vector<int>& ovr) {
  state_->model.strobe(adc.data(), ovr.data());
}

void ModelLink::fire(int element, uint64_t wall) { state_->model.fire(element, wall); }

bool ModelLink::pop(Beat* beat) {
  npa_tfm::Beat out;
  if (!state_->model.pop_beat(out)) return false;
  beat->data = out.data;
  beat->user = out.user;
  beat->last = out.last;
  return true;
}

}  // namespace npa_tfm_sim
