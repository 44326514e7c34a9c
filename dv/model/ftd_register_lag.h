// Register lag bounds

#pragma once

#include <algorithm>
#include <cstdint>
#include <vector>

namespace ftd {

// Cycles from an event at the ports to the first cycle whose register values
// must include it
constexpr uint64_t kLagPortEvent = 8;
constexpr uint64_t kLagSyncDecision = 64;

constexpr uint64_t kNeverDue = UINT64_MAX;

// Lowest value a counter may read in a given cycle. Each event carries the
// model's count after it and the cycle from which a read must include it.
class CounterLag {
 public:
  // Restart from the model's count at a reset or a clear
  void restart(uint64_t base) {
    events_.clear();
    base_ = base;
    ceiling_base_ = base;
    discount_ = 0;
  }

  void add(uint64_t due, uint64_t count) { add_bounded(due, 0, count); }

  // An event that no read may show before cycle since (t + 1 for an event
  // counted from cycle t) also bounds the counter from above
  void add_bounded(uint64_t due, uint64_t since, uint64_t count) {
    uint64_t floor = count >= base_ + discount_ ? count - base_ - discount_ : 0;
    events_.push_back({due, since, count, floor});
    if (events_.size() > kKept) {
      const size_t cut = kKept / 2;
      ceiling_base_ = events_[cut - 1].count;
      events_.erase(events_.begin(), events_.begin() + cut);
    }
  }

  // An apply may discard the decisions still in flight, so their steps
  // become optional and every later floor is lowered by them.
  void forgive_pending(uint64_t cycle) {
    uint64_t kept = base_;
    uint64_t last = base_;
    bool pending = false;
    for (Event& event : events_) {
      if (event.due != kNeverDue && event.due > cycle) {
        pending = true;
        event.due = kNeverDue;
      } else if (!pending) {
        kept = event.count;
      }
      last = event.count;
    }
    if (pending) discount_ += last - kept;
  }

  uint64_t floor(uint64_t cycle) const {
    uint64_t value = 0;
    for (const Event& event : events_)
      if (event.due <= cycle) value = std::max(value, event.floor);
    return value;
  }

  // Highest value a read may show in a given cycle, for counters whose
  // events are all added with add_bounded
  void set_bounded() { bounded_ = true; }
  bool bounded() const { return bounded_; }
  uint64_t ceiling(uint64_t cycle) const {
    uint64_t count = ceiling_base_;
    for (const Event& event : events_)
      if (event.since <= cycle) count = std::max(count, event.count);
    return count >= base_ ? count - base_ : 0;
  }

 private:
  struct Event {
    uint64_t due;
    uint64_t since;
    uint64_t count;
    uint64_t floor;
  };
  static constexpr size_t kKept = 4096;
  std::vector<Event> events_;
  uint64_t base_ = 0;
  uint64_t ceiling_base_ = 0;   // count of the events dropped from the list
  uint64_t discount_ = 0;
  bool bounded_ = false;
};

// STATUS.SYNC_STATE and STATUS.POLARITY. A read may show the state after the
// last change that is due, or after any later one.
class StatusLag {
 public:
  void restart(int state, bool polarity) {
    changes_.clear();
    changes_.push_back({0, state, polarity});
  }

  void add(uint64_t due, int state, bool polarity) {
    changes_.push_back({due, state, polarity});
    if (changes_.size() > kKept) changes_.erase(changes_.begin(), changes_.begin() + kKept / 2);
  }

  void forgive_pending(uint64_t cycle) {
    for (Change& change : changes_)
      if (change.due > cycle) change.due = kNeverDue;
  }

  // Polarity counts only where the state is locked (2)
  bool allowed(uint64_t cycle, int state, bool polarity) const {
    size_t first = 0;
    for (size_t k = 0; k < changes_.size(); ++k)
      if (changes_[k].due <= cycle) first = k;
    for (size_t k = first; k < changes_.size(); ++k) {
      const Change& change = changes_[k];
      if (change.state == state && (state != 2 || change.polarity == polarity)) return true;
    }
    return false;
  }

 private:
  struct Change {
    uint64_t due;
    int state;
    bool polarity;
  };
  static constexpr size_t kKept = 4096;
  std::vector<Change> changes_;
};

// One IRQ_STATUS bit: the earliest event since the bit was last cleared
class IrqLag {
 public:
  void restart() {
    due_ = kNeverDue;
    cleared_at_ = 0;
    armed_ = false;
  }

  // Events seen up to one cycle after the clear may be cleared with it
  void clear(uint64_t cycle) {
    due_ = kNeverDue;
    cleared_at_ = cycle;
    armed_ = true;
  }

  void add(uint64_t event_cycle, uint64_t due) {
    if (armed_ && event_cycle <= cleared_at_ + 1) return;
    if (due_ == kNeverDue) due_ = due;
  }

  void forgive_pending(uint64_t cycle) {
    if (due_ != kNeverDue && due_ > cycle) due_ = kNeverDue;
  }

  bool must_be_set(uint64_t cycle) const { return due_ <= cycle; }

 private:
  uint64_t due_ = kNeverDue;
  uint64_t cleared_at_ = 0;
  bool armed_ = false;
};

}  // namespace ftd
