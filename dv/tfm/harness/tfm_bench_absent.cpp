#include <stdexcept>

#include "tfm_bench.h"

// The model-only build carries no design, so only --model-only runs in it.
// Empty stand-ins complete the types that the bench holds.
class Vnpa_tfm_top {};
class VerilatedContext {};

namespace npa_tfm_sim {

RtlBench::RtlBench(const Build& build, uint64_t seed, double ready, npa_sim::EchoSynth* synth, Listener* listener)
    : build_(build), synth_(synth), listener_(listener), random_(seed), ready_(ready) {
  throw std::runtime_error("this binary holds no design; run it with --model-only");
}

RtlBench::~RtlBench() = default;

void RtlBench::reset() {}

int RtlBench::write(uint32_t, uint32_t, uint32_t) { return 0; }

uint32_t RtlBench::read(uint32_t, int*) { return 0; }

void RtlBench::start_strobes() {}

void RtlBench::tick() {}

}  // namespace npa_tfm_sim
