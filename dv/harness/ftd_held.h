// Records held behind an older frame

#pragma once

#include <cstdint>

#include "ftd_bench.h"

namespace ftd {

struct HeldOptions {
  int behind_min = 0;    // --held-behind K: a longer frame record followed at once by K shorter held ones
  bool drops = false;    // --check helddrops: a drop record held among them
};

// A record is held when it is offered within kHeldGap cycles of the last word
// of the record before it, so its frame was decoded, or its run closed, while
// the record ahead of it was still in the block. A run of shorter frame
// records held right behind a longer one shows younger frames finished and
// kept while an older frame decoded.
class HeldMonitor {
 public:
  static constexpr uint64_t kHeldGap = 64;

  HeldMonitor(Bench& bench, const HeldOptions& options);

  // Observe a record after the bench has checked it
  void record(const Record& seen, const SyncFrame* frame, const SentFrame* sent);

  // Print the counts and fail on a run the options ask for that did not occur
  void finish();

 private:
  Bench& bench_;
  HeldOptions options_;
  Bench::RecordHook next_;
  bool have_previous_ = false;
  uint64_t previous_end_ = 0;
  uint64_t previous_resets_ = 0;
  int behind_n_ = 0;              // N of the frame record the open run follows
  int behind_ = 0;                // shorter frame records held behind it so far
  uint64_t records_ = 0;
  uint64_t held_frames_ = 0;
  uint64_t held_drops_ = 0;
  uint64_t drops_behind_ = 0;     // drop records held after a shorter frame held behind a longer one
  uint64_t runs_ = 0;             // runs of at least one shorter frame behind a longer one
  int longest_ = 0;
  uint64_t gap_min_ = UINT64_MAX; // shortest offer after the record before
};

}  // namespace ftd
