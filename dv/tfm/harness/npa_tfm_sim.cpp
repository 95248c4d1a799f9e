#include <unistd.h>

#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <iostream>
#include <map>
#include <memory>
#include <set>
#include <sstream>
#include <stdexcept>
#include <string>
#include <sys/stat.h>
#include <vector>

#include "echo.h"
#include "npa_tfm_regs.h"
#include "scene.h"
#include "tfm_bench.h"
#include "tfm_model_link.h"

using npa_sim::EchoSynth;
using npa_sim::ReflectorKind;
using npa_sim::Scene;

namespace npa_tfm_sim {

// REGISTER MAP
constexpr uint32_t kUserFrameStart = 1u << 0;
constexpr uint32_t kUserRowStart = 1u << 1;
constexpr uint32_t kUserOverrange = 1u << 2;
constexpr uint32_t kUserTruncated = 1u << 3;
constexpr uint32_t kIrqAll = 0x3F;

struct Shadowed {
  const char* name;
  uint32_t addr;
};

const Shadowed kShadowed[] = {
    {"TX_LIST", NPA_TFM_TX_LIST},     {"START", NPA_TFM_START},         {"LENGTH", NPA_TFM_LENGTH},
    {"T0", NPA_TFM_T0},               {"GRID_NX", NPA_TFM_GRID_NX},     {"GRID_NZ", NPA_TFM_GRID_NZ},
    {"PITCH_M", NPA_TFM_PITCH_M},     {"X_OFF", NPA_TFM_X_OFF},         {"Z0", NPA_TFM_Z0},
    {"DX", NPA_TFM_DX},               {"DZ", NPA_TFM_DZ},               {"APERTURE", NPA_TFM_APERTURE},
    {"OUT_SHIFT", NPA_TFM_OUT_SHIFT}, {"FIRE_WIDTH", NPA_TFM_FIRE_WIDTH}, {"SHOT_PERIOD", NPA_TFM_SHOT_PERIOD},
    {"DC_SHIFT", NPA_TFM_DC_SHIFT}};

struct Options {
  std::string scene;
  bool seed_given = false;
  uint64_t seed = 0;
  std::string dump;
  bool model_only = false;
  std::string python = "python3";
};

[[noreturn]] void usage(const std::string& message) {
  std::cerr << "npa_tfm_sim: " << message << "\n"
            << "usage: npa_tfm_sim --scene NAME|FILE [--seed N] [--dump DIR] [--model-only] [--python EXE]\n";
  std::exit(2);
}

Options parse_options(int argc, char** argv) {
  Options options;
  for (int i = 1; i < argc; i++) {
    const std::string key = argv[i];
    auto value = [&]() -> std::string {
      if (i + 1 >= argc) usage(key + " needs a value");
      return argv[++i];
    };
    if (key == "--scene") {
      options.scene = value();
    } else if (key == "--seed") {
      options.seed = std::strtoull(value().c_str(), nullptr, 0);
      options.seed_given = true;
    } else if (key == "--dump") {
      options.dump = value();
    } else if (key == "--model-only") {
      options.model_only = true;
    } else if (key == "--python") {
      options.python = value();
    } else {
      usage("unknown option " + key);
    }
  }
  if (options.scene.empty()) usage("--scene is required");
  return options;
}

std::string root_dir() {
  std::string dir = ".";
  for (int up = 0; up < 6; up++) {
    if (access((dir + "/model/tfm_grid.py").c_str(), R_OK) == 0) return dir;
    dir += "/..";
  }
  throw std::runtime_error("cannot find model/tfm_grid.py above the working folder");
}

std::string quote(const std::string& text) {
  std::string out = "'";
  for (char c : text) out += c == '\'' ? std::string("'\\''") : std::string(1, c);
  return out + "'";
}

void make_dirs(const std::string& path) {
  std::string partial;
  std::istringstream parts(path);
  std::string part;
  if (!path.empty() && path[0] == '/') partial = "/";
  while (std::getline(parts, part, '/')) {
    if (part.empty()) continue;
    partial += part + "/";
    mkdir(partial.c_str(), 0777);
  }
}

// Value of "key": in the flat JSON text of the grid script.
double json_number(const std::string& text, const std::string& key) {
  const std::string pattern = "\"" + key + "\":";
  const size_t at = text.find(pattern);
  if (at == std::string::npos) throw std::runtime_error("grid script gave no " + key);
  return std::strtod(text.c_str() + at + pattern.size(), nullptr);
}

std::string json_object(const std::string& text, const std::string& key) {
  const size_t at = text.find("\"" + key + "\":");
  if (at == std::string::npos) throw std::runtime_error("grid script gave no " + key);
  const size_t open = text.find('{', at);
  const size_t close = text.find('}', open);
  return text.substr(open, close - open + 1);
}

// FRAME SETTINGS
struct Frame {
  std::string grid_json;
  std::map<std::string, uint32_t> registers;
  int nx = 0;
  int nz = 0;
  int m = 1;
  int start = 0;
  int length = 0;
  int tx_first = 0;
  int tx_count = 0;
  int tx_stride = 1;
  int frames = 1;
  double ready = 1.0;
  uint64_t stall = 0;
  std::vector<uint32_t> rx_weight;
  std::vector<uint32_t> tx_weight;
};

std::vector<uint32_t> weights(const std::string& shape, int nch, int elements) {
  std::vector<uint32_t> out(nch, 1023);
  if (shape == "flat") return out;
  if (shape != "hann") throw std::runtime_error("weights are flat or hann, got " + shape);
  for (int i = 0; i < elements; i++) {
    const double s = std::sin(M_PI * (i + 0.5) / elements);
    out[i] = std::max<uint32_t>(1, uint32_t(std::lround(1023.0 * s * s)));
  }
  return out;
}

Frame frame_settings(const Scene& scene, const Build& build, const EchoSynth& synth, const Options& options,
                     const std::string& root) {
  static const std::map<std::string, std::string> passed = {
      {"x", "--x="},         {"z", "--z="},         {"nx", "--nx="},          {"nz", "--nz="},
      {"m", "--m="},         {"fnumber", "--fnumber="}, {"tx", "--tx="},      {"start", "--start="},
      {"length", "--length="}, {"out_shift", "--out-shift="}, {"dc_shift", "--dc-shift="},
      {"fire_width", "--fire-width="}};
  static const std::set<std::string> own = {"t0", "frames", "rx_weight", "tx_weight", "stall", "place_seed",
                                            "place_offset"};

  std::ostringstream command;
  command << quote(options.python) << " " << quote(root + "/model/tfm_grid.py") << " --json"
          << " --velocity=" << scene.velocity << " --pitch=" << scene.pitch << " --channels=" << build.nch
          << " --elements=" << synth.elements() << " --cps=" << build.cps << " --depth=" << build.depth
          << " --npix-max=" << build.npix_max;
  if (scene.sample_rate > 0) command << " --fs=" << scene.sample_rate;
  for (const auto& [key, value] : scene.tfm) {
    auto found = passed.find(key);
    if (found != passed.end()) {
      command << " " << quote(found->second + value);
    } else if (!own.count(key)) {
      throw std::runtime_error("unknown scene key tfm." + key);
    }
  }
  // The echo peaks T_TX cycles and the pulse lag after the fire strobe.
  double t0 = double(kTTx) / build.cps + synth.lag_samples();
  if (scene.tfm.count("t0") && scene.tfm.at("t0") != "auto") t0 = std::stod(scene.tfm.at("t0"));
  command << " --t0=" << t0;

  // A first call gives the grid, a second the timer period that fits it.
  auto run = [&](const std::string& extra) {
    FILE* pipe = popen((command.str() + extra).c_str(), "r");
    if (!pipe) throw std::runtime_error("cannot run model/tfm_grid.py");
    std::string text;
    char buffer[4096];
    size_t got = 0;
    while ((got = fread(buffer, 1, sizeof buffer, pipe)) > 0) text.append(buffer, got);
    if (pclose(pipe) != 0) throw std::runtime_error("model/tfm_grid.py failed: " + command.str() + extra);
    return text;
  };
  std::string text = run("");
  Frame frame;
  frame.nx = int(json_number(text, "GRID_NX"));
  frame.nz = int(json_number(text, "GRID_NZ"));
  frame.m = int(json_number(text, "PITCH_M"));
  frame.start = int(json_number(text, "START"));
  frame.length = int(json_number(text, "LENGTH"));
  const int row = std::max(frame.nx, frame.m * (build.nch - 1) + 1);
  const uint64_t period = kTSetup + build.cps + uint64_t(frame.start + frame.length - 1 + kHilbertDelay) * build.cps +
                          uint64_t(frame.nz) * row + 4096;
  text = run(" --shot-period=" + std::to_string(period));

  frame.grid_json = text;
  for (const Shadowed& setting : kShadowed) {
    frame.registers[setting.name] = uint32_t(json_number(text, setting.name));
  }
  const uint32_t list = frame.registers["TX_LIST"];
  frame.tx_first = list & 0xFF;
  frame.tx_count = (list >> 8) & 0xFF;
  frame.tx_stride = (list >> 16) & 0xFF;
  frame.frames = scene.tfm.count("frames") ? std::stoi(scene.tfm.at("frames")) : 1;
  if (frame.frames < 1) throw std::runtime_error("tfm.frames must be at least 1");
  frame.ready = scene.ready_record;
  frame.stall = scene.tfm.count("stall") ? std::stoull(scene.tfm.at("stall")) : 0;
  frame.rx_weight = weights(scene.tfm.count("rx_weight") ? scene.tfm.at("rx_weight") : "flat", build.nch,
                            synth.elements());
  frame.tx_weight = weights(scene.tfm.count("tx_weight") ? scene.tfm.at("tx_weight") : "flat", build.nch,
                            synth.elements());
  return frame;
}

// PLACEMENT
void place_points(Scene& scene, const Frame& frame) {
  const bool seeded = scene.tfm.count("place_seed") > 0;
  if (!seeded) {
    if (scene.tfm.count("place_offset")) throw std::runtime_error("tfm.place_offset needs tfm.place_seed");
    return;
  }
  const double largest = scene.tfm.count("place_offset") ? std::stod(scene.tfm.at("place_offset")) : 0.45;
  if (!(largest >= 0.0 && largest < 0.5)) throw std::runtime_error("tfm.place_offset must lie in [0, 0.5)");
  const std::string grid = json_object(frame.grid_json, "grid");
  const double column0 = json_number(grid, "column0_mm");
  const double row0 = json_number(grid, "row0_mm");
  const double dx = json_number(grid, "dx_mm");
  const double dz = json_number(grid, "dz_mm");
  npa_sim::Random random(std::stoull(scene.tfm.at("place_seed"), nullptr, 0));
  for (npa_sim::Reflector& reflector : scene.reflectors) {
    if (reflector.kind != ReflectorKind::kPoint) continue;
    const long column = std::lround((reflector.x - column0) / dx);
    const long row = std::lround((reflector.z - row0) / dz);
    if (column < 0 || column >= frame.nx || row < 0 || row >= frame.nz) {
      throw std::runtime_error("point " + reflector.label + " lies outside the grid");
    }

    // Uniform on the scene's own seed, column offset first.
    const double across = (2.0 * random.uniform() - 1.0) * largest;
    const double down = (2.0 * random.uniform() - 1.0) * largest;
    reflector.x = column0 + (double(column) + across) * dx;
    reflector.z = row0 + (double(row) + down) * dz;
  }
}

// RECORDING
class Recorder : public Listener {
 public:
  Recorder(const Build& build, ModelLink* model) : build_(build), model_(model) {}

