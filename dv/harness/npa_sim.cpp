#include <sys/stat.h>
#include <unistd.h>

#include <algorithm>
#include <cerrno>
#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <map>
#include <set>
#include <sstream>
#include <stdexcept>
#include <string>
#include <vector>

#include "bench.h"
#include "das_reference.h"
#include "echo.h"
#include "law_table.h"
#include "npa_regs.h"
#include "scene.h"

#ifndef NPA_NCH
#define NPA_NCH 64
#endif
#ifndef NPA_PARAM2
#define NPA_PARAM2 0x00Cu
#endif
#ifndef NPA_FIT_SPAN
#define NPA_FIT_SPAN 0x11Cu
#endif
#ifndef NPA_CPS
#define NPA_CPS 4
#endif
#ifndef NPA_NBEAM
#define NPA_NBEAM 4
#endif
#ifndef NPA_ADC_W
#define NPA_ADC_W 12
#endif
#ifndef NPA_DLY_DEPTH
#define NPA_DLY_DEPTH 1024
#endif
#ifndef NPA_NLAW
#define NPA_NLAW 256
#endif

namespace npa_sim {
namespace {

constexpr double kClockHz = 384e6;
constexpr double kRfTargetDb = -66.0;
constexpr double kTofTarget = 0.95;
constexpr double kTofLimit = 1.0 / 8.0;
constexpr double kFullScale = 32768.0;  // 16-bit sample scale
constexpr int kBeamFraction = 64;       // beam samples carry six fraction bits

struct Options {
  std::string scene;
  std::string law_set;
  std::string dump;
  std::string law_file;
  std::string law_cache;
  std::string laws_script;
  std::string python = "python3";
  uint64_t seed = 0;
  bool seed_given = false;
  bool model_only = false;
  bool normalize = true;
  uint64_t budget = 0;
};

// The project root is NPA_ROOT when set, otherwise the folder two levels above
// the binary (build/CONFIG/npa_sim), otherwise the working folder.
std::string root_dir() {
  if (const char* root = std::getenv("NPA_ROOT")) return root;
  char path[4096];
  const ssize_t size = readlink("/proc/self/exe", path, sizeof path - 1);
  if (size > 0) {
    path[size] = 0;
    std::string root = path;
    for (int level = 0; level < 3; level++) root = root.substr(0, root.find_last_of('/'));
    if (access((root + "/model/laws.py").c_str(), R_OK) == 0) return root;
  }
  return ".";
}

[[noreturn]] void usage(const char* message) {
  std::fprintf(stderr, "npa_sim: %s\n", message);
  std::fprintf(stderr,
               "usage: npa_sim --scene NAME|FILE [--laws SET] [--seed N] [--dump DIR] [--model-only]\n"
               "               [--no-normalize] [--law-file FILE] [--law-cache DIR] [--laws-script FILE]\n"
               "               [--python EXE]\n"
               "               [--budget CYCLES]\n");
  std::exit(2);
}

Options parse_options(int argc, char** argv) {
  Options options;
  for (int i = 1; i < argc; i++) {
    const std::string key = argv[i];
    auto value = [&]() -> std::string {
      if (i + 1 >= argc) usage(("missing value for " + key).c_str());
      return argv[++i];
    };
    if (key == "--scene") {
      options.scene = value();
    } else if (key == "--laws") {
      options.law_set = value();
    } else if (key == "--seed") {
      options.seed = std::strtoull(value().c_str(), nullptr, 0);
      options.seed_given = true;
    } else if (key == "--dump") {
      options.dump = value();
    } else if (key == "--law-file") {
      options.law_file = value();
    } else if (key == "--law-cache") {
      options.law_cache = value();
    } else if (key == "--laws-script") {
      options.laws_script = value();
    } else if (key == "--python") {
      options.python = value();
    } else if (key == "--budget") {
      options.budget = std::strtoull(value().c_str(), nullptr, 0);
    } else if (key == "--model-only") {
      options.model_only = true;
    } else if (key == "--no-normalize") {
      options.normalize = false;
    } else if (key == "--help" || key == "-h") {
      usage("help");
    } else {
      usage(("unknown option " + key).c_str());
    }
  }
  if (options.scene.empty()) usage("--scene is required");
  if (options.laws_script.empty()) options.laws_script = root_dir() + "/model/laws.py";
  return options;
}

std::string scene_path(const std::string& name) {
  if (name.find('/') != std::string::npos || access(name.c_str(), R_OK) == 0) return name;
  return root_dir() + "/dv/tests/cases/" + name + ".scene";
}

std::string quote(const std::string& text) {
  std::string quoted = "'";
  for (char c : text) quoted += c == '\'' ? std::string("'\\''") : std::string(1, c);
  return quoted + "'";
}

std::string format(const char* pattern, double value) {
  char text[64];
  std::snprintf(text, sizeof text, pattern, value);
  return text;
}

// FILTER SETTINGS
// Windowed-sinc band-pass of 64 even-symmetric taps, unity gain at the band centre.
std::vector<int> bandpass_taps(double low_mhz, double high_mhz, double sample_rate) {
  const double low = low_mhz * 1e6 / sample_rate;
  const double high = std::min(high_mhz * 1e6 / sample_rate, 0.5);
  std::vector<double> taps(64);
  auto sinc = [](double x) { return x == 0 ? 1.0 : std::sin(M_PI * x) / (M_PI * x); };
  for (int k = 0; k < 64; k++) {
    const double t = k - 31.5;
    const double window = 0.54 - 0.46 * std::cos(2.0 * M_PI * k / 63.0);
    taps[k] = (2 * high * sinc(2 * high * t) - 2 * low * sinc(2 * low * t)) * window;
  }
  const double centre = 0.5 * (low + high);
  double re = 0.0;
  double im = 0.0;
  for (int k = 0; k < 64; k++) {
    re += taps[k] * std::cos(2 * M_PI * centre * k);
    im -= taps[k] * std::sin(2 * M_PI * centre * k);
  }
  const double gain = std::hypot(re, im);
  std::vector<int> codes(32);
  for (int j = 0; j < 32; j++) {
    codes[j] = static_cast<int>(std::lround(std::clamp(taps[j] / gain * 32768.0, -32768.0, 32767.0)));
  }
  return codes;
}

// LAWS
void make_directory(const std::string& path) {
  if (path.empty()) return;
  if (mkdir(path.c_str(), 0775) != 0 && errno != EEXIST) throw std::runtime_error("cannot make " + path);
}

bool read_whole(const std::string& path, std::string* text) {
  std::ifstream in(path, std::ios::binary);
  if (!in) return false;
  std::ostringstream buffer;
  buffer << in.rdbuf();
  *text = buffer.str();
  return true;
}

bool write_whole(const std::string& path, const std::string& text) {
  std::ofstream out(path, std::ios::binary | std::ios::trunc);
  out << text;
  return static_cast<bool>(out.flush());
}

// FNV-1a, so that a cache key stays the same across compilers and runs.
uint64_t text_hash(const std::string& text) {
  uint64_t hash = 0xCBF29CE484222325ull;
  for (unsigned char c : text) hash = (hash ^ c) * 0x100000001B3ull;
  return hash;
}

LawTable make_laws(const Scene& scene, const Options& options, const BuildConfig& build, double sample_rate,
                   double lag, double fir_excess, std::string* law_path) {
  if (!options.law_file.empty()) {
    *law_path = options.law_file;
  } else {
    if (!options.dump.empty()) {
      *law_path = options.dump + "/laws.txt";
    } else {
      char name[] = "/tmp/npa_sim_laws_XXXXXX";
      const int handle = mkstemp(name);
      if (handle < 0) throw std::runtime_error("cannot make a temporary law file");
      close(handle);
      *law_path = name;
    }
    const std::string set_name = options.law_set.empty() ? scene.laws : options.law_set;
    auto found = scene.law_sets.find(set_name);
    if (found == scene.law_sets.end()) throw std::runtime_error("scene " + scene.name + " has no law set " + set_name);
    std::ostringstream command;
    command << quote(options.python) << " " << quote(options.laws_script);
    command << " --elements " << (scene.elements > 0 ? scene.elements : build.nch) << " --channels " << build.nch;
    command << " --pitch " << scene.pitch << " --velocity " << scene.velocity;
    command << " --fs " << format("%.1f", sample_rate) << " --cps " << build.cps;
    command << " --dly-depth " << build.dly_depth;
    command << " --probe-delay " << format("%.6f", lag) << " --fir-delay " << format("%.3f", fir_excess);
    if (scene.start_delay >= 0 && scene.record_length > 0) {
      command << " --start-delay " << scene.start_delay << " --rec-len " << scene.record_length;
    } else {
      command << " --range " << scene.range_near << ":" << scene.range_far;
    }
    if (!options.normalize) command << " --no-normalize";
    command << " " << found->second;

    // A cached table is keyed by the whole command and the script's text, so an
    // edit of laws.py or of any argument makes a new entry.
    std::string cached;
    if (!options.law_cache.empty()) {
      std::string script;
      if (!read_whole(options.laws_script, &script)) throw std::runtime_error("cannot read " + options.laws_script);
      char key[32];
      std::snprintf(key, sizeof key, "%016" PRIx64, text_hash(command.str() + "\n" + script));
      make_directory(options.law_cache);
      cached = options.law_cache + "/" + key + ".txt";
    }
    std::string text;
    if (!cached.empty() && read_whole(cached, &text)) {
      std::printf("laws: %s (cached in %s)\n", command.str().c_str(), cached.c_str());
      if (!write_whole(*law_path, text)) throw std::runtime_error("cannot write " + *law_path);
    } else {
      command << " --out " << quote(*law_path);
      std::printf("laws: %s\n", command.str().c_str());
      std::fflush(stdout);
      const int status = std::system(command.str().c_str());
      if (status != 0) throw std::runtime_error("model/laws.py failed");
      // Written under a temporary name and renamed, so that a scene running
      // beside this one never reads half a table.
      if (!cached.empty() && read_whole(*law_path, &text)) {
        const std::string partial = cached + "." + std::to_string(getpid());
        if (write_whole(partial, text)) std::rename(partial.c_str(), cached.c_str());
      }
    }
  }
  LawTable table = load_law_table(*law_path, build.nch);
  for (const Law& law : table.laws) {
    if (law.number < 0 || law.number >= build.nlaw) {
      throw std::runtime_error("law " + std::to_string(law.number) + " lies outside the NLAW of the build");
    }
  }
  if (table.cps != build.cps) throw std::runtime_error("law table was made for another CLK_PER_SAMPLE");
  return table;
}

// SHOT PLAN
struct Target {
  int reflector = 0;
  int law = -1;
  int entry = -1;
  int beam = -1;
  double expected = 0.0;  // record sample
  double offset_mm = 0.0;
  bool budgeted = false;
  TofBudget budget;  // against the geometric round trip
};

int bank_base(int law, int nlaw) { return law & (nlaw / 2); }

// The law whose axis passes closest to the reflector, and among laws on one
// axis the one focused nearest to it.
int nearest_law(const LawTable& table, const Reflector& reflector, const std::set<int>& taken, double* offset) {
  int best = -1;
  double best_cost = 1e30;
  *offset = 0.0;
  for (const Law& law : table.laws) {
    if (taken.count(law.number)) continue;
    const double angle = law.angle * M_PI / 180.0;
    const double along = (reflector.x - law.origin) * std::sin(angle) + reflector.z * std::cos(angle);
    if (along <= 0) continue;
    const double across = std::fabs((reflector.x - law.origin) * std::cos(angle) - reflector.z * std::sin(angle));
    const double cost = 1000.0 * std::round(across * 1000.0) + (law.focus > 0 ? std::fabs(law.focus - along) : 0.0);
    if (cost < best_cost) {
      best_cost = cost;
      best = law.number;
      *offset = across;
    }
  }
  return best;
}

std::vector<SequenceEntry> plan_entries(const LawTable& table, const BuildConfig& build, const std::vector<int>& aimed,
                                        bool all) {
  const int half = build.nlaw / 2;
  std::set<int> present;
  for (const Law& law : table.laws) present.insert(law.number);
  std::vector<int> wanted = all ? std::vector<int>(present.begin(), present.end()) : aimed;
  std::sort(wanted.begin(), wanted.end());
  wanted.erase(std::unique(wanted.begin(), wanted.end()), wanted.end());

  // Every aimed law gets a shot of its own and is also its transmit law, so a
  // reflector at the law's focus sees the transmit focus it was placed for.
  std::set<int> covered;
  std::vector<SequenceEntry> entries;
  for (int law : wanted) {
    if (all && covered.count(law)) continue;
    const int base = bank_base(law, build.nlaw);
    int low = base;
    int high = base + half - build.nbeam;
    int table_low = 1 << 30;
    int table_high = -1;
    for (int number : present) {
      if (bank_base(number, build.nlaw) != base) continue;
      table_low = std::min(table_low, number);
      table_high = std::max(table_high, number);
    }
    if (table_high - table_low + 1 >= build.nbeam) {
      low = std::max(low, table_low);
      high = std::min(high, table_high - build.nbeam + 1);
    }
    const int first = all ? std::clamp(law, low, high) : std::clamp(law - (build.nbeam - 1) / 2, low, high);
    SequenceEntry entry;
    entry.rx_first = first;
    for (int b = 0; b < build.nbeam; b++) {
      const int rx = base | ((first + b) % half);
      entry.rx_laws.push_back(rx);
      covered.insert(rx);
    }
    // In a full sweep the transmit law is the table law nearest the middle beam, in the same bank.
    const double middle = first + (build.nbeam - 1) / 2.0;
    int tx = all ? -1 : law;
    for (int number : present) {
      if (!all || bank_base(number, build.nlaw) != base) continue;
      if (tx < 0 || std::fabs(number - middle) < std::fabs(tx - middle)) tx = number;
    }
    entry.tx_law = tx;
    const Law* tx_law = table.find(tx);
    for (uint32_t word : tx_law->txap) entry.firing += (word >> 12) & 1;
    entries.push_back(entry);
  }
  return entries;
}

uint32_t threshold_code(double db) {
  return static_cast<uint32_t>(std::clamp(std::lround(kFullScale * std::pow(10.0, db / 20.0)), 0L, 65535L));
}

// OUTPUT FILES
const char* kind_name(ReflectorKind kind) {
  switch (kind) {
    case ReflectorKind::kPoint:
      return "point";
    case ReflectorKind::kHole:
      return "sdh";
    default:
      return "backwall";
  }
}

Checks run_level(const Options& options, const Scene& scene, const BuildConfig& build, const LawTable& table,
                 double sample_rate, double fir_excess, uint64_t seed, double level, const std::string& dump) {
  EchoSynth synth(scene, build.nch, build.cps, build.adc_w, sample_rate, seed);
  const bool bandpass = fir_excess > 0;
  const int roll = npa::roll(build.cps);
  const int start = scene.start_delay >= 0 ? scene.start_delay : table.start_delay;
  const int length = scene.record_length > 0 ? scene.record_length : table.record_length;
  if (start < npa::start_min(build.cps) || length < npa::kRecLenMin || length > npa::kRecLenMax) {
    throw std::runtime_error("start delay or record length outside the register range");
  }

  // REFLECTORS AND SHOTS
  std::vector<Target> targets;
  std::set<int> taken;
  for (size_t r = 0; r < scene.reflectors.size(); r++) {
    const Reflector& reflector = scene.reflectors[r];
    Target target;
    target.reflector = static_cast<int>(r);
    if (reflector.kind == ReflectorKind::kBackwall) {
      Reflector below = reflector;
      below.x = 0.0;
      target.law = nearest_law(table, below, taken, &target.offset_mm);
    } else {
      target.law = nearest_law(table, reflector, taken, &target.offset_mm);
    }
    if (target.law < 0) throw std::runtime_error("no free law looks at reflector " + std::to_string(r + 1));
    taken.insert(target.law);
    targets.push_back(target);
  }
  std::vector<int> aimed;
  for (const Target& target : targets) aimed.push_back(target.law);
  if (aimed.empty() && !scene.all_shots) throw std::runtime_error("shots = reflectors with no reflectors");
  const std::vector<SequenceEntry> entries = plan_entries(table, build, aimed, scene.all_shots);
  if (static_cast<int>(entries.size()) > build.nlaw) throw std::runtime_error("more entries than the sequence table");

  // The reference counts record samples in the lanes' own frame, which the
  // time offset of the table and a band-pass FIR's half sample move.
  const DasReference reference(synth, table, start, roll);
  const double time_shift = table.time_offset - start + (fir_excess - table.fir_delay);
  const double frame_shift = time_shift - (table.delay_offset - start);
  for (Target& target : targets) {
    // The entry that transmits on the reflector's own law, else the first that receives on it.
    for (int pass = 0; pass < 2 && target.entry < 0; pass++) {
      for (size_t e = 0; e < entries.size() && target.entry < 0; e++) {
        if (pass == 0 && entries[e].tx_law != target.law) continue;
        for (int b = 0; b < build.nbeam; b++) {
          if (entries[e].rx_laws[b] == target.law) {
            target.entry = static_cast<int>(e);
            target.beam = b;
            break;
          }
        }
      }
    }
    const Reflector& reflector = scene.reflectors[target.reflector];
    const Law* rx = table.find(target.law);
    const Law* tx = table.find(entries[target.entry].tx_law);
    if (reflector.kind == ReflectorKind::kBackwall) {
      // Normal incidence only: the transmit wave at the origin plus the wall and back.
      target.expected = tx->t0 + 2.0 * reflector.z / synth.sample_mm() + time_shift;
    } else {
      target.expected = reference.geometric(reflector, *tx, *rx) + frame_shift;
    }
  }

  // A reflector whose gate would leave the record cannot be measured, so the
  // scene does not fit this build.
  for (const Target& target : targets) {
    const Reflector& reflector = scene.reflectors[target.reflector];
    const double width = reflector.gate_width > 0 ? reflector.gate_width : scene.gate_width;
    if (reflector.kind != ReflectorKind::kBackwall &&
        (target.expected < width / 2 || target.expected > length - 1 - width / 2)) {
      throw std::runtime_error("reflector " + (reflector.label.empty() ? std::to_string(target.reflector + 1)
                                                                       : reflector.label) +
                               " at record sample " + format("%.0f", target.expected) +
                               " lies outside the record of " + std::to_string(length) + " samples");
    }
  }

  // LAW WORDS
  std::set<int> written;
  for (const SequenceEntry& entry : entries) {
    written.insert(entry.tx_law);
    for (int law : entry.rx_laws) written.insert(law);
  }
  std::map<int, std::array<uint32_t, 8>> gate_words;
  for (int law : written) {
    std::array<uint32_t, 8> words{};
    for (int g = 0; g < 4; g++) {
      const GateSpec& spec = scene.gates[g];
      if (!spec.enable) continue;
      int gate_start = spec.start;
      int gate_length = spec.length;
      double threshold = spec.threshold_db;
      if (g == 0 && spec.automatic) {
        gate_start = 0;
        gate_length = length;
        threshold = scene.gate_threshold_db;
        for (const Target& target : targets) {
          if (target.law != law) continue;
          const Reflector& reflector = scene.reflectors[target.reflector];
          const double width = reflector.gate_width > 0 ? reflector.gate_width : scene.gate_width;
          gate_start = std::max(0, static_cast<int>(std::lround(target.expected - width / 2)));
          gate_length = static_cast<int>(std::lround(width));
          if (reflector.gate_threshold <= 0) threshold = reflector.gate_threshold;
        }
      }
      words[2 * g] = uint32_t(gate_start & 0xFFFF) | uint32_t(gate_length & 0xFFFF) << 16;
      words[2 * g + 1] = threshold_code(threshold) | 1u << 16 | uint32_t(spec.follow && g > 0) << 17;
    }
    gate_words[law] = words;
  }

  Checks checks;
  Bench bench(build, options.model_only, seed, scene.ready_record, scene.ready_gate, &synth, &checks);
  bench.set_sequence(entries);
  bench.reset();

  // IDENTITY
  const uint32_t id = bench.read(NPA_ID, true);
  checks.check(id == NPA_ID_VALUE, "ID register reads wrong");
  const uint32_t param0 = bench.read(NPA_PARAM0, true);
  const uint32_t param1 = bench.read(NPA_PARAM1, true);
  const uint32_t want0 = uint32_t(build.nch & 0xFF) | uint32_t(build.cps) << 8 | uint32_t(build.nbeam) << 12 |
                         uint32_t(build.adc_w) << 16;
  const uint32_t want1 = uint32_t(build.dly_depth) | uint32_t(build.nlaw) << 16;
  checks.check(param0 == want0 && param1 == want1, "PARAM0 or PARAM1 does not describe the build");
  const uint32_t param2 = bench.read(NPA_PARAM2, true);
  const uint32_t want2 = uint32_t(roll) | uint32_t(npa::hil_coefs(build.cps)) << 8;
  checks.check(param2 == want2, "PARAM2 does not give the roll and Hilbert length of the build");

  // LAW MEMORY, AS FIRMWARE WRITES IT
  int refused = 0;
  auto put = [&](uint32_t addr, uint32_t data) {
    if (bench.write(addr, data) != 0) refused++;
  };
  for (int number : written) {
    const Law* law = table.find(number);
    for (int k = 0; k < kKnots; k++) {
      for (int i = 0; i < build.nch; i++) {
        const uint64_t word = law ? law->knots[i][k] : 0;
        put(NPA_LAW_KNOT(number, k, i), static_cast<uint32_t>(word));
        put(NPA_LAW_KNOT(number, k, i) + 4, static_cast<uint32_t>(word >> 32));
      }
    }
    for (int i = 0; i < build.nch; i++) put(NPA_LAW_TXAP(number, i), law ? law->txap[i] : 0);
    for (int w = 0; w < kLawHeaderWords; w++) put(NPA_LAW_HDR(number, w), law ? law->header[w] : 0);
    for (int w = 0; w < 8; w++) put(NPA_LAW_HDR(number, 8 + w), gate_words[number][w]);
    if (bench.failed_out()) break;
  }
  for (size_t e = 0; e < entries.size(); e++) {
    put(NPA_SEQ(0, e), NPA_SEQ_ENTRY(entries[e].tx_law, entries[e].rx_first));
  }
  checks.check(refused == 0, std::to_string(refused) + " law or sequence writes were refused");
  bool bank_a = false;
  bool bank_b = false;
  for (int number : written) (number & (build.nlaw / 2) ? bank_b : bank_a) = true;
  put(NPA_SWEEP_NEXT, NPA_SWEEP(0, bank_a, bank_b, entries.size()));
  put(NPA_CMD, NPA_CMD_SWAP);
  checks.check(bench.poll_clear(NPA_STATUS, NPA_STATUS_SWAP_PENDING, 2000), "swap never applied");
  bench.model().sync();
  bench.read(NPA_SWEEP_ACTIVE, true);

  // SETTINGS
  put(NPA_START_DELAY, start);
  put(NPA_REC_LEN, length);
  put(NPA_DECIM, scene.decimation);
  put(NPA_MODE, scene.envelope ? 1 : 0);
  put(NPA_DC_SHIFT, scene.dc_shift);
  if (scene.norm_shift >= 0) put(NPA_NORM_SHIFT, scene.norm_shift);
  // At CLK_PER_SAMPLE 2 and 3 firmware sets a fit span of 8 unless the scene names one.
  const int fit_span_log2 = scene.fit_span_log2 >= 0 ? scene.fit_span_log2 : build.cps <= 3 ? 3 : -1;
  if (fit_span_log2 >= 0) put(NPA_FIT_SPAN, fit_span_log2);
  put(NPA_PULSE_WIDTH, scene.pulse_width);
  if (bandpass) {
    const std::vector<int> taps = bandpass_taps(scene.fir_low, scene.fir_high, sample_rate);
    for (int j = 0; j < 32; j++) {
      put(NPA_FIR_A(j), static_cast<uint32_t>(taps[j]) & 0xFFFF);
      put(NPA_FIR_B(j), 0);
    }
  }
  if (scene.tcg_ramp_db != 0.0) {
    // Sixteen points along the record follow an exponential ramp in dB.
    std::vector<int> position(17);
    std::vector<double> gain(17);
    for (int j = 0; j <= 16; j++) {
      position[j] = j * length / 16;
      gain[j] = std::min(65535.0, 256.0 * std::pow(10.0, scene.tcg_ramp_db * position[j] / length / 20.0));
    }
    for (int j = 0; j < 16; j++) {
      const uint32_t code = static_cast<uint32_t>(std::lround(gain[j]));
      const double slope = (gain[j + 1] - gain[j]) * 65536.0 / std::max(1, position[j + 1] - position[j]);
      put(NPA_TCG_POS(j), uint32_t(position[j]) | code << 16);
      put(NPA_TCG_SLOPE(j), static_cast<uint32_t>(static_cast<int32_t>(std::lround(slope))));
    }
  }
  put(NPA_CMD, NPA_CMD_COMMIT);
  checks.check(bench.poll_clear(NPA_STATUS, NPA_STATUS_COMMIT_PENDING, 4000), "commit never applied");
  bench.model().sync();
  bench.read(NPA_START_DELAY, true);
  bench.read(NPA_REC_LEN, true);
  const uint64_t setup_cycles = bench.cycle();

  // ACQUISITION
  const uint32_t shortest = npa::kTSetup + build.nbeam +
                            uint32_t(start + length + roll + npa::kDMin) * uint32_t(build.cps);
  const uint32_t period = shortest + 16;
  bench.start_strobes();
  for (int i = 0; i < 64 * build.cps; i++) bench.tick();
  put(NPA_CTRL, NPA_CTRL_SINGLE | NPA_CTRL_TRIG_OUT_EN);
  put(NPA_PRF_PERIOD, period);
  bench.set_prf(period);
  put(NPA_IRQ_ENABLE, NPA_IRQ_SWEEP_END);
  const size_t results_per_sweep = entries.size() * build.nbeam;
  const uint64_t sweep_budget =
      options.budget ? options.budget : uint64_t(entries.size() + 4) * period + 20000 + 64ull * length;
  bool timed_out = false;
  for (int sweep = 0; sweep < scene.sweeps && !bench.failed_out(); sweep++) {
    put(NPA_CMD, NPA_CMD_ARM);
    bench.arm_emulation(true);
    const uint64_t begin = bench.cycle();
    const size_t wanted = results_per_sweep * (sweep + 1);
    while (!(bench.gate_results().size() >= wanted && bench.streams_idle() && (bench.irq() || options.model_only))) {
      bench.tick();
      if (bench.failed_out()) break;
      if (bench.cycle() - begin > sweep_budget) {
        timed_out = true;
        break;
      }
    }
    if (timed_out) {
      char text[160];
      std::snprintf(text, sizeof text,
                    "sweep %d did not finish in %" PRIu64 " cycles: %zu of %zu gate results, irq %d, shots %zu",
                    sweep, sweep_budget, bench.gate_results().size(), wanted, bench.irq(), bench.shots().size());
      checks.fail(text);
      break;
    }
    checks.pass();
    bench.arm_emulation(false);
    put(NPA_IRQ_STATUS, NPA_IRQ_SWEEP_END);
  }
  for (int i = 0; i < 1000; i++) bench.tick();
  bench.finish();

  // FINAL STATE
  checks.check(bench.shots().size() == entries.size() * scene.sweeps,
               "fired " + std::to_string(bench.shots().size()) + " shots, expected " +
                   std::to_string(entries.size() * scene.sweeps));
  const uint32_t final_registers[] = {NPA_STATUS,        NPA_ERR,       NPA_IRQ_STATUS, NPA_CNT_OVERRUN,
                                      NPA_CNT_TRUNC,     NPA_CNT_LOST,  NPA_CNT_GATE_DROP, NPA_CNT_SHOTS,
                                      NPA_CNT_SWEEPS,    NPA_CNT_SKIPPED, NPA_OVR_CH(0), NPA_OVR_CH(1),
                                      NPA_OVR_CH(2),     NPA_OVR_CH(3)};
  for (uint32_t addr : final_registers) bench.read(addr, true);
  const uint32_t err = bench.read(NPA_ERR, false);
  checks.check((err & (NPA_ERR_CLAMP | NPA_ERR_TX_CUT | NPA_ERR_STROBE | NPA_ERR_WDOG)) == 0,
               "ERR shows a clamp, cut pulse, strobe or watchdog fault in a clean scene: " + std::to_string(err));
  checks.check(bench.read(NPA_CNT_OVERRUN, false) == 0, "triggers were lost at a period above the shortest");

  // FIGURES
  FILE* rf_file = dump.empty() ? nullptr : std::fopen((dump + "/rf_error.csv").c_str(), "w");
  FILE* tof_file = dump.empty() ? nullptr : std::fopen((dump + "/tof.csv").c_str(), "w");
  FILE* rec_file = dump.empty() ? nullptr : std::fopen((dump + "/records.csv").c_str(), "w");
  FILE* gate_file = dump.empty() ? nullptr : std::fopen((dump + "/gates.csv").c_str(), "w");
  FILE* beam_file = dump.empty() ? nullptr : std::fopen((dump + "/beams.csv").c_str(), "w");
  if (!dump.empty() && !(rf_file && tof_file && rec_file && gate_file && beam_file)) {
    throw std::runtime_error("cannot write into " + dump);
  }
  if (rf_file) std::fprintf(rf_file, "shot,beam,law,error_db,source\n");
  if (rec_file) std::fprintf(rec_file, "shot,beam,law,entry,index,value\n");
  if (beam_file) std::fprintf(beam_file, "shot,beam,law,n,fixed,exact\n");
  if (gate_file) {
    std::fprintf(gate_file, "shot,beam,law,entry,flags,gate,open,crossed,fit_valid,amplitude,position16,crossing16,peak_index\n");
  }

  const bool identity = !scene.envelope && scene.decimation == 1 && !bandpass && scene.tcg_ramp_db == 0.0;
  const char* source = identity && !options.model_only ? "design record" : "model beam";
  double worst_db = -400.0;
  int rf_figures = 0;
  bool saturated = false;
  std::printf("RF error of each beam against the double-precision beam (%s):\n", source);
  for (const Record& record : bench.records()) {
    if (record.shot < 0 || record.shot >= static_cast<int>(bench.shots().size())) continue;
    const Shot& shot = bench.shots()[record.shot];
    const npa::BeamTrace* trace = bench.model().beam_trace(shot.serial, record.beam);
    const int law = static_cast<int>(record.user & 0xFF);
    if (rec_file) {
      for (size_t k = 0; k < record.samples.size(); k++) {
        std::fprintf(rec_file, "%d,%d,%d,%d,%zu,%d\n", record.shot, record.beam, law, shot.entry, k,
                     static_cast<int16_t>(record.samples[k]));
      }
    }
    if (!trace || static_cast<int>(trace->exact.size()) < length + 2 * roll) {
      checks.fail("no double-precision beam for shot " + std::to_string(record.shot) + " beam " +
                  std::to_string(record.beam));
      continue;
    }
    if (beam_file) {
      for (size_t k = 0; k < trace->exact.size(); k++) {
        std::fprintf(beam_file, "%d,%d,%d,%d,%d,%.4f\n", record.shot, record.beam, law, int(k) - roll,
                     trace->fixed[k], trace->exact[k]);
      }
    }
    // Under the NORM bit the chain, and so the record, carries x, the weighted
    // mean of the lanes, which the double-precision beam gives through W.
    const bool normalized = trace->normalize;
    if (normalized && (trace->input.size() < trace->exact.size() || trace->wsum.size() < trace->exact.size())) {
      checks.fail("no weight sum or chain input for shot " + std::to_string(record.shot) + " beam " +
                  std::to_string(record.beam));
      continue;
    }
    double squares = 0.0;
    for (int n = 0; n < length; n++) {
      double exact = trace->exact[n + roll];
      double fixed = trace->fixed[n + roll];
      if (normalized) {
        const uint32_t weight = trace->wsum[n + roll];
        exact = weight ? std::ldexp(exact, 10 + trace->norm_shift) / weight : 0.0;
        fixed = trace->input[n + roll];
      }
      if (std::fabs(exact) >= (1 << 21)) saturated = true;
      if (identity && !options.model_only) {
        fixed = n < static_cast<int>(record.samples.size()) ? double(static_cast<int16_t>(record.samples[n])) * kBeamFraction
                                                            : 0.0;
      }
      squares += (fixed - exact) * (fixed - exact);
    }
    const double rms = std::sqrt(squares / length) / kBeamFraction;
    const double db = rms > 0 ? 20.0 * std::log10(rms / kFullScale) : -400.0;
    worst_db = std::max(worst_db, db);
    rf_figures++;
    std::printf("  shot %d beam %d law %3d: %7.1f dB\n", record.shot, record.beam, law, db);
    if (rf_file) std::fprintf(rf_file, "%d,%d,%d,%.2f,%s\n", record.shot, record.beam, law, db, source);
  }
  checks.check(!saturated, "a double-precision beam reaches the 22-bit limit, so the scene is too loud");
  if (rf_figures == 0) {
    checks.fail("RF error figure missing: no record was compared");
  } else {
    const bool good = worst_db <= kRfTargetDb;
    std::printf("RF error: worst %.1f dB below full scale RMS over %d beams, target %.0f dB: %s\n", -worst_db,
                rf_figures, -kRfTargetDb, good ? "PASS" : "FAIL");
    checks.check(good, "RF error misses the 66 dB target");
  }

  // Gate results by beam and shot.
  std::map<std::pair<int, int>, const GateResult*> results;
  for (const GateResult& result : bench.gate_results()) {
    results[{result.beam, result.shot}] = &result;
    if (gate_file && result.shot >= 0 && result.shot < static_cast<int>(bench.shots().size())) {
      const uint64_t head = result.data[0];
      for (int g = 0; g < 4; g++) {
        const uint64_t word = result.data[1 + g];
        std::fprintf(gate_file, "%d,%d,%d,%d,%d,%c,%d,%d,%d,%d,%d,%d,%d\n", result.shot, result.beam,
                     int(head & 0xFF), int((head >> 16) & 0xFFFF), int((head >> 32) & 0xF), 'A' + g,
                     int((word >> 56) & 1), int((word >> 57) & 1), int((word >> 58) & 1), int(word & 0xFFFF),
                     int((word >> 16) & 0xFFFFF), int((word >> 36) & 0xFFFFF),
                     int((result.data[5] >> (16 * g)) & 0xFFFF));
      }
    }
  }

  // TIME-OF-FLIGHT BUDGET
  // Each column is an error against the geometric round trip: the exact
  // delay-and-sum reference, the same with the law's knots, then with 1/16-sample
  // delays and the cubic interpolator, and the model's gate A (equal to the design's).
  for (Target& target : targets) {
    const Reflector& reflector = scene.reflectors[target.reflector];
    if (reflector.kind == ReflectorKind::kBackwall) continue;
    target.budget = reference.measure(reflector, *table.find(entries[target.entry].tx_law), *table.find(target.law));
    target.budgeted = true;
  }

  std::printf("Gate A time of flight against the geometric round trip (record samples), with the error of the exact\n"
              "delay-and-sum reference, of the knots and of 1/16 delays with the cubic interpolator:\n");
  if (tof_file) {
    std::fprintf(tof_file, "reflector,kind,x_mm,z_mm,law,angle,offset_mm,shot,beam,geometric,measured,das_error,"
                           "knots_error,cubic_error,model_error,within,das_within\n");
  }
  int measured = 0;
  int within = 0;
  int reference_within = 0;
  for (const Target& target : targets) {
    const Reflector& reflector = scene.reflectors[target.reflector];
    // Only point reflectors count. A hole echoes from a patch of its surface that a
    // point focal law does not model, and a back wall is specular.
    const bool counted = reflector.kind == ReflectorKind::kPoint;
    const Law* law = table.find(target.law);
    const double das = target.budgeted ? target.budget.exact : NAN;
    const double knots = target.budgeted ? target.budget.knots : NAN;
    const double cubic = target.budgeted ? target.budget.rounded : NAN;
    const bool das_good = target.budgeted && std::fabs(das) <= kTofLimit;
    for (size_t s = 0; s < bench.shots().size(); s++) {
      if (bench.shots()[s].entry != target.entry) continue;
      auto found = results.find({target.beam, static_cast<int>(s)});
      double seen = NAN;
      bool valid = false;
      if (found != results.end()) {
        const uint64_t word = found->second->data[1];
        valid = ((word >> 56) & 1) && ((word >> 58) & 1);
        seen = double((word >> 16) & 0xFFFFF) / 16.0;
      }
      const double error = seen - target.expected;
      const bool good = valid && std::fabs(error) <= kTofLimit;
      if (counted) {
        measured++;
        within += good;
        reference_within += das_good;
      }
      std::printf("  %-8s %-8s x %6.2f z %6.2f law %3d (%5.1f deg, focus %4.1f, %4.2f mm off) shot %zu beam %d: "
                  "expected %8.3f, measured %8.3f%s, error %+7.3f %s | das %+7.3f knots %+7.3f cubic %+7.3f%s\n",
                  kind_name(reflector.kind), reflector.label.c_str(), reflector.x, reflector.z, target.law,
                  law ? law->angle : 0.0, law ? law->focus : 0.0, target.offset_mm, s, target.beam, target.expected,
                  seen, valid ? "" : " (no fit)", error, counted ? (good ? "within 1/8" : "MISS") : "(not counted)",
                  das, knots, cubic, counted && !das_good ? " (reference misses)" : "");
      if (tof_file) {
        std::fprintf(tof_file, "%d,%s,%.3f,%.3f,%d,%.3f,%.3f,%zu,%d,%.4f,%.4f,%.4f,%.4f,%.4f,%.4f,%d,%d\n",
                     target.reflector + 1, kind_name(reflector.kind), reflector.x, reflector.z, target.law,
                     law ? law->angle : 0.0, target.offset_mm, s, target.beam, target.expected, seen, das, knots,
                     cubic, error, counted ? int(good) : -1, counted ? int(das_good) : -1);
      }
    }
  }
  int point_reflectors = 0;
  for (const Reflector& reflector : scene.reflectors) point_reflectors += reflector.kind == ReflectorKind::kPoint;
  if (point_reflectors > 0) {
    if (measured == 0) {
      checks.fail("time-of-flight figure missing: no gate result for any point reflector");
    } else {
      const double fraction = double(within) / measured;
      const bool good = fraction >= kTofTarget;
      if (level == 0.0) {
        std::printf("Time of flight: %d of %d point reflectors within 1/8 sample (%.1f%%), target 95%%: %s\n", within,
                    measured, 100.0 * fraction, good ? "PASS" : "FAIL");
        std::printf("Time of flight of the exact delay-and-sum reference: %d of %d point reflectors within 1/8 sample "
                    "(%.1f%%)\n",
                    reference_within, measured, 100.0 * reference_within / measured);
      } else {
        std::printf("Time of flight at %+.0f dB: %d of %d point reflectors within 1/8 sample (%.1f%%)\n", level, within,
                    measured, 100.0 * fraction);
      }
      // The target is over the point reflectors of every scene at their own
      // level, so scene-test adds these counts up and judges the total. The
      // other levels are reported on their own.
      if (level == 0.0) {
        std::printf("tof-count: %d %d\n", within, measured);
        std::printf("tof-reference-count: %d %d\n", reference_within, measured);
      }
      std::printf("tof-level: %+.0f %d %d\n", level, within, measured);
    }
  }
  for (FILE* file : {rf_file, tof_file, rec_file, gate_file, beam_file}) {
    if (file) std::fclose(file);
  }

  if (timed_out) std::printf("timed out at cycle %" PRIu64 "\n", bench.cycle());
  if (synth.clipped() > 0) std::printf("note: %" PRIu64 " ADC samples clipped\n", synth.clipped());
  std::printf("%" PRIu64 " cycles (%" PRIu64 " of set-up), %zu shots, %zu records, %zu gate results\n",
              bench.cycle(), setup_cycles, bench.shots().size(), bench.records().size(), bench.gate_results().size());
  return checks;
}

int run(const Options& options) {
  BuildConfig build;
  build.nch = NPA_NCH;
  build.cps = NPA_CPS;
  build.nbeam = NPA_NBEAM;
  build.adc_w = NPA_ADC_W;
  build.dly_depth = NPA_DLY_DEPTH;
  build.nlaw = NPA_NLAW;

  Scene scene = load_scene(scene_path(options.scene));
  const uint64_t seed = options.seed_given ? options.seed : scene.seed;
  const double sample_rate = scene.sample_rate > 0 ? scene.sample_rate : kClockHz / build.cps;
  make_directory(options.dump);
  std::printf("scene %s, build NCH=%d NBEAM=%d CLK_PER_SAMPLE=%d ADC_W=%d DLY_DEPTH=%d NLAW=%d, seed %" PRIu64 "%s\n",
              scene.name.c_str(), build.nch, build.nbeam, build.cps, build.adc_w, build.dly_depth, build.nlaw, seed,
              options.model_only ? ", model only" : "");

  // The laws depend on the geometry and the pulse only, so every level shares them.
  const EchoSynth nominal(scene, build.nch, build.cps, build.adc_w, sample_rate, seed);
  const double fir_excess = scene.fir_high > 0 ? 0.5 : 0.0;
  std::string law_path;
  const LawTable table =
      make_laws(scene, options, build, sample_rate, nominal.lag_samples(), fir_excess, &law_path);
  if (std::fabs(table.sample_rate - sample_rate) > 1.0 || std::fabs(table.velocity - scene.velocity) > 1e-6 ||
      std::fabs(table.pitch - scene.pitch) > 1e-6 || table.elements != nominal.elements()) {
    throw std::runtime_error("law table geometry differs from the scene");
  }

  // ECHO LEVELS
  // Every level runs the whole scene again from reset, on the same seed, with
  // every reflector moved by that many dB.
  uint64_t passed = 0;
  uint64_t failed = 0;
  const bool stepped = scene.levels.size() > 1;
  for (const double level : scene.levels) {
    Scene shifted = scene;
    for (Reflector& reflector : shifted.reflectors) reflector.amplitude += level;
    std::string dump = options.dump;
    if (stepped) {
      std::printf("=== echo level %+.0f dB\n", level);
      if (!dump.empty()) dump += "/level" + format("%+.0f", level);
    }
    make_directory(dump);
    const Checks checks = run_level(options, shifted, build, table, sample_rate, fir_excess, seed, level, dump);
    passed += checks.passed();
    failed += checks.failed();
  }
  if (options.dump.empty() && options.law_file.empty()) std::remove(law_path.c_str());
  std::printf("%" PRIu64 " passed, %" PRIu64 " failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
}  // namespace
}  // namespace npa_sim

int main(int argc, char** argv) {
  const npa_sim::Options options = npa_sim::parse_options(argc, argv);
  try {
    return npa_sim::run(options);
  } catch (const std::exception& error) {
    std::printf("npa_sim: %s\n", error.what());
    std::printf("0 passed, 1 failed\n");
    return 1;
  }
}
