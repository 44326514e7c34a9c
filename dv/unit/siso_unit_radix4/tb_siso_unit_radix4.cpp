// Radix-4 recursion unit testbench

#include <algorithm>
#include <array>
#include <chrono>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <string>
#include <vector>

#include "Vunit_radix4.h"
#include "ftd_channel.h"
#include "ftd_code.h"
#include "ftd_coverage.h"
#include "ftd_engine_model.h"
#include "ftd_siso_bench.h"
#include "verilated.h"

#if !(defined(FTD_UNIT4_FORWARD) && defined(FTD_UNIT4_LOGMAP))
#error "FTD_UNIT4_FORWARD and FTD_UNIT4_LOGMAP must match the parameters of the build"
#endif

namespace {

using ftd::ExactVector;
using ftd::GammaRow;
using ftd::get_field;
using ftd::MetricVector;
using ftd::put_field;
using Table = std::array<uint8_t, 8>;

constexpr bool kForward = FTD_UNIT4_FORWARD != 0;
constexpr bool kLogmap = FTD_UNIT4_LOGMAP != 0;

constexpr int kStates = ftd::kStates;
constexpr int kMetricBits = 12;
constexpr int kLabelBits = 4;
constexpr int kCorrBits = 4;
constexpr int kSpreadLimit = 2048;
constexpr int kFrameSteps = 1023;
constexpr int kRunsPerFrame = 100;
constexpr int kLongestRun = 160;
constexpr int kGapsBetweenFrames = 3;
constexpr int kMaxReports = 8;
constexpr int kMaxDraws = 50;

// Input buffer entry fields
constexpr int kApriLsb = 0;
constexpr int kApriBits = 7;
constexpr int kR1Lsb = 7;
constexpr int kLlrBits = 6;
constexpr int kSideLsb = 25;
constexpr int kSideBits = 14;
constexpr int kTxLsb = 6;
constexpr int kEntryBits = 39;

const Table kResetTable = {5, 3, 2, 1, 1, 1, 0, 0};
const Table kFullTable = {15, 15, 15, 15, 15, 15, 15, 15};
const Table kOddTable = {9, 0, 7, 3, 12, 1, 4, 2};

enum StartKind { kStartZero, kStartSeed, kStartRandom, kStartFrame, kStartKinds };
const char* const kStartNames[kStartKinds] = {"zero", "seed", "random", "frame"};

struct FrameSpec {
  const char* name;
  bool saturated;
  int constituent;
  bool other_poly;
  int agree_percent;
  Table table;
};

const FrameSpec kFrames[] = {
    {"awgn-c1", false, 0, false, 80, kResetTable},
    {"awgn-c2", false, 1, false, 80, kResetTable},
    {"awgn-c2-poly", false, 1, true, 70, kOddTable},
    {"saturated-c1", true, 0, false, 100, kFullTable},
    {"saturated-c2", true, 1, false, 100, kResetTable},
    {"saturated-c2-poly", true, 1, true, 90, kFullTable},
};
constexpr int kFrameKinds = sizeof kFrames / sizeof kFrames[0];

struct Frame {
  const FrameSpec* spec = nullptr;
  ftd::EngineParams params;
  std::vector<ftd::StepInput> steps;
  std::vector<GammaRow> gamma;
  MetricVector start{};       // alpha_0 or the termination vector
  ExactVector start_exact{};
};

enum ActionKind { kGap, kLoad, kRun };

// One enabled cycle of the stream, with what the unit must hold after it
struct Action {
  ActionKind kind = kGap;
  int frame = 0;
  int run = -1;
  bool single = false;
  bool run_with_load = false;
  int first_k = -1;
  int second_k = -1;
  uint64_t first_entry = 0;
  uint64_t second_entry = 0;
  MetricVector load{};
  MetricVector mid{};
  MetricVector next{};
};

struct Counts {
  long runs = 0;
  long pairs = 0;
  long singles = 0;
};

uint64_t field(int value, int lsb, int width) {
  return (static_cast<uint64_t>(value) & ((1ull << width) - 1)) << lsb;
}

// Pack a step as the input buffer holds it
uint64_t entry_of(const ftd::StepInput& in, int constituent) {
  uint64_t entry = field(in.apri, kApriLsb, kApriBits);
  for (int i = 0; i < 3; ++i) entry |= field(in.r[i], kR1Lsb + kLlrBits * i, kLlrBits);
  int side = constituent == 0 ? (in.rs & ((1 << kLlrBits) - 1)) | (in.tx << kTxLsb) : in.addr;
  return entry | field(side, kSideLsb, kSideBits);
}

uint64_t random_entry(ftd::Rng& rng) { return rng.next() & ((1ull << kEntryBits) - 1); }

void model_step(const ftd::EngineParams& params, const GammaRow& gamma, const MetricVector& in,
                const ExactVector& in_exact, MetricVector& out, ExactVector& out_exact) {
  if (kForward) {
    ftd::alpha_step(params, gamma, in, in_exact, out, out_exact);
  } else {
    ftd::beta_step(params, gamma, in, in_exact, out, out_exact);
  }
}

// Largest exact difference of the two max* candidates of any state
int widest_compare(const GammaRow& gamma, const ExactVector& exact) {
  int widest = 0;
  for (int s = 0; s < kStates; ++s) {
    int x0;
    int x1;
    if (kForward) {
      int j = s / 2;
      int a = s % 2;
      x0 = exact[j] + gamma[2 * j + a];
      x1 = exact[j + 8] + gamma[2 * (j + 8) + a];
    } else {
      int j = s % 8;
      x0 = exact[2 * j] + gamma[2 * s];
      x1 = exact[2 * j + 1] + gamma[2 * s + 1];
    }
    widest = std::max(widest, std::abs(x0 - x1));
  }
  return widest;
}

// Encode, send and split one frame, then add a-priori values within kappa
Frame make_frame(const FrameSpec& spec, uint64_t seed) {
  Frame frame;
  frame.spec = &spec;
  int kappa = spec.saturated ? 63 : 32;
  ftd::Profile profile =
      ftd::rate_profile(kFrameSteps, ftd::kRateThird, kappa, seed, spec.other_poly);
  std::vector<uint16_t> pi = ftd::make_perm(profile);
  frame.params = ftd::engine_params(profile, kLogmap, pi);
  for (int i = 0; i < 8; ++i) frame.params.corr[i] = spec.table[i];

  ftd::Rng rng(seed * 7919 + 17);
  ftd::Block block = ftd::send_block(profile, pi, rng, spec.saturated, 0.5, seed);
  ftd::FrameInput input = ftd::split_frame(frame.params, block.llrs);

  // Set the a-priori values, at kappa when saturated
  int c = spec.constituent;
  frame.steps = input.steps[c];
  for (int k = 0; k < kFrameSteps; ++k) {
    int bit = c == 0 ? block.bits[k] : block.bits[pi[k]];
    int agree = static_cast<int>(rng.below(100)) < spec.agree_percent ? 1 : -1;
    int magnitude = spec.saturated ? profile.kappa : static_cast<int>(rng.below(profile.kappa + 1));
    frame.steps[k].apri = agree * (bit ? -magnitude : magnitude);
  }
  frame.gamma.resize(kFrameSteps);
  for (int k = 0; k < kFrameSteps; ++k) {
    ftd::gamma_row(frame.params, c, frame.steps[k], frame.gamma[k]);
  }

  // Start from alpha_0 or from the termination vector
  if (kForward) {
    for (int s = 0; s < kStates; ++s) frame.start_exact[s] = s == 0 ? 0 : -384;
  } else {
    MetricVector beta_n = ftd::termination(frame.params, c, input.tail[c]);
    for (int s = 0; s < kStates; ++s) frame.start_exact[s] = ftd::signed12(beta_n[s] - beta_n[0]);
  }
  for (int s = 0; s < kStates; ++s) {
    frame.start[s] = static_cast<uint16_t>(ftd::wrap12(frame.start_exact[s]));
  }
  return frame;
}

// Draw a start vector of one kind, on a random part of the circle
void start_vector(StartKind kind, const Frame& frame, ftd::Rng& rng, MetricVector& metrics,
                  ExactVector& exact) {
  int base = static_cast<int>(rng.below(4096));
  int spread = 64 + static_cast<int>(rng.below(1000));
  for (int s = 0; s < kStates; ++s) {
    switch (kind) {
      case kStartZero:
        exact[s] = 0;
        break;
      case kStartSeed:
        exact[s] = -16 * static_cast<int>(rng.below(16));
        break;
      case kStartRandom:
        exact[s] = base - static_cast<int>(rng.below(spread + 1));
        break;
      default:
        exact[s] = frame.start_exact[s];
        break;
    }
  }
  if (kind == kStartSeed) exact[rng.below(kStates)] = 0;
  for (int s = 0; s < kStates; ++s) metrics[s] = static_cast<uint16_t>(ftd::wrap12(exact[s]));
}

class Bench {
 public:
  Bench(int argc, char** argv, uint64_t seed) : context_(new VerilatedContext), rng_(seed) {
    context_->commandArgs(argc, argv);
    context_->fatalOnError(false);
    top_.reset(new Vunit_radix4(context_.get()));
    top_->clk = 0;
    top_->enable = 0;
    top_->load_s2 = 0;
    top_->run_s3 = 0;
    top_->single_s3 = 0;
    top_->eval();
  }

