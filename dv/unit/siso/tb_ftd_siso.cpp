// Recursion core testbench

#include <algorithm>
#include <array>
#include <chrono>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <dirent.h>
#include <memory>
#include <string>
#include <vector>

#include "Vftd_siso.h"
#include "ftd_channel.h"
#include "ftd_code.h"
#include "ftd_coverage.h"
#include "ftd_engine_model.h"
#include "ftd_siso_bench.h"
#include "verilated.h"

#ifndef FTD_SISO_LOGMAP
#error "FTD_SISO_LOGMAP must match the LOGMAP parameter of the model under test"
#endif
#ifndef FTD_SISO_RADIX
#error "FTD_SISO_RADIX must match the RADIX parameter of the model under test"
#endif

namespace {

using ftd::get_field;
using ftd::kRates;
using ftd::put_field;

constexpr int kMetricBits = 12;
constexpr int kLlrBits = 6;
constexpr int kApriBits = 7;
constexpr int kTailFields = 32;
constexpr long kTermTimeout = 64;
constexpr int kReportCycles = 1784;  // report the half length from this N on
constexpr int kRadix = FTD_SISO_RADIX;
constexpr int kSteps = kRadix / 2;
constexpr int kTxBits = 4;
constexpr int kAddrBits = 14;
constexpr int kVectorBits = 16 * kMetricBits;
constexpr int kWindowPairs = 32;

struct Case {
  std::string name;
  int n = 300;
  int rate = 1;
  int acq_len = 80;
  int iterations = 2;
  double ebn0 = 1.0;
  bool saturated = false;
  int kappa = 32;
  int stall_percent = 0;
  int hold_percent = 0;  // radix-4 only: cycles with ftd_eng_hold high
  bool other_poly = false;
  int reset_cycle = 0;  // reset in the first half after this many cycles
  std::string profile;  // profile file, used as it stands when given
  uint64_t seed = 1;
};

// Case of a generated frame, with every other field at its default
Case sized_case(const std::string& name, int n, int acq_len, int rate, int iterations,
                uint64_t seed) {
  Case test;
  test.name = name;
  test.n = n;
  test.acq_len = acq_len;
  test.rate = rate;
  test.iterations = iterations;
  test.seed = seed;
  return test;
}

// Saturated channel values with kappa at its maximum
Case saturated_case(const std::string& name, int n, int acq_len, int rate, int iterations,
                    uint64_t seed) {
  Case test = sized_case(name, n, acq_len, rate, iterations, seed);
  test.saturated = true;
  test.kappa = 63;
  return test;
}

int to_unsigned(int value, int width) { return value & ((1 << width) - 1); }

uint64_t slice(uint64_t word, int lsb, int width) { return (word >> lsb) & ((1ull << width) - 1); }

class Bench {
 public:
  Bench(int argc, char** argv) : context_(new VerilatedContext) {
    context_->commandArgs(argc, argv);
    context_->fatalOnError(false);
    top_.reset(new Vftd_siso(context_.get()));
  }

  ~Bench() {
    top_->final();
    ftd::write_coverage(context_.get());
  }

