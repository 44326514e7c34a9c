// Acquisition to tracking handover cases

#pragma once

#include <cstdint>
#include <string>

#include "ftd_bench.h"

namespace ftd {

enum HandoverCase {
  kHandoverNone = 0,
  kHandoverLate,   // the winner's chain moves on to X inside the last 16 offsets of the attempt
  kHandoverEdge,   // it moves on to X = E, in the lower lane of the beat that starts the next attempt
  kHandoverFlush   // a weak candidate's window is followed, and the stream ends before the winner's next marker
};

struct HandoverOptions {
  int scenario = kHandoverNone;
};

// Case named by --handover; false for an unknown name
bool parse_handover_case(const std::string& name, HandoverOptions& options);
const char* handover_usage();

// Put the symbols that precede the first frame into the stream options and
// raise or weaken the markers the case needs
void handover_stream(const HandoverOptions& options, const Profile& profile, uint64_t seed, StreamOptions& stream);

class HandoverMonitor {
 public:
  HandoverMonitor(Bench& bench, const HandoverOptions& options, const Profile& slot0);

  // Check the lock against the case, and run the stream end of the flush case.
  // The caller then runs the remaining frames and drains the block.
  void run();

 private:
  void record(const Record& seen, const SyncFrame* frame, const SentFrame* sent);
  bool check_lock();
  void end_stream();
  uint64_t position(uint64_t index) const { return bench_.stream_position(index); }

  Bench& bench_;
  HandoverOptions options_;
  Profile slot0_;
  Bench::RecordHook next_;
  uint64_t marker_x_ = 0;        // model index of the lock marker
  uint64_t period_ = 0;          // B of the slot 0 frames after it
  bool locked_ = false;
  uint64_t first_after_flush_ = UINT64_MAX;   // sequence of the first record after the stream end
};

}  // namespace ftd