  void strobe(uint64_t wall, const std::vector<int>& adc, const std::vector<int>& ovr) override {
    if (wall != walls_) throw std::runtime_error("strobes out of order");
    for (int ch = 0; ch < build_.nch; ch++) adc_.push_back(int16_t(adc[ch]));
    bool over = false;
    for (int ch = 0; ch < build_.nch; ch++) over = over || ovr[ch];
    if (over) overrange_.insert(wall);
    walls_++;
    model_->strobe(adc, ovr);
  }

  void fire(const Fire& fire) override {
    fires_.push_back(fire);
    model_->fire(fire.element, fire.wall);
  }

  uint64_t walls() const { return walls_; }
  const std::vector<Fire>& fires() const { return fires_; }
  const std::vector<int16_t>& adc() const { return adc_; }
  bool overrange(uint64_t from, uint64_t to) const {
    auto found = overrange_.lower_bound(from);
    return found != overrange_.end() && *found <= to;
  }

 private:
  Build build_;
  ModelLink* model_;
  uint64_t walls_ = 0;
  std::vector<int16_t> adc_;
  std::set<uint64_t> overrange_;
  std::vector<Fire> fires_;
};

// CHECKS
class Checks {
 public:
  void pass() { passed_++; }
  void fail(const std::string& message) {
    failed_++;
    if (printed_++ < 20) std::cout << "FAIL: " << message << "\n";
  }
  void check(bool good, const std::string& message) { good ? pass() : fail(message); }
  uint64_t passed() const { return passed_; }
  uint64_t failed() const { return failed_; }