  // Run one frame through every half of the model's schedule
  bool run(const Case& test) {
    failures_ = 0;
    long errors_before = context_->errorCount();
    reset();

    // Build the profile and the received frame
    ftd::Profile profile;
    if (!test.profile.empty()) {
      std::string error;
      if (!ftd::read_profile(test.profile, profile, error)) {
        fail("cannot read profile " + test.profile + ": " + error);
        return false;
      }
    } else {
      profile = ftd::rate_profile(test.n, test.rate, test.kappa, test.seed, test.other_poly);
      profile.acq_len = test.acq_len;
    }
    int n = profile.n;
    int acq_len = profile.acq_len;
    std::vector<uint16_t> pi = ftd::make_perm(profile);
    ftd::EngineParams params = ftd::engine_params(profile, FTD_SISO_LOGMAP != 0, pi);

    ftd::Rng rng(test.seed * 7919 + 17);
    std::vector<int> llrs =
        ftd::send_block(profile, pi, rng, test.saturated, test.ebn0, test.seed).llrs;

    // Reference schedule with every half traced
    ftd::EngineOptions options;
    options.bound = test.iterations;
    options.trace = true;
    options.check_spread = true;
    ftd::EngineResult result = ftd::decode_frame(params, llrs, options);
    ftd::FrameInput input = ftd::split_frame(params, llrs);
    std::array<int, kTailFields> tail = ftd::tail_fields(input);

    std::printf("siso: case %s: N=%d rate %.3f V=%d halves=%zu kappa=%d spread=%d%s%s%s%s\n",
                test.name.c_str(), n, profile.rate(), acq_len, result.trace.size(),
                profile.kappa, result.max_spread, test.saturated ? " saturated" : "",
                test.stall_percent ? " stalls" : "", test.hold_percent ? " holds" : "",
                test.reset_cycle ? " reset" : "");
    std::fflush(stdout);

    // Profile bus
    top_->ftd_csr_n = n;
    top_->ftd_csr_acq_len = acq_len;
    for (int branch = 0; branch < ftd::kBranches; ++branch) {
      put_field(top_->ftd_csr_labels_a.data(), 4 * branch, 4, params.labels[0][branch]);
      put_field(top_->ftd_csr_labels_b.data(), 4 * branch, 4, params.labels[1][branch]);
    }
    uint32_t corr = 0;
    for (int i = 0; i < 8; ++i) corr |= static_cast<uint32_t>(params.corr[i] & 15) << (4 * i);
    top_->ftd_csr_corr = corr;
    for (int field = 0; field < kTailFields; ++field) {
      put_field(top_->ftd_bm_tail.data(), kLlrBits * field, kLlrBits,
                to_unsigned(tail[field], kLlrBits));
    }

    // Reset in the middle of the first half, then start again at once
    if (test.reset_cycle > 0) {
      if (!terminate()) return false;
      run_any_half(test, params, result.trace.front(), test.reset_cycle);
      reset();
    }

    // Termination init, then every half
    if (!terminate()) return false;
    for (const ftd::HalfTrace& half : result.trace) {
      if (!run_any_half(test, params, half, 0)) break;
    }

    long assertion_errors = context_->errorCount() - errors_before;
    if (assertion_errors > 0) {
      std::printf("siso: FAIL %s: %ld assertion failures\n", test.name.c_str(),
                  assertion_errors);
      ++failures_;
    }
    return failures_ == 0;
  }

  // Assert reset between edges and leave it right before an edge, so the next
  // access lands in the first cycle after reset
  void reset() {
    top_->rst_n = 1;
    top_->eval();
    top_->rst_n = 0;
    top_->ftd_siso_in_valid = 0;
    top_->ftd_siso_in_single = 0;
    top_->ftd_eng_hold = 0;
    top_->ftd_seq_half_start = 0;
    top_->ftd_seq_term_start = 0;
    top_->eval();
    for (int i = 0; i < 3; ++i) cycle();
    top_->rst_n = 1;
    top_->eval();
  }

  long cycles() const { return cycles_; }
  long hold_cycles() const { return hold_cycles_; }
  long starve_cycles() const { return starve_cycles_; }
  long single_pairs() const { return single_pairs_; }

 private:
  void cycle() {
    ftd::clock_cycle(*top_, *context_);
    ++cycles_;
  }

  bool terminate() {
    top_->ftd_seq_term_start = 1;
    cycle();
    top_->ftd_seq_term_start = 0;
    long waited = 0;
    while (!top_->ftd_siso_term_done) {
      cycle();
      if (++waited > kTermTimeout) {
        fail("termination init did not finish");
        return false;
      }
    }
    return true;
  }

  void fail(const std::string& message) {
    if (failures_ < 10) std::printf("siso: FAIL %s\n", message.c_str());
    ++failures_;
  }

  // Check that a finished half took and gave every step or pair
  void check_counts(const ftd::HalfTrace& half, const char* unit, int expected, int sent,
                    int received, int n) {
    std::string where = "half " + std::to_string(half.h) + ": ";
    if (received != expected) {
      fail(where + std::to_string(received) + " output " + unit + " for N=" + std::to_string(n));
    }
    if (sent != expected) fail(where + "only " + std::to_string(sent) + " " + unit + " taken");
  }

  void drive_step(const ftd::StepInput& in) {
    top_->ftd_siso_in_apri = to_unsigned(in.apri, kApriBits);
    top_->ftd_siso_in_rs = to_unsigned(in.rs, kLlrBits);
    top_->ftd_siso_in_r1 = to_unsigned(in.r[0], kLlrBits);
    top_->ftd_siso_in_r2 = to_unsigned(in.r[1], kLlrBits);
    top_->ftd_siso_in_r3 = to_unsigned(in.r[2], kLlrBits);
    top_->ftd_siso_in_tx = in.tx;
    top_->ftd_siso_in_addr = in.addr;
  }

