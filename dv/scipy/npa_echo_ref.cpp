#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <iostream>
#include <map>
#include <memory>
#include <random>
#include <sstream>
#include <stdexcept>
#include <string>
#include <vector>

#include "npa_model.h"
#include "npa_regs.h"

namespace {

constexpr int kRxLaw = 0;
constexpr int kTxLaw = 1;
constexpr int kIdleStrobes = 16;

// Commands, one a line: config, reg, fir, hilbert, tcg, gate, adc, noise and shot.
// The adc waveform starts at the fire strobe and drives every channel alike,
// and each channel adds its own uniform noise before the value is rounded. The
// noise restarts from its seed on every shot, so shots of one scene match.
class Driver {
 public:
  void run(std::istream& input) {
    std::string line;
    int line_number = 0;
    while (std::getline(input, line)) {
      line_number++;
      std::istringstream words(line);
      std::string command;
      if (!(words >> command) || command[0] == '#') continue;
      try {
        execute(command, words);
        std::string extra;
        if (words >> extra) throw std::runtime_error("unexpected " + extra);
      } catch (const std::exception& error) {
        throw std::runtime_error("line " + std::to_string(line_number) + ": " + error.what());
      }
    }
  }

 private:
  void execute(const std::string& command, std::istringstream& words) {
    if (command == "config") {
      npa::Config config;
      config.nch = next(words);
      config.cps = next(words);
      config.nbeam = next(words);
      config.adc_w = next(words);
      config.dly_depth = next(words);
      config.nlaw = next(words);
      model_ = std::make_unique<npa::Model>(config);
      model_->set_trace_depth(1);
      setup_laws();
    } else if (command == "reg") {
      std::string name;
      words >> name;
      write(register_address(name), next(words));
    } else if (command == "fir") {
      const int j = next(words);
      write(NPA_FIR_A(j), next(words) & 0xFFFF);
      write(NPA_FIR_B(j), next(words) & 0xFFFF);
    } else if (command == "hilbert") {
      const int k = next(words);
      write(NPA_HILBERT(k), next(words) & 0xFFFF);
    } else if (command == "tcg") {
      const int j = next(words);
      const uint32_t position = next(words);
      const uint32_t gain = next(words);
      write(NPA_TCG_POS(j), (position & 0xFFFF) | (gain & 0xFFFF) << 16);
      write(NPA_TCG_SLOPE(j), next(words));
    } else if (command == "gate") {
      gate(words);
    } else if (command == "adc") {
      const int count = next(words);
      waveform_.assign(count, 0.0);
      for (int p = 0; p < count; p++) waveform_[p] = next_real(words);
    } else if (command == "noise") {
      noise_ = next_real(words);
      noise_seed_ = static_cast<uint32_t>(next(words));
    } else if (command == "shot") {
      shot();
    } else {
      throw std::runtime_error("unknown command " + command);
    }
  }

  static int64_t next(std::istringstream& words) {
    std::string token;
    if (!(words >> token)) throw std::runtime_error("missing value");
    return std::stoll(token, nullptr, 0);
  }

  static double next_real(std::istringstream& words) {
    std::string token;
    if (!(words >> token)) throw std::runtime_error("missing value");
    return std::stod(token);
  }

  npa::Model& model() {
    if (!model_) throw std::runtime_error("no config line before this one");
    return *model_;
  }

  void write(uint32_t addr, uint32_t data) {
    if (model().axi_write(addr, data, 0xF) != npa::kRespOkay) {
      throw std::runtime_error("write refused at " + std::to_string(addr));
    }
  }

  static uint32_t register_address(const std::string& name) {
    static const std::map<std::string, uint32_t> names = {
        {"START_DELAY", NPA_START_DELAY}, {"REC_LEN", NPA_REC_LEN},
        {"DECIM", NPA_DECIM},             {"MODE", NPA_MODE},
        {"DC_SHIFT", NPA_DC_SHIFT},       {"NORM_SHIFT", NPA_NORM_SHIFT}};
    const auto found = names.find(name);
    if (found == names.end()) throw std::runtime_error("unknown register " + name);
    return found->second;
  }

  // One receive law with zero delays and full apodization, one transmit law.
  void setup_laws() {
    const int nch = model().config().nch;
    for (int law : {kRxLaw, kTxLaw}) {
      write(NPA_LAW_HDR(law, 0), 0xFFFF0000u);
      for (int w = 1; w < 16; w++) write(NPA_LAW_HDR(law, w), w < 4 ? 0xFFFFFFFFu : 0u);
      for (int i = 0; i < nch; i++) {
        write(NPA_LAW_TXAP(law, i), NPA_TXAP(0, law == kTxLaw, 1023));
        for (int k = 0; k < 8; k++) {
          write(NPA_LAW_KNOT(law, k, i), 0);
          write(NPA_LAW_KNOT(law, k, i) + 4, 0);
        }
      }
    }
    write(NPA_SEQ(0, 0), NPA_SEQ_ENTRY(kTxLaw, kRxLaw));
  }

