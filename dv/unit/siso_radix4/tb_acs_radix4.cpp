// Radix-4 ACS testbench

#include <algorithm>
#include <array>
#include <chrono>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <string>
#include <vector>

#include "Vacs_radix4.h"
#include "ftd_channel.h"
#include "ftd_code.h"
#include "ftd_coverage.h"
#include "ftd_engine_model.h"
#include "ftd_siso_bench.h"
#include "verilated.h"

#if !defined(FTD_ACS4_PAIR) && !(defined(FTD_ACS4_FORWARD) && defined(FTD_ACS4_LOGMAP))
#error "FTD_ACS4_FORWARD and FTD_ACS4_LOGMAP must match the parameters of the build"
#endif

namespace {

using ftd::ExactVector;
using ftd::GammaRow;
using ftd::MetricVector;
using Table = std::array<uint8_t, 8>;

constexpr int kStates = ftd::kStates;
constexpr int kMetricBits = 12;
constexpr int kGammaBits = 9;
constexpr int kDiffBits = 10;
constexpr int kCorrBits = 4;
constexpr int kGammaLimit = 187;
constexpr int kCompareLimit = 2047;
constexpr int kCorrLimit = 15;
constexpr int kKappa = 63;
constexpr int kLlrLimit = 31;
constexpr int kMaxReports = 6;
constexpr int kMaxDraws = 2000;

// Compare values at and around every correction index boundary
constexpr int kNearLow = -34;
constexpr int kNearHigh = 33;

const Table kResetTable = {5, 3, 2, 1, 1, 1, 0, 0};
const Table kFullTable = {15, 15, 15, 15, 15, 15, 15, 15};
const Table kZeroTable = {0, 0, 0, 0, 0, 0, 0, 0};

struct Config {
  bool forward;
  bool logmap;
};

// One radix-4 input: exact metrics (driven modulo 4096), both steps' gamma
// rows indexed by branch 2s + a, and the correction table
struct Vector {
  ExactVector metrics{};
  GammaRow first{};
  GammaRow second{};
  Table table{};
};

struct Steps {
  MetricVector mid{};
  MetricVector next{};
  ExactVector mid_exact{};
  ExactVector next_exact{};
};

struct ClassResult {
  std::string name;
  long vectors = 0;
  long failures = 0;
  bool generation_ok = true;
  std::string detail;
};

// Butterfly of the radix-2 recursion, per destination state and side
int source_of(const Config& config, int state, int side) {
  return config.forward ? state / 2 + 8 * side : 2 * (state % 8) + side;
}

int branch_of(const Config& config, int state, int side) {
  return config.forward ? state + 16 * side : 2 * state + side;
}

int spread_of(const ExactVector& exact) {
  auto range = std::minmax_element(exact.begin(), exact.end());
  return *range.second - *range.first;
}

MetricVector modulo_of(const ExactVector& exact) {
  MetricVector modulo;
  for (int s = 0; s < kStates; ++s) modulo[s] = static_cast<uint16_t>(ftd::wrap12(exact[s]));
  return modulo;
}

ftd::EngineParams params_of(const Config& config, const Table& table) {
  ftd::EngineParams params;
  params.logmap = config.logmap;
  for (int i = 0; i < 8; ++i) params.corr[i] = table[i];
  return params;
}

// Run one model step in the direction of the build
void model_step(const Config& config, const ftd::EngineParams& params, const GammaRow& gamma,
                const MetricVector& in, const ExactVector& in_exact, MetricVector& out,
                ExactVector& out_exact) {
  if (config.forward) {
    ftd::alpha_step(params, gamma, in, in_exact, out, out_exact);
  } else {
    ftd::beta_step(params, gamma, in, in_exact, out, out_exact);
  }
}

Steps model_steps(const Config& config, const Vector& vector) {
  ftd::EngineParams params = params_of(config, vector.table);
  Steps steps;
  model_step(config, params, vector.first, modulo_of(vector.metrics), vector.metrics, steps.mid,
             steps.mid_exact);
  model_step(config, params, vector.second, steps.mid, steps.mid_exact, steps.next,
             steps.next_exact);
  return steps;
}

// Exact compare value of the max* into a state: candidate 0 minus candidate 1
int compare_value(const Config& config, const ExactVector& metrics, const GammaRow& gamma,
                  int state) {
  return metrics[source_of(config, state, 0)] + gamma[branch_of(config, state, 0)] -
         metrics[source_of(config, state, 1)] - gamma[branch_of(config, state, 1)];
}

// Largest difference between two of the four radix-4 candidates of a state
// that pass through different first-step states. A flat four-way compare
// misorders them past 2047.
int cross_group_distance(const Config& config, const Vector& vector) {
  int largest = 0;
  for (int t = 0; t < kStates; ++t) {
    int candidates[2][2];
    for (int group = 0; group < 2; ++group) {
      int middle = source_of(config, t, group);
      for (int side = 0; side < 2; ++side) {
        candidates[group][side] = vector.metrics[source_of(config, middle, side)] +
                                  vector.first[branch_of(config, middle, side)] +
                                  vector.second[branch_of(config, t, group)];
      }
    }
    for (int a = 0; a < 2; ++a) {
      for (int b = 0; b < 2; ++b) {
        largest = std::max(largest, std::abs(candidates[0][a] - candidates[1][b]));
      }
    }
  }
  return largest;
}

// Largest compare magnitude of both levels, or -1 outside the bounds
int bound_margin(const Config& config, const Vector& vector, const Steps& steps) {
  for (int b = 0; b < ftd::kBranches; ++b) {
    if (std::abs(vector.first[b]) > kGammaLimit || std::abs(vector.second[b]) > kGammaLimit) {
      return -1;
    }
  }
  for (int i = 0; i < 8; ++i) {
    if (vector.table[i] > kCorrLimit) return -1;
  }
  if (spread_of(vector.metrics) > kCompareLimit || spread_of(steps.mid_exact) > kCompareLimit) {
    return -1;
  }
  int largest = 0;
  for (int s = 0; s < kStates; ++s) {
    int first = std::abs(compare_value(config, vector.metrics, vector.first, s));
    int second = std::abs(compare_value(config, steps.mid_exact, vector.second, s));
    largest = std::max(largest, std::max(first, second));
  }
  if (largest > kCompareLimit) return -1;
  if (modulo_of(steps.mid_exact) != steps.mid || modulo_of(steps.next_exact) != steps.next) {
    return -1;
  }
  return largest;
}

std::string config_name(const Config& config) {
  return std::string("FORWARD=") + (config.forward ? "1" : "0") +
         " LOGMAP=" + (config.logmap ? "1" : "0");
}

std::string table_text(const Table& table) {
  std::string text;
  for (int i = 0; i < 8; ++i) text += (i ? " " : "") + std::to_string(table[i]);
  return text;
}

class Generator {
 public:
  Generator(const Config& config, uint64_t seed) : config_(config), rng_(seed) {}

