// Half timing and engine stalls

#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "ftd_bench.h"

namespace ftd {

// Cycles per half and per frame of the latency budget, for fixed iterations
struct HalfBudget {
  int constituent1 = 0;
  int constituent2 = 0;
  int frame = 0;
};
HalfBudget half_budget(const Profile& profile, const BuildConfig& build);

class HalfMonitor {
 public:
  explicit HalfMonitor(Bench& bench);

  // Find the sequencer and extrinsic access signals of every engine. A
  // missing signal is an error of the run.
  bool attach();

  // Call once per cycle out of reset
  void sample(uint64_t cycle);

  // End the records of every engine at a reset, without the half it cut
  void restart();

  // Print every half and frame with the budget and the stall counts, and
  // fail on a half that never ended or on no half at all
  void report(const Profile& profile);

 private:
  struct Half {
    bool c2 = false;
    uint64_t start = 0;
    uint64_t end = 0;
    uint64_t hold = 0;
    uint64_t starve = 0;
  };
  struct Frame {
    uint64_t start = 0;
    int firsts = 0;  // constituents whose first half has started, bit 0 for 1 and bit 1 for 2
    std::vector<Half> halves;
    bool cut = false;  // ended by a reset
  };
  struct Engine {
    std::string sequencer;
    std::string access;
    const uint8_t* half_start = nullptr;
    const uint8_t* half_c2 = nullptr;
    const uint8_t* half_first = nullptr;
    const uint8_t* half_end = nullptr;
    const uint8_t* hold = nullptr;
    const uint8_t* starve = nullptr;
    bool open = false;
    bool fresh = true;  // the next half starts a frame
    std::vector<Frame> frames;
    uint64_t hold_cycles = 0;
    uint64_t starve_cycles = 0;
  };

  bool find(const std::string& name, std::vector<Bench::PublicBit>& found);

  Bench& bench_;
  BuildConfig build_;
  std::string half_end_name_;
  std::vector<Engine> engines_;
  bool attached_ = false;
};

}  // namespace ftd