  void gate(std::istringstream& words) {
    const int g = next(words);
    const uint32_t start = next(words);
    const uint32_t length = next(words);
    const uint32_t threshold = next(words);
    const uint32_t enable = next(words);
    const uint32_t follow = next(words);
    pending_header_[8 + 2 * g] = (start & 0xFFFF) | (length & 0xFFFF) << 16;
    pending_header_[9 + 2 * g] = (threshold & 0xFFFF) | (enable & 1) << 16 | (follow & 1) << 17;
  }

  // The sweep configuration is swapped out around each shot, so the law bank is writable.
  void shot() {
    npa::Model& m = model();
    write(NPA_SWEEP_NEXT, NPA_SWEEP(0, 0, 0, 0));
    write(NPA_CMD, NPA_CMD_SWAP);
    for (const auto& word : pending_header_) write(NPA_LAW_HDR(kRxLaw, word.first), word.second);
    write(NPA_SWEEP_NEXT, NPA_SWEEP(0, 1, 0, 1));
    write(NPA_CMD, NPA_CMD_SWAP | NPA_CMD_COMMIT);
    write(NPA_CTRL, NPA_CTRL_SINGLE);
    write(NPA_CMD, NPA_CMD_ARM);

    random_.seed(noise_seed_);
    std::vector<int> adc(npa::kMaxChannels, 0);
    std::vector<int> ovr(npa::kMaxChannels, 0);
    for (int k = 0; k < kIdleStrobes; k++) m.strobe(adc.data(), ovr.data());
    const int nch = m.config().nch;
    auto strobe_at = [&](size_t position) {
      const double value = position < waveform_.size() ? waveform_[position] : 0.0;
      const int limit = (1 << (m.config().adc_w - 1)) - 1;
      std::uniform_real_distribution<double> uniform(-noise_, noise_);
      for (int i = 0; i < nch; i++) {
        const double noisy = value + (noise_ > 0.0 ? uniform(random_) : 0.0);
        adc[i] = static_cast<int>(std::lround(std::min<double>(limit, std::max<double>(-limit - 1, noisy))));
      }
      m.strobe(adc.data(), ovr.data());
    };
    strobe_at(0);
    if (m.fire() != 0) throw std::runtime_error("the model did not fire entry 0");
    const uint64_t serial = m.shots_fired() - 1;
    size_t position = 1;
    while (m.shot_active()) strobe_at(position++);

    for (int beam = 0; beam < m.config().nbeam; beam++) {
      const npa::BeamTrace* trace = m.beam_trace(serial, beam);
      if (trace == nullptr) throw std::runtime_error("no beam trace");
      std::printf("shot %llu beam %d\n", static_cast<unsigned long long>(serial), beam);
      print_values("beam", trace->fixed);

      npa::Beat beat;
      std::vector<int> samples;
      uint64_t closing = 0;
      while (m.rec_pop(beam, &beat)) {
        if (beat.last) {
          closing = beat.data;
          break;
        }
        for (int lane = 0; lane < 4; lane++) samples.push_back((beat.data >> (16 * lane)) & 0xFFFF);
      }
      samples.resize(closing & 0xFFFF);
      print_values("record", samples);
      std::printf("closing %016llx\n", static_cast<unsigned long long>(closing));
      std::printf("gate");
      while (m.gate_pop(beam, &beat)) {
        std::printf(" %016llx", static_cast<unsigned long long>(beat.data));
      }
      std::printf("\n");
    }
  }

  template <typename T>
  static void print_values(const char* name, const std::vector<T>& values) {
    std::printf("%s %zu", name, values.size());
    for (const T& value : values) std::printf(" %lld", static_cast<long long>(value));
    std::printf("\n");
  }

  std::unique_ptr<npa::Model> model_;
  std::vector<double> waveform_;
  std::map<int, uint32_t> pending_header_;
  double noise_ = 0.0;
  uint32_t noise_seed_ = 1;
  std::mt19937 random_;
};

}  // namespace

int main() {
  try {
    Driver driver;
    driver.run(std::cin);
  } catch (const std::exception& error) {
    std::fprintf(stderr, "npa_echo_ref: %s\n", error.what());
    return 1;
  }
  return 0;
}