  int uniform(int low, int high) {
    return low + static_cast<int>(rng_.below(static_cast<uint32_t>(high - low + 1)));
  }

  int sign() { return rng_.bit() ? -1 : 1; }

  ftd::Rng& rng() { return rng_; }

  // Metrics of the given spread anywhere on the circle. One draw in four
  // starts just below the wrap, so the vector crosses it.
  ExactVector metrics(int spread) {
    int base = rng_.below(4) == 0 ? 4096 - uniform(0, std::max(spread, 1))
                                  : uniform(0, 4095);
    ExactVector exact;
    for (int s = 0; s < kStates; ++s) exact[s] = base + uniform(0, spread);
    int low = uniform(0, kStates - 1);
    int high = (low + uniform(1, kStates - 1)) % kStates;
    exact[low] = base;
    exact[high] = base + spread;
    return exact;
  }

  GammaRow uniform_row(int limit) {
    GammaRow row;
    for (int b = 0; b < ftd::kBranches; ++b) row[b] = static_cast<int16_t>(uniform(-limit, limit));
    return row;
  }

  // Branch metrics that pull the metrics together by a fraction of their
  // distance from the middle, plus noise, to reach wide spreads in bounds
  GammaRow contracting_row(const ExactVector& metrics, double pull, int noise) {
    auto range = std::minmax_element(metrics.begin(), metrics.end());
    double middle = 0.5 * (*range.first + *range.second);
    GammaRow row;
    for (int s = 0; s < kStates; ++s) {
      for (int side = 0; side < 2; ++side) {
        int source = source_of(config_, s, side);
        int value = static_cast<int>(std::lround(-pull * (metrics[source] - middle))) +
                    uniform(-noise, noise);
        row[branch_of(config_, s, side)] =
            static_cast<int16_t>(std::max(-kGammaLimit, std::min(kGammaLimit, value)));
      }
    }
    return row;
  }

  // Set the two branch metrics into one state so that its compare value is
  // target. Returns false when no pair in range does it.
  bool aim(const ExactVector& metrics, int state, int target, GammaRow& row) {
    int difference = target - (metrics[source_of(config_, state, 0)] -
                               metrics[source_of(config_, state, 1)]);
    int low = std::max(-kGammaLimit, difference - kGammaLimit);
    int high = std::min(kGammaLimit, difference + kGammaLimit);
    if (low > high) return false;
    int branch_0 = uniform(low, high);
    row[branch_of(config_, state, 0)] = static_cast<int16_t>(branch_0);
    row[branch_of(config_, state, 1)] = static_cast<int16_t>(branch_0 - difference);
    return true;
  }

