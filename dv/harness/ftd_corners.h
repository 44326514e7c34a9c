// Corner-case checks of the top-level harness

#pragma once

#include <cstdint>
#include <map>
#include <string>
#include <vector>

#include "ftd_bench.h"

namespace ftd {

// Cases chosen with --check NAME
struct CornerOptions {
  bool held_max = false;     // heldmax
  bool slips = false;        // slips
  bool flip = false;         // flip
  bool saturated = false;    // saturated
  bool first_stop = false;   // firststop
  bool first_beat = false;   // resetbeat
  bool lag_sync = false;     // lagsync
  bool lag_out = false;      // lagout
  bool no_gap = false;       // nogap
  bool drop_run = false;     // droprun
  bool ring_wrap = false;    // ringwrap
  int wrap_frame = -1;       // --index-wrap: frame whose codeword spans the index wrap
  int64_t drop_run_frames = -1;  // --drop-run: exact length of the held run
};

// Parse one --check name
bool parse_corner_check(const std::string& name, CornerOptions& options);
const char* corner_check_names();

class CornerMonitor {
 public:
  CornerMonitor(Bench& bench, const CornerOptions& options, const StreamOptions& stream, const Profile& profile);

  // Observe a record after the bench has checked it
  void record(const Record& seen, const SyncFrame* frame, const SentFrame* sent);

  // Run until target frames are accepted, polling STATUS and RING_FILL
  void watch_ring(uint32_t target);

  // Preload the symbol index so that it wraps in the middle of the chosen
  // frame's codeword. Call it after reset and before the first beat.
  void preload_wrap();

  // Read STATUS and check lock and polarity
  void check_polarity(bool inverted, const std::string& when);

  // Note the end of an egress hold, with the frames accepted by then
  void release_egress(uint32_t accepted);

  // Restart the sequence count after a reset
  void restart() { next_seq_ = 0; }

  // Print the counts and fail on a case that did not occur
  void finish();

 private:
  int32_t marker_correlation(uint64_t offset) const;
  void held_run_record(const Record& seen, const SyncFrame* frame);
  void close_held_run();
  void check_exact_run();
  void count_saturation(const SyncFrame& frame);

  Bench& bench_;
  CornerOptions options_;
  StreamOptions stream_;
  Profile profile_;
  int engines_ = 1;

  // All records
  uint32_t next_seq_ = 0;
  uint64_t frame_records_ = 0;
  uint64_t dropped_frames_ = 0;
  uint64_t drop_records_ = 0;
  uint64_t over_bound_ = 0;

  // heldmax
  uint64_t held_at_maximum_ = 0;
  uint64_t ring_samples_ = 0;
  uint64_t all_busy_samples_ = 0;
  uint32_t peak_fill_all_busy_ = 0;

  // slips
  std::map<int, int> slips_seen_;
  int slips_wrong_ = 0;
  int left_justified_ = 0;
  int right_justified_ = 0;

  // flip
  int polarity_changes_ = 0;
  int last_polarity_ = -1;
  uint32_t change_seq_ = 0;
  int polarity_reads_ = 0;

  // saturated
  uint64_t codeword_symbols_ = 0;
  uint64_t symbols_at_limit_ = 0;
  uint64_t llrs_at_limit_ = 0;

  // firststop
  uint64_t first_stops_ = 0;

  // droprun: the run open while the egress is held
  bool held_run_open_ = false;
  bool held_run_closed_ = false;
  uint32_t held_run_first_ = 0;
  uint64_t held_run_time_ = 0;
  uint64_t held_run_frames_ = 0;
  uint64_t held_run_records_ = 0;
  int held_run_last_count_ = 0;
  bool egress_released_ = false;
  uint32_t accepted_at_release_ = 0;

  // Index wrap
  uint32_t preloaded_index_ = 0;
  uint64_t wrap_position_ = 0;   // model position of symbol index 0 after the wrap
  uint64_t wrap_frames_ = 0;     // frame records whose codeword spans the wrap
  uint64_t wrap_as_sent_ = 0;

  // ringwrap
  uint64_t ring_wrap_frames_ = 0;
};

// Reset with a read, a write and an ingress beat that must all be taken in
// the first cycle after it
void reset_with_first_transfers(Bench& bench, Rng& rng);

}  // namespace ftd