  // Compare one output step with the model
  void check_output(const ftd::HalfTrace& half, int index, int expected_k, int n) {
    char where[96];
    std::snprintf(where, sizeof where, "half %d step %d (k=%d)", half.h, index, expected_k);
    int k = top_->ftd_siso_out_k;
    if (k != expected_k) {
      fail(std::string(where) + ": k is " + std::to_string(k));
      return;
    }
    const ftd::StepTrace& step = half.steps[expected_k];
    for (int s = 0; s < ftd::kStates; ++s) {
      int alpha = get_field(top_->ftd_siso_out_alpha.data(), kMetricBits * s, kMetricBits);
      int beta = get_field(top_->ftd_siso_out_beta.data(), kMetricBits * s, kMetricBits);
      if (alpha != step.alpha[s]) {
        fail(std::string(where) + ": alpha(" + std::to_string(s) + ") is " +
             std::to_string(alpha) + ", model " + std::to_string(step.alpha[s]));
      }
      if (beta != step.beta[s]) {
        fail(std::string(where) + ": beta(" + std::to_string(s) + ") is " +
             std::to_string(beta) + ", model " + std::to_string(step.beta[s]));
      }
    }
    const ftd::StepInput& in = step.in;
    bool inputs_match = top_->ftd_siso_out_apri == to_unsigned(in.apri, kApriBits) &&
                        top_->ftd_siso_out_rs == to_unsigned(in.rs, kLlrBits) &&
                        top_->ftd_siso_out_r1 == to_unsigned(in.r[0], kLlrBits) &&
                        top_->ftd_siso_out_r2 == to_unsigned(in.r[1], kLlrBits) &&
                        top_->ftd_siso_out_r3 == to_unsigned(in.r[2], kLlrBits) &&
                        top_->ftd_siso_out_tx == in.tx && top_->ftd_siso_out_addr == in.addr;
    if (!inputs_match) fail(std::string(where) + ": step inputs differ");
    bool last = index == n - 1;
    if (top_->ftd_siso_out_last != (last ? 1 : 0)) fail(std::string(where) + ": last flag");
  }

  // Run one half against its trace, or only its first cycles when stop_after
  // is set
  bool run_half(const Case& test, const ftd::EngineParams& params, const ftd::HalfTrace& half,
                long stop_after) {
    int n = params.n;
    std::vector<int> order = ftd::output_order(n);
    ftd::Rng stall_rng(test.seed * 31 + half.h);
    long lag = params.acq_len == 0 ? 1 : 2L * params.acq_len;
    long limit = 4L * (n + lag + 128) * (test.stall_percent ? 4 : 1);

    top_->ftd_seq_half_c2 = half.constituent == 1;
    top_->ftd_seq_half_first = half.first;
    top_->ftd_seq_half_start = 1;
    cycle();
    top_->ftd_seq_half_start = 0;

    int sent = 0;
    int received = 0;
    bool done = false;
    long spent = 0;
    while (!done) {
      // Offer the next step, with gaps when stalls are on
      bool offer = sent < n &&
                   (test.stall_percent == 0 ||
                    static_cast<int>(stall_rng.below(100)) >= test.stall_percent);
      top_->ftd_siso_in_valid = offer;
      if (offer) drive_step(half.steps[sent].in);
      top_->eval();
      bool accepted = offer && top_->ftd_siso_in_ready;
      cycle();
      if (accepted) ++sent;

      if (top_->ftd_siso_out_valid) {
        if (received >= n) {
          fail("half " + std::to_string(half.h) + ": more than N output steps");
        } else {
          check_output(half, received, order[received], n);
        }
        ++received;
      }
      if (top_->ftd_siso_half_done) done = true;
      if (stop_after > 0 && spent + 1 >= stop_after) return true;
      if (++spent > limit) {
        fail("half " + std::to_string(half.h) + ": watchdog after " + std::to_string(spent) +
             " cycles, " + std::to_string(sent) + " sent, " + std::to_string(received) +
             " received");
        return false;
      }
      if (failures_ >= 10) return false;
    }
    top_->ftd_siso_in_valid = 0;
    check_counts(half, "steps", n, sent, received, n);
    if (test.stall_percent == 0 && n >= kReportCycles) {
      std::printf("siso: half %d: %ld cycles from start to done, N + lag + 64 + %ld\n", half.h,
                  spent + 1, spent + 1 - (n + lag + 64));
    }
    return failures_ == 0;
  }