  Table random_table() {
    Table table;
    for (int i = 0; i < 8; ++i) table[i] = static_cast<uint8_t>(uniform(0, kCorrLimit));
    return table;
  }

 private:
  Config config_;
  ftd::Rng rng_;
};

class Bench {
 public:
  Bench(int argc, char** argv) : context_(new VerilatedContext) {
    context_->commandArgs(argc, argv);
    top_.reset(new Vacs_radix4(context_.get()));
  }

  ~Bench() {
    top_->final();
    ftd::write_coverage(context_.get());
  }

  void select(const Config& config) {
    config_ = config;
#ifdef FTD_ACS4_PAIR
    top_->config_select = (config.forward ? 2 : 0) | (config.logmap ? 1 : 0);
#endif
  }

  void drive(const MetricVector& metrics, const GammaRow& first, const GammaRow& second,
             const Table& table) {
    for (int s = 0; s < kStates; ++s) {
      ftd::put_field(top_->metrics.data(), kMetricBits * s, kMetricBits, metrics[s]);
      drive_branches(s, first, top_->first_branch_0.data(), top_->first_branch_1.data(),
                     top_->first_branch_diff.data());
      drive_branches(s, second, top_->second_branch_0.data(), top_->second_branch_1.data(),
                     top_->second_branch_diff.data());
    }
    uint32_t corr = 0;
    for (int i = 0; i < 8; ++i) corr |= static_cast<uint32_t>(table[i]) << (kCorrBits * i);
    top_->corr_table = corr;
    top_->eval();
  }

  MetricVector mid() const { return read(top_->mid_metrics.data()); }
  MetricVector next() const { return read(top_->next_metrics.data()); }

  // Compare both outputs with the model, reporting the first few mismatches
  // of a class with the inputs
  bool check(ClassResult& result, const std::string& where, const MetricVector& metrics,
             const GammaRow& first, const GammaRow& second, const Table& table,
             const Steps& expected) {
    MetricVector seen_mid = mid();
    MetricVector seen_next = next();
    if (seen_mid == expected.mid && seen_next == expected.next) return true;
    ++result.failures;
    if (result.failures > kMaxReports) return false;
    std::printf("siso_radix4: FAIL %s %s %s\n", config_name(config_).c_str(),
                result.name.c_str(), where.c_str());
    for (int s = 0; s < kStates; ++s) {
      if (seen_mid[s] != expected.mid[s]) {
        std::printf("  mid(%d): expected %d, seen %d\n", s, expected.mid[s], seen_mid[s]);
      }
    }
    for (int s = 0; s < kStates; ++s) {
      if (seen_next[s] != expected.next[s]) {
        std::printf("  next(%d): expected %d, seen %d\n", s, expected.next[s], seen_next[s]);
      }
    }
    print_vector("  metrics              ", metrics);
    print_branches("  first branch_0/1     ", first);
    print_branches("  second branch_0/1    ", second);
    std::printf("  corr_table           %s\n", table_text(table).c_str());
    print_vector("  expected mid_metrics ", expected.mid);
    print_vector("  seen mid_metrics     ", seen_mid);
    print_vector("  expected next_metrics", expected.next);
    print_vector("  seen next_metrics    ", seen_next);
    std::fflush(stdout);
    return false;
  }

 private:
  void drive_branches(int state, const GammaRow& row, uint32_t* branch_0, uint32_t* branch_1,
                      uint32_t* branch_diff) {
    int value_0 = row[branch_of(config_, state, 0)];
    int value_1 = row[branch_of(config_, state, 1)];
    ftd::put_field(branch_0, kGammaBits * state, kGammaBits, value_0);
    ftd::put_field(branch_1, kGammaBits * state, kGammaBits, value_1);
    ftd::put_field(branch_diff, kDiffBits * state, kDiffBits, value_0 - value_1);
  }

  static MetricVector read(const uint32_t* words) {
    MetricVector metrics;
    for (int s = 0; s < kStates; ++s) {
      metrics[s] = static_cast<uint16_t>(ftd::get_field(words, kMetricBits * s, kMetricBits));
    }
    return metrics;
  }

  void print_vector(const char* label, const MetricVector& metrics) const {
    std::printf("%s", label);
    for (int s = 0; s < kStates; ++s) std::printf(" %d", metrics[s]);
    std::printf("\n");
  }

