// Half timing and engine stalls

#include "ftd_halves.h"

#include <algorithm>
#include <cstdio>

namespace ftd {

namespace {

// Items of the latency budget that do not depend on the profile
constexpr int kPipeline = 6;
constexpr int kStreamStart = 4;
constexpr int kReadLead = 8;
constexpr int kWriteDrain = 2;
constexpr int kOutputMaxLog = 17;
constexpr int kOutputLogMap = 14;
constexpr int kTailSplit = 34;
constexpr int kTermination = 10;
constexpr int kHandOff = 9;
constexpr int kOverlapExtra = 89;

struct Spread {
  uint64_t low = UINT64_MAX;
  uint64_t high = 0;
  uint64_t count = 0;
  void add(uint64_t value) {
    low = std::min(low, value);
    high = std::max(high, value);
    ++count;
  }
  std::string text() const {
    if (count == 0) return "none";
    if (low == high) return std::to_string(low);
    return std::to_string(low) + " to " + std::to_string(high);
  }
};

}  // namespace

HalfBudget half_budget(const Profile& profile, const BuildConfig& build) {
  const bool radix4 = build.radix == 4;
  const int window = radix4 ? 32 : 64;
  const int steps = radix4 ? (profile.n + 1) / 2 : profile.n;
  const int lag = std::max(radix4 ? profile.acq_len : 2 * profile.acq_len, 1);
  const int output = build.logmap ? kOutputLogMap : kOutputMaxLog;
  const int queues = radix4 ? kWriteDrain : 0;

  HalfBudget budget;
  budget.constituent2 = steps + lag + window + kPipeline + kStreamStart + (radix4 ? kReadLead : 0) + queues + output;
  budget.constituent1 = steps + lag + window + kPipeline + kStreamStart + queues + output + window;

  // Add the copy-in and the hand-over, less the overlap of the last half
  const int lanes_per_word = radix4 ? 16 : 8;
  const int copy = (profile.cw_len() + lanes_per_word - 1) / lanes_per_word;
  const int overlap = radix4 ? profile.acq_len + kOverlapExtra : 0;
  budget.frame = profile.iter_max * (budget.constituent1 + budget.constituent2) + copy + kTailSplit + kTermination +
                 kHandOff - overlap;
  return budget;
}

HalfMonitor::HalfMonitor(Bench& bench) : bench_(bench), build_(bench.model().build()) {
  half_end_name_ = build_.radix == 4 ? "ftd_pi_xw_done" : "ftd_llr_half_done";
}

bool HalfMonitor::find(const std::string& name, std::vector<Bench::PublicBit>& found) {
  found = bench_.public_bits(name);
  if (static_cast<int>(found.size()) == build_.engines) return true;
  bench_.error("half monitor: " + std::to_string(found.size()) + " public 1-bit signals " + name + " in the design, " +
               "expected one per engine (" + std::to_string(build_.engines) + ")");
  return false;
}

bool HalfMonitor::attach() {
  std::vector<Bench::PublicBit> start, c2, first, end, hold, starve;
  bool ok = find("ftd_seq_half_start", start);
  ok = find("ftd_seq_half_c2", c2) && ok;
  ok = find("ftd_seq_half_first", first) && ok;
  ok = find(half_end_name_, end) && ok;
  if (build_.radix == 4) {
    ok = find("ftd_eng_hold", hold) && ok;
    ok = find("ftd_eng_starve", starve) && ok;
  }
  if (!ok) return false;

  // Pair the sequencer of each engine with its extrinsic access unit in scope order
  engines_.assign(static_cast<size_t>(build_.engines), Engine());
  for (size_t e = 0; e < engines_.size(); ++e) {
    Engine& engine = engines_[e];
    engine.sequencer = start[e].scope;
    if (c2[e].scope != engine.sequencer || first[e].scope != engine.sequencer || end[e].scope != engine.sequencer) {
      bench_.error("half monitor: the half signals of engine " + std::to_string(e) + " are not in one scope (" +
                   engine.sequencer + ")");
      return false;
    }
    engine.half_start = start[e].value;
    engine.half_c2 = c2[e].value;
    engine.half_first = first[e].value;
    engine.half_end = end[e].value;
    if (build_.radix == 4) {
      if (starve[e].scope != hold[e].scope) {
        bench_.error("half monitor: ftd_eng_hold and ftd_eng_starve of engine " + std::to_string(e) +
                     " are not in one scope (" + hold[e].scope + ")");
        return false;
      }
      engine.access = hold[e].scope;
      engine.hold = hold[e].value;
      engine.starve = starve[e].value;
    }
    bench_.note("half monitor: engine " + std::to_string(e) + " sequencer " + engine.sequencer +
                (engine.access.empty() ? "" : ", extrinsic access " + engine.access));
  }
  attached_ = true;
  return true;
}

void HalfMonitor::sample(uint64_t cycle) {
  if (!attached_) return;
  for (size_t e = 0; e < engines_.size(); ++e) {
    Engine& engine = engines_[e];
    Half* half = engine.open ? &engine.frames.back().halves.back() : nullptr;

    // Count the stall cycles
    if (engine.hold != nullptr && *engine.hold) {
      ++engine.hold_cycles;
      if (half != nullptr) ++half->hold;
    }
    if (engine.starve != nullptr && *engine.starve) {
      ++engine.starve_cycles;
      if (half != nullptr) ++half->starve;
    }

    // Close the open half on its end pulse
    if (*engine.half_end) {
      if (half == nullptr) {
        bench_.error("half monitor: " + half_end_name_ + " of engine " + std::to_string(e) + " at cycle " +
                     std::to_string(cycle) + " with no half open");
      } else {
        half->end = cycle;
        engine.open = false;
      }
    }

    // Open a half, and a new frame at a first half whose constituent the frame has had
    if (*engine.half_start) {
      if (engine.open) {
        bench_.error("half monitor: engine " + std::to_string(e) + " starts a half at cycle " + std::to_string(cycle) +
                     " before the previous one ended");
        engine.frames.back().halves.pop_back();
      }
      const bool c2 = *engine.half_c2 != 0;
      const int constituent = c2 ? 2 : 1;
      if (engine.fresh || (*engine.half_first && (engine.frames.back().firsts & constituent)))
        engine.frames.push_back({cycle, 0, {}});
      engine.fresh = false;
      if (*engine.half_first) engine.frames.back().firsts |= constituent;
      Half opened;
      opened.c2 = c2;
      opened.start = cycle;
      engine.frames.back().halves.push_back(opened);
      engine.open = true;
    }
  }
}

void HalfMonitor::restart() {
  for (Engine& engine : engines_) {
    if (engine.open) {
      engine.frames.back().halves.pop_back();
      engine.open = false;
    }
    if (!engine.frames.empty() && engine.frames.back().halves.empty()) engine.frames.pop_back();
    if (!engine.frames.empty()) engine.frames.back().cut = true;
    engine.fresh = true;
  }
}

void HalfMonitor::report(const Profile& profile) {
  if (!attached_) {
    bench_.error("half monitor: not attached, no half timing");
    return;
  }
  const HalfBudget budget = half_budget(profile, build_);
  std::printf("HALVES build %s: budget %d cycles per constituent-1 half, %d per constituent-2 half, %d per frame "
              "(N %d, V %d, %d iterations). A half is counted from ftd_seq_half_start to the next one of its frame, "
              "the last half of a frame to %s (marked *).\n",
              build_.name.c_str(), budget.constituent1, budget.constituent2, budget.frame, profile.n, profile.acq_len,
              profile.iter_max, half_end_name_.c_str());

  Spread all_c1, all_c2, all_frames;
  uint64_t all_hold = 0, all_starve = 0;
  for (size_t e = 0; e < engines_.size(); ++e) {
    const Engine& engine = engines_[e];
    if (engine.open) bench_.error("half monitor: the last half of engine " + std::to_string(e) + " never ended");
    if (engine.frames.empty()) bench_.error("half monitor: engine " + std::to_string(e) + " ran no half");

    Spread c1, c2, frames;
    for (size_t f = 0; f < engine.frames.size(); ++f) {
      const Frame& frame = engine.frames[f];
      std::string line;
      uint64_t hold = 0, starve = 0;
      for (size_t h = 0; h < frame.halves.size(); ++h) {
        const Half& half = frame.halves[h];
        const bool last = h + 1 == frame.halves.size();
        uint64_t cycles = 0;
        if (!last) cycles = frame.halves[h + 1].start - half.start;
        else if (half.end != 0) cycles = half.end - half.start;
        if (!last) {
          (half.c2 ? c2 : c1).add(cycles);
          (half.c2 ? all_c2 : all_c1).add(cycles);
        }
        hold += half.hold;
        starve += half.starve;
        line += std::string(half.c2 ? " c2 " : " c1 ") + (last && half.end == 0 ? "open" : std::to_string(cycles)) +
                (last ? "*" : "");
      }
      std::string period = frame.cut ? "cut by a reset" : "last frame";
      if (f + 1 < engine.frames.size() && !frame.cut) {
        const uint64_t cycles = engine.frames[f + 1].start - frame.start;
        frames.add(cycles);
        period = std::to_string(cycles) + " cycles (budget " + std::to_string(budget.frame) + ")";
      }
      std::printf("HALVES engine %zu frame %zu from cycle %llu: %zu halves, %s, hold %llu, starve %llu\n", e, f,
                  static_cast<unsigned long long>(frame.start), frame.halves.size(), period.c_str(),
                  static_cast<unsigned long long>(hold), static_cast<unsigned long long>(starve));
      std::printf("HALVES engine %zu frame %zu halves:%s\n", e, f, line.c_str());
    }

    std::string stalls = "no stall signals at radix 2";
    if (build_.radix == 4)
      stalls = "ftd_eng_hold high " + std::to_string(engine.hold_cycles) + " cycles, ftd_eng_starve high " +
               std::to_string(engine.starve_cycles) + " cycles";
    std::printf("HALVES engine %zu: constituent-1 halves %s (budget %d), constituent-2 halves %s (budget %d), frames %s "
                "(budget %d), %s\n",
                e, c1.text().c_str(), budget.constituent1, c2.text().c_str(), budget.constituent2,
                frames.text().c_str(), budget.frame, stalls.c_str());
    if (frames.count > 0) {
      all_frames.add(frames.low);
      all_frames.add(frames.high);
    }
    all_hold += engine.hold_cycles;
    all_starve += engine.starve_cycles;
  }

  std::string stalls = "";
  if (build_.radix == 4)
    stalls = ", stall cycles over all engines: hold " + std::to_string(all_hold) + ", starve " +
             std::to_string(all_starve);
  std::printf("HALVES build %s: constituent-1 halves %s (budget %d), constituent-2 halves %s (budget %d), frames %s "
              "(budget %d)%s\n",
              build_.name.c_str(), all_c1.text().c_str(), budget.constituent1, all_c2.text().c_str(),
              budget.constituent2, all_frames.text().c_str(), budget.frame, stalls.c_str());
  std::fflush(stdout);
}

}  // namespace ftd
