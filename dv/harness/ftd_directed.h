// Directed cases of the top-level harness

#pragma once

#include <cstdint>
#include <functional>
#include <string>

#include "ftd_bench.h"
#include "ftd_slots.h"

namespace ftd {

enum DirectedCase {
  kDirectedNone = 0,
  kDirectedHeldSeq,
  kDirectedTrackedApply,
  kDirectedApplyFlush,
  kDirectedSelectToggle,
  kDirectedSlotEdge,
  kDirectedAcquireApply,
  kDirectedLeadApply,
  kDirectedAcquireLower,
  kDirectedCases
};

struct DirectedOptions {
  int scenario = kDirectedNone;
  int change = 64;            // N of the new code less N of the old one
  uint64_t hold = 4000;       // cycles the first record waits with the egress held
  int toggles = 4;            // frames whose slot sample is followed by a SELECT toggle
  int lead_slip = 0;          // symbols inserted ahead of the old-code frame's marker
  int apply_at = -1;          // symbols from the old-code frame's marker to the apply, -1 for the case default,
                              // or the stream position of the apply in acqapplylower
};

// Take one directed option, reading its value through next; false when the
// argument is not one
bool parse_directed_option(const std::string& arg, const std::function<std::string()>& next,
                           DirectedOptions& options, StreamOptions& stream, SlotOptions& slots);
const char* directed_usage();

// Run the chosen case after the configuration, leaving the drain to the caller
void run_directed_case(Bench& bench, const DirectedOptions& options, const SlotOptions& slots, const Profile& slot0,
                       const Profile& slot1, uint32_t target);

// Checks of the chosen case once the stream has ended and drained
void finish_directed_case(Bench& bench, const DirectedOptions& options);

}  // namespace ftd
