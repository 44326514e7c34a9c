// Fixed-point engine model

#include "ftd_engine_model.h"

#include <algorithm>
#include <climits>
#include <cstdio>
#include <cstdlib>

#include "ftd_code.h"

namespace ftd {

namespace {

int spread_of(const ExactVector& exact) {
  auto range = std::minmax_element(exact.begin(), exact.end());
  return *range.second - *range.first;
}

// Pair of modulo metrics and their unbounded shadow, checked after every step
struct SpreadCheck {
  bool enabled = true;
  int max_spread = 0;
  long violations = 0;

  void check(const MetricVector& modulo, const ExactVector& exact, const char* what,
             int position) {
    int spread = spread_of(exact);
    max_spread = std::max(max_spread, spread);
    bool agree = true;
    for (int s = 0; s < kStates; ++s) {
      if (wrap12(exact[s]) != modulo[s]) agree = false;
    }
    if (spread < kMetricModulus / 2 && agree) return;
    ++violations;
    if (enabled) {
      std::fprintf(stderr,
                   "ftd_engine_model: state-metric spread %d (%s) at position %d%s\n",
                   spread, what, position,
                   agree ? "" : ", modulo metrics differ from exact ones");
      std::abort();
    }
  }
};

ExactVector exact_from_modulo(const MetricVector& modulo) {
  ExactVector exact;
  for (int s = 0; s < kStates; ++s) exact[s] = modulo[0] + signed12(modulo[s] - modulo[0]);
  return exact;
}

}  // namespace

// Recursion steps

void gamma_row(const EngineParams& params, int constituent, const StepInput& in,
               GammaRow& row) {
  int a_sum = constituent == 0 ? in.apri + in.rs : in.apri;
  for (int b = 0; b < kBranches; ++b) {
    row[b] = static_cast<int16_t>(branch_metric(params.labels[constituent][b], a_sum, in.r));
  }
}

// One forward step: alpha_{k+1}(2j + a) from j (x0) and j + 8 (x1)
void alpha_step(const EngineParams& params, const GammaRow& gamma,
                const MetricVector& alpha, const ExactVector& alpha_exact,
                MetricVector& next, ExactVector& next_exact) {
  for (int j = 0; j < 8; ++j) {
    for (int a = 0; a < 2; ++a) {
      int g0 = gamma[2 * j + a];
      int g1 = gamma[2 * (j + 8) + a];
      next[2 * j + a] = static_cast<uint16_t>(
          maxstar12(wrap12(alpha[j] + g0), wrap12(alpha[j + 8] + g1), params));
      next_exact[2 * j + a] =
          maxstar_exact(alpha_exact[j] + g0, alpha_exact[j + 8] + g1, params);
    }
  }
}

// One backward step: beta_k(s) from 2j (x0) and 2j + 1 (x1), j = s mod 8
void beta_step(const EngineParams& params, const GammaRow& gamma,
               const MetricVector& beta, const ExactVector& beta_exact,
               MetricVector& prev, ExactVector& prev_exact) {
  for (int s = 0; s < kStates; ++s) {
    int j = s & 7;
    int g0 = gamma[2 * s];
    int g1 = gamma[2 * s + 1];
    prev[s] = static_cast<uint16_t>(
        maxstar12(wrap12(beta[2 * j] + g0), wrap12(beta[2 * j + 1] + g1), params));
    prev_exact[s] = maxstar_exact(beta_exact[2 * j] + g0, beta_exact[2 * j + 1] + g1, params);
  }
}

namespace {

void fail(const char* message) {
  std::fprintf(stderr, "ftd_engine_model: %s\n", message);
  std::abort();
}

int reg_len_of(const EngineParams& params) {
  int total = 0;
  for (int k = 0; k < params.punct_period; ++k) {
    int count = __builtin_popcount(params.punct_mask[k]);
    total += count * ((params.n - k + params.punct_period - 1) / params.punct_period);
  }
  return total;
}

}  // namespace

// Building blocks

int wrap12(int value) { return value & kMetricMask; }

int signed12(int value) {
  int wrapped = value & kMetricMask;
  return wrapped >= 2048 ? wrapped - kMetricModulus : wrapped;
}

int saturate(int value, int limit) { return std::max(-limit, std::min(limit, value)); }

int scale_three_quarters(int value) {
  int magnitude = (3 * std::abs(value) + 2) >> 2;
  return value < 0 ? -magnitude : magnitude;
}

int maxstar12(int x0, int x1, const EngineParams& params) {
  int d = signed12(x0 - x1);
  int selected = d >= 0 ? x0 : x1;
  int magnitude = d >= 0 ? d : -d - 1;
  int correction = params.logmap && magnitude < 32 ? params.corr[magnitude >> 2] : 0;
  return wrap12(selected + correction);
}

int maxstar_exact(int x0, int x1, const EngineParams& params) {
  int d = x0 - x1;
  int selected = d >= 0 ? x0 : x1;
  int magnitude = d >= 0 ? d : -d - 1;
  int correction = params.logmap && magnitude < 32 ? params.corr[magnitude >> 2] : 0;
  return selected + correction;
}

int branch_metric(uint8_t label, int a_sum, const int r[3]) {
  int gamma = (label & 8) ? -a_sum : a_sum;
  for (int k = 0; k < 3; ++k) gamma += (label & (4 >> k)) ? -r[k] : r[k];
  return gamma;
}

SeedVector seed_from_metrics(const MetricVector& beta) {
  int relative[kStates];
  int best = INT_MIN;
  for (int s = 0; s < kStates; ++s) {
    relative[s] = signed12(beta[s] - beta[0]);
    best = std::max(best, relative[s]);
  }
  SeedVector seed;
  for (int s = 0; s < kStates; ++s) {
    seed[s] = static_cast<uint8_t>(std::min(15, (best - relative[s]) >> 4));
  }
  return seed;
}

MetricVector metrics_from_seed(const SeedVector& seed) {
  MetricVector beta;
  for (int s = 0; s < kStates; ++s) beta[s] = static_cast<uint16_t>(wrap12(-16 * seed[s]));
  return beta;
}

EngineParams engine_params(const Profile& profile, bool logmap,
                           const std::vector<uint16_t>& pi) {
  EngineParams params;
  params.logmap = logmap;
  params.n = profile.n;
  derive_labels(profile.poly[0], params.labels[0]);
  derive_labels(profile.poly[1], params.labels[1]);
  params.punct_period = profile.punct_period;
  for (int k = 0; k < 4; ++k) params.punct_mask[k] = profile.punct_mask[k];
  params.tail_mask = profile.tail_mask;
  params.derand_en = profile.derand_en;
  params.derand_len = profile.derand_len;
  params.derand_taps = profile.derand_taps;
  params.derand_seed = profile.derand_seed;
  params.kappa = profile.kappa;
  params.acq_len = profile.acq_len;
  params.stop_mode = profile.stop_mode;
  params.theta = profile.theta;
  params.crc_en = profile.crc_en;
  params.crc_wide = profile.crc_wide;
  params.crc_poly = profile.crc_poly;
  params.crc_init = profile.crc_init;
  for (int i = 0; i < 8; ++i) params.corr[i] = profile.corr[i];
  params.pi = pi;
  return params;
}

// Lambda trees and extrinsic

StepOutput llr_step(const EngineParams& params, int constituent,
                    const MetricVector& alpha, const MetricVector& beta,
                    const StepInput& in) {
  int a_sum = constituent == 0 ? in.apri + in.rs : in.apri;
  int leaves[2][kStates];

  // Form the branch sums, one per source state for each u
  for (int s = 0; s < kStates; ++s) {
    int alpha_rel = signed12(alpha[s] - alpha[0]);
    for (int a = 0; a < 2; ++a) {
      uint8_t label = params.labels[constituent][2 * s + a];
      int next = (2 * s + a) & 15;
      int beta_rel = signed12(beta[next] - beta[0]);
      leaves[label >> 3][s] = alpha_rel + branch_metric(label, a_sum, in.r) + beta_rel;
    }
  }

  // Reduce each tree pairwise, lower index as x0
  StepOutput out;
  for (int u = 0; u < 2; ++u) {
    int width = kStates;
    while (width > 1) {
      for (int i = 0; i < width / 2; ++i) {
        leaves[u][i] = maxstar_exact(leaves[u][2 * i], leaves[u][2 * i + 1], params);
        if (leaves[u][i] < -8192 || leaves[u][i] > 8191) fail("lambda outside 14 bits");
      }
      width /= 2;
    }
    out.lambda[u] = leaves[u][0];
  }

  out.delta = out.lambda[0] - out.lambda[1];
  out.llr = out.delta / 2;
  out.hard = out.delta > 0 ? 0 : 1;

  // Apply the extrinsic rule of the build
  int x = in.apri;
  if (params.logmap) {
    out.extrinsic = saturate(out.llr - x, params.kappa);
  } else if (constituent == 0) {
    int e = out.llr - x - in.rs;
    out.extrinsic = saturate(in.rs + scale_three_quarters(e), params.kappa);
  } else {
    out.extrinsic = saturate(scale_three_quarters(out.llr - x), params.kappa);
  }
  return out;
}

// Termination

MetricVector termination(const EngineParams& params, int constituent,
                         const int tail[kTailSteps][4]) {
  int metric[kStates] = {0};
  for (int t = kTailSteps - 1; t >= 0; --t) {
    int r[3] = {tail[t][1], tail[t][2], tail[t][3]};
    int next[kStates];
    for (int s = 0; s < kStates; ++s) {
      next[s] = metric[(2 * s) & 15] +
                branch_metric(params.labels[constituent][2 * s], tail[t][0], r);
    }
    std::copy(next, next + kStates, metric);
  }
  MetricVector beta_n;
  for (int s = 0; s < kStates; ++s) beta_n[s] = static_cast<uint16_t>(wrap12(metric[s]));
  return beta_n;
}

// Frame input

FrameInput split_frame(const EngineParams& params, const std::vector<int>& copy_symbols) {
  FrameInput input;
  int n = params.n;
  int reg_len = reg_len_of(params);
  int tail_len = 4 * __builtin_popcount(params.tail_mask);
  if (static_cast<int>(copy_symbols.size()) != reg_len + tail_len) {
    fail("copy length differs from the codeword length of the profile");
  }

  // Derandomize
  input.derandomized = copy_symbols;
  if (params.derand_en) {
    std::vector<uint8_t> sequence =
        derand_sequence(params.derand_len, params.derand_taps, params.derand_seed,
                        static_cast<int>(copy_symbols.size()));
    for (size_t i = 0; i < sequence.size(); ++i) {
      if (sequence[i]) input.derandomized[i] = -input.derandomized[i];
    }
  }

  // Depuncture the regular part
  input.steps[0].resize(n);
  input.steps[1].resize(n);
  size_t position = 0;
  for (int k = 0; k < n; ++k) {
    uint8_t mask = params.punct_mask[k % params.punct_period];
    int value[7];
    for (int j = 0; j < 7; ++j) {
      value[j] = (mask >> j) & 1 ? input.derandomized[position++] : 0;
    }
    StepInput& first = input.steps[0][k];
    first.rs = value[0];
    for (int j = 0; j < 3; ++j) first.r[j] = value[1 + j];
    first.tx = static_cast<uint8_t>(((mask & 1) << 3) | ((mask >> 1 & 1) << 2) |
                                    ((mask >> 2 & 1) << 1) | (mask >> 3 & 1));
    first.addr = static_cast<uint16_t>(k);
    StepInput& second = input.steps[1][k];
    second.rs = 0;
    for (int j = 0; j < 3; ++j) second.r[j] = value[4 + j];
    second.tx = 0;
    second.addr = params.pi[k];
  }

  // Split the tail
  for (int t = 0; t < kTailSteps; ++t) {
    int value[8];
    for (int j = 0; j < 8; ++j) {
      value[j] = (params.tail_mask >> j) & 1 ? input.derandomized[position++] : 0;
    }
    for (int c = 0; c < 2; ++c) {
      for (int v = 0; v < 4; ++v) input.tail[c][t][v] = value[4 * c + v];
    }
  }
  return input;
}

std::array<int, 32> tail_fields(const FrameInput& input) {
  std::array<int, 32> fields{};
  for (int c = 0; c < 2; ++c) {
    for (int t = 0; t < kTailSteps; ++t) {
      for (int v = 0; v < 4; ++v) fields[(4 * c + t) * 4 + v] = input.tail[c][t][v];
    }
  }
  return fields;
}

// One half

HalfSums run_half(const EngineParams& params, int constituent, bool first,
                  const std::vector<StepInput>& steps, const MetricVector& beta_n,
                  const SeedStore& seeds_in, SeedStore& seeds_out, HalfTrace* trace,
                  bool check_spread) {
  int n = static_cast<int>(steps.size());
  int windows = (n + kWindow - 1) / kWindow;
  int v = params.acq_len;
  SpreadCheck spread;
  spread.enabled = check_spread;

  // Form the branch metrics of every step
  std::vector<GammaRow> gamma(n);
  for (int k = 0; k < n; ++k) gamma_row(params, constituent, steps[k], gamma[k]);

  // Run the forward recursion through all windows
  std::vector<MetricVector> alpha(n + 1);
  ExactVector alpha_exact;
  for (int s = 0; s < kStates; ++s) {
    alpha[0][s] = static_cast<uint16_t>(s == 0 ? 0 : kMetricModulus - 384);
    alpha_exact[s] = s == 0 ? 0 : -384;
  }
  for (int k = 0; k < n; ++k) {
    ExactVector next_exact;
    alpha_step(params, gamma[k], alpha[k], alpha_exact, alpha[k + 1], next_exact);
    alpha_exact = next_exact;
    spread.check(alpha[k + 1], alpha_exact, "alpha", k + 1);
  }

  seeds_out.seed.assign(std::max(windows - 1, 0), SeedVector{});
  seeds_out.pos.assign(std::max(windows - 1, 0), -1);

  HalfSums sums;
  sums.hard.assign(n, 0);
  sums.extrinsic.assign(n, 0);
  sums.min_abs_llr = INT_MAX;
  if (trace) {
    trace->steps.assign(n, StepTrace{});
    trace->windows.assign(windows, WindowTrace{});
  }

  std::vector<MetricVector> window_beta(kWindow + 1);
  for (int w = 0; w < windows; ++w) {
    int first_k = kWindow * w;
    int last_k = std::min(first_k + kWindow - 1, n - 1);
    int start = std::min(kWindow * (w + 1) + v, n);

    // Pick the start vector
    MetricVector beta;
    int kind;
    if (start == n) {
      beta = beta_n;
      kind = kStartTermination;
    } else if (first) {
      beta.fill(0);
      kind = kStartZero;
    } else {
      if (w >= static_cast<int>(seeds_in.pos.size()) || seeds_in.pos[w] != start) {
        fail("no seed stored for a window start");
      }
      beta = metrics_from_seed(seeds_in.seed[w]);
      kind = kStartSeed;
    }
    ExactVector beta_exact = exact_from_modulo(beta);
    if (trace) {
      WindowTrace& record = trace->windows[w];
      record.w = w;
      record.first_k = first_k;
      record.last_k = last_k;
      record.start_pos = start;
      record.start_kind = kind;
      record.start = beta;
    }

    // Find the seed this window records
    int seed_pos = first_k + v % kWindow;
    int seed_window = w - 1 - v / kWindow;
    bool seed_here = seed_window >= 0 &&
                     (v % kWindow == 0 || (seed_pos > first_k && seed_pos <= last_k));

    // Run backward from the start, keeping the window's own betas
    if (start == last_k + 1) window_beta[last_k + 1 - first_k] = beta;
    for (int position = start - 1; position >= first_k; --position) {
      MetricVector prev;
      ExactVector prev_exact;
      beta_step(params, gamma[position], beta, beta_exact, prev, prev_exact);
      beta = prev;
      beta_exact = prev_exact;
      spread.check(beta, beta_exact, position > last_k ? "acquisition" : "beta", position);
      if (position <= last_k + 1) window_beta[position - first_k] = beta;
      if (seed_here && position == seed_pos) {
        seeds_out.seed[seed_window] = seed_from_metrics(beta);
        seeds_out.pos[seed_window] = seed_pos;
        if (trace) {
          WindowTrace& record = trace->windows[w];
          record.seed_stored = true;
          record.seed_pos = seed_pos;
          record.seed_window = seed_window;
          record.seed = seeds_out.seed[seed_window];
        }
      }
    }

    // Form the outputs of the window's own steps
    for (int k = last_k; k >= first_k; --k) {
      const MetricVector& beta_next = window_beta[k + 1 - first_k];
      StepOutput out = llr_step(params, constituent, alpha[k], beta_next, steps[k]);
      sums.hard[k] = static_cast<uint8_t>(out.hard);
      sums.extrinsic[k] = out.extrinsic;
      sums.min_abs_llr = std::min(sums.min_abs_llr, std::abs(out.llr));
      if (trace) {
        StepTrace& record = trace->steps[k];
        record.k = k;
        record.in = steps[k];
        record.alpha = alpha[k];
        record.beta = beta_next;
        record.out = out;
      }
    }
  }

  sums.max_spread = spread.max_spread;
  sums.spread_violations = spread.violations;
  if (trace) {
    trace->min_abs_llr = sums.min_abs_llr;
    trace->max_spread = spread.max_spread;
  }
  return sums;
}

// CRC and channel errors

uint32_t crc_register(const EngineParams& params, const std::vector<uint8_t>& bits) {
  return crc_bits(params.crc_poly, params.crc_init, params.crc_wide ? 32 : 16, bits,
                  bits.size());
}

int channel_errors(const EngineParams& params, const std::vector<uint8_t>& bits,
                   const std::vector<int>& derandomized) {
  int state = 0;
  long count = 0;
  size_t position = 0;
  for (int k = 0; k < params.n; ++k) {
    uint8_t mask = params.punct_mask[k % params.punct_period];

    // Re-encode through constituent 1
    int u = bits[k];
    int a = (params.labels[0][2 * state] >> 3) == u ? 0 : 1;
    uint8_t label = params.labels[0][2 * state + a];
    int coded[4] = {label >> 3 & 1, label >> 2 & 1, label >> 1 & 1, label & 1};
    state = (2 * state + a) & 15;

    // Compare with the received hard values
    for (int j = 0; j < 7; ++j) {
      if (!((mask >> j) & 1)) continue;
      int received = derandomized[position++] < 0 ? 1 : 0;
      if (j < 4 && received != coded[j]) ++count;
    }
  }
  return static_cast<int>(std::min(count, 65535L));
}

int channel_errors_from_steps(const EngineParams& params, const std::vector<uint8_t>& bits,
                              const std::vector<StepInput>& steps) {
  int state = 0;
  long count = 0;
  for (int k = 0; k < params.n; ++k) {
    int u = bits[k];
    int a = (params.labels[0][2 * state] >> 3) == u ? 0 : 1;
    uint8_t label = params.labels[0][2 * state + a];
    state = (2 * state + a) & 15;
    const int received[4] = {steps[k].rs, steps[k].r[0], steps[k].r[1], steps[k].r[2]};
    for (int j = 0; j < 4; ++j) {
      if (!((steps[k].tx >> (3 - j)) & 1)) continue;
      int coded = (label >> (3 - j)) & 1;
      if ((received[j] < 0 ? 1 : 0) != coded) ++count;
    }
  }
  return static_cast<int>(std::min(count, 65535L));
}

std::vector<uint32_t> pack_decisions(const std::vector<uint8_t>& bits) {
  std::vector<uint32_t> words((bits.size() + 31) / 32, 0);
  for (size_t i = 0; i < bits.size(); ++i) {
    if (bits[i]) words[i / 32] |= 1u << (31 - i % 32);
  }
  return words;
}

std::vector<int> output_order(int n) {
  std::vector<int> order;
  order.reserve(n);
  for (int first = 0; first < n; first += kWindow) {
    int last = std::min(first + kWindow - 1, n - 1);
    for (int k = last; k >= first; --k) order.push_back(k);
  }
  return order;
}

// Frame

EngineResult decode_frame(const EngineParams& params, const std::vector<int>& copy_symbols,
                          const EngineOptions& options) {
  EngineResult result;
  int n = params.n;
  if (static_cast<int>(params.pi.size()) != n) fail("permutation length differs from N");
  FrameInput input = split_frame(params, copy_symbols);
  result.bound = std::max(1, options.bound);

  // Terminate both constituents before half 0
  for (int c = 0; c < 2; ++c) result.beta_n[c] = termination(params, c, input.tail[c]);

  std::vector<int> extrinsic_ram(n, 0);
  SeedStore seeds[2];
  bool first[2] = {true, true};
  bool last_half = false;
  int last_reason = -1;
  bool s2_met = false;
  std::vector<StepInput> steps;

  for (int h = 0;; ++h) {
    int constituent = h % 2 == 0 ? 1 : 0;
    int iteration = h / 2 + 1;

    // Read the a-priori values written by the previous half
    steps = input.steps[constituent];
    for (int k = 0; k < n; ++k) steps[k].apri = h == 0 ? 0 : extrinsic_ram[steps[k].addr];

    HalfTrace* trace = nullptr;
    if (options.trace) {
      result.trace.emplace_back();
      trace = &result.trace.back();
      trace->h = h;
      trace->constituent = constituent;
      trace->iteration = iteration;
      trace->first = first[constituent];
    }
    SeedStore stored;
    HalfSums sums = run_half(params, constituent, first[constituent], steps,
                             result.beta_n[constituent], seeds[constituent], stored, trace,
                             options.check_spread);
    seeds[constituent] = stored;
    first[constituent] = false;
    result.max_spread = std::max(result.max_spread, sums.max_spread);
    result.spread_violations += sums.spread_violations;
    result.halves = h + 1;

    // Write back in place
    for (int k = 0; k < n; ++k) extrinsic_ram[steps[k].addr] = sums.extrinsic[k];

    if (constituent == 1) {
      // Decide after a constituent-2 half
      s2_met = sums.min_abs_llr >= params.theta;
      bool budget = options.budget_pending ? options.budget_pending(iteration)
                                           : options.budget_from > 0 &&
                                                 iteration >= options.budget_from;
      bool by_s2 = params.stop_mode == kStopS2 && s2_met;
      bool by_limit = iteration == result.bound;
      last_half = by_s2 || by_limit || budget;
      last_reason = by_s2 ? kReasonS2 : budget ? kReasonBudget : by_limit ? kReasonLimit : -1;
      if (trace) {
        trace->s2_met = s2_met;
        trace->budget_pending = budget;
        trace->made_last = last_half;
        trace->last_reason = last_reason;
      }
      continue;
    }

    // Decide after a constituent-1 half
    uint32_t reg = crc_register(params, sums.hard);
    bool crc_pass = params.crc_en && reg == 0;
    int errors = channel_errors(params, sums.hard, input.derandomized);
    if (trace) {
      trace->crc_reg = reg;
      trace->crc_pass = crc_pass;
      trace->errors = errors;
    }
    bool by_crc = params.stop_mode == kStopCrc && crc_pass;
    bool by_combined = params.stop_mode == kStopCombined && crc_pass && s2_met;
    if (last_half || by_crc || by_combined) {
      result.bits = sums.hard;
      result.iterations = iteration;
      result.reason = by_crc ? kReasonCrc : by_combined ? kReasonCombined : last_reason;
      result.crc_result = !params.crc_en ? kCrcNone : crc_pass ? kCrcPass : kCrcFail;
      result.errors = errors;
      break;
    }
  }
  return result;
}

}  // namespace ftd
