#include <sys/stat.h>

#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <iostream>
#include <sstream>
#include <string>
#include <vector>

#include "npa_txc_model.h"
#include "npa_txc_regs.h"

namespace {

struct Options {
  std::string regs;
  std::string dump;
  int64_t timeout = 4000000;
};

struct Write {
  uint32_t addr;
  uint32_t data;
};

struct ShotRecord {
  int law = 0;
  int select = 0;
  int64_t fire = 0;
  std::vector<std::vector<int32_t>> words;  // per element, cycles from F
  std::vector<std::vector<uint8_t>> en;
};

[[noreturn]] void fail(const std::string& message) {
  std::cerr << "npa_txc_sim: " << message << "\n";
  std::exit(1);
}

[[noreturn]] void usage(const std::string& message) {
  std::cerr << "npa_txc_sim: " << message << "\n"
            << "usage: npa_txc_sim --regs FILE --dump DIR [--timeout CYCLES]\n";
  std::exit(2);
}

Options parse_options(int argc, char** argv) {
  Options options;
  for (int i = 1; i < argc; i++) {
    const std::string key = argv[i];
    if (i + 1 >= argc) usage(key + " needs a value");
    const std::string value = argv[++i];
    if (key == "--regs") {
      options.regs = value;
    } else if (key == "--dump") {
      options.dump = value;
    } else if (key == "--timeout") {
      options.timeout = std::strtoll(value.c_str(), nullptr, 0);
    } else {
      usage("unknown option " + key);
    }
  }
  if (options.regs.empty() || options.dump.empty()) usage("--regs and --dump are needed");
  return options;
}

std::vector<Write> read_writes(const std::string& path) {
  std::ifstream in(path);
  if (!in) fail("cannot read " + path);
  std::vector<Write> writes;
  std::string line;
  int number = 0;
  while (std::getline(in, line)) {
    number++;
    if (line.empty()) continue;
    std::istringstream fields(line);
    std::string addr, data, rest;
    if (!(fields >> addr >> data) || (fields >> rest)) fail(path + ":" + std::to_string(number) + ": not 'address value'");
    writes.push_back({static_cast<uint32_t>(std::stoul(addr, nullptr, 16)),
                      static_cast<uint32_t>(std::stoul(data, nullptr, 16))});
  }
  if (writes.empty()) fail(path + " holds no writes");
  return writes;
}

// Pins and register port as the system drives them
class Bench {
 public:
  explicit Bench(const npa_txc::Config& config) : model_(config) {}

  npa_txc::Model& model() { return model_; }

  void cycle() {
    model_.step(phase_ % model_.config().cps == 0, false);
    phase_++;
    record();
  }

  // One served transaction every three cycles, as the register slave allows
  void write(uint32_t addr, uint32_t data) {
    const int resp = model_.axi_write(addr, data, 0xF);
    if (resp != npa_txc::kRespOkay) {
      char text[80];
      std::snprintf(text, sizeof text, "write of 0x%08X to 0x%03X refused", data, addr);
      fail(text);
    }
    for (int n = 0; n < 3; n++) cycle();
  }

  uint32_t read(uint32_t addr) {
    uint32_t data = 0;
    if (model_.axi_read(addr, &data) != npa_txc::kRespOkay) fail("read refused");
    for (int n = 0; n < 3; n++) cycle();
    return data;
  }

  std::vector<ShotRecord>& shots() { return shots_; }

 private:
  void record() {
    const npa_txc::Outputs& out = model_.outputs();
    const int nch = model_.config().nch;
    if (out.trig) {
      ShotRecord shot;
      shot.law = model_.shot().entry.law;
      shot.select = model_.shot().entry.select;
      shot.fire = model_.cycle();
      shot.words.assign(static_cast<size_t>(nch), {});
      shot.en.assign(static_cast<size_t>(nch), {});
      shots_.push_back(std::move(shot));
    }
    if (shots_.empty()) return;
    ShotRecord& shot = shots_.back();
    for (int e = 0; e < nch; e++) {
      shot.words[static_cast<size_t>(e)].push_back(out.data[static_cast<size_t>(e)]);
      shot.en[static_cast<size_t>(e)].push_back(out.en[static_cast<size_t>(e)]);
    }
  }