  void print_branches(const char* label, const GammaRow& row) const {
    std::printf("%s", label);
    for (int s = 0; s < kStates; ++s) {
      std::printf(" %d/%d", row[branch_of(config_, s, 0)], row[branch_of(config_, s, 1)]);
    }
    std::printf("\n");
  }

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vacs_radix4> top_;
  Config config_{true, true};
};

// Run one vector against the model
bool run_vector(Bench& bench, const Config& config, const Vector& vector, ClassResult& result,
                long index) {
  Steps expected = model_steps(config, vector);
  ++result.vectors;
  bench.drive(modulo_of(vector.metrics), vector.first, vector.second, vector.table);
  return bench.check(result, "vector " + std::to_string(index), modulo_of(vector.metrics),
                     vector.first, vector.second, vector.table, expected);
}

void report(const Config& config, const ClassResult& result) {
  std::printf("siso_radix4: %s %-14s %6ld vectors, %ld failures%s%s\n",
              config_name(config).c_str(), result.name.c_str(), result.vectors,
              result.failures, result.detail.empty() ? "" : ", ", result.detail.c_str());
  if (!result.generation_ok) {
    std::printf("siso_radix4: FAIL %s %s: stimulus did not reach its targets\n",
                config_name(config).c_str(), result.name.c_str());
  }
  std::fflush(stdout);
}

bool crosses_wrap(const ExactVector& metrics) {
  for (int s = 0; s < kStates; ++s) {
    if (metrics[s] / 4096 != metrics[0] / 4096) return true;
  }
  return false;
}

// Random metrics with spreads up to the bound, on every part of the circle
ClassResult random_spread(Bench& bench, const Config& config, uint64_t seed) {
  const long count = 12000;
  ClassResult result;
  result.name = "random-spread";
  Generator generator(config, seed);
  const Table tables[] = {kResetTable, kFullTable, kZeroTable};
  long at_bound = 0;
  long wrapped = 0;
  long redrawn = 0;
  long flat_misorder = 0;
  int largest = 0;

  for (long i = 0; i < count; ++i) {
    Vector vector;
    Steps steps;
    int margin = -1;
    for (int draw = 0; margin < 0; ++draw) {
      if (draw == kMaxDraws) {
        result.generation_ok = false;
        break;
      }
      if (draw > 0) ++redrawn;

      // Pick the spread, a quarter of them at the bound
      int spread = i % 4 == 0   ? kCompareLimit
                   : i % 4 == 1 ? generator.uniform(1536, kCompareLimit)
                                : generator.uniform(0, kCompareLimit);
      vector.metrics = generator.metrics(spread);
      vector.table = i % 4 == 3 ? generator.random_table() : tables[i % 3];

      // Pull wide vectors in just enough to keep the candidates in bounds
      double pull = spread > 1200 ? generator.uniform(0, 200) / 1000.0 : 0.0;
      int noise = generator.uniform(0, kGammaLimit);
      vector.first = pull > 0 ? generator.contracting_row(vector.metrics, pull, noise)
                              : generator.uniform_row(kGammaLimit);
      ftd::EngineParams params = params_of(config, vector.table);
      model_step(config, params, vector.first, modulo_of(vector.metrics), vector.metrics,
                 steps.mid, steps.mid_exact);
      int mid_spread = spread_of(steps.mid_exact);
      double second_pull = mid_spread > 1200 ? generator.uniform(0, 200) / 1000.0 : 0.0;
      vector.second = second_pull > 0
                          ? generator.contracting_row(steps.mid_exact, second_pull, noise)
                          : generator.uniform_row(kGammaLimit);
      steps = model_steps(config, vector);
      margin = bound_margin(config, vector, steps);
    }
    if (!result.generation_ok) break;
    if (spread_of(vector.metrics) == kCompareLimit) ++at_bound;
    if (crosses_wrap(vector.metrics)) ++wrapped;
    if (cross_group_distance(config, vector) > kCompareLimit) ++flat_misorder;
    largest = std::max(largest, margin);
    run_vector(bench, config, vector, result, i);
  }

  if (at_bound < count / 4 || wrapped == 0 || flat_misorder == 0 ||
      largest < kCompareLimit - 64) {
    result.generation_ok = false;
  }
  result.detail = std::to_string(at_bound) + " at spread 2047, " + std::to_string(wrapped) +
                  " across the wrap, " + std::to_string(flat_misorder) +
                  " with candidates over 2047 apart across groups, largest compare " +
                  std::to_string(largest) + ", " + std::to_string(redrawn) + " redrawn";
  return result;
}

// Compare values of exactly +-2047 in the first and in the second step
ClassResult bound(Bench& bench, const Config& config, uint64_t seed) {
  const long count = 4000;
  ClassResult result;
  result.name = "bound";
  Generator generator(config, seed);
  long hits[4] = {0, 0, 0, 0};
  long redrawn = 0;
  long flat_misorder = 0;

  for (long i = 0; i < count; ++i) {
    int kind = static_cast<int>(i % 4);
    int target = kind % 2 == 0 ? kCompareLimit : -kCompareLimit;
    bool second_level = kind >= 2;
    Vector vector;
    Steps steps;
    int state = 0;
    bool found = false;
    for (int draw = 0; !found && draw < kMaxDraws; ++draw) {
      if (draw > 0) ++redrawn;
      vector.table = i % 3 == 0 ? kFullTable : i % 3 == 1 ? kResetTable : kZeroTable;
      state = generator.uniform(0, kStates - 1);

      if (!second_level) {
        // Place the two sources of one state 2047 apart, counting its branches
        vector.metrics = generator.metrics(generator.uniform(1700, kCompareLimit));
        vector.first = generator.contracting_row(vector.metrics, generator.uniform(0, 200) / 1000.0,
                                                 generator.uniform(0, 120));
        int branch_0 = generator.uniform(-kGammaLimit, kGammaLimit);
        int branch_1 = generator.uniform(-kGammaLimit, kGammaLimit);
        if ((branch_0 - branch_1) * target < 0) std::swap(branch_0, branch_1);
        vector.first[branch_of(config, state, 0)] = static_cast<int16_t>(branch_0);
        vector.first[branch_of(config, state, 1)] = static_cast<int16_t>(branch_1);
        int source_0 = source_of(config, state, 0);
        int source_1 = source_of(config, state, 1);
        vector.metrics[source_1] = vector.metrics[source_0] + branch_0 - branch_1 - target;
        int low = std::min(vector.metrics[source_0], vector.metrics[source_1]);
        int high = std::max(vector.metrics[source_0], vector.metrics[source_1]);
        for (int s = 0; s < kStates; ++s) {
          if (s != source_0 && s != source_1) vector.metrics[s] = generator.uniform(low, high);
        }
        ftd::EngineParams params = params_of(config, vector.table);
        model_step(config, params, vector.first, modulo_of(vector.metrics), vector.metrics,
                   steps.mid, steps.mid_exact);
        vector.second = generator.contracting_row(
            steps.mid_exact, generator.uniform(100, 250) / 1000.0, generator.uniform(0, 100));
      } else {
        // Spread the first step's results wide, then aim the widest pair
        vector.metrics = generator.metrics(generator.uniform(1800, kCompareLimit));
        vector.first = generator.contracting_row(vector.metrics, generator.uniform(0, 60) / 1000.0,
                                                 generator.uniform(0, 60));
        ftd::EngineParams params = params_of(config, vector.table);
        model_step(config, params, vector.first, modulo_of(vector.metrics), vector.metrics,
                   steps.mid, steps.mid_exact);
        vector.second = generator.contracting_row(
            steps.mid_exact, generator.uniform(0, 150) / 1000.0, generator.uniform(0, 100));
        int widest = -1;
        for (int s = 0; s < kStates; ++s) {
          int distance = target * (steps.mid_exact[source_of(config, s, 0)] -
                                   steps.mid_exact[source_of(config, s, 1)]);
          if (distance > widest) {
            widest = distance;
            state = s;
          }
        }
        if (!generator.aim(steps.mid_exact, state, target, vector.second)) continue;
      }

      steps = model_steps(config, vector);
      const ExactVector& level = second_level ? steps.mid_exact : vector.metrics;
      const GammaRow& row = second_level ? vector.second : vector.first;
      found = bound_margin(config, vector, steps) >= 0 &&
              compare_value(config, level, row, state) == target;
    }
    if (!found) {
      result.generation_ok = false;
      break;
    }
    ++hits[kind];
    if (cross_group_distance(config, vector) > kCompareLimit) ++flat_misorder;
    run_vector(bench, config, vector, result, i);
  }

  for (long hit : hits) {
    if (hit != count / 4) result.generation_ok = false;
  }
  result.detail = "first step +2047 " + std::to_string(hits[0]) + ", -2047 " +
                  std::to_string(hits[1]) + ", second step +2047 " + std::to_string(hits[2]) +
                  ", -2047 " + std::to_string(hits[3]) + ", " +
                  std::to_string(flat_misorder) + " with candidates over 2047 apart across " +
                  "groups, " + std::to_string(redrawn) + " redrawn";
  return result;
}

// Branch metrics at +-187 and saturated gamma rows of real codes with kappa 63
ClassResult extreme_branches(Bench& bench, const Config& config, uint64_t seed) {
  const long count = 8000;
  ClassResult result;
  result.name = "extreme-gamma";
  Generator generator(config, seed);

  // Labels of the default code and of a second polynomial set
  ftd::Polys other;
  other.g[0] = 0x13;
  other.g[1] = 0x1d;
  other.g[2] = 0x17;
  other.g[3] = 0x0b;
  ftd::EngineParams labels;
  ftd::derive_labels(ftd::Polys(), labels.labels[0]);
  ftd::derive_labels(other, labels.labels[1]);

  long at_limit = 0;
  long redrawn = 0;
  auto extreme_row = [&](int kind) {
    GammaRow row;
    if (kind == 0) {
      // Saturate a step of a real code, with a few parities punctured
      ftd::StepInput in;
      int constituent = generator.uniform(0, 1);
      in.apri = generator.sign() * kKappa;
      in.rs = constituent == 0 ? generator.sign() * kLlrLimit : 0;
      for (int k = 0; k < 3; ++k) {
        in.r[k] = generator.uniform(0, 7) == 0 ? 0 : generator.sign() * kLlrLimit;
      }
      ftd::gamma_row(labels, constituent, in, row);
    } else if (kind == 1) {
      for (int b = 0; b < ftd::kBranches; ++b) {
        row[b] = static_cast<int16_t>(generator.sign() * kGammaLimit);
      }
    } else {
      const int values[] = {-kGammaLimit, -kGammaLimit + 1, 0, kGammaLimit - 1, kGammaLimit};
      for (int b = 0; b < ftd::kBranches; ++b) {
        row[b] = static_cast<int16_t>(values[generator.uniform(0, 4)]);
      }
    }
    return row;
  };

  for (long i = 0; i < count; ++i) {
    Vector vector;
    Steps steps;
    bool found = false;
    for (int draw = 0; !found && draw < kMaxDraws; ++draw) {
      if (draw > 0) ++redrawn;
      vector.metrics = generator.metrics(generator.uniform(0, 1600));
      vector.first = extreme_row(static_cast<int>(i % 3));
      vector.second = extreme_row(static_cast<int>((i / 3) % 3));
      vector.table = i % 2 == 0 ? kFullTable : kResetTable;
      steps = model_steps(config, vector);
      found = bound_margin(config, vector, steps) >= 0;
    }
    if (!found) {
      result.generation_ok = false;
      break;
    }
    for (int b = 0; b < ftd::kBranches; ++b) {
      if (std::abs(vector.first[b]) == kGammaLimit) ++at_limit;
      if (std::abs(vector.second[b]) == kGammaLimit) ++at_limit;
    }
    run_vector(bench, config, vector, result, i);
  }
  if (at_limit == 0) result.generation_ok = false;
  result.detail = std::to_string(at_limit) + " branch metrics at +-187, " +
                  std::to_string(redrawn) + " redrawn";
  return result;
}

// Small compare values under every correction table shape
ClassResult tables(Bench& bench, const Config& config, uint64_t seed) {
  const long per_table = 500;
  ClassResult result;
  result.name = "corr-tables";
  Generator generator(config, seed);

  std::vector<Table> list = {kFullTable, kResetTable, kZeroTable};
  for (int entry = 0; entry < 8; ++entry) {
    Table single = kZeroTable;
    single[entry] = kCorrLimit;
    list.push_back(single);
  }
  Table rising;
  Table falling;
  for (int entry = 0; entry < 8; ++entry) {
    rising[entry] = static_cast<uint8_t>(2 * entry + 1);
    falling[entry] = static_cast<uint8_t>(15 - 2 * entry);
  }
  list.push_back(rising);
  list.push_back(falling);
  for (int k = 0; k < 3; ++k) list.push_back(generator.random_table());

  long index = 0;
  long missed = 0;
  for (const Table& table : list) {
    for (long i = 0; i < per_table; ++i, ++index) {
      Vector vector;
      vector.table = table;
      vector.metrics = generator.metrics(generator.uniform(0, 120));
      vector.first = generator.uniform_row(kGammaLimit);
      for (int s = 0; s < kStates; ++s) {
        if (!generator.aim(vector.metrics, s, generator.uniform(-40, 40), vector.first)) ++missed;
      }
      Steps steps = model_steps(config, vector);
      vector.second = generator.uniform_row(kGammaLimit);
      for (int s = 0; s < kStates; ++s) {
        if (!generator.aim(steps.mid_exact, s, generator.uniform(-40, 40), vector.second)) {
          ++missed;
        }
      }
      steps = model_steps(config, vector);
      if (bound_margin(config, vector, steps) < 0) {
        result.generation_ok = false;
        continue;
      }
      run_vector(bench, config, vector, result, index);
    }
  }
  result.detail = std::to_string(list.size()) + " tables, " + std::to_string(missed) +
                  " compare targets out of reach";
  return result;
}

// Ties and every compare value around the correction index boundaries, in
// both steps
ClassResult ties(Bench& bench, const Config& config, uint64_t seed) {
  const long count = 8000;
  const int span = kNearHigh - kNearLow + 1;
  ClassResult result;
  result.name = "ties-boundary";
  Generator generator(config, seed);
  std::vector<long> hits[2] = {std::vector<long>(span, 0), std::vector<long>(span, 0)};
  const Table tables[] = {kFullTable, kResetTable, kZeroTable};

  for (long i = 0; i < count; ++i) {
    Vector vector;
    vector.table = i % 4 == 3 ? generator.random_table() : tables[i % 3];
    vector.metrics = generator.metrics(generator.uniform(0, 200));

    // Walk the targets so that every value comes up in every state
    vector.first = generator.uniform_row(kGammaLimit);
    for (int s = 0; s < kStates; ++s) {
      generator.aim(vector.metrics, s, kNearLow + static_cast<int>((i + 5 * s) % span),
                    vector.first);
    }
    Steps steps = model_steps(config, vector);
    vector.second = generator.uniform_row(kGammaLimit);
    for (int s = 0; s < kStates; ++s) {
      generator.aim(steps.mid_exact, s, kNearLow + static_cast<int>((i + 7 * s + 3) % span),
                    vector.second);
    }
    steps = model_steps(config, vector);
    if (bound_margin(config, vector, steps) < 0) {
      result.generation_ok = false;
      continue;
    }

    // Count the compare values that landed near zero
    for (int s = 0; s < kStates; ++s) {
      int first = compare_value(config, vector.metrics, vector.first, s);
      int second = compare_value(config, steps.mid_exact, vector.second, s);
      if (first >= kNearLow && first <= kNearHigh) ++hits[0][first - kNearLow];
      if (second >= kNearLow && second <= kNearHigh) ++hits[1][second - kNearLow];
    }
    run_vector(bench, config, vector, result, i);
  }

  long least = count;
  for (int level = 0; level < 2; ++level) {
    for (long hit : hits[level]) least = std::min(least, hit);
  }
  if (least == 0) result.generation_ok = false;
  result.detail = "ties " + std::to_string(hits[0][-kNearLow]) + " and " +
                  std::to_string(hits[1][-kNearLow]) + ", every value from " +
                  std::to_string(kNearLow) + " to " + std::to_string(kNearHigh) +
                  " at least " + std::to_string(least) + " times per step";
  return result;
}

// Step inputs of a real frame: AWGN or saturated channel values and
// a-priori values within kappa that mostly agree with the sent bits
std::vector<ftd::StepInput> frame_steps(const Config& config, bool saturated, int constituent,
                                        int agree_percent, uint64_t seed,
                                        ftd::EngineParams& params, ExactVector& start) {
  ftd::Profile profile;
  profile.n = 4096;
  profile.punct_period = 1;
  profile.punct_mask[0] = 0x13;
  profile.tail_mask = 0x33;
  profile.kappa = kKappa;
  profile.perm = "random";
  profile.perm_seed = seed;
  std::vector<uint16_t> pi = ftd::make_perm(profile);
  params = ftd::engine_params(profile, config.logmap, pi);

  ftd::Rng rng(seed * 7919 + 17);
  std::vector<uint8_t> bits = ftd::random_block(profile, rng);
  std::vector<uint8_t> codeword = ftd::encode_codeword(profile, pi, bits);
  std::vector<int> llrs(codeword.size());
  ftd::AwgnChannel channel(seed);
  if (saturated) {
    for (size_t i = 0; i < codeword.size(); ++i) llrs[i] = codeword[i] ? -kLlrLimit : kLlrLimit;
  } else {
    double sigma = ftd::ebn0_to_sigma(0.5, profile.rate());
    std::vector<int> symbols = ftd::to_symbols(channel.transmit(codeword, sigma), 32.0, 127);
    for (size_t i = 0; i < symbols.size(); ++i) llrs[i] = ftd::quantize(symbols[i], 1536);
  }
  ftd::FrameInput input = ftd::split_frame(params, llrs);

  // Add a-priori values, at kappa when saturated
  std::vector<ftd::StepInput> steps = input.steps[constituent];
  for (int k = 0; k < profile.n; ++k) {
    int bit = constituent == 0 ? bits[k] : bits[pi[k]];
    int agree = static_cast<int>(rng.below(100)) < agree_percent ? 1 : -1;
    int magnitude = saturated ? kKappa : static_cast<int>(rng.below(kKappa + 1));
    steps[k].apri = agree * (bit ? -magnitude : magnitude);
  }

  // Start from alpha_0 or from the termination vector
  if (config.forward) {
    for (int s = 0; s < kStates; ++s) start[s] = s == 0 ? 0 : -384;
  } else {
    MetricVector beta_n = ftd::termination(params, constituent, input.tail[constituent]);
    for (int s = 0; s < kStates; ++s) start[s] = ftd::signed12(beta_n[s] - beta_n[0]);
  }
  return steps;
}

// Chained steps fed back from the module's own outputs
ClassResult chained(Bench& bench, const Config& config, uint64_t seed) {
  struct Run {
    bool saturated;
    int constituent;
    int agree_percent;
    Table table;
  };
  const Run runs[] = {{false, 0, 80, kResetTable},
                      {true, 0, 100, kFullTable},
                      {false, 1, 80, kZeroTable},
                      {true, 1, 90, kResetTable}};
  ClassResult result;
  result.name = "chained";
  int widest = 0;
  int largest = 0;

  for (size_t r = 0; r < sizeof runs / sizeof runs[0]; ++r) {
    const Run& run = runs[r];
    ftd::EngineParams params;
    ExactVector exact;
    std::vector<ftd::StepInput> steps =
        frame_steps(config, run.saturated, run.constituent, run.agree_percent, seed + r,
                    params, exact);
    params.logmap = config.logmap;
    for (int i = 0; i < 8; ++i) params.corr[i] = run.table[i];
    int n = static_cast<int>(steps.size());

    MetricVector fed = modulo_of(exact);
    long failures_before = result.failures;
    for (int pair = 0; pair < n / 2; ++pair) {
      int first_k = config.forward ? 2 * pair : n - 1 - 2 * pair;
      int second_k = config.forward ? first_k + 1 : first_k - 1;
      Vector vector;
      vector.table = run.table;
      vector.metrics = exact;
      ftd::gamma_row(params, run.constituent, steps[first_k], vector.first);
      ftd::gamma_row(params, run.constituent, steps[second_k], vector.second);
      Steps expected = model_steps(config, vector);
      int margin = bound_margin(config, vector, expected);
      if (margin < 0) {
        std::printf("siso_radix4: FAIL chained run %zu step %d: model metrics out of bounds\n", r,
                    first_k);
        result.generation_ok = false;
        break;
      }
      largest = std::max(largest, margin);
      widest = std::max(widest, spread_of(expected.next_exact));

      ++result.vectors;
      bench.drive(fed, vector.first, vector.second, vector.table);
      std::string where = "run " + std::to_string(r) + " steps " + std::to_string(first_k) +
                          " and " + std::to_string(second_k);
      if (!bench.check(result, where, fed, vector.first, vector.second, vector.table,
                       expected)) {
        break;
      }
      fed = bench.next();
      exact = expected.next_exact;
    }
    if (result.failures > failures_before) {
      std::printf("siso_radix4: chained run %zu stopped at its first mismatch\n", r);
    }
  }
  result.detail = "largest spread " + std::to_string(widest) + ", largest compare " +
                  std::to_string(largest);
  return result;
}

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 41;
  for (int i = 1; i + 1 < argc; ++i) {
    if (std::string(argv[i]) == "--seed") seed = std::strtoull(argv[i + 1], nullptr, 10);
  }

#ifdef FTD_ACS4_PAIR
  const std::vector<Config> configs = {{true, true}, {true, false}, {false, true}, {false, false}};
  const char* top_name = "radix-2 pair";
#else
  const std::vector<Config> configs = {{FTD_ACS4_FORWARD != 0, FTD_ACS4_LOGMAP != 0}};
  const char* top_name = "ftd_siso_acs_radix4";
#endif

