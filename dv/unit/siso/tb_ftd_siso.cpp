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
#include "verilated.h"

#ifndef FTD_SISO_LOGMAP
#error "FTD_SISO_LOGMAP must match the LOGMAP parameter of the model under test"
#endif
#ifndef FTD_SISO_RADIX
#error "FTD_SISO_RADIX must match the RADIX parameter of the model under test"
#endif

namespace {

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

// Puncture patterns of the four rates: output j of a step is
// sys, p1a, p2a, p3a, p1b, p2b, p3b at bit j
struct Rate {
  const char* name;
  int period;
  uint8_t mask[4];
  uint8_t tail_mask;
};

const Rate kRates[] = {
    {"1/2", 2, {0x03, 0x11, 0, 0}, 0x23},
    {"1/3", 1, {0x13, 0, 0, 0}, 0x33},
    {"1/4", 1, {0x1d, 0, 0, 0}, 0x3d},
    {"1/6", 1, {0x5f, 0, 0, 0}, 0xbf},
};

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

// Pack a signed value into a field of a wide signal
void put_field(uint32_t* words, int lsb, int width, int value) {
  for (int bit = 0; bit < width; ++bit) {
    int index = lsb + bit;
    uint32_t mask = 1u << (index % 32);
    if ((value >> bit) & 1) {
      words[index / 32] |= mask;
    } else {
      words[index / 32] &= ~mask;
    }
  }
}

int get_field(const uint32_t* words, int lsb, int width) {
  int value = 0;
  for (int bit = 0; bit < width; ++bit) {
    int index = lsb + bit;
    value |= static_cast<int>((words[index / 32] >> (index % 32)) & 1u) << bit;
  }
  return value;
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
    const Rate& rate = kRates[test.rate];
    if (!test.profile.empty()) {
      std::string error;
      if (!ftd::read_profile(test.profile, profile, error)) {
        fail("cannot read profile " + test.profile + ": " + error);
        return false;
      }
    } else {
      profile.n = test.n;
      profile.punct_period = rate.period;
      for (int p = 0; p < 4; ++p) profile.punct_mask[p] = rate.mask[p];
      profile.tail_mask = rate.tail_mask;
      profile.kappa = test.kappa;
      profile.acq_len = test.acq_len;
      profile.perm = "random";
      profile.perm_seed = test.seed;
      if (test.other_poly) {
        profile.poly[1].g[0] = 0x13;
        profile.poly[1].g[1] = 0x1d;
        profile.poly[1].g[2] = 0x17;
        profile.poly[1].g[3] = 0x0b;
      }
    }
    int n = profile.n;
    int acq_len = profile.acq_len;
    std::vector<uint16_t> pi = ftd::make_perm(profile);
    ftd::EngineParams params = ftd::engine_params(profile, FTD_SISO_LOGMAP != 0, pi);

    ftd::Rng rng(test.seed * 7919 + 17);
    std::vector<uint8_t> bits = ftd::random_block(profile, rng);
    std::vector<uint8_t> codeword = ftd::encode_codeword(profile, pi, bits);
    if (profile.derand_en) ftd::randomize_bits(profile, codeword);
    std::vector<int> llrs(codeword.size());
    if (test.saturated) {
      for (size_t i = 0; i < codeword.size(); ++i) llrs[i] = codeword[i] ? -31 : 31;
    } else {
      ftd::AwgnChannel channel(test.seed);
      double sigma = ftd::ebn0_to_sigma(test.ebn0, profile.rate());
      std::vector<double> y = channel.transmit(codeword, sigma);
      std::vector<int> symbols = ftd::to_symbols(y, 32.0, 127);
      for (size_t i = 0; i < symbols.size(); ++i) llrs[i] = ftd::quantize(symbols[i], 1536);
    }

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
    top_->clk = 1;
    top_->eval();
    context_->timeInc(1);
    top_->clk = 0;
    top_->eval();
    context_->timeInc(1);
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
    if (received != n) {
      fail("half " + std::to_string(half.h) + ": " + std::to_string(received) +
           " output steps for N=" + std::to_string(n));
    }
    if (sent != n) {
      fail("half " + std::to_string(half.h) + ": only " + std::to_string(sent) + " steps taken");
    }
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
    if (received != pairs) {
      fail("half " + std::to_string(half.h) + ": " + std::to_string(received) +
           " output pairs for N=" + std::to_string(n));
    }
    if (sent != pairs) {
      fail("half " + std::to_string(half.h) + ": only " + std::to_string(sent) + " pairs taken");
    }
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
    Case test;
    test.name = "sweep-v" + std::to_string(v);
    test.n = 256 + (v * 53) % 200;
    test.acq_len = v;
    test.rate = v % 4;
    test.iterations = 2;
    test.seed = 1000 + v;
    test.stall_percent = (v % 5 == 0) ? 30 : 0;
    cases.push_back(test);
  }

