// Code slot cases of the top-level harness

#pragma once

#include <cstdint>
#include <functional>
#include <string>
#include <vector>

#include "ftd_bench.h"

namespace ftd {

enum SlotCase {
  kSlotTraffic = 0,
  kSlotReload,
  kSlotRefused,
  kSlotRegions,
  kSlotLiveAccess,
  kSlotDisabled,
  kSlotUnapplied,
  kSlotQuiesced,
  kSlotSetup,
  kSlotCases
};

struct SlotOptions {
  bool enabled = false;
  int source = kSlotRegister;
  int scenario = kSlotTraffic;
  bool slot1_applied = true;
  int base[2] = {-1, -1};        // region base words, -1 for the default
  int inject_slot = 0;           // slot whose table --inject strikes
  bool table_error = false;      // and the error is uncorrectable

  // Checks chosen with --check
  bool chain = false;            // slotchain: every frame sent after the first accepted one is accepted
  bool predicted_switch = false; // predictedswitch: a slot switch at a predicted leading marker
  bool slip_switch = false;      // slipswitch: a slot switch at a located marker after a slip
  bool in_flight = false;        // slotsinflight: frames of both slots in the block at a reset or stream end
  bool copy_overlap = false;     // copyoverlap: a copy-in of one slot during the last half of the other, one engine
  bool both_slots = true;        // frame records of both slots must leave
};

// Parse one slot option; false when the name is not one
bool parse_slot_case(const std::string& name, SlotOptions& options);
bool parse_slot_check(const std::string& name, SlotOptions& options);
const char* slot_case_names();
const char* slot_check_names();

// Region bases the options give, or the defaults: one shared region when N
// is the same, else slot 1 right after slot 0
void slot_bases(const SlotOptions& options, const Profile& slot0, const Profile& slot1, uint32_t base[2]);

// Load, write and apply both slots, select the slot source and start the input
bool configure_slots(Bench& bench, const SlotOptions& options, const Profile& slot0, const std::vector<uint16_t>& pi0,
                     const Profile& slot1, const std::vector<uint16_t>& pi1, int inject_word, int inject_kind);

class SlotMonitor {
 public:
  SlotMonitor(Bench& bench, const SlotOptions& options);

  // Observe a record after the bench and the corner monitor have checked it
  void record(const Record& seen, const SyncFrame* frame, const SentFrame* sent);

  // Restart the frame chain after a reset or an apply that restarts the synchronizer
  void restart() { last_sent_ = -1; }

  // Read SLOT_STATUS and STAT_REFUSED, print the counts and fail on a case that did not occur
  void finish();

  // Find the half signals of the one engine for copyoverlap, and sample them once per cycle
  bool attach_halves();
  void sample(uint64_t cycle);

 private:
  Bench& bench_;
  SlotOptions options_;
  Bench::RecordHook next_;
  int last_sent_ = -1;
  uint64_t records_[2] = {0, 0};
  uint64_t switches_ = 0;
  uint64_t predicted_switches_ = 0;
  uint64_t slip_switches_ = 0;
  int last_slip_ = 0;
  uint64_t chain_gaps_ = 0;
  uint64_t table_stops_[2] = {0, 0};
  int last_slot_ = -1;

  // Half pulses of the one engine, and per frame the start of its first half
  // and the end of its last half
  const uint8_t* half_start_ = nullptr;
  const uint8_t* half_first_ = nullptr;
  const uint8_t* half_c2_ = nullptr;
  const uint8_t* half_end_ = nullptr;
  std::vector<uint64_t> frame_starts_;
  std::vector<uint64_t> frame_ends_;
  int firsts_ = 0;   // constituents whose first half the open frame has had
};

// Frames of each slot accepted and not yet released, noted with the point of the run
bool both_slots_in_flight(Bench& bench, const std::string& when);

// Slot 1 reloaded with a new code and applied while slot 0 runs at full rate
void reload_slot(Bench& bench, const SlotOptions& options, const Profile& slot0, const Profile& reloaded,
                 const std::vector<uint16_t>& reloaded_pi, uint32_t target);

// Slot 1, and once both slots, given a new derandomizer seed and applied under
// traffic, with the applies and the quiesce clear timed just ahead of the
// decision on a frame. A frame of another slot reaches the queue head while a
// set-up runs, and a frame of an applied slot is refused.
void setup_interlock(Bench& bench, const SlotOptions& options, const Profile& slot0, const std::vector<uint16_t>& pi0,
                     const Profile& slot1, const std::vector<uint16_t>& pi1, uint32_t target);

// Frames of a never-applied slot, then of a quiesced one, then accepted. With
// settle the run stops after the never-applied slot with the registers checked.
void refused_slots(Bench& bench, uint32_t target, bool settle);

// Frames of slot 1 under its own quiesce beside slot 0, then released
void quiesced_frames(Bench& bench, uint32_t target, bool settle);

// Frames of slot 1 after it is disabled under traffic, then enabled again
void disabled_slot(Bench& bench, const SlotOptions& options, const Profile& slot0, const Profile& slot1,
                   uint32_t target);

// Region checks of the apply: shared, overlapping, past the RAM, exact fill and disable
// and leave slot 0 applied at N 8,920 with that profile and table
void slot_regions(Bench& bench, const Profile& base_profile, uint64_t seed, Profile& full,
                  std::vector<uint16_t>& full_pi);

// Table access into a live region refused, into a quiesced one taken
void live_table_access(Bench& bench, const SlotOptions& options, const Profile& slot0, const Profile& slot1,
                       const std::vector<uint16_t>& pi1);

// Cycles per bit of two slots alternating against each slot's frames alone
struct SlotPerfOptions {
  int frames = 40;
  double limit_percent = 1.0;
  std::function<void()> restart;  // called after each phase's reset
};
void slot_perf(Bench& bench, const SlotOptions& options, const Profile& slot0, const std::vector<uint16_t>& pi0,
               const Profile& slot1, const std::vector<uint16_t>& pi1, const SlotPerfOptions& perf);

}  // namespace ftd
