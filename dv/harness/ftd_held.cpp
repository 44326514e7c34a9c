// Records held behind an older frame

#include "ftd_held.h"

#include <algorithm>
#include <cstdio>
#include <string>

namespace ftd {

HeldMonitor::HeldMonitor(Bench& bench, const HeldOptions& options) : bench_(bench), options_(options) {
  next_ = bench_.record_hook();
  bench_.set_record_hook(
      [this](const Record& seen, const SyncFrame* frame, const SentFrame* sent) { record(seen, frame, sent); });
}

void HeldMonitor::record(const Record& seen, const SyncFrame* frame, const SentFrame* sent) {
  if (next_) next_(seen, frame, sent);
  const uint64_t offered = bench_.record_offered_cycle();
  const uint64_t end = bench_.cycle();

  // Judge the offer against the record before, in the same run of the block
  bool held = false;
  if (have_previous_ && previous_resets_ == bench_.resets() && offered > previous_end_) {
    gap_min_ = std::min(gap_min_, offered - previous_end_);
    held = offered - previous_end_ <= kHeldGap;
  }
  ++records_;

  // Extend the run behind a longer frame, or start one behind this record
  if (seen.type == kRecordFrame) {
    if (held) ++held_frames_;
    if (held && behind_n_ > 0 && seen.count < behind_n_) {
      if (++behind_ == 1) ++runs_;
      longest_ = std::max(longest_, behind_);
    } else {
      behind_n_ = seen.count;
      behind_ = 0;
    }
  } else if (held) {
    ++held_drops_;
    if (behind_ > 0) {
      ++drops_behind_;
      bench_.note("drop record at sequence " + std::to_string(seen.seq) + " held after " + std::to_string(behind_) +
                  " shorter frame records held behind a frame of N " + std::to_string(behind_n_));
    }
  } else {
    behind_n_ = 0;
    behind_ = 0;
  }
  have_previous_ = true;
  previous_end_ = end;
  previous_resets_ = bench_.resets();
}

void HeldMonitor::finish() {
  char text[320];
  std::snprintf(text, sizeof(text),
                "held: %llu of %llu records offered within %llu cycles of the record before (%llu frame records, "
                "%llu drop records, shortest offer %lld cycles), %llu runs of shorter frame records held behind a "
                "longer one, the longest %d, %llu drop records held inside such a run",
                static_cast<unsigned long long>(held_frames_ + held_drops_), static_cast<unsigned long long>(records_),
                static_cast<unsigned long long>(kHeldGap), static_cast<unsigned long long>(held_frames_),
                static_cast<unsigned long long>(held_drops_),
                gap_min_ == UINT64_MAX ? -1ll : static_cast<long long>(gap_min_), static_cast<unsigned long long>(runs_),
                longest_, static_cast<unsigned long long>(drops_behind_));
  bench_.note(text);
  if (longest_ < options_.behind_min)
    bench_.error("no run of " + std::to_string(options_.behind_min) +
                 " shorter frame records held behind a longer one, the longest was " + std::to_string(longest_));
  if (options_.drops && drops_behind_ == 0)
    bench_.error("no drop record held among shorter frame records held behind a longer one");
}

}  // namespace ftd