  ~Bench() {
    top_->final();
    ftd::write_coverage(context_.get());
  }

  // Drive the stream of enabled cycles with stalls in between, checking
  // every cycle
  void play(const std::vector<Action>& actions, const std::vector<Frame>& frames,
            int stall_percent) {
    for (size_t i = 0; i < actions.size(); ++i) {
      const Action& action = actions[i];
      if (i == 0 || action.frame != actions[i - 1].frame) {
        std::printf("siso_unit_radix4: frame %s\n", frames[action.frame].spec->name);
        std::fflush(stdout);
      }

      // Stall for a few cycles with every other input at random
      while (static_cast<int>(rng_.below(100)) < stall_percent) {
        drive_config(frames[action.frame]);
        top_->enable = 0;
        top_->first_entry_s1 = random_entry(rng_);
        top_->second_entry_s1 = random_entry(rng_);
        top_->load_s2 = rng_.bit();
        top_->run_s3 = rng_.bit();
        top_->single_s3 = rng_.bit();
        drive_metrics(random_metrics());
        ++stalls_;
        cycle(action, "stall");
      }

      // Present the entries of the run two enabled cycles ahead
      drive_config(frames[action.frame]);
      top_->enable = 1;
      const Action* ahead = i + 2 < actions.size() ? &actions[i + 2] : nullptr;
      bool ahead_run = ahead && ahead->kind == kRun;
      top_->first_entry_s1 = ahead_run ? ahead->first_entry : random_entry(rng_);
      top_->second_entry_s1 =
          ahead_run && !ahead->single ? ahead->second_entry : random_entry(rng_);

      // Apply the action of this cycle
      top_->load_s2 = action.kind == kLoad;
      top_->run_s3 = action.kind == kRun || action.run_with_load;
      top_->single_s3 = action.kind == kRun ? action.single : rng_.bit();
      drive_metrics(action.kind == kLoad ? action.load : random_metrics());
      top_->eval();
      if (action.kind == kRun && !skipping_) check_next(action);

      if (action.kind == kLoad) {
        expected_metrics_ = action.load;
        skipping_ = false;
        ++loads_;
        if (action.run_with_load) ++loads_over_runs_;
      } else if (action.kind == kRun) {
        expected_mid_ = action.mid;
        expected_metrics_ = action.single ? action.mid : action.next;
        if (!skipping_) mid_known_ = true;
        ++run_cycles_;
      } else {
        ++gaps_;
      }
      cycle(action, action.kind == kLoad ? "load" : action.kind == kRun ? "run" : "gap");
    }
  }