 private:
  uint64_t passed_ = 0;
  uint64_t failed_ = 0;
  int printed_ = 0;
};

std::string hex(uint64_t value, int digits) {
  char text[32];
  std::snprintf(text, sizeof text, "0x%0*" PRIX64, digits, value);
  return text;
}

// Frames of a beat stream, split at TLAST.
std::vector<std::vector<Beat>> split_frames(const std::vector<Beat>& beats) {
  std::vector<std::vector<Beat>> frames(1);
  for (const Beat& beat : beats) {
    frames.back().push_back(beat);
    if (beat.last) frames.emplace_back();
  }
  if (frames.back().empty()) frames.pop_back();
  return frames;
}

// The stream format and the overrange flag, from the specification alone.
void check_frames(const std::vector<std::vector<Beat>>& frames, const Frame& frame, const Recorder& recorder,
                  Checks& checks, const std::string& source) {
  checks.check(int(frames.size()) == frame.frames, source + ": " + std::to_string(frames.size()) +
                                                       " frames seen, expected " + std::to_string(frame.frames));
  const int per_row = frame.nx / 4;
  const size_t beats = size_t(frame.nx) * frame.nz / 4;
  const std::vector<Fire>& fires = recorder.fires();
  for (size_t f = 0; f < frames.size(); f++) {
    const std::vector<Beat>& beat = frames[f];
    const std::string name = source + " frame " + std::to_string(f);
    checks.check(beat.size() == beats, name + ": " + std::to_string(beat.size()) + " beats, expected " +
                                           std::to_string(beats));
    bool over = false;
    for (int n = 0; n < frame.tx_count; n++) {
      const size_t shot = f * frame.tx_count + n;
      if (shot >= fires.size()) break;
      const uint64_t first = fires[shot].wall + frame.start;
      over = over || recorder.overrange(first, first + frame.length - 1);
    }
    int faults = 0;
    for (size_t b = 0; b < beat.size(); b++) {
      uint32_t expect = 0;
      if (b == 0) expect |= kUserFrameStart;
      if (b % per_row == 0) expect |= kUserRowStart;
      if (b + 1 == beat.size() && over) expect |= kUserOverrange;
      const uint32_t seen = beat[b].user & (kUserFrameStart | kUserRowStart | kUserOverrange | kUserTruncated);
      if (seen != expect && faults++ < 3) {
        checks.fail(name + " beat " + std::to_string(b) + ": tuser expected " + hex(expect, 1) + ", seen " +
                    hex(seen, 1));
      }
    }
    if (faults == 0) checks.pass();
  }
}

void check_fires(const Recorder& recorder, const Frame& frame, Checks& checks) {
  const std::vector<Fire>& fires = recorder.fires();
  const size_t expected = size_t(frame.frames) * frame.tx_count;
  checks.check(fires.size() == expected, std::to_string(fires.size()) + " shots fired, expected " +
                                             std::to_string(expected));
  int wrong = 0;
  for (size_t i = 0; i < fires.size(); i++) {
    const int element = frame.tx_first + int(i % frame.tx_count) * frame.tx_stride;
    if (fires[i].element != element && wrong++ < 3) {
      checks.fail("shot " + std::to_string(i) + ": element " + std::to_string(fires[i].element) + " fired, expected " +
                  std::to_string(element));
    }
  }
  if (wrong == 0) checks.pass();
}

int compare_streams(const std::vector<Beat>& design, const std::vector<Beat>& model, const Frame& frame,
                    Checks& checks) {
  const size_t beats = size_t(frame.nx) * frame.nz / 4;
  const size_t common = std::min(design.size(), model.size());
  int mismatches = 0;
  for (size_t i = 0; i < common; i++) {
    const Beat& seen = design[i];
    const Beat& expect = model[i];
    if (seen.data == expect.data && seen.user == expect.user && seen.last == expect.last) continue;
    if (mismatches++ < 10) {
      const size_t in_frame = i % beats;
      std::cout << "MISMATCH beat " << i << " (frame " << i / beats << ", row " << in_frame / (frame.nx / 4)
                << ", columns from " << 4 * (in_frame % (frame.nx / 4)) << "): expected " << hex(expect.data, 16)
                << " user " << hex(expect.user, 1) << " last " << expect.last << ", seen " << hex(seen.data, 16)
                << " user " << hex(seen.user, 1) << " last " << seen.last << "\n";
    }
  }
  checks.check(mismatches == 0, std::to_string(mismatches) + " of " + std::to_string(common) +
                                    " image beats differ from the model");
  checks.check(design.size() == model.size(), "design gave " + std::to_string(design.size()) + " beats, model " +
                                                  std::to_string(model.size()));
  return mismatches;
}

// DUMP
void write_file(const std::string& path, const void* data, size_t bytes) {
  std::ofstream file(path, std::ios::binary);
  file.write(static_cast<const char*>(data), std::streamsize(bytes));
  if (!file) throw std::runtime_error("cannot write " + path);
}

void dump_images(const std::string& dir, const std::string& source, const std::vector<std::vector<Beat>>& frames) {
  for (size_t f = 0; f < frames.size(); f++) {
    std::vector<uint16_t> pixels;
    for (const Beat& beat : frames[f]) {
      for (int i = 0; i < 4; i++) pixels.push_back(uint16_t(beat.data >> (16 * i)));
    }
    write_file(dir + "/image_" + source + "_" + std::to_string(f) + ".u16", pixels.data(), pixels.size() * 2);
  }
}

void dump_run(const std::string& dir, const Scene& scene, const Build& build, const Frame& frame,
              const EchoSynth& synth, const Recorder& recorder, const std::string& engine, size_t engine_frames) {
  write_file(dir + "/fmc.i16", recorder.adc().data(), recorder.adc().size() * 2);
  std::ofstream json(dir + "/run.json");
  json.precision(17);
  json << "{\n \"scene\": \"" << scene.name << "\",\n \"build\": {\"nch\": " << build.nch << ", \"cps\": " << build.cps
       << ", \"adc_w\": " << build.adc_w << ", \"depth\": " << build.depth << ", \"npix_max\": " << build.npix_max
       << "},\n \"walls\": " << recorder.walls() << ",\n \"engine\": \"" << engine
       << "\",\n \"frames\": " << engine_frames << ",\n \"tx_count\": " << frame.tx_count
       << ",\n \"velocity\": " << scene.velocity << ",\n \"lag_samples\": " << synth.lag_samples()
       << ",\n \"fires\": [";
  for (size_t i = 0; i < recorder.fires().size(); i++) {
    json << (i ? ", " : "") << "[" << recorder.fires()[i].element << ", " << recorder.fires()[i].wall << "]";
  }
  json << "],\n \"rx_weight\": [";
  for (int i = 0; i < build.nch; i++) json << (i ? ", " : "") << frame.rx_weight[i];
  json << "],\n \"tx_weight\": [";
  for (int i = 0; i < build.nch; i++) json << (i ? ", " : "") << frame.tx_weight[i];
  json << "],\n \"reflectors\": [";
  for (size_t i = 0; i < scene.reflectors.size(); i++) {
    const npa_sim::Reflector& r = scene.reflectors[i];
    const char* kind = r.kind == ReflectorKind::kPoint ? "point" : r.kind == ReflectorKind::kHole ? "sdh" : "backwall";
    json << (i ? ",\n  " : "\n  ") << "{\"kind\": \"" << kind << "\", \"x\": " << r.x << ", \"z\": " << r.z
         << ", \"radius\": " << r.radius << ", \"label\": \"" << r.label << "\"}";
  }
  json << "],\n \"grid_script\": " << frame.grid_json << "}\n";
  if (!json) throw std::runtime_error("cannot write " + dir + "/run.json");
}

// RUN
int run(const Options& options) {
  const std::string root = root_dir();
  std::string path = options.scene;
  if (path.find('/') == std::string::npos) path = root + "/dv/tests/cases/" + path + ".scene";
  Scene scene = npa_sim::load_scene(path);
  if (scene.tfm.empty()) throw std::runtime_error(path + " holds no tfm. settings");
  if (options.seed_given) scene.seed = options.seed;

  Build build;
  build.nch = NPA_NCH;
  build.cps = NPA_CPS;
  build.adc_w = NPA_ADC_W;
  build.depth = NPA_ASCAN_DEPTH;
  build.npix_max = NPA_NPIX_MAX;
  const double fs = scene.sample_rate > 0 ? scene.sample_rate : 384e6 / build.cps;

  // The grid depends on the array and the pulse lag only, so a first echo
  // model gives it, and the echoes come from a second one with the points placed.
  const Frame frame = frame_settings(scene, build, EchoSynth(scene, build.nch, build.cps, build.adc_w, fs, scene.seed),
                                     options, root);
  place_points(scene, frame);
  EchoSynth synth(scene, build.nch, build.cps, build.adc_w, fs, scene.seed);

  std::cout << "Scene " << scene.name << ": " << scene.reflectors.size() << " reflectors at " << scene.velocity
            << " m/s, grid " << frame.nx << " x " << frame.nz << ", M " << frame.m << ", " << frame.tx_count
            << " transmits, L " << frame.length << ", S " << frame.start << ", " << frame.frames << " frame(s), seed "
            << scene.seed << (options.model_only ? ", model only" : "") << "\n";

  ModelLink model(build);
  Recorder recorder(build, &model);
  Checks checks;

  // Settings go to the model in the order the design takes them.
  std::vector<std::pair<uint32_t, uint32_t>> writes;
  writes.push_back({NPA_TFM_CTRL, 0});
  writes.push_back({NPA_TFM_IRQ_ENABLE, kIrqAll});
  for (const Shadowed& setting : kShadowed) writes.push_back({setting.addr, frame.registers.at(setting.name)});
  for (int i = 0; i < build.nch; i++) {
    writes.push_back({NPA_TFM_RX_WEIGHT(i), frame.rx_weight[i]});
    writes.push_back({NPA_TFM_TX_WEIGHT(i), frame.tx_weight[i]});
    writes.push_back({NPA_TFM_GAIN_TRIM(i), 0x4000});
  }
  writes.push_back({NPA_TFM_CMD, NPA_TFM_CMD_COMMIT});

  std::vector<Beat> design_beats;
  std::vector<Beat> model_beats;
  Beat beat;
  const uint64_t shot_period = frame.registers.at("SHOT_PERIOD");

  if (options.model_only) {
    // The shots fire one timer period apart on the wall index.
    synth.start_strobes(0);
    for (const auto& [addr, data] : writes) model.write(addr, data);
    const uint64_t shot_walls = (shot_period + build.cps - 1) / build.cps;
    const uint64_t first = 64;
    const uint64_t shots = uint64_t(frame.frames) * frame.tx_count;
    const uint64_t end = first + shots * shot_walls + 64;
    std::vector<int> adc(build.nch);
    std::vector<int> ovr(build.nch);
    for (uint64_t wall = 0; wall < end; wall++) {
      if (wall >= first && (wall - first) % shot_walls == 0 && (wall - first) / shot_walls < shots) {
        const uint64_t shot = (wall - first) / shot_walls;
        if (shot % frame.tx_count == 0) model.write(NPA_TFM_CMD, NPA_TFM_CMD_ARM);
        Fire fire;
        fire.element = frame.tx_first + int(shot % frame.tx_count) * frame.tx_stride;
        fire.wall = wall - 1;
        fire.cycle = (wall - 1) * build.cps + kTTx;
        synth.begin_shot(1);
        synth.fire(fire.element, fire.cycle);
        recorder.fire(fire);
      }
      synth.sample(wall, adc.data(), ovr.data());
      recorder.strobe(wall, adc, ovr);
    }
    while (model.pop(&beat)) model_beats.push_back(beat);
  } else {
    RtlBench bench(build, scene.seed, frame.ready, &synth, &recorder);
    bench.set_fire_width(int(frame.registers.at("FIRE_WIDTH")));
    bench.set_stall(frame.stall);
    bench.reset();
    bench.start_strobes();
    checks.check(bench.read(NPA_TFM_ID) == NPA_TFM_ID_VALUE, "ID does not read 0x4E505401");
    const uint32_t param0 = bench.read(NPA_TFM_PARAM0);
    const uint32_t param1 = bench.read(NPA_TFM_PARAM1);
    const uint32_t param2 = bench.read(NPA_TFM_PARAM2);
    checks.check(NPA_TFM_PARAM0_NCH(param0) == uint32_t(build.nch & 0xFF) &&
                     NPA_TFM_PARAM0_CPS(param0) == uint32_t(build.cps) &&
                     NPA_TFM_PARAM0_ADC_W(param0) == uint32_t(build.adc_w),
                 "PARAM0 reads " + hex(param0, 8) + ", not the build's parameters");
    checks.check((1u << NPA_TFM_PARAM1_LOG2_DEPTH(param1)) == uint32_t(build.depth) &&
                     (1u << NPA_TFM_PARAM1_LOG2_NPIX(param1)) == uint32_t(build.npix_max),
                 "PARAM1 reads " + hex(param1, 8) + ", not the build's parameters");
    checks.check(NPA_TFM_PARAM2_H(param2) == uint32_t(kHilbertDelay) && NPA_TFM_PARAM2_T_SETUP(param2) == uint32_t(kTSetup),
                 "PARAM2 reads " + hex(param2, 8) + ", not H and T_SETUP");
    for (const auto& [addr, data] : writes) {
      const int resp = bench.write(addr, data);
      model.write(addr, data);
      checks.check(resp == 0, "write of " + hex(data, 8) + " to " + hex(addr, 3) + " answered " +
                                  std::to_string(resp));
    }
    for (int i = 0; i < 4; i++) bench.tick();
    checks.check((bench.read(NPA_TFM_ERR) & NPA_TFM_ERR_COMMIT_REFUSED) == 0, "the commit was refused");
    bench.write(NPA_TFM_IRQ_STATUS, kIrqAll);
    model.write(NPA_TFM_IRQ_STATUS, kIrqAll);
    for (int i = 0; i < 4; i++) bench.tick();
    checks.check(!bench.irq(), "irq_o stays high after IRQ_STATUS was cleared");

    const uint64_t budget = uint64_t(frame.tx_count) * shot_period * 4 + frame.stall + 200000;
    for (int f = 0; f < frame.frames; f++) {
      bench.write(NPA_TFM_CMD, NPA_TFM_CMD_ARM);
      model.write(NPA_TFM_CMD, NPA_TFM_CMD_ARM);
      const uint64_t limit = bench.cycle() + budget;
      while (bench.cycle() < limit && bench.frames_ended() <= uint64_t(f)) {
        bench.tick();
        while (model.pop(&beat)) model_beats.push_back(beat);
      }
      if (bench.frames_ended() <= uint64_t(f)) {
        checks.fail("frame " + std::to_string(f) + " did not end within " + std::to_string(budget) + " cycles");
        break;
      }
      for (int i = 0; i < 16; i++) bench.tick();
      checks.check(bench.irq(), "irq_o is low 16 cycles after the frame's last beat, with FRAME_END enabled");
      bench.write(NPA_TFM_IRQ_STATUS, kIrqAll);
      model.write(NPA_TFM_IRQ_STATUS, kIrqAll);
    }
    // Nothing more may leave once the frames are done.
    const size_t settled = bench.beats().size();
    for (int i = 0; i < 4 * int(shot_period) && i < 100000; i++) bench.tick();
    checks.check(bench.beats().size() == settled, "beats left the stream after the last frame");
    while (model.pop(&beat)) model_beats.push_back(beat);
    design_beats = bench.beats();
    std::cout << "Longest wait of an offered beat: " << bench.longest_wait() << " cycles\n";
    for (const std::string& fault : bench.faults()) checks.fail(fault);
    if (bench.faults().empty()) checks.pass();
  }

  for (const std::string& problem : model.problems()) checks.fail("model: " + problem);
  check_fires(recorder, frame, checks);
  const std::vector<Beat>& engine = options.model_only ? model_beats : design_beats;
  const std::vector<std::vector<Beat>> engine_frames = split_frames(engine);
  check_frames(engine_frames, frame, recorder, checks, options.model_only ? "model" : "design");
  if (!options.model_only) compare_streams(design_beats, model_beats, frame, checks);

  // Figures from the references on the dumped run.
  const std::string dir = options.dump.empty() ? "build/tfm_sim/" + scene.name : options.dump;
  make_dirs(dir);
  dump_images(dir, "engine", engine_frames);
  if (!options.model_only) dump_images(dir, "model", split_frames(model_beats));
  dump_run(dir, scene, build, frame, synth, recorder, options.model_only ? "model" : "design", engine_frames.size());
  std::cout << std::flush;
  const std::string reference = quote(options.python) + " " + quote(root + "/dv/tfm/scipy/npa_tfm_ref.py") + " " +
                                quote(dir);
  const int status = std::system(reference.c_str());
  checks.check(status == 0, "the reference figures failed or missed a target");

  std::cout << checks.passed() << " passed, " << checks.failed() << " failed\n";
  return checks.failed() == 0 ? 0 : 1;
}

}  // namespace npa_tfm_sim

int main(int argc, char** argv) {
  const npa_tfm_sim::Options options = npa_tfm_sim::parse_options(argc, argv);
  try {
    return npa_tfm_sim::run(options);
  } catch (const std::exception& error) {
    std::cout << "npa_tfm_sim: " << error.what() << "\n";
    return 1;
  }
}
