#include "npa_model.h"

namespace npa {

void Model::set_trace_depth(int shots) {
  trace_depth_ = shots > 0 ? size_t(shots) : 0;
  while (traces_.size() > trace_depth_ * config_.nbeam) traces_.pop_front();
}

void Model::keep_trace(const BeamShot& beam, int index, const std::vector<int32_t>& input) {
  BeamTrace trace;
  trace.shot = shot_.serial;
  trace.beam = index;
  trace.law = beam.law;
  trace.norm_shift = static_cast<int>(shot_.settings.norm_shift);
  trace.fixed = beam.fixed;
  trace.exact = beam.exact;
  trace.normalize = beam.aperture.normalize;
  trace.wsum = beam.wsum;
  trace.input = input;
  traces_.push_back(std::move(trace));
  while (traces_.size() > trace_depth_ * config_.nbeam) traces_.pop_front();
}

const BeamTrace* Model::beam_trace(uint64_t shot, int beam) const {
  for (const BeamTrace& trace : traces_) {
    if (trace.shot == shot && trace.beam == beam) return &trace;
  }
  return nullptr;
}

}  // namespace npa
