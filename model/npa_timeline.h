#ifndef NPA_TIMELINE_H
#define NPA_TIMELINE_H

#include <algorithm>
#include <array>
#include <cstdint>
#include <limits>
#include <stdexcept>
#include <vector>

namespace npa {

// ORDER KEYS
// A key places a change at a clock edge. An event of cycle t changes state at the end of t
// (key 2t + 1). A register write whose later handshake is in cycle h changes its register at the
// end of h + 1 (key 2h + 2), ahead of the events of h + 1 at the same edge, so an event of h is
// cleared by the write and an event of h + 1 survives it. State seen in cycle v holds every
// change with a key below 2v.
constexpr int64_t event_key(int64_t cycle) { return 2 * cycle + 1; }
constexpr int64_t write_key(int64_t cycle) { return 2 * cycle + 2; }
constexpr int64_t seen_in(int64_t cycle) { return 2 * cycle; }
constexpr int64_t kKeyEnd = std::numeric_limits<int64_t>::max();
constexpr int64_t kKeyStart = std::numeric_limits<int64_t>::min();

// An untimed stamp stands for the moment of the call, after every change already given.
struct Stamp {
  int64_t key = 0;
  uint64_t order = 0;
  bool timed = false;
};

// STATUS WORDS
// W1C words and RC counters keep their recent changes in key order, so that an access or an
// event given a few cycles late still lands in the cycle it belongs to.
class StatusFile {
 public:
  enum Word {
    kErr,
    kIrq,
    kOvr0,
    kOvr1,
    kOvr2,
    kOvr3,
    kCntOverrun,
    kCntTrunc,
    kCntLost,
    kCntGateDrop,
    kCntShots,
    kCntSweeps,
    kCntSkipped,
    kWords
  };
  using Values = std::array<uint32_t, kWords>;

  static constexpr uint32_t kIrqError = 1u << 1;
  static constexpr uint32_t kIrqTrunc = 1u << 3;
  static constexpr uint32_t kIrqGateDrop = 1u << 4;

  static bool counter(int word) { return word >= kCntOverrun; }

  void reset() {
    base_.fill(0);
    log_.clear();
    folded_ = kKeyStart;
  }

  // A set of a counter is one increment, and a clear of a counter clears it whole.
  void set(const Stamp& stamp, int word, uint32_t mask) { change(stamp, word, mask, 0); }
  void clear(const Stamp& stamp, int word, uint32_t mask) { change(stamp, word, 0, mask); }

  Values at(int64_t limit = kKeyEnd) const {
    Values values = base_;
    uint32_t err_at_edge = values[kErr];
    int64_t edge = kKeyStart;
    for (const Change& change : log_) {
      if (change.key >= limit) break;
      if ((change.key >> 1) != edge) {
        edge = change.key >> 1;
        err_at_edge = values[kErr];
      }
      apply(values, change, err_at_edge);
    }
    return values;
  }

  // Changes below the limit join the base. After a fold of everything, later changes may still
  // carry the key of the last change.
  void fold(int64_t limit) {
    if (limit == kKeyEnd) {
      if (log_.empty()) return;
      base_ = at();
      folded_ = std::max(folded_, log_.back().key);
      log_.clear();
      return;
    }
    if (limit <= folded_) return;
    base_ = at(limit);
    log_.erase(log_.begin(), std::lower_bound(log_.begin(), log_.end(), limit,
                                              [](const Change& c, int64_t key) { return c.key < key; }));
    folded_ = limit;
  }

  size_t pending() const { return log_.size(); }

 private:
  struct Change {
    int64_t key;
    uint64_t order;
    int word;
    uint32_t set;
    uint32_t clear;
  };

  // IRQ.ERROR rises with an ERR bit that reads 0 in the cycle of its event. A bit cleared and set
  // at the same edge reads 1 throughout, so it does not rise.
  static void apply(Values& values, const Change& change, uint32_t err_at_edge) {
    uint32_t& word = values[change.word];
    if (counter(change.word)) {
      if (change.clear) word = 0;
      if (change.set && word != 0xFFFFFFFFu) word++;
      if (change.set && change.word == kCntTrunc) values[kIrq] |= kIrqTrunc;
      if (change.set && change.word == kCntGateDrop) values[kIrq] |= kIrqGateDrop;
      return;
    }
    if (change.word == kErr && (change.set & ~err_at_edge)) values[kIrq] |= kIrqError;
    word = (word & ~change.clear) | change.set;
  }

  void change(const Stamp& stamp, int word, uint32_t set, uint32_t clear) {
    if (!stamp.timed) {
      fold(kKeyEnd);
      apply(base_, Change{0, stamp.order, word, set, clear}, base_[kErr]);
      return;
    }
    if (stamp.key < folded_) {
      throw std::logic_error("status change given after its cycle left the model's history");
    }
    const Change entry{stamp.key, stamp.order, word, set, clear};
    const auto place = std::upper_bound(log_.begin(), log_.end(), entry, [](const Change& a, const Change& b) {
      return a.key < b.key || (a.key == b.key && a.order < b.order);
    });
    log_.insert(place, entry);
  }

  Values base_{};
  std::vector<Change> log_;
  int64_t folded_ = kKeyStart;
};

}  // namespace npa

#endif
