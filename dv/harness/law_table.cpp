#include "law_table.h"

#include <fstream>
#include <map>
#include <sstream>
#include <stdexcept>

namespace npa_sim {

const Law* LawTable::find(int number) const {
  for (const Law& law : laws) {
    if (law.number == number) return &law;
  }
  return nullptr;
}

namespace {

uint64_t hex(const std::string& text, int digits) {
  if (text.empty() || static_cast<int>(text.size()) > digits) throw std::runtime_error("bad hex word " + text);
  size_t used = 0;
  const uint64_t value = std::stoull(text, &used, 16);
  if (used != text.size()) throw std::runtime_error("bad hex word " + text);
  return value;
}

double real(const std::string& text) {
  size_t used = 0;
  const double value = std::stod(text, &used);
  if (used != text.size()) throw std::runtime_error("bad number " + text);
  return value;
}

}  // namespace

LawTable load_law_table(const std::string& path, int channels) {
  std::ifstream file(path);
  if (!file) throw std::runtime_error("cannot open law table " + path);
  LawTable table;
  std::map<int, size_t> index;
  std::map<std::string, double> values;
  std::string line;
  int line_number = 0;
  bool ended = false;
  int declared = -1;

  auto law_of = [&](int number) -> Law& {
    auto found = index.find(number);
    if (found == index.end()) throw std::runtime_error("law " + std::to_string(number) + " used before its law line");
    return table.laws[found->second];
  };

  while (std::getline(file, line)) {
    line_number++;
    std::istringstream stream(line);
    std::vector<std::string> words;
    std::string word;
    while (stream >> word) words.push_back(word);
    if (words.empty()) continue;
    try {
      if (ended) throw std::runtime_error("text after end");
      const std::string& key = words[0];
      if (line_number == 1) {
        if (words.size() != 2 || key != "npa-laws") throw std::runtime_error("not a law table");
        if (words[1] != "2") throw std::runtime_error("law table version " + words[1] + ", expected 2");
        continue;
      }
      if (key == "end") {
        ended = true;
      } else if (key == "law") {
        if (words.size() != 10 || words[2] != "angle" || words[4] != "origin" || words[6] != "focus" ||
            words[8] != "t0") {
          throw std::runtime_error("law line is: law N angle A origin X focus F t0 T");
        }
        Law law;
        law.number = std::stoi(words[1]);
        law.angle = real(words[3]);
        law.origin = real(words[5]);
        law.focus = real(words[7]);
        law.t0 = real(words[9]);
        if (index.count(law.number)) throw std::runtime_error("law given twice");
        index[law.number] = table.laws.size();
        law.txap.assign(channels, 0);
        law.tx_ideal.assign(channels, -1.0);
        law.knots.assign(channels, std::array<uint64_t, kKnots>{});
        table.laws.push_back(law);
      } else if (key == "header") {
        if (words.size() != 2 + kLawHeaderWords) throw std::runtime_error("header needs eight words");
        Law& law = law_of(std::stoi(words[1]));
        for (int w = 0; w < kLawHeaderWords; w++) law.header[w] = static_cast<uint32_t>(hex(words[2 + w], 8));
      } else if (key == "txap" || key == "txideal") {
        if (static_cast<int>(words.size()) != 2 + table.channels) throw std::runtime_error(key + " needs a word per channel");
        Law& law = law_of(std::stoi(words[1]));
        for (int i = 0; i < table.channels; i++) {
          if (key == "txap") {
            law.txap[i] = static_cast<uint32_t>(hex(words[2 + i], 8));
          } else {
            law.tx_ideal[i] = real(words[2 + i]);
          }
        }
      } else if (key == "knot") {
        if (words.size() != 3 + kKnots) throw std::runtime_error("knot needs eight words");
        Law& law = law_of(std::stoi(words[1]));
        const int lane = std::stoi(words[2]);
        if (lane < 0 || lane >= table.channels) throw std::runtime_error("knot lane outside the table");
        for (int k = 0; k < kKnots; k++) law.knots[lane][k] = hex(words[3 + k], 16);
      } else {
        if (words.size() != 2) throw std::runtime_error("unknown line " + key);
        values[key] = real(words[1]);
        if (key == "channels") {
          table.channels = static_cast<int>(values[key]);
          if (table.channels != channels) {
            throw std::runtime_error("table has " + words[1] + " channels, the build " + std::to_string(channels));
          }
        }
        if (key == "laws") declared = static_cast<int>(values[key]);
      }
    } catch (const std::exception& error) {
      throw std::runtime_error(path + ":" + std::to_string(line_number) + ": " + error.what());
    }
  }
  if (!ended) throw std::runtime_error(path + ": no end line, the table is cut short");

  const char* required[] = {"elements", "channels", "pitch", "velocity", "fs", "cps", "start_delay",
                            "rec_len", "delay_offset", "time_offset", "probe_delay", "fir_delay"};
  for (const char* key : required) {
    if (!values.count(key)) throw std::runtime_error(path + ": missing " + key);
  }
  table.elements = static_cast<int>(values["elements"]);
  table.pitch = values["pitch"];
  table.velocity = values["velocity"];
  table.sample_rate = values["fs"];
  table.cps = static_cast<int>(values["cps"]);
  table.start_delay = static_cast<int>(values["start_delay"]);
  table.record_length = static_cast<int>(values["rec_len"]);
  table.delay_offset = values["delay_offset"];
  table.time_offset = values["time_offset"];
  table.probe_delay = values["probe_delay"];
  table.fir_delay = values["fir_delay"];
  if (declared != static_cast<int>(table.laws.size())) throw std::runtime_error(path + ": law count does not match");
  return table;
}

}  // namespace npa_sim
