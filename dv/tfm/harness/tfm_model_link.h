#ifndef NPA_TFM_MODEL_LINK_H
#define NPA_TFM_MODEL_LINK_H

#include <cstdint>
#include <memory>
#include <string>
#include <vector>

#include "tfm_bench.h"

namespace npa_tfm_sim {

// The transaction-level model of the engine, fed the same register writes,
// strobes and fires as the design.
class ModelLink {
 public:
  explicit ModelLink(const Build& build);
  ~ModelLink();

  int write(uint32_t addr, uint32_t data, uint32_t strb = 0xF);
  uint32_t read(uint32_t addr, int* resp = nullptr);
  void strobe(const std::vector<int>& adc, const std::vector<int>& ovr);
  void fire(int element, uint64_t wall);
  bool pop(Beat* beat);
  const std::vector<std::string>& problems() const;

 private:
  struct State;
  std::unique_ptr<State> state_;
};

}  // namespace npa_tfm_sim

#endif