  bool run_any_half(const Case& test, const ftd::EngineParams& params, const ftd::HalfTrace& half,
                    long stop_after) {
    if (kRadix == 4) return run_pair_half(test, params, half, stop_after);
    return run_half(test, params, half, stop_after);
  }

  // Drive one input pair, with junk in the high step of a single pair
  void drive_pair(const ftd::HalfTrace& half, int pair, int n, ftd::Rng& rng) {
    uint64_t apri = 0, rs = 0, r1 = 0, r2 = 0, r3 = 0, tx = 0, addr = 0;
    for (int h = 0; h < 2; ++h) {
      int k = 2 * pair + h;
      ftd::StepInput in;
      if (k < n) {
        in = half.steps[k].in;
      } else {
        in.apri = static_cast<int>(rng.below(128));
        in.rs = static_cast<int>(rng.below(64));
        for (int i = 0; i < 3; ++i) in.r[i] = static_cast<int>(rng.below(64));
        in.tx = static_cast<uint8_t>(rng.below(16));
        in.addr = static_cast<uint16_t>(rng.below(1 << kAddrBits));
      }
      apri |= static_cast<uint64_t>(to_unsigned(in.apri, kApriBits)) << (kApriBits * h);
      rs |= static_cast<uint64_t>(to_unsigned(in.rs, kLlrBits)) << (kLlrBits * h);
      r1 |= static_cast<uint64_t>(to_unsigned(in.r[0], kLlrBits)) << (kLlrBits * h);
      r2 |= static_cast<uint64_t>(to_unsigned(in.r[1], kLlrBits)) << (kLlrBits * h);
      r3 |= static_cast<uint64_t>(to_unsigned(in.r[2], kLlrBits)) << (kLlrBits * h);
      tx |= static_cast<uint64_t>(in.tx & 15) << (kTxBits * h);
      addr |= static_cast<uint64_t>(in.addr) << (kAddrBits * h);
    }
    top_->ftd_siso_in_apri = apri;
    top_->ftd_siso_in_rs = rs;
    top_->ftd_siso_in_r1 = r1;
    top_->ftd_siso_in_r2 = r2;
    top_->ftd_siso_in_r3 = r3;
    top_->ftd_siso_in_tx = tx;
    top_->ftd_siso_in_addr = addr;
    top_->ftd_siso_in_single = 2 * pair + 1 == n;
  }

  // Compare one output pair with the model, both steps or the low one alone
  void check_pair(const ftd::HalfTrace& half, int index, int expected_k, int n) {
    char where[96];
    std::snprintf(where, sizeof where, "half %d pair %d (k=%d)", half.h, index, expected_k);
    int k = top_->ftd_siso_out_k;
    if (k != expected_k) {
      fail(std::string(where) + ": k is " + std::to_string(k));
      return;
    }
    bool single = expected_k + 1 == n;
    if (top_->ftd_siso_out_single != (single ? 1 : 0)) fail(std::string(where) + ": single flag");
    if (single) ++single_pairs_;
    uint64_t apri = top_->ftd_siso_out_apri;
    uint64_t rs = top_->ftd_siso_out_rs;
    uint64_t r1 = top_->ftd_siso_out_r1;
    uint64_t r2 = top_->ftd_siso_out_r2;
    uint64_t r3 = top_->ftd_siso_out_r3;
    uint64_t tx = top_->ftd_siso_out_tx;
    uint64_t addr = top_->ftd_siso_out_addr;
    for (int h = 0; h < (single ? 1 : 2); ++h) {
      const ftd::StepTrace& step = half.steps[expected_k + h];
      for (int s = 0; s < ftd::kStates; ++s) {
        int lsb = kVectorBits * h + kMetricBits * s;
        int alpha = get_field(top_->ftd_siso_out_alpha.data(), lsb, kMetricBits);
        int beta = get_field(top_->ftd_siso_out_beta.data(), lsb, kMetricBits);
        if (alpha != step.alpha[s]) {
          fail(std::string(where) + ": step " + std::to_string(expected_k + h) + " alpha(" +
               std::to_string(s) + ") is " + std::to_string(alpha) + ", model " +
               std::to_string(step.alpha[s]));
        }
        if (beta != step.beta[s]) {
          fail(std::string(where) + ": step " + std::to_string(expected_k + h) + " beta(" +
               std::to_string(s) + ") is " + std::to_string(beta) + ", model " +
               std::to_string(step.beta[s]));
        }
      }
      const ftd::StepInput& in = step.in;
      bool inputs_match =
          slice(apri, kApriBits * h, kApriBits) ==
              static_cast<uint64_t>(to_unsigned(in.apri, kApriBits)) &&
          slice(rs, kLlrBits * h, kLlrBits) == static_cast<uint64_t>(to_unsigned(in.rs, kLlrBits)) &&
          slice(r1, kLlrBits * h, kLlrBits) ==
              static_cast<uint64_t>(to_unsigned(in.r[0], kLlrBits)) &&
          slice(r2, kLlrBits * h, kLlrBits) ==
              static_cast<uint64_t>(to_unsigned(in.r[1], kLlrBits)) &&
          slice(r3, kLlrBits * h, kLlrBits) ==
              static_cast<uint64_t>(to_unsigned(in.r[2], kLlrBits)) &&
          slice(tx, kTxBits * h, kTxBits) == in.tx && slice(addr, kAddrBits * h, kAddrBits) == in.addr;
      if (!inputs_match) {
        fail(std::string(where) + ": inputs of step " + std::to_string(expected_k + h) + " differ");
      }
    }
    bool last = index == (n + 1) / 2 - 1;
    if (top_->ftd_siso_out_last != (last ? 1 : 0)) fail(std::string(where) + ": last flag");
  }