  long cycles() const { return cycles_; }
  long stalls() const { return stalls_; }
  long gaps() const { return gaps_; }
  long loads() const { return loads_; }
  long loads_over_runs() const { return loads_over_runs_; }
  long run_cycles() const { return run_cycles_; }
  long hold_checks() const { return hold_checks_; }
  long next_checks() const { return next_checks_; }
  long failures() const { return failures_; }
  long failed_runs() const { return failed_runs_; }
  long assertion_errors() const { return context_->errorCount(); }

 private:
  void drive_config(const Frame& frame) {
    top_->c2 = frame.spec->constituent == 1;
    for (int b = 0; b < ftd::kBranches; ++b) {
      put_field(top_->labels.data(), kLabelBits * b, kLabelBits,
                frame.params.labels[frame.spec->constituent][b]);
    }
    uint32_t corr = 0;
    for (int i = 0; i < 8; ++i) {
      corr |= static_cast<uint32_t>(frame.spec->table[i]) << (kCorrBits * i);
    }
    top_->corr_table = corr;
  }

  void drive_metrics(const MetricVector& metrics) {
    for (int s = 0; s < kStates; ++s) {
      put_field(top_->load_metrics.data(), kMetricBits * s, kMetricBits, metrics[s]);
    }
  }

  MetricVector random_metrics() {
    MetricVector metrics;
    for (int s = 0; s < kStates; ++s) metrics[s] = static_cast<uint16_t>(rng_.below(4096));
    return metrics;
  }

