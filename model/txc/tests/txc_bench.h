#ifndef TXC_BENCH_H
#define TXC_BENCH_H

#include <cstdint>
#include <vector>

#include "npa_txc_model.h"

namespace txc_test {

// Drives the model as the register port and the pins would: one served
// transaction every three cycles, strobes every CPS cycles.
struct Bench {
  npa_txc::Model model;
  bool strobes = true;
  bool trig_level = false;
  int64_t strobe_phase = 0;

  explicit Bench(const npa_txc::Config& config) : model(config) {}

  bool strobe_now() const { return strobes && strobe_phase % model.config().cps == 0; }

  void cycle() {
    model.step(strobe_now(), trig_level);
    strobe_phase++;
  }

  void idle(int count) {
    for (int n = 0; n < count; ++n) cycle();
  }

  int write(uint32_t addr, uint32_t data, uint32_t strb = 0xF) {
    const int resp = model.axi_write(addr, data, strb);
    idle(3);
    return resp;
  }

  uint32_t read(uint32_t addr, int* resp = nullptr) {
    uint32_t data = 0;
    const int result = model.axi_read(addr, &data);
    if (resp) *resp = result;
    idle(3);
    return data;
  }

  // trig_i high for two cycles
  void pulse() {
    trig_level = true;
    idle(2);
    trig_level = false;
  }

  void law(int law, int element, int delay16, int weight, int wave) {
    write(npa_txc::kRegLawAddr, static_cast<uint32_t>(element) | static_cast<uint32_t>(law) << 8);
    write(npa_txc::kRegLawData, static_cast<uint32_t>(delay16) | (static_cast<uint32_t>(weight) & 0x7FF) << 16 |
                                    static_cast<uint32_t>(wave) << 27);
  }

  // A whole law, written as one stream from element 0
  void law_all(int law, const std::vector<npa_txc::LawEntry>& entries) {
    write(npa_txc::kRegLawAddr, static_cast<uint32_t>(law) << 8);
    for (const auto& e : entries) {
      write(npa_txc::kRegLawData, static_cast<uint32_t>(e.delay) | (static_cast<uint32_t>(e.weight) & 0x7FF) << 16 |
                                      static_cast<uint32_t>(e.wave) << 27);
    }
  }

  void seq(int table, int entry, int law, int select) {
    write(npa_txc::kRegSeqAddr, static_cast<uint32_t>(entry) | static_cast<uint32_t>(table) << 16);
    write(npa_txc::kRegSeqData, static_cast<uint32_t>(law) | static_cast<uint32_t>(select) << 8);
  }

  // Samples from word 0 of every element (broadcast) or of one element
  void wave(int element, int first_word, const std::vector<int>& samples) {
    const uint32_t broadcast = element < 0 ? npa_txc::kWaveBroadcast : 0;
    write(npa_txc::kRegWaveAddr, static_cast<uint32_t>(first_word) |
                                     static_cast<uint32_t>(element < 0 ? 0 : element) << 16 | broadcast);
    for (size_t n = 0; n + 1 < samples.size(); n += 2) {
      write(npa_txc::kRegWaveData,
            (static_cast<uint32_t>(samples[n]) & 0xFFFF) | static_cast<uint32_t>(samples[n + 1]) << 16);
    }
  }

  void command(uint32_t bits) { write(npa_txc::kRegCmd, bits); }
};

}  // namespace txc_test

#endif
