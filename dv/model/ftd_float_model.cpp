// Floating-point turbo decoder

#include "ftd_float_model.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>

#include "ftd_code.h"

namespace ftd {

namespace {

struct FloatStep {
  double rs = 0.0;
  double r[3] = {0.0, 0.0, 0.0};
  int addr = 0;
};

struct FloatInput {
  std::vector<FloatStep> steps[2];
  double tail[2][kTailSteps][4] = {};
};

double log_sum(double x, double y, bool max_log) {
  double high = std::max(x, y);
  if (max_log) return high;
  return high + std::log1p(std::exp(-std::fabs(x - y)));
}

double branch_value(uint8_t label, double a_sum, const double r[3]) {
  double gamma = (label & 8) ? -a_sum : a_sum;
  for (int k = 0; k < 3; ++k) gamma += (label & (4 >> k)) ? -r[k] : r[k];
  return 0.5 * gamma;
}

FloatInput split(const EngineParams& params, const std::vector<double>& llr) {
  FloatInput input;
  std::vector<double> values = llr;
  if (params.derand_en) {
    std::vector<uint8_t> sequence = derand_sequence(
        params.derand_len, params.derand_taps, params.derand_seed, static_cast<int>(llr.size()));
    for (size_t i = 0; i < values.size(); ++i) {
      if (sequence[i]) values[i] = -values[i];
    }
  }

  // Depuncture
  int n = params.n;
  size_t position = 0;
  input.steps[0].resize(n);
  input.steps[1].resize(n);
  for (int k = 0; k < n; ++k) {
    uint8_t mask = params.punct_mask[k % params.punct_period];
    double value[7];
    for (int j = 0; j < 7; ++j) value[j] = (mask >> j) & 1 ? values.at(position++) : 0.0;
    input.steps[0][k].rs = value[0];
    input.steps[1][k].rs = 0.0;
    for (int j = 0; j < 3; ++j) {
      input.steps[0][k].r[j] = value[1 + j];
      input.steps[1][k].r[j] = value[4 + j];
    }
    input.steps[0][k].addr = k;
    input.steps[1][k].addr = params.pi[k];
  }
  for (int t = 0; t < kTailSteps; ++t) {
    for (int j = 0; j < 8; ++j) {
      double value = (params.tail_mask >> j) & 1 ? values.at(position++) : 0.0;
      input.tail[j / 4][t][j % 4] = value;
    }
  }
  if (position != values.size()) {
    std::fprintf(stderr, "ftd_float_model: codeword length differs from the profile\n");
    std::abort();
  }
  return input;
}

// Full-block BCJR of one constituent, returning L per step
void siso(const EngineParams& params, int constituent, const std::vector<FloatStep>& steps,
          const std::vector<double>& apri, const double tail[kTailSteps][4], bool max_log,
          std::vector<double>& llr) {
  int n = static_cast<int>(steps.size());
  const uint8_t* labels = params.labels[constituent];
  std::vector<std::array<double, kBranches>> gamma(n);
  for (int k = 0; k < n; ++k) {
    double a_sum = apri[k] + (constituent == 0 ? steps[k].rs : 0.0);
    for (int b = 0; b < kBranches; ++b) gamma[k][b] = branch_value(labels[b], a_sum, steps[k].r);
  }

  // Run forward from state 0
  std::vector<std::array<double, kStates>> alpha(n + 1);
  alpha[0].fill(-1e30);
  alpha[0][0] = 0.0;
  for (int k = 0; k < n; ++k) {
    double top = -1e300;
    for (int j = 0; j < 8; ++j) {
      for (int a = 0; a < 2; ++a) {
        double value = log_sum(alpha[k][j] + gamma[k][2 * j + a],
                               alpha[k][j + 8] + gamma[k][2 * (j + 8) + a], max_log);
        alpha[k + 1][2 * j + a] = value;
        top = std::max(top, value);
      }
    }
    for (double& value : alpha[k + 1]) value -= top;
  }

  // Start backward from the tail
  std::array<double, kStates> beta;
  beta.fill(0.0);
  for (int t = kTailSteps - 1; t >= 0; --t) {
    std::array<double, kStates> prev;
    double r[3] = {tail[t][1], tail[t][2], tail[t][3]};
    for (int s = 0; s < kStates; ++s) {
      prev[s] = beta[(2 * s) & 15] + branch_value(labels[2 * s], tail[t][0], r);
    }
    beta = prev;
  }

  llr.assign(n, 0.0);
  for (int k = n - 1; k >= 0; --k) {
    // Combine with beta_{k+1}
    double lambda[2] = {-1e300, -1e300};
    for (int s = 0; s < kStates; ++s) {
      for (int a = 0; a < 2; ++a) {
        int u = labels[2 * s + a] >> 3;
        double z = alpha[k][s] + gamma[k][2 * s + a] + beta[(2 * s + a) & 15];
        lambda[u] = lambda[u] < -1e299 ? z : log_sum(lambda[u], z, max_log);
      }
    }
    llr[k] = lambda[0] - lambda[1];

    // Step beta back to k
    std::array<double, kStates> prev;
    double top = -1e300;
    for (int s = 0; s < kStates; ++s) {
      int j = s & 7;
      prev[s] = log_sum(beta[2 * j] + gamma[k][2 * s], beta[2 * j + 1] + gamma[k][2 * s + 1],
                        max_log);
      top = std::max(top, prev[s]);
    }
    for (double& value : prev) value -= top;
    beta = prev;
  }
}

}  // namespace

FloatResult float_decode(const EngineParams& params, const std::vector<double>& llr,
                         const FloatOptions& options, const std::vector<uint8_t>* reference) {
  FloatResult result;
  int n = params.n;
  FloatInput input = split(params, llr);
  std::vector<double> extrinsic_ram(n, 0.0);
  std::vector<double> apri(n);
  std::vector<double> out;
  std::vector<uint8_t> bits(n);

  for (int iteration = 1; iteration <= options.iterations; ++iteration) {
    for (int constituent = 1; constituent >= 0; --constituent) {
      const std::vector<FloatStep>& steps = input.steps[constituent];
      for (int k = 0; k < n; ++k) apri[k] = iteration == 1 && constituent == 1 ? 0.0 : extrinsic_ram[steps[k].addr];
      siso(params, constituent, steps, apri, input.tail[constituent], options.max_log, out);

      // Write the extrinsic, scaled only in max-log
      for (int k = 0; k < n; ++k) {
        double value;
        if (!options.max_log) {
          value = out[k] - apri[k];
        } else if (constituent == 0) {
          value = steps[k].rs + 0.75 * (out[k] - apri[k] - steps[k].rs);
        } else {
          value = 0.75 * (out[k] - apri[k]);
        }
        extrinsic_ram[steps[k].addr] = value;
      }
    }

    // Take the decisions of the constituent-1 half
    for (int k = 0; k < n; ++k) bits[k] = out[k] > 0.0 ? 0 : 1;
    result.iterations = iteration;
    result.crc_pass = params.crc_en && crc_bits(params.crc_poly, params.crc_init,
                                                params.crc_wide ? 32 : 16, bits, n) == 0;
    if (reference) {
      int errors = 0;
      for (int k = 0; k < n; ++k) errors += bits[k] != (*reference)[k];
      result.errors_per_iteration.push_back(errors);
    }
    if (options.stop_on_crc && result.crc_pass) break;
  }
  result.bits = bits;
  return result;
}

}  // namespace ftd