  static MetricVector read(const uint32_t* words) {
    MetricVector metrics;
    for (int s = 0; s < kStates; ++s) {
      metrics[s] = static_cast<uint16_t>(get_field(words, kMetricBits * s, kMetricBits));
    }
    return metrics;
  }

  // Take one clock edge, then compare both registers with what they must hold
  void cycle(const Action& action, const char* kind) {
    ftd::clock_cycle(*top_, *context_);
    ++cycles_;
    if (skipping_) return;

    bool run = action.kind == kRun && top_->enable;
    if (!run) ++hold_checks_;
    compare(action, kind, "metrics", expected_metrics_, read(top_->metrics.data()));
    if (mid_known_) {
      compare(action, kind, "mid_metrics", expected_mid_, read(top_->mid_metrics.data()));
    }
  }

  void check_next(const Action& action) {
    ++next_checks_;
    compare(action, "run, before the edge", "next_mid_metrics", action.mid,
            read(top_->next_mid_metrics.data()));
    if (!action.single && !skipping_) {
      compare(action, "run, before the edge", "next_metrics", action.next,
              read(top_->next_metrics.data()));
    }
  }

  // Report a mismatch, then skip the rest of the run up to the next load
  void compare(const Action& action, const char* kind, const char* name,
               const MetricVector& expected, const MetricVector& seen) {
    if (seen == expected) return;
    ++failures_;
    ++failed_runs_;
    skipping_ = true;
    mid_known_ = false;
    if (failures_ > kMaxReports) return;
    std::printf("siso_unit_radix4: FAIL cycle %ld, %s, frame %d run %d", cycles_, kind,
                action.frame, action.run);
    if (action.kind == kRun) {
      std::printf(" steps %d", action.first_k);
      if (action.single) {
        std::printf(" single");
      } else {
        std::printf(" and %d", action.second_k);
      }
    }
    std::printf(": %s differs\n", name);
    std::printf("  state   ");
    for (int s = 0; s < kStates; ++s) std::printf(" %5d", s);
    std::printf("\n  expected");
    for (int s = 0; s < kStates; ++s) std::printf(" %5d", expected[s]);
    std::printf("\n  seen    ");
    for (int s = 0; s < kStates; ++s) std::printf(" %5d", seen[s]);
    std::printf("\n");
    if (action.kind == kRun) {
      std::printf("  first_entry_s1 0x%010llx second_entry_s1 0x%010llx c2 %d\n",
                  static_cast<unsigned long long>(action.first_entry),
                  static_cast<unsigned long long>(action.single ? 0 : action.second_entry),
                  top_->c2);
    }
    std::fflush(stdout);
  }

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vunit_radix4> top_;
  ftd::Rng rng_;
  MetricVector expected_metrics_{};
  MetricVector expected_mid_{};
  bool mid_known_ = false;
  bool skipping_ = true;
  long cycles_ = 0;
  long stalls_ = 0;
  long gaps_ = 0;
  long loads_ = 0;
  long loads_over_runs_ = 0;
  long run_cycles_ = 0;
  long hold_checks_ = 0;
  long next_checks_ = 0;
  long failures_ = 0;
  long failed_runs_ = 0;
};

// Plan the runs of one frame: a load, then pairs of steps in processing
// order with random gaps, and single steps where the length is odd
bool plan_frame(const Frame& frame, int frame_index, ftd::Rng& rng, int gap_percent,
                std::vector<Action>& actions, Counts& by_frame, Counts* by_start,
                long& singles_inside, long& redraws, int& widest) {
  for (int g = 0; g < kGapsBetweenFrames; ++g) {
    Action gap;
    gap.frame = frame_index;
    actions.push_back(gap);
  }

  for (int run = 0; run < kRunsPerFrame; ++run) {
    StartKind kind = run == 0 ? kStartFrame : static_cast<StartKind>(run % 3);
    int length = run == 0 ? kFrameSteps : 1 + static_cast<int>(rng.below(kLongestRun));
    if (run % 4 == 1) length |= 1;
    int origin = static_cast<int>(rng.below(kFrameSteps - length + 1));
    if (!kForward) origin += length;

    // Put the single step of an odd run inside it now and then
    int single_at = -1;
    if (length % 2 == 1) {
      single_at = run % 3 == 2 ? static_cast<int>(rng.below(length / 2 + 1)) : length / 2;
    }

    // Draw a start vector whose compares stay within the spread bound
    std::vector<Action> planned;
    bool within = false;
    for (int draw = 0; draw < kMaxDraws && !within; ++draw) {
      if (draw > 0) ++redraws;
      MetricVector metrics;
      ExactVector exact;
      start_vector(kind, frame, rng, metrics, exact);
      planned.clear();
      Action load;
      load.kind = kLoad;
      load.frame = frame_index;
      load.run = run;
      load.load = metrics;
      load.run_with_load = rng.below(8) == 0;
      planned.push_back(load);

      // Step the model through step k, noting the widest compare
      auto model_through = [&](int k, const MetricVector& in, const ExactVector& in_exact,
                               MetricVector& out, ExactVector& out_exact) {
        int compare = widest_compare(frame.gamma[k], in_exact);
        if (compare >= kSpreadLimit) within = false;
        widest = std::max(widest, compare);
        model_step(frame.params, frame.gamma[k], in, in_exact, out, out_exact);
      };

      within = true;
      int taken = 0;
      for (int action_index = 0; taken < length; ++action_index) {
        Action step;
        step.kind = kRun;
        step.frame = frame_index;
        step.run = run;
        step.single = action_index == single_at;
        step.first_k = kForward ? origin + taken : origin - 1 - taken;
        step.first_entry = entry_of(frame.steps[step.first_k], frame.spec->constituent);

        MetricVector mid;
        ExactVector mid_exact;
        model_through(step.first_k, metrics, exact, mid, mid_exact);
        step.mid = mid;
        if (step.single) {
          metrics = mid;
          exact = mid_exact;
          taken += 1;
        } else {
          step.second_k = kForward ? step.first_k + 1 : step.first_k - 1;
          step.second_entry = entry_of(frame.steps[step.second_k], frame.spec->constituent);
          model_through(step.second_k, mid, mid_exact, metrics, exact);
          step.next = metrics;
          taken += 2;
        }
        planned.push_back(step);
        if (!within) break;
      }
    }
    if (!within) {
      std::printf("siso_unit_radix4: FAIL frame %d run %d: no start vector of kind %s keeps "
                  "the compares within the spread bound\n",
                  frame_index, run, kStartNames[kind]);
      return false;
    }

    // Add the run to the stream with random gaps
    for (const Action& action : planned) {
      while (action.kind == kRun && static_cast<int>(rng.below(100)) < gap_percent) {
        Action gap;
        gap.frame = frame_index;
        gap.run = run;
        actions.push_back(gap);
      }
      actions.push_back(action);
      if (action.kind != kRun) continue;
      if (action.single) {
        ++by_frame.singles;
        ++by_start[kind].singles;
        if (&action != &planned.back()) ++singles_inside;
      } else {
        ++by_frame.pairs;
        ++by_start[kind].pairs;
      }
    }
    ++by_frame.runs;
    ++by_start[kind].runs;
  }
  return true;
}

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 51;
  for (int i = 1; i + 1 < argc; ++i) {
    if (std::string(argv[i]) == "--seed") seed = std::strtoull(argv[i + 1], nullptr, 10);
  }
  std::printf("siso_unit_radix4: FORWARD=%d LOGMAP=%d, seed %llu\n", kForward, kLogmap,
              static_cast<unsigned long long>(seed));
  auto started = std::chrono::steady_clock::now();

