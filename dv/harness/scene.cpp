#include "scene.h"

#include <cmath>
#include <fstream>
#include <sstream>
#include <stdexcept>

namespace npa_sim {

namespace {

std::string trim(const std::string& text) {
  const size_t first = text.find_first_not_of(" \t\r");
  if (first == std::string::npos) return "";
  const size_t last = text.find_last_not_of(" \t\r");
  return text.substr(first, last - first + 1);
}

std::vector<std::string> split(const std::string& text) {
  std::istringstream stream(text);
  std::vector<std::string> words;
  std::string word;
  while (stream >> word) words.push_back(word);
  return words;
}

double number(const std::string& text) {
  size_t used = 0;
  double value = 0.0;
  try {
    value = std::stod(text, &used);
  } catch (const std::exception&) {
    used = 0;
  }
  if (used != text.size() || !std::isfinite(value)) throw std::runtime_error("not a number: " + text);
  return value;
}

int integer(const std::string& text) {
  const double value = number(text);
  if (value != std::floor(value) || std::fabs(value) > 1e9) {
    throw std::runtime_error("not an integer: " + text);
  }
  return static_cast<int>(value);
}

void range_pair(const std::string& text, double* low, double* high) {
  const size_t colon = text.find(':');
  if (colon == std::string::npos) throw std::runtime_error("expected NEAR:FAR, got " + text);
  *low = number(text.substr(0, colon));
  *high = number(text.substr(colon + 1));
  if (*low < 0 || *high <= *low) throw std::runtime_error("empty range " + text);
}

GateSpec parse_gate(const std::vector<std::string>& words, bool first_gate) {
  GateSpec gate;
  if (words.size() == 1 && words[0] == "off") return gate;
  gate.enable = true;
  if (first_gate && words.size() == 1 && words[0] == "auto") {
    gate.automatic = true;
    return gate;
  }
  size_t index = 0;
  if (!first_gate && !words.empty() && words[0] == "follow") {
    gate.follow = true;
    index = 1;
  }
  if (words.size() != index + 3) throw std::runtime_error("a gate is [follow] START LENGTH THRESHOLD_DB");
  gate.start = integer(words[index]);
  gate.length = integer(words[index + 1]);
  gate.threshold_db = number(words[index + 2]);
  if (gate.start < 0 || gate.start > 0xFFFF || gate.length < 0 || gate.length > 0xFFFF) {
    throw std::runtime_error("gate start and length must fit 16 bits");
  }
  return gate;
}

Reflector parse_reflector(const std::vector<std::string>& words) {
  Reflector reflector;
  const std::string& kind = words[0];
  if (kind == "point") {
    reflector.kind = ReflectorKind::kPoint;
  } else if (kind == "sdh") {
    reflector.kind = ReflectorKind::kHole;
  } else {
    reflector.kind = ReflectorKind::kBackwall;
  }
  std::map<std::string, double> values;
  for (size_t i = 1; i < words.size(); i++) {
    const size_t equals = words[i].find('=');
    if (equals == std::string::npos) throw std::runtime_error("expected key=value, got " + words[i]);
    const std::string key = words[i].substr(0, equals);
    const std::string value = words[i].substr(equals + 1);
    if (key == "label") {
      reflector.label = value;
      continue;
    }
    values[key] = number(value);
  }
  auto take = [&](const char* key, double fallback, bool required) {
    auto found = values.find(key);
    if (found == values.end()) {
      if (required) throw std::runtime_error(kind + " needs " + key);
      return fallback;
    }
    const double value = found->second;
    values.erase(found);
    return value;
  };

  reflector.amplitude = take("amp", 0.0, true);
  reflector.gate_width = take("gate", 0.0, false);
  reflector.gate_threshold = take("threshold", 1.0, false);
  if (reflector.kind == ReflectorKind::kBackwall) {
    reflector.z = take("depth", 0.0, true);
  } else if (values.count("angle")) {
    const double angle = take("angle", 0.0, true) * M_PI / 180.0;
    const double range = take("range", 0.0, true);
    reflector.x = range * std::sin(angle);
    reflector.z = range * std::cos(angle);
  } else {
    reflector.x = take("x", 0.0, true);
    reflector.z = take("z", 0.0, true);
  }
  if (reflector.kind == ReflectorKind::kHole) reflector.radius = take("radius", 0.0, true);
  if (!values.empty()) throw std::runtime_error("unknown key " + values.begin()->first);
  if (reflector.z <= 0) throw std::runtime_error("a reflector must lie below the array");
  if (reflector.kind == ReflectorKind::kHole && (reflector.radius <= 0 || reflector.radius >= reflector.z)) {
    throw std::runtime_error("hole radius must be positive and smaller than its depth");
  }
  return reflector;
}

void apply(Scene& scene, const std::string& key, const std::string& value) {
  const std::vector<std::string> words = split(value);
  if (words.empty()) throw std::runtime_error("no value for " + key);
  if (key == "name") {
    scene.name = value;
  } else if (key == "velocity") {
    scene.velocity = number(value);
  } else if (key == "elements") {
    scene.elements = value == "nch" ? 0 : integer(value);
  } else if (key == "pitch") {
    scene.pitch = number(value);
  } else if (key == "fs") {
    scene.sample_rate = value == "auto" ? 0.0 : number(value);
  } else if (key == "frequency") {
    scene.frequency = number(value);
  } else if (key == "bandwidth") {
    scene.bandwidth = number(value);
  } else if (key == "noise") {
    scene.noise_db = value == "off" ? -200.0 : number(value);
  } else if (key == "dc_offset") {
    scene.dc_offset = number(value);
  } else if (key == "directivity") {
    scene.directivity = value == "on";
  } else if (key == "range") {
    range_pair(value, &scene.range_near, &scene.range_far);
  } else if (key == "start") {
    scene.start_delay = integer(value);
  } else if (key == "length") {
    scene.record_length = integer(value);
  } else if (key == "decimation") {
    scene.decimation = integer(value);
  } else if (key == "mode") {
    if (value != "rf" && value != "envelope") throw std::runtime_error("mode is rf or envelope");
    scene.envelope = value == "envelope";
  } else if (key == "dc_shift") {
    scene.dc_shift = integer(value);
  } else if (key == "norm_shift") {
    scene.norm_shift = integer(value);
  } else if (key == "fit_span") {
    const int span = integer(value);
    if (span != 1 && span != 2 && span != 4 && span != 8) throw std::runtime_error("fit_span is 1, 2, 4 or 8");
    scene.fit_span_log2 = span == 1 ? 0 : span == 2 ? 1 : span == 4 ? 2 : 3;
  } else if (key == "levels") {
    scene.levels.clear();
    for (const std::string& word : words) scene.levels.push_back(number(word));
    if (scene.levels[0] != 0.0) throw std::runtime_error("levels start with 0, the scene's own level");
  } else if (key == "pulse_width") {
    scene.pulse_width = integer(value);
  } else if (key == "tcg") {
    if (words[0] == "off") {
      scene.tcg_ramp_db = 0.0;
    } else if (words[0] == "ramp" && words.size() == 2) {
      scene.tcg_ramp_db = number(words[1]);
    } else {
      throw std::runtime_error("tcg is off or ramp DB");
    }
  } else if (key == "fir") {
    if (words[0] == "reset") {
      scene.fir_low = scene.fir_high = 0.0;
    } else if (words[0] == "bandpass" && words.size() == 3) {
      scene.fir_low = number(words[1]);
      scene.fir_high = number(words[2]);
      if (scene.fir_low < 0 || scene.fir_high <= scene.fir_low) throw std::runtime_error("empty FIR band");
    } else {
      throw std::runtime_error("fir is reset or bandpass LOW_MHZ HIGH_MHZ");
    }
  } else if (key.size() == 6 && key.compare(0, 5, "gate_") == 0 && key[5] >= 'a' && key[5] <= 'd') {
    scene.gates[key[5] - 'a'] = parse_gate(words, key[5] == 'a');
  } else if (key == "gate_width") {
    scene.gate_width = number(value);
  } else if (key == "gate_threshold") {
    scene.gate_threshold_db = number(value);
  } else if (key == "laws") {
    scene.laws = value;
  } else if (key.compare(0, 5, "laws.") == 0 && key.size() > 5) {
    scene.law_sets[key.substr(5)] = value;
  } else if (key == "shots") {
    if (value != "all" && value != "reflectors") throw std::runtime_error("shots is all or reflectors");
    scene.all_shots = value == "all";
  } else if (key == "sweeps") {
    scene.sweeps = integer(value);
  } else if (key == "ready") {
    scene.ready_record = number(words[0]);
    scene.ready_gate = words.size() > 1 ? number(words[1]) : scene.ready_record;
  } else if (key.compare(0, 4, "tfm.") == 0 && key.size() > 4) {
    scene.tfm[key.substr(4)] = value;
  } else if (key == "seed") {
    scene.seed = static_cast<uint64_t>(integer(value));
  } else {
    throw std::runtime_error("unknown key " + key);
  }
}

}  // namespace

Scene load_scene(const std::string& path) {
  std::ifstream file(path);
  if (!file) throw std::runtime_error("cannot open scene " + path);
  Scene scene;
  scene.path = path;
  const size_t slash = path.find_last_of('/');
  scene.name = path.substr(slash == std::string::npos ? 0 : slash + 1);
  if (scene.name.size() > 6 && scene.name.compare(scene.name.size() - 6, 6, ".scene") == 0) {
    scene.name.resize(scene.name.size() - 6);
  }
  scene.gates[0].enable = true;
  scene.gates[0].automatic = true;

  std::string line;
  int number_of_line = 0;
  while (std::getline(file, line)) {
    number_of_line++;
    const size_t hash = line.find('#');
    if (hash != std::string::npos) line.resize(hash);
    line = trim(line);
    if (line.empty()) continue;
    try {
      const std::vector<std::string> words = split(line);
      if (words[0] == "point" || words[0] == "sdh" || words[0] == "backwall") {
        scene.reflectors.push_back(parse_reflector(words));
        continue;
      }
      const size_t equals = line.find('=');
      if (equals == std::string::npos) throw std::runtime_error("expected key = value");
      apply(scene, trim(line.substr(0, equals)), trim(line.substr(equals + 1)));
    } catch (const std::exception& error) {
      throw std::runtime_error(path + ":" + std::to_string(number_of_line) + ": " + error.what());
    }
  }

  if (scene.velocity <= 0 || scene.pitch <= 0) throw std::runtime_error(path + ": velocity and pitch must be positive");
  if (scene.frequency <= 0 || scene.bandwidth <= 0) throw std::runtime_error(path + ": bad pulse");
  if (scene.sweeps < 1) throw std::runtime_error(path + ": sweeps must be at least 1");
  if (scene.ready_record <= 0 || scene.ready_record > 1 || scene.ready_gate <= 0 || scene.ready_gate > 1) {
    throw std::runtime_error(path + ": ready must lie in (0, 1]");
  }
  if (scene.tfm.empty() && !scene.law_sets.count(scene.laws)) throw std::runtime_error(path + ": no law set " + scene.laws);
  return scene;
}

}  // namespace npa_sim