  // N a multiple of the window, where the last window is full
  int whole_sizes[] = {320, 448};
  int whole_lengths[] = {0, 64, 127, 128};
  for (int size : whole_sizes) {
    for (int v : whole_lengths) {
      Case test;
      test.name = "whole-n" + std::to_string(size) + "-v" + std::to_string(v);
      test.n = size;
      test.acq_len = v;
      test.rate = (size + v) % 4;
      test.iterations = 2;
      test.seed = 1500 + size + v;
      cases.push_back(test);
    }
  }

  // One to three steps in the last window, where seeds are recorded in
  // consecutive cycles when V mod 64 is below the window length
  int short_sizes[] = {257, 258, 259, 321};
  int short_lengths[] = {0, 1, 2, 63, 65, 66, 127, 128};
  for (int size : short_sizes) {
    for (int v : short_lengths) {
      Case test;
      test.name = "short-n" + std::to_string(size) + "-v" + std::to_string(v);
      test.n = size;
      test.acq_len = v;
      test.rate = v % 4;
      test.iterations = 2;
      test.seed = 1700 + size + v;
      cases.push_back(test);
    }
  }

  // All four rates, N not a multiple of the window
  for (int rate = 0; rate < 4; ++rate) {
    Case test;
    test.name = std::string("rate-") + kRates[rate].name;
    test.n = 300;
    test.rate = rate;
    test.iterations = 3;
    test.other_poly = rate == 2;
    test.seed = 2000 + rate;
    cases.push_back(test);
  }

  Case medium;
  medium.name = "n1784";
  medium.n = 1784;
  medium.rate = 3;
  medium.iterations = 2;
  medium.ebn0 = 0.5;
  medium.seed = 3001;
  cases.push_back(medium);

  Case large;
  large.name = "n8920";
  large.n = 8920;
  large.rate = 1;
  large.iterations = 2;
  large.ebn0 = 0.8;
  large.seed = 3002;
  cases.push_back(large);

  // Saturated channel values with the widest extrinsic range
  Case saturated;
  saturated.name = "saturated";
  saturated.n = 512;
  saturated.rate = 3;
  saturated.iterations = 4;
  saturated.saturated = true;
  saturated.kappa = 63;
  saturated.acq_len = 128;
  saturated.seed = 4001;
  cases.push_back(saturated);

  // Reset in mid-traffic, at points in the first window, in acquisition and
  // in the drain
  int reset_points[] = {5, 200, 520};
  for (int point : reset_points) {
    Case test;
    test.name = "reset-" + std::to_string(point);
    test.n = 300;
    test.rate = point % 4;
    test.acq_len = 96;
    test.iterations = 2;
    test.reset_cycle = point;
    test.seed = 6000 + point;
    cases.push_back(test);
  }

  Case stalled;
  stalled.name = "stalls";
  stalled.n = 700;
  stalled.rate = 0;
  stalled.acq_len = 100;
  stalled.iterations = 2;
  stalled.stall_percent = 50;
  stalled.seed = 5001;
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
      Case test;
      test.name = "long-n" + std::to_string(size) + "-v" + std::to_string(v);
      test.n = size;
      test.acq_len = v;
      test.rate = v % 4;
      test.iterations = 3;
      test.seed = 10000 + size + v;
      test.stall_percent = (v % 3 == 0) ? 20 : 0;
      test.other_poly = v % 2 == 1;
      cases.push_back(test);
    }
  }
  for (int rate = 0; rate < 4; ++rate) {
    Case test;
    test.name = std::string("long-n8920-rate-") + kRates[rate].name;
    test.n = 8920;
    test.rate = rate;
    test.iterations = 2;
    test.ebn0 = 0.6;
    test.seed = 20000 + rate;
    cases.push_back(test);
  }
  for (int v = 0; v <= 128; v += 32) {
    Case test;
    test.name = "long-saturated-v" + std::to_string(v);
    test.n = 1000;
    test.rate = v / 32 % 4;
    test.acq_len = v;
    test.iterations = 5;
    test.saturated = true;
    test.kappa = 63;
    test.seed = 30000 + v;
    cases.push_back(test);
  }
  return cases;
}