  // Run one radix-4 half with input gaps and hold pulses, taking an output
  // pair and the end of the half only in cycles with the hold low
  bool run_pair_half(const Case& test, const ftd::EngineParams& params, const ftd::HalfTrace& half,
                     long stop_after) {
    int n = params.n;
    int pairs = (n + 1) / 2;
    std::vector<int> order;
    for (int k : ftd::output_order(n)) {
      if (k % 2 == 0) order.push_back(k);
    }
    ftd::Rng gap_rng(test.seed * 31 + half.h);
    ftd::Rng hold_rng(test.seed * 57 + half.h);
    ftd::Rng junk_rng(test.seed * 89 + half.h);
    int acq_pairs = (params.acq_len + 1) / 2;
    long lag = acq_pairs == 0 ? 1 : 2L * acq_pairs;
    bool slowed = test.stall_percent != 0 || test.hold_percent != 0;
    long limit = 4L * (pairs + lag + 64) * (slowed ? 4 : 1);
    auto held = [&]() {
      return test.hold_percent != 0 && static_cast<int>(hold_rng.below(100)) < test.hold_percent;
    };

    // Start, possibly while the engine is held
    top_->ftd_seq_half_c2 = half.constituent == 1;
    top_->ftd_seq_half_first = half.first;
    top_->ftd_seq_half_start = 1;
    top_->ftd_siso_in_valid = 0;
    top_->ftd_eng_hold = held();
    cycle();
    top_->ftd_seq_half_start = 0;

    int sent = 0;
    int received = 0;
    bool offering = false;
    bool done = false;
    long spent = 0;
    while (!done) {
      bool hold = held();
      top_->ftd_eng_hold = hold;
      if (!offering && sent < pairs &&
          (test.stall_percent == 0 ||
           static_cast<int>(gap_rng.below(100)) >= test.stall_percent)) {
        offering = true;
        drive_pair(half, sent, n, junk_rng);
      }
      top_->ftd_siso_in_valid = offering;
      top_->eval();
      bool accepted = offering && top_->ftd_siso_in_ready;
      if (hold) {
        ++hold_cycles_;
        if (top_->ftd_siso_in_ready) fail("half " + std::to_string(half.h) + ": ready while held");
        if (top_->ftd_eng_starve) fail("half " + std::to_string(half.h) + ": starve while held");
      } else {
        if (top_->ftd_eng_starve) ++starve_cycles_;
        if (top_->ftd_siso_out_valid) {
          if (received >= pairs) {
            fail("half " + std::to_string(half.h) + ": more output pairs than ceil(N/2)");
          } else {
            check_pair(half, received, order[received], n);
          }
          ++received;
        }
        if (top_->ftd_siso_half_done) done = true;
      }
      cycle();
      if (accepted) {
        ++sent;
        offering = false;
      }
      if (stop_after > 0 && spent + 1 >= stop_after) return true;
      if (++spent > limit) {
        fail("half " + std::to_string(half.h) + ": watchdog after " + std::to_string(spent) +
             " cycles, " + std::to_string(sent) + " pairs sent, " + std::to_string(received) +
             " received");
        return false;
      }
      if (failures_ >= 10) return false;
    }
    top_->ftd_siso_in_valid = 0;
    top_->ftd_eng_hold = 0;
    check_counts(half, "pairs", pairs, sent, received, n);
    if (!slowed) {
      long expected = pairs + lag + kWindowPairs;
      if (n >= kReportCycles || half.h == 0) {
        std::printf("siso: half %d: %ld cycles from start to done, ceil(N/2) + lag + 32 + %ld\n",
                    half.h, spent, spent - expected);
      }
      half_lengths_.push_back(spent - expected);
    }
    return failures_ == 0;
  }