  npa_txc::Model model_;
  int64_t phase_ = 0;
  std::vector<ShotRecord> shots_;
};

// Cycles from F to the last enable or non-zero word, plus one
size_t used_cycles(const ShotRecord& shot) {
  size_t used = 0;
  for (size_t e = 0; e < shot.words.size(); e++) {
    for (size_t k = shot.words[e].size(); k > used; k--) {
      if (shot.words[e][k - 1] != 0 || shot.en[e][k - 1] != 0) {
        used = k;
        break;
      }
    }
  }
  return used;
}

void dump(const std::string& dir, const std::vector<ShotRecord>& shots) {
  mkdir(dir.c_str(), 0755);
  std::ofstream index(dir + "/shots.txt");
  if (!index) fail("cannot write " + dir + "/shots.txt");
  for (size_t s = 0; s < shots.size(); s++) {
    const ShotRecord& shot = shots[s];
    const size_t cycles = used_cycles(shot);
    index << s << " " << shot.law << " " << shot.select << " " << shot.fire << " " << cycles << "\n";
    std::ofstream words(dir + "/shot_" + std::to_string(s) + ".words", std::ios::binary);
    std::ofstream enables(dir + "/shot_" + std::to_string(s) + ".en", std::ios::binary);
    for (size_t e = 0; e < shot.words.size(); e++) {
      words.write(reinterpret_cast<const char*>(shot.words[e].data()), static_cast<std::streamsize>(cycles * 4));
      enables.write(reinterpret_cast<const char*>(shot.en[e].data()), static_cast<std::streamsize>(cycles));
    }
    if (!words || !enables) fail("cannot write the dump of shot " + std::to_string(s));
  }
}

}  // namespace

int main(int argc, char** argv) {
  const Options options = parse_options(argc, argv);

  npa_txc::Config config;
  config.nch = NPA_NCH;
  config.dac_w = NPA_DAC_W;
  config.wave_depth = NPA_WAVE_DEPTH;
  config.nwave = NPA_NWAVE;
  config.nlaw = NPA_NLAW;
  config.cps = NPA_CPS;
  const std::string problem = npa_txc::check_config(config);
  if (!problem.empty()) fail(problem);
  Bench bench(config);
  for (int n = 0; n < 8; n++) bench.cycle();

  // LOAD AND ARM
  const std::vector<Write> writes = read_writes(options.regs);
  for (const Write& write : writes) bench.write(write.addr, write.data);
  const int64_t armed_at = bench.model().cycle();
  std::printf("Loaded %zu register writes, armed in cycle %" PRId64 "\n", writes.size(), armed_at);

  // SWEEP
  npa_txc::Model& model = bench.model();
  while (model.armed() || model.busy()) {
    if (model.cycle() - armed_at > options.timeout) fail("the sweep did not end within the time-out");
    bench.cycle();
  }
  for (int n = 0; n < 4; n++) bench.cycle();

  // COUNTERS
  const uint32_t shots = bench.read(NPA_TXC_CNT_SHOTS);
  const uint32_t overrun = bench.read(NPA_TXC_CNT_OVERRUN);
  const uint32_t sweeps = bench.read(NPA_TXC_CNT_SWEEPS);
  const uint32_t skipped = bench.read(NPA_TXC_CNT_SKIPPED);
  const uint32_t clipped = bench.read(NPA_TXC_CNT_CLIPPED);
  const uint32_t err = bench.read(NPA_TXC_ERR);
  std::printf("txc-counters: shots %u overrun %u sweeps %u skipped %u clipped %u err 0x%02X\n", shots, overrun, sweeps,
              skipped, clipped, err);
  for (const std::string& text : model.problems()) std::printf("model problem: %s\n", text.c_str());

  dump(options.dump, bench.shots());
  std::printf("txc-shots: %zu\n", bench.shots().size());

  bool ok = model.problems().empty() && shots == bench.shots().size() && overrun == 0 && sweeps == 1 &&
            skipped == 0 && clipped == 0 && err == 0;
  if (!ok) std::printf("Sweep: a counter, an error bit or the model's checks differ from a clean sweep: FAIL\n");
  return ok ? 0 : 1;
}