// Radix-4 cases: the acquisition lengths at the ends of their range and
// around the window, odd N and N not a multiple of 64, gaps and hold pulses
std::vector<Case> ci_cases_radix4() {
  std::vector<Case> cases;

  // Every acquisition length on short frames, odd N for odd V
  for (int v = 0; v <= 128; ++v) {
    Case test;
    test.name = "r4-sweep-v" + std::to_string(v);
    test.n = 256 + (v * 53) % 200;
    if ((test.n % 2) != (v % 2)) ++test.n;
    test.acq_len = v;
    test.rate = v % 4;
    test.iterations = 2;
    test.seed = 41000 + v;
    test.stall_percent = (v % 5 == 0) ? 30 : 0;
    test.hold_percent = (v % 5 == 2) ? 25 : 0;
    cases.push_back(test);
  }

  // The named lengths on odd, even and whole-window N, three iterations
  int lengths[] = {0, 1, 79, 80, 127, 128};
  int sizes[] = {1001, 1030, 1024, 2999};
  for (int size : sizes) {
    for (int v : lengths) {
      Case test;
      test.name = "r4-n" + std::to_string(size) + "-v" + std::to_string(v);
      test.n = size;
      test.acq_len = v;
      test.rate = (size + v) % 4;
      test.iterations = 3;
      test.seed = 42000 + size + v;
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
      Case test;
      test.name = "r4-short-n" + std::to_string(size) + "-v" + std::to_string(v);
      test.n = size;
      test.acq_len = v;
      test.rate = v % 4;
      test.iterations = 2;
      test.seed = 43000 + size + v;
      test.hold_percent = v % 3 == 0 ? 15 : 0;
      cases.push_back(test);
    }
  }

  Case large;
  large.name = "r4-n8920";
  large.n = 8920;
  large.rate = 1;
  large.acq_len = 80;
  large.iterations = 2;
  large.ebn0 = 0.8;
  large.seed = 44001;
  cases.push_back(large);

  Case odd_large;
  odd_large.name = "r4-n8919";
  odd_large.n = 8919;
  odd_large.rate = 3;
  odd_large.acq_len = 127;
  odd_large.iterations = 2;
  odd_large.ebn0 = 0.6;
  odd_large.seed = 44002;
  cases.push_back(odd_large);

  // Saturated channel values with the widest extrinsic range
  Case saturated;
  saturated.name = "r4-saturated";
  saturated.n = 513;
  saturated.rate = 3;
  saturated.iterations = 4;
  saturated.saturated = true;
  saturated.kappa = 63;
  saturated.acq_len = 127;
  saturated.seed = 45001;
  saturated.hold_percent = 10;
  cases.push_back(saturated);

  // Reset in mid-traffic, in the first window, in acquisition and in the drain
  int reset_points[] = {5, 120, 300};
  for (int point : reset_points) {
    Case test;
    test.name = "r4-reset-" + std::to_string(point);
    test.n = 301;
    test.rate = point % 4;
    test.acq_len = 97;
    test.iterations = 2;
    test.reset_cycle = point;
    test.hold_percent = 20;
    test.seed = 46000 + point;
    cases.push_back(test);
  }

  Case stalled;
  stalled.name = "r4-gaps-holds";
  stalled.n = 701;
  stalled.rate = 0;
  stalled.acq_len = 101;
  stalled.iterations = 3;
  stalled.stall_percent = 50;
  stalled.hold_percent = 40;
  stalled.seed = 47001;
  cases.push_back(stalled);
  return cases;
}

std::vector<Case> long_cases_radix4() {
  std::vector<Case> cases;
  int sizes[] = {256, 257, 259, 301, 1785, 3567};
  for (int size : sizes) {
    for (int v = 0; v <= 128; v += (size > 1000 ? 15 : 1)) {
      Case test;
      test.name = "r4-long-n" + std::to_string(size) + "-v" + std::to_string(v);
      test.n = size;
      test.acq_len = v;
      test.rate = v % 4;
      test.iterations = 3;
      test.seed = 50000 + size + v;
      test.stall_percent = (v % 3 == 0) ? 20 : 0;
      test.hold_percent = (v % 4 == 1) ? 25 : 0;
      test.other_poly = v % 2 == 1;
      cases.push_back(test);
    }
  }
  for (int n = 8913; n <= 8920; ++n) {
    Case test;
    test.name = "r4-long-n" + std::to_string(n);
    test.n = n;
    test.rate = n % 4;
    test.acq_len = 64 + n % 65;
    test.iterations = 2;
    test.ebn0 = 0.6;
    test.seed = 60000 + n;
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