 public:
  // Every unstalled radix-4 half must take the same cycles over its pairs,
  // lag and window
  bool half_lengths_agree() const {
    for (long extra : half_lengths_) {
      if (extra != half_lengths_.front()) return false;
    }
    return true;
  }
  long half_length_extra() const { return half_lengths_.empty() ? -1 : half_lengths_.front(); }
  size_t half_length_count() const { return half_lengths_.size(); }

 private:
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vftd_siso> top_;
  int failures_ = 0;
  long cycles_ = 0;
  long hold_cycles_ = 0;
  long starve_cycles_ = 0;
  long single_pairs_ = 0;
  std::vector<long> half_lengths_;
};

std::vector<Case> ci_cases() {
  std::vector<Case> cases;

  // Every acquisition length, short frames, two iterations so seeds are used
  for (int v = 0; v <= 128; ++v) {
    Case test = sized_case("sweep-v" + std::to_string(v), 256 + (v * 53) % 200, v, v % 4, 2,
                           1000 + v);
    test.stall_percent = (v % 5 == 0) ? 30 : 0;
    cases.push_back(test);
  }

  // N a multiple of the window, where the last window is full
  int whole_sizes[] = {320, 448};
  int whole_lengths[] = {0, 64, 127, 128};
  for (int size : whole_sizes) {
    for (int v : whole_lengths) {
      cases.push_back(sized_case("whole-n" + std::to_string(size) + "-v" + std::to_string(v),
                                 size, v, (size + v) % 4, 2, 1500 + size + v));
    }
  }

  // One to three steps in the last window, where seeds are recorded in
  // consecutive cycles when V mod 64 is below the window length
  int short_sizes[] = {257, 258, 259, 321};
  int short_lengths[] = {0, 1, 2, 63, 65, 66, 127, 128};
  for (int size : short_sizes) {
    for (int v : short_lengths) {
      cases.push_back(sized_case("short-n" + std::to_string(size) + "-v" + std::to_string(v),
                                 size, v, v % 4, 2, 1700 + size + v));
    }
  }

  // All four rates, N not a multiple of the window
  for (int rate = 0; rate < 4; ++rate) {
    Case test = sized_case(std::string("rate-") + kRates[rate].name, 300, 80, rate, 3, 2000 + rate);
    test.other_poly = rate == 2;
    cases.push_back(test);
  }

  Case medium = sized_case("n1784", 1784, 80, 3, 2, 3001);
  medium.ebn0 = 0.5;
  cases.push_back(medium);

  Case large = sized_case("n8920", 8920, 80, 1, 2, 3002);
  large.ebn0 = 0.8;
  cases.push_back(large);

  // Saturated channel values with the widest extrinsic range
  cases.push_back(saturated_case("saturated", 512, 128, 3, 4, 4001));

  // Reset in mid-traffic, at points in the first window, in acquisition and
  // in the drain
  int reset_points[] = {5, 200, 520};
  for (int point : reset_points) {
    Case test = sized_case("reset-" + std::to_string(point), 300, 96, point % 4, 2, 6000 + point);
    test.reset_cycle = point;
    cases.push_back(test);
  }

  Case stalled = sized_case("stalls", 700, 100, 0, 2, 5001);
  stalled.stall_percent = 50;
  cases.push_back(stalled);
  return cases;
}

// One case per profile file of the project, as the model reads it
bool profile_cases(const std::string& folder, int iterations, std::vector<Case>& cases) {
  DIR* dir = opendir(folder.c_str());
  if (!dir) {
    std::printf("siso: FAIL cannot open profile folder %s\n", folder.c_str());
    return false;
  }
  std::vector<std::string> names;
  while (dirent* entry = readdir(dir)) {
    std::string name = entry->d_name;
    if (name.rfind("profile_", 0) == 0 && name.size() > 4 &&
        name.compare(name.size() - 4, 4, ".txt") == 0) {
      names.push_back(name);
    }
  }
  closedir(dir);
  std::sort(names.begin(), names.end());
  if (names.empty()) {
    std::printf("siso: FAIL no profile files in %s\n", folder.c_str());
    return false;
  }
  for (size_t i = 0; i < names.size(); ++i) {
    Case test;
    test.name = names[i].substr(0, names[i].size() - 4);
    test.profile = folder + "/" + names[i];
    test.iterations = iterations;
    test.ebn0 = 0.8;
    test.seed = 7000 + i;
    cases.push_back(test);
  }
  return true;
}

std::vector<Case> long_cases() {
  std::vector<Case> cases;
  int sizes[] = {256, 257, 259, 300, 1784, 3568};
  for (int size : sizes) {
    for (int v = 0; v <= 128; v += (size > 1000 ? 16 : 1)) {
      Case test = sized_case("long-n" + std::to_string(size) + "-v" + std::to_string(v), size, v,
                             v % 4, 3, 10000 + size + v);
      test.stall_percent = (v % 3 == 0) ? 20 : 0;
      test.other_poly = v % 2 == 1;
      cases.push_back(test);
    }
  }
  for (int rate = 0; rate < 4; ++rate) {
    Case test = sized_case(std::string("long-n8920-rate-") + kRates[rate].name, 8920, 80, rate, 2,
                           20000 + rate);
    test.ebn0 = 0.6;
    cases.push_back(test);
  }
  for (int v = 0; v <= 128; v += 32) {
    cases.push_back(
        saturated_case("long-saturated-v" + std::to_string(v), 1000, v, v / 32 % 4, 5, 30000 + v));
  }
  return cases;
}

// Radix-4 cases: the acquisition lengths at the ends of their range and
// around the window, odd N and N not a multiple of 64, gaps and hold pulses
std::vector<Case> ci_cases_radix4() {
  std::vector<Case> cases;

  // Every acquisition length on short frames, odd N for odd V
  for (int v = 0; v <= 128; ++v) {
    int n = 256 + (v * 53) % 200;
    if ((n % 2) != (v % 2)) ++n;
    Case test = sized_case("r4-sweep-v" + std::to_string(v), n, v, v % 4, 2, 41000 + v);
    test.stall_percent = (v % 5 == 0) ? 30 : 0;
    test.hold_percent = (v % 5 == 2) ? 25 : 0;
    cases.push_back(test);
  }

  // The named lengths on odd, even and whole-window N, three iterations
  int lengths[] = {0, 1, 79, 80, 127, 128};
  int sizes[] = {1001, 1030, 1024, 2999};
  for (int size : sizes) {
    for (int v : lengths) {
      Case test = sized_case("r4-n" + std::to_string(size) + "-v" + std::to_string(v), size, v,
                             (size + v) % 4, 3, 42000 + size + v);
      test.other_poly = v % 2 == 1;
      test.stall_percent = (v == 79 || v == 128) ? 25 : 0;
      test.hold_percent = (v == 1 || v == 127 || v == 128) ? 20 : 0;
      cases.push_back(test);
    }
  }

  // One to three steps in the last window, seeds on the single pair
  int short_sizes[] = {257, 258, 259, 321};
  int short_lengths[] = {0, 1, 2, 3, 63, 64, 65, 66, 127, 128};
  for (int size : short_sizes) {
    for (int v : short_lengths) {
      Case test = sized_case("r4-short-n" + std::to_string(size) + "-v" + std::to_string(v), size,
                             v, v % 4, 2, 43000 + size + v);
      test.hold_percent = v % 3 == 0 ? 15 : 0;
      cases.push_back(test);
    }
  }

  Case large = sized_case("r4-n8920", 8920, 80, 1, 2, 44001);
  large.ebn0 = 0.8;
  cases.push_back(large);

  Case odd_large = sized_case("r4-n8919", 8919, 127, 3, 2, 44002);
  odd_large.ebn0 = 0.6;
  cases.push_back(odd_large);

  // Saturated channel values with the widest extrinsic range
  Case saturated = saturated_case("r4-saturated", 513, 127, 3, 4, 45001);
  saturated.hold_percent = 10;
  cases.push_back(saturated);

  // Reset in mid-traffic, in the first window, in acquisition and in the drain
  int reset_points[] = {5, 120, 300};
  for (int point : reset_points) {
    Case test =
        sized_case("r4-reset-" + std::to_string(point), 301, 97, point % 4, 2, 46000 + point);
    test.reset_cycle = point;
    test.hold_percent = 20;
    cases.push_back(test);
  }

  Case stalled = sized_case("r4-gaps-holds", 701, 101, 0, 3, 47001);
  stalled.stall_percent = 50;
  stalled.hold_percent = 40;
  cases.push_back(stalled);
  return cases;
}

std::vector<Case> long_cases_radix4() {
  std::vector<Case> cases;
  int sizes[] = {256, 257, 259, 301, 1785, 3567};
  for (int size : sizes) {
    for (int v = 0; v <= 128; v += (size > 1000 ? 15 : 1)) {
      Case test = sized_case("r4-long-n" + std::to_string(size) + "-v" + std::to_string(v), size,
                             v, v % 4, 3, 50000 + size + v);
      test.stall_percent = (v % 3 == 0) ? 20 : 0;
      test.hold_percent = (v % 4 == 1) ? 25 : 0;
      test.other_poly = v % 2 == 1;
      cases.push_back(test);
    }
  }
  for (int n = 8913; n <= 8920; ++n) {
    Case test = sized_case("r4-long-n" + std::to_string(n), n, 64 + n % 65, n % 4, 2, 60000 + n);
    test.ebn0 = 0.6;
    test.hold_percent = n % 2 ? 10 : 0;
    cases.push_back(test);
  }
  return cases;
}

}  // namespace