  // Build the frames and the stream of enabled cycles
  ftd::Rng rng(seed * 131 + (kForward ? 7 : 0) + (kLogmap ? 3 : 0));
  std::vector<Frame> frames;
  std::vector<Action> actions;
  Counts by_frame[kFrameKinds];
  Counts by_start[kStartKinds];
  long singles_inside = 0;
  long redraws = 0;
  int widest = 0;
  bool planned = true;
  for (int f = 0; f < kFrameKinds; ++f) {
    frames.push_back(make_frame(kFrames[f], seed * 1000 + f));
    planned = plan_frame(frames.back(), f, rng, 15, actions, by_frame[f], by_start,
                         singles_inside, redraws, widest) && planned;
  }
  std::printf("siso_unit_radix4: %zu frames of %d steps, %zu enabled cycles planned\n",
              frames.size(), kFrameSteps, actions.size());
  std::fflush(stdout);

  // Run the stream
  long failures = 0;
  long cycles = 0;
  bool clean = true;
  {
    Bench bench(argc, argv, seed * 17 + 5);
    bench.play(actions, frames, 20);
    failures = bench.failures();
    cycles = bench.cycles();

    // Report the vectors per class
    for (int f = 0; f < kFrameKinds; ++f) {
      std::printf("siso_unit_radix4: frame %-18s %4ld runs, %6ld pairs, %4ld single steps\n",
                  kFrames[f].name, by_frame[f].runs, by_frame[f].pairs, by_frame[f].singles);
    }
    for (int k = 0; k < kStartKinds; ++k) {
      std::printf("siso_unit_radix4: start %-18s %4ld runs, %6ld pairs, %4ld single steps\n",
                  kStartNames[k], by_start[k].runs, by_start[k].pairs, by_start[k].singles);
    }
    std::printf("siso_unit_radix4: %ld loads (%ld with run_s3), %ld gaps, %ld stall cycles, "
                "%ld single steps inside a run, %ld start vectors drawn again\n",
                bench.loads(), bench.loads_over_runs(), bench.gaps(), bench.stalls(),
                singles_inside, redraws);
    std::printf("siso_unit_radix4: widest compare %d, %ld run cycles, %ld next_* checks, "
                "%ld hold checks, %ld mismatches in %ld runs, %ld assertion failures\n",
                widest, bench.run_cycles(), bench.next_checks(), bench.hold_checks(), failures,
                bench.failed_runs(), bench.assertion_errors());
    if (bench.assertion_errors() > 0) clean = false;

    // Fail a class that drew no vectors, or a stream that left runs out
    long steps_taken = 0;
    for (int f = 0; f < kFrameKinds; ++f) {
      if (by_frame[f].pairs == 0 || by_frame[f].singles == 0) {
        std::printf("siso_unit_radix4: FAIL frame %s drew no pairs or no single steps\n",
                    kFrames[f].name);
        clean = false;
      }
      steps_taken += by_frame[f].pairs + by_frame[f].singles;
    }
    if (bench.stalls() == 0 || bench.gaps() == 0 || singles_inside == 0 ||
        bench.loads_over_runs() == 0) {
      std::printf("siso_unit_radix4: FAIL the stream lacks stalls, gaps, loads with run_s3 or "
                  "single steps inside a run\n");
      clean = false;
    }
    if (bench.run_cycles() != steps_taken) {
      std::printf("siso_unit_radix4: FAIL %ld run cycles taken, %ld planned\n", bench.run_cycles(),
                  steps_taken);
      clean = false;
    }
  }

  double seconds =
      std::chrono::duration<double>(std::chrono::steady_clock::now() - started).count();
  bool pass = planned && clean && failures == 0;
  std::printf("siso_unit_radix4: FORWARD=%d LOGMAP=%d: %ld cycles, %ld mismatches, %.1f s\n",
              kForward, kLogmap, cycles, failures, seconds);
  std::printf("siso_unit_radix4: %s\n", pass ? "PASS" : "FAIL");
  return pass ? 0 : 1;
}
