// Fixed-point engine model

#pragma once

#include <array>
#include <cstdint>
#include <functional>
#include <string>
#include <vector>

namespace ftd {

struct Profile;

constexpr int kStates = 16;
constexpr int kBranches = 32;
constexpr int kWindow = 64;
constexpr int kMetricModulus = 4096;
constexpr int kMetricMask = 4095;
constexpr int kTailSteps = 4;

using MetricVector = std::array<uint16_t, kStates>;
using ExactVector = std::array<int, kStates>;     // unbounded shadow of a MetricVector
using GammaRow = std::array<int16_t, kBranches>;  // gamma of branch 2s + a
using SeedVector = std::array<uint8_t, kStates>;

// Stop reasons and CRC results as in the record header
enum StopReason {
  kReasonLimit = 0,
  kReasonS2 = 1,
  kReasonCrc = 2,
  kReasonCombined = 3,
  kReasonBudget = 4
};
enum CrcResult { kCrcNone = 0, kCrcPass = 1, kCrcFail = 2 };
enum StopMode { kStopFixed = 0, kStopS2 = 1, kStopCrc = 2, kStopCombined = 3 };

// Start vector source of a window's backward recursion
enum StartKind { kStartTermination = 0, kStartSeed = 1, kStartZero = 2 };

// Engine view of the active profile. Every field has the value the profile
// bus carries, so a harness can fill it from the ftd_csr_* signals directly.
struct EngineParams {
  bool logmap = true;            // large build: correction table, no scaling
  int n = 0;                     // N
  uint8_t labels[2][kBranches] = {};  // [constituent][2s+a] = {u, p1, p2, p3}, u at bit 3
  int punct_period = 1;          // P, 1 to 4
  uint8_t punct_mask[4] = {0, 0, 0, 0};
  uint8_t tail_mask = 0;
  bool derand_en = false;
  int derand_len = 1;
  uint32_t derand_taps = 0;
  uint32_t derand_seed = 0;
  int kappa = 63;
  int acq_len = 64;              // V, 0 to 128
  int stop_mode = kStopFixed;
  int theta = 0;
  bool crc_en = false;
  bool crc_wide = false;         // 32-bit CRC
  uint32_t crc_poly = 0;
  uint32_t crc_init = 0;
  uint8_t corr[8] = {5, 3, 2, 1, 1, 1, 0, 0};
  std::vector<uint16_t> pi;      // permutation, N entries
};

// Fill the engine view from a profile (labels derived from the polynomials)
EngineParams engine_params(const Profile& profile, bool logmap,
                           const std::vector<uint16_t>& pi);

// One trellis step as ftd_siso receives it
struct StepInput {
  int apri = 0;       // x_k, signed 7 bits (0 in half 0)
  int rs = 0;         // systematic LLR, 0 for constituent 2
  int r[3] = {0, 0, 0};  // r1, r2, r3, 0 when punctured
  uint8_t tx = 0;     // {sys, p1, p2, p3} transmitted, sys at bit 3; 0 in constituent-2 halves
  uint16_t addr = 0;  // extrinsic address, k or pi(k)
};

// Result of the lambda stage for one step (ftd_llr)
struct StepOutput {
  int lambda[2] = {0, 0};  // lambda(u = 0), lambda(u = 1), 14-bit
  int delta = 0;           // lambda(0) - lambda(1)
  int llr = 0;             // L = delta / 2 truncated toward zero
  int hard = 0;            // 0 when delta > 0
  int extrinsic = 0;       // value written to X[addr]
};

struct StepTrace {
  int k = 0;
  StepInput in;
  MetricVector alpha;  // alpha_k, modulo 4096
  MetricVector beta;   // beta_{k+1} as the windowed schedule computes it
  StepOutput out;
};

struct WindowTrace {
  int w = 0;
  int first_k = 0;
  int last_k = 0;
  int start_pos = 0;            // e = min(64(w + 1) + V, N)
  int start_kind = kStartZero;  // StartKind
  MetricVector start;           // start vector at e, modulo 4096
  bool seed_stored = false;
  int seed_pos = 0;             // p
  int seed_window = 0;          // w', the window that reads the seed next half
  SeedVector seed;
};

// Seeds of one constituent, indexed by the reading window w' (0 to nw - 2)
struct SeedStore {
  std::vector<SeedVector> seed;
  std::vector<int> pos;      // position of each seed, -1 when never written
};

struct HalfTrace {
  int h = 0;
  int constituent = 0;       // 0 = constituent 1, 1 = constituent 2
  int iteration = 0;         // i, counting from 1
  bool first = false;        // first half of this constituent in the frame
  std::vector<StepTrace> steps;      // ascending k (see output_order)
  std::vector<WindowTrace> windows;  // ascending w
  int min_abs_llr = 0;       // minL over all N steps
  uint32_t crc_reg = 0;      // CRC register after N decisions (constituent 1)
  bool crc_pass = false;
  int errors = 0;            // channel-error count, saturated to 16 bits (constituent 1)
  bool s2_met = false;       // minL >= theta (constituent 2)
  bool budget_pending = false;   // budget hook at this decision point (constituent 2)
  bool made_last = false;    // this constituent-2 half made the next half the last
  int last_reason = -1;      // reason that made it the last, or -1
  int max_spread = 0;        // largest state-metric spread seen in the half
};

struct EngineOptions {
  int bound = 8;             // latched bound, min(iteration maximum, cap), at least 1
  // Budget hook: a budget stop is pending at the constituent-2 decision point
  // of every iteration i >= budget_from (0 = never). When budget_pending is
  // set it is asked instead, with i. The caller decides from the cap at that
  // moment, and a cap equal to the bound is the limit (see budget_pending()
  // in ftd_code.h).
  int budget_from = 0;
  std::function<bool(int)> budget_pending;
  bool trace = false;        // keep a HalfTrace per half (steps, windows, seeds)
  bool check_spread = true;  // abort on a state-metric spread of 2048 or more
};

struct EngineResult {
  std::vector<uint8_t> bits;  // N hard decisions, natural order
  int iterations = 0;
  int reason = kReasonLimit;
  int crc_result = kCrcNone;
  int errors = 0;             // saturated to 16 bits
  int bound = 0;
  int halves = 0;
  MetricVector beta_n[2];     // termination vectors of both constituents
  std::vector<HalfTrace> trace;
  int max_spread = 0;
  long spread_violations = 0;
};

// Decode one frame from the copy-bus symbols (C LLRs in [-31, 31], polarity
// applied, not derandomized)
EngineResult decode_frame(const EngineParams& params,
                          const std::vector<int>& copy_symbols,
                          const EngineOptions& options);

// Depunctured engine input of a frame
struct FrameInput {
  std::vector<int> derandomized;          // C LLRs after derandomizing
  std::vector<StepInput> steps[2];        // per constituent, N steps, apri 0
  int tail[2][kTailSteps][4];             // [c][t][v], v: 0 = rs, 1..3 = r1..r3
};
FrameInput split_frame(const EngineParams& params,
                       const std::vector<int>& copy_symbols);

// Tail values in ftd_bm_tail order: field (4c + t)*4 + v holds value v of
// tail step t of constituent c, signed, at bits 6*field of the bus
std::array<int, 32> tail_fields(const FrameInput& input);

// Termination vector beta_N from one constituent's tail values
MetricVector termination(const EngineParams& params, int constituent,
                         const int tail[kTailSteps][4]);

// Unit-level building blocks
int maxstar12(int x0, int x1, const EngineParams& params);   // modulo 4096
int maxstar_exact(int x0, int x1, const EngineParams& params);
int branch_metric(uint8_t label, int a_sum, const int r[3]);  // gamma
int signed12(int value);
int wrap12(int value);
SeedVector seed_from_metrics(const MetricVector& beta);
MetricVector metrics_from_seed(const SeedVector& seed);
int scale_three_quarters(int value);                          // t(v)
int saturate(int value, int limit);

// Branch metrics of one step, and one recursion step on modulo metrics with
// their exact shadow. Forward: next(2j + a) from j (x0) and j + 8 (x1).
// Backward: prev(s) from 2j (x0) and 2j + 1 (x1), j = s mod 8.
void gamma_row(const EngineParams& params, int constituent, const StepInput& in,
               GammaRow& row);
void alpha_step(const EngineParams& params, const GammaRow& gamma,
                const MetricVector& alpha, const ExactVector& alpha_exact,
                MetricVector& next, ExactVector& next_exact);
void beta_step(const EngineParams& params, const GammaRow& gamma,
               const MetricVector& beta, const ExactVector& beta_exact,
               MetricVector& prev, ExactVector& prev_exact);

// Lambda trees and extrinsic for one step from alpha_k and beta_{k+1}
StepOutput llr_step(const EngineParams& params, int constituent,
                    const MetricVector& alpha, const MetricVector& beta,
                    const StepInput& in);

// One half from an arbitrary step stream. seeds_in are the seeds stored by
// the previous half of this constituent (ignored when first is set), and
// seeds_out receives the seeds this half stores. trace may be null.
struct HalfSums {
  int min_abs_llr = 0;
  std::vector<uint8_t> hard;  // N decisions, natural order within the stream
  std::vector<int> extrinsic; // N written values, by step
  int max_spread = 0;
  long spread_violations = 0;
};
HalfSums run_half(const EngineParams& params, int constituent, bool first,
                  const std::vector<StepInput>& steps,
                  const MetricVector& beta_n, const SeedStore& seeds_in,
                  SeedStore& seeds_out, HalfTrace* trace, bool check_spread);

// CRC register over decisions, MSB first
uint32_t crc_register(const EngineParams& params,
                      const std::vector<uint8_t>& bits);

// Channel-error count of constituent 1 (saturated to 16 bits)
int channel_errors(const EngineParams& params,
                   const std::vector<uint8_t>& bits,
                   const std::vector<int>& derandomized);

// Same count from a constituent-1 step stream (rs, r1..r3 and tx per step)
int channel_errors_from_steps(const EngineParams& params, const std::vector<uint8_t>& bits,
                              const std::vector<StepInput>& steps);

// Order of the steps on ftd_siso_out: windows ascending, steps descending
std::vector<int> output_order(int n);

// Decision words: decision 32j + i at bit 31 - i of word j, bits past N zero
std::vector<uint32_t> pack_decisions(const std::vector<uint8_t>& bits);

}  // namespace ftd