int main(int argc, char** argv) {
  std::string suite = "ci";
  std::string profiles = "dv/tests/cases";
  for (int i = 1; i + 1 < argc; ++i) {
    if (std::string(argv[i]) == "--suite") suite = argv[i + 1];
    if (std::string(argv[i]) == "--profiles") profiles = argv[i + 1];
  }
  std::vector<Case> cases;
  if (suite == "ci") {
    cases = kRadix == 4 ? ci_cases_radix4() : ci_cases();
    if (!profile_cases(profiles, 2, cases)) return 1;
  } else if (suite == "long") {
    cases = kRadix == 4 ? long_cases_radix4() : long_cases();
    if (!profile_cases(profiles, 4, cases)) return 1;
  } else {
    std::printf("siso: FAIL unknown suite %s\n", suite.c_str());
    return 2;
  }

  auto started = std::chrono::steady_clock::now();
  Bench bench(argc, argv);
  int failed = 0;
  for (const Case& test : cases) {
    if (!bench.run(test)) ++failed;
  }
  double seconds =
      std::chrono::duration<double>(std::chrono::steady_clock::now() - started).count();
  if (kRadix == 4) {
    std::printf("siso: RADIX=4: %ld held cycles, %ld starved cycles, %ld single pairs\n",
                bench.hold_cycles(), bench.starve_cycles(), bench.single_pairs());
    if (bench.hold_cycles() == 0 || bench.starve_cycles() == 0 || bench.single_pairs() == 0) {
      std::printf("siso: FAIL the suite held, starved or met a single pair in no cycle\n");
      ++failed;
    }
    if (bench.half_length_count() == 0 || !bench.half_lengths_agree()) {
      std::printf("siso: FAIL unstalled halves differ from ceil(N/2) + lag + 32 + %ld\n",
                  bench.half_length_extra());
      ++failed;
    } else {
      std::printf("siso: RADIX=4: %zu unstalled halves, each ceil(N/2) + lag + 32 + %ld cycles\n",
                  bench.half_length_count(), bench.half_length_extra());
    }
  }
  std::printf("siso: LOGMAP=%d RADIX=%d suite %s: %zu cases, %d failed, %ld cycles, %.1f s\n",
              FTD_SISO_LOGMAP, kRadix, suite.c_str(), cases.size(), failed, bench.cycles(),
              seconds);
  std::printf("siso: %s\n", failed == 0 ? "PASS" : "FAIL");
  return failed == 0 ? 0 : 1;
}