  auto started = std::chrono::steady_clock::now();
  Bench bench(argc, argv);
  long vectors = 0;
  long failures = 0;
  int bad_classes = 0;
  for (const Config& config : configs) {
    std::printf("siso_radix4: %s %s, seed %llu\n", top_name, config_name(config).c_str(),
                static_cast<unsigned long long>(seed));
    bench.select(config);
    uint64_t base = seed * 1000 + (config.forward ? 100 : 0) + (config.logmap ? 10 : 0);
    std::vector<ClassResult> results;
    results.push_back(random_spread(bench, config, base + 1));
    report(config, results.back());
    results.push_back(bound(bench, config, base + 2));
    report(config, results.back());
    results.push_back(extreme_branches(bench, config, base + 3));
    report(config, results.back());
    results.push_back(tables(bench, config, base + 4));
    report(config, results.back());
    results.push_back(ties(bench, config, base + 5));
    report(config, results.back());
    results.push_back(chained(bench, config, base + 6));
    report(config, results.back());
    for (const ClassResult& result : results) {
      vectors += result.vectors;
      failures += result.failures;
      if (result.failures > 0 || !result.generation_ok || result.vectors == 0) ++bad_classes;
    }
  }

  double seconds =
      std::chrono::duration<double>(std::chrono::steady_clock::now() - started).count();
  std::printf("siso_radix4: %zu builds, %ld vectors, %ld failures, %d classes failed, %.1f s\n",
              configs.size(), vectors, failures, bad_classes, seconds);
  std::printf("siso_radix4: %s\n", bad_classes == 0 ? "PASS" : "FAIL");
  return bad_classes == 0 ? 0 : 1;
}
