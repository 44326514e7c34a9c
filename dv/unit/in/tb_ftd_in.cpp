// Ingress testbench

#include <verilated.h>

#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <string>
#include <vector>

#include "Vftd_in.h"
#include "Vftd_in___024root.h"
#include "front_stream.h"
#include "ftd_channel.h"
#include "ftd_code.h"
#include "ftd_coverage.h"
#include "ftd_sync_model.h"

#ifndef FTD_LANES
#error "FTD_LANES must match the LANES parameter of the build"
#endif

namespace {

constexpr int kLanes = FTD_LANES;
constexpr int kDepth = 112;
constexpr int kLineLen = 192;
constexpr int kSnrDeadline = 40;
constexpr int kFlushCycles = 100;
constexpr int kMaxReports = 10;
constexpr uint64_t kTimeBase = 0xfedcba9800000000ull;

struct Score {
  long checks = 0;
  long failures = 0;
  int reports = 0;

  void fail(const char* format, ...) __attribute__((format(printf, 2, 3)));
};

void Score::fail(const char* format, ...) {
  ++failures;
  if (reports < kMaxReports) {
    char text[512];
    va_list args;
    va_start(args, format);
    std::vsnprintf(text, sizeof(text), format, args);
    va_end(args);
    std::printf("  FAIL: %s\n", text);
  } else if (reports == kMaxReports) {
    std::printf("  FAIL: further failures not shown\n");
  }
  ++reports;
}

struct CaseSpec {
  std::string name;
  ftd::Profile profile;
  front::StreamSpec stream;
  int report_delay = 7;          // cycles from the deciding beat, -1 random 0 to 7
  int gap_percent = 0;
  int apply_after_report = -1;   // quiet input and apply again after this report
  int reset_after_report = -1;   // reset in mid-traffic after this report
  uint64_t seed = 1;

  // Stream symbol at which the 32-bit symbol index wraps to 0, or 0 to let
  // the index start at 0 after reset
  uint64_t wrap_at = 0;

  // What the stream must make the model do
  int min_reports = 3;
  bool want_saturated = false;
  bool want_max_gain = false;
};

struct Report {
  uint64_t cycle = 0;
  uint32_t pos = 0;
  uint32_t mag = 0;
  uint32_t energy = 0;
  uint16_t snr = 0;
};

class Bench {
 public:
  explicit Bench(uint64_t seed) {
    context_ = std::make_unique<VerilatedContext>();
    context_->randReset(2);
    context_->randSeed(static_cast<int>(seed & 0x7fffffff));
    context_->fatalOnError(false);
    top_ = std::make_unique<Vftd_in>(context_.get());
    top_->clk = 0;
    top_->rst_n = 0;
    top_->s_axis_tvalid = 0;
    top_->s_axis_tuser = 0;
    top_->ftd_csr_slot_source = 0;
    top_->ftd_csr_slot_select = 0;
    top_->ftd_csr_apply_shared = 0;
    top_->ftd_csr_flush = 0;
    top_->ftd_csr_flush_idle = 0;
    top_->ftd_sync_report_valid = 0;
    top_->eval();
  }

  ~Bench() { ftd::write_coverage(context_.get()); }

  Vftd_in& top() { return *top_; }
  bool assertion_failed() const { return context_->gotError(); }
  uint64_t cycle() const { return cycle_; }

  void tick() {
    top_->clk = 1;
    top_->eval();
    top_->clk = 0;
    top_->eval();
    ++cycle_;
  }

  void set_profile(const ftd::Profile& profile) {
    top_->ftd_csr_marker_len = profile.marker_len;
    top_->ftd_csr_gain_scale = profile.gain_scale;
    top_->ftd_csr_gain_fixed = profile.gain_fixed;
    top_->ftd_csr_gain_default = profile.gain_default;
    top_->ftd_csr_gain_avg = profile.gain_avg;

    // No case here flips polarity or loses lock, so the restarts stay low
    top_->ftd_sync_polarity = 0;
    top_->ftd_sync_lock = 0;
    top_->ftd_sync_loss = 0;
  }

 private:
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vftd_in> top_;
  uint64_t cycle_ = 0;
};

int line_symbol(Vftd_in& top, int position) {
  int bit = position * 8;
  uint32_t word = top.ftd_in_line[bit / 32] >> (bit % 32);
  return static_cast<int8_t>(word & 0xff);
}

long run_case(const CaseSpec& spec) {
  Score score;
  ftd::Rng rng(spec.seed);
  ftd::AwgnChannel channel(spec.seed * 104729 + 5);
  Bench bench(spec.seed);
  Vftd_in& top = bench.top();
  ftd::SyncModel model;
  std::printf("case %s (LANES=%d)\n", spec.name.c_str(), kLanes);

  front::Stream stream = front::build_stream(spec.profile, spec.stream, rng, channel);
  std::string why = ftd::check_profile(spec.profile);
  if (!why.empty()) {
    score.fail("profile refused: %s", why.c_str());
    return score.failures;
  }

  bool first_pending = false;

  std::deque<Report> reports;
  size_t markers_seen = 0;
  int reports_sent = 0;
  uint16_t snr_now = 0;
  bool snr_pending = false;
  uint16_t snr_next = 0;
  uint64_t snr_deadline = 0;
  uint64_t llrs = 0;
  int saturated = 0;
  int max_gain = 0;
  uint64_t watchdog = 20 * stream.symbols.size() + 200000;

  // Reset with beats offered
  top.rst_n = 0;
  top.s_axis_tvalid = 1;
  for (int i = 0; i < 3; ++i) bench.tick();
  top.rst_n = 1;
  bench.set_profile(spec.profile);
  model.reset();

  // Preload the symbol index once, before the first clock edge after reset,
  // because reaching the wrap takes 2^32 symbols
  uint32_t index_base = static_cast<uint32_t>(0x100000000ull - spec.wrap_at);
  auto preload = [&]() {
    if (spec.wrap_at == 0) return;
    top.eval();
    top.rootp->ftd_in__DOT__ftd_in_symbols = index_base;
    top.eval();
    std::printf("  symbol index preloaded to 0x%08x, wrapping at stream symbol %llu\n",
                index_base, static_cast<unsigned long long>(spec.wrap_at));
  };
  preload();

  // Quantized symbols against the model
  auto check_llrs = [&]() {
    if (!top.ftd_in_llr_valid) return;
    for (int lane = 0; lane < kLanes; ++lane) {
      int64_t index_signed = static_cast<int32_t>(top.ftd_in_llr_index - index_base) + lane;

      // Skip symbols from before the index was preloaded. A long run from
      // reset would have sent them, so the quantizer may put them out.
      if (index_signed < 0) continue;

      uint64_t index = static_cast<uint64_t>(index_signed);
      int got = static_cast<int>((top.ftd_in_llr_data >> (6 * lane)) & 0x3f);
      if (got >= 32) got -= 64;
      ++score.checks;
      ++llrs;
      if (index >= model.symbols()) {
        score.fail("LLR for unsent symbol %llu", static_cast<unsigned long long>(index));
        continue;
      }
      int want = model.llr_at(index);
      saturated += std::abs(want) == 31;
      if (got != want) {
        score.fail("LLR of symbol %llu (y %d) is %d, model %d with gain %u",
                   static_cast<unsigned long long>(index), model.symbol_at(index), got, want,
                   model.gain_at(index));
      }
    }
  };

  size_t next = 0;
  int quiet = 0;
  int apply_countdown = -1;
  int reset_countdown = -1;
  int located = 0;
  bool apply_now = true;
  while (true) {
    bool done = next + kLanes > stream.symbols.size();
    if (done && reports.empty() && quiet == 0 && apply_countdown < 0) break;
    if (bench.cycle() > watchdog) {
      score.fail("watchdog at cycle %llu", static_cast<unsigned long long>(bench.cycle()));
      break;
    }

    // Beat, unless the input is quiet or gapped
    bool beat = !done && quiet == 0 &&
                !(spec.gap_percent > 0 && static_cast<int>(rng.below(100)) < spec.gap_percent);
    if (quiet > 0) --quiet;
    uint64_t time = kTimeBase + 3 * bench.cycle() + (bench.cycle() << 36);
    uint32_t data = 0;
    if (beat) {
      for (int lane = 0; lane < kLanes; ++lane) {
        data |= static_cast<uint32_t>(static_cast<uint8_t>(stream.symbols[next + lane]))
                << (8 * lane);
      }
    }
    top.s_axis_tvalid = beat;
    top.s_axis_tdata = data;
    top.time_in = time;
    top.ftd_csr_apply_shared = apply_now;

    // Report each located marker the model decides, after the set delay
    top.ftd_sync_report_valid = 0;
    if (!reports.empty() && reports.front().cycle <= bench.cycle()) {
      const Report& report = reports.front();
      top.ftd_sync_report_valid = 1;
      top.ftd_sync_report_pos = report.pos;
      top.ftd_sync_report_mag = report.mag;
      top.ftd_sync_report_energy = report.energy;
      ++score.checks;
      if (snr_pending) score.fail("estimate of the previous marker never arrived");
      snr_pending = true;
      snr_next = report.snr;
      snr_deadline = bench.cycle() + kSnrDeadline;
      reports.pop_front();
      ++reports_sent;
    }

    bool expect_first = beat && first_pending;
    if (beat) {
      model.push_beat(&stream.symbols[next], kLanes, time);
      next += kLanes;
      first_pending = false;
    }
    if (apply_now) {
      model.apply(ftd::sync_params(spec.profile));
      first_pending = true;
      snr_now = 0;
      snr_pending = false;
      apply_now = false;
    }
    while (markers_seen < model.markers().size()) {
      const ftd::MarkerEvent& marker = model.markers()[markers_seen++];
      if (!marker.reported) continue;
      Report report;
      int delay = spec.report_delay >= 0 ? spec.report_delay : static_cast<int>(rng.below(8));
      report.cycle = bench.cycle() + delay;
      report.pos = static_cast<uint32_t>(marker.offset + index_base);
      report.mag = static_cast<uint32_t>(std::abs(marker.corr));
      report.energy = marker.energy;
      report.snr = marker.snr;
      if (!spec.profile.gain_fixed) max_gain = std::max<int>(max_gain, marker.gain);
      reports.push_back(report);

      // Hold the input right at the decision, so the switch is still waiting
      if (located == spec.apply_after_report) {
        quiet = 80;
        apply_countdown = 80;
      }
      if (located == spec.reset_after_report) reset_countdown = delay + 10;
      ++located;
    }
    bench.tick();
    top.ftd_csr_apply_shared = 0;
    if (bench.assertion_failed()) {
      score.fail("assertion failed at cycle %llu", static_cast<unsigned long long>(bench.cycle()));
      break;
    }

    // Capture: every beat is taken with its time
    ++score.checks;
    if (top.ftd_in_cap_valid != beat) score.fail("cap_valid %d for beat %d", top.ftd_in_cap_valid, beat);
    if (beat) {
      ++score.checks;
      if (top.ftd_in_cap_data != data || top.ftd_in_cap_time != time) {
        score.fail("beat %x at time %llx captured as %x at %llx", data,
                   static_cast<unsigned long long>(time), top.ftd_in_cap_data,
                   static_cast<unsigned long long>(top.ftd_in_cap_time));
      }
      ++score.checks;
      if (top.ftd_in_cap_first != expect_first) score.fail("first-beat flag %d", top.ftd_in_cap_first);

      // The line holds the symbols before the beat, newest first
      uint64_t before = model.symbols() - kLanes;
      for (int position = 0; position < kLineLen && position < static_cast<int>(before);
           ++position) {
        ++score.checks;
        int want = model.symbol_at(before - 1 - position);
        int got = line_symbol(top, position);
        if (got != want) {
          score.fail("line position %d holds %d, symbol %llu is %d", position, got,
                     static_cast<unsigned long long>(before - 1 - position), want);
          break;
        }
      }
    }

    ++score.checks;
    if (top.ftd_in_symbols != static_cast<uint32_t>(model.symbols() + index_base)) {
      score.fail("symbol count %u, model %llu", top.ftd_in_symbols,
                 static_cast<unsigned long long>(model.symbols() + index_base));
    }

    check_llrs();

    // Estimate: the old value until the new one lands, within the deadline
    ++score.checks;
    if (snr_pending && top.ftd_in_snr == snr_next) {
      snr_now = snr_next;
      snr_pending = false;
    } else if (top.ftd_in_snr != snr_now) {
      score.fail("estimate %u, expected %u", top.ftd_in_snr, snr_now);
    } else if (snr_pending && bench.cycle() > snr_deadline) {
      score.fail("estimate %u not updated to %u", top.ftd_in_snr, snr_next);
      snr_pending = false;
    }

    // Apply again once the division has ended
    if (apply_countdown > 0 && --apply_countdown == 0) {
      apply_now = true;
      apply_countdown = -1;
    }

    // Reset in the middle of a division, and apply in the first cycle after it
    if (reset_countdown > 0 && --reset_countdown == 0) {
      reset_countdown = -1;
      top.rst_n = 0;
      top.eval();
      bench.tick();
      top.rst_n = 1;
      model.reset();
      reports.clear();
      markers_seen = 0;
      snr_now = 0;
      snr_pending = false;
      first_pending = false;
      llrs = 0;
      apply_now = true;
      preload();
    }
    if (score.failures > 0) break;
  }

  // Flush the quantizer stage
  top.s_axis_tvalid = 0;
  for (int i = 0; i < kFlushCycles && score.failures == 0; ++i) {
    bench.tick();
    check_llrs();
  }
  top.final();

  // Every symbol past the depth was quantized
  uint64_t want_llrs = model.symbols() > static_cast<uint64_t>(kDepth) ? model.symbols() - kDepth : 0;
  ++score.checks;
  if (score.failures == 0 && llrs != want_llrs) {
    score.fail("%llu symbols quantized, expected %llu", static_cast<unsigned long long>(llrs),
               static_cast<unsigned long long>(want_llrs));
  }
  auto require = [&](bool ok, const char* what) {
    ++score.checks;
    if (!ok) score.fail("the stream did not produce %s", what);
  };
  require(reports_sent >= spec.min_reports, "enough marker reports");
  require(!spec.want_saturated || saturated > 0, "saturated LLRs");
  require(!spec.want_max_gain || max_gain == 65535, "a saturated gain");

  std::printf("  %llu symbols, %llu cycles, %d reports, %llu LLRs (%d saturated), %ld checks\n",
              static_cast<unsigned long long>(model.symbols()),
              static_cast<unsigned long long>(bench.cycle()), reports_sent,
              static_cast<unsigned long long>(llrs), saturated, score.checks);
  std::printf("  %s %s\n", score.failures == 0 ? "PASS" : "FAIL", spec.name.c_str());
  return score.failures;
}

// An idle period longer than the 24-bit idle count, then an idle limit
// written. The cycles already counted reach any limit, so the flush starts
// in the cycle after the limit arrives, and it runs once.
long run_idle_case(const std::string& name, const ftd::Profile& profile) {
  constexpr uint32_t kIdleMax = (1u << 24) - 1;
  constexpr uint32_t kPreloadIdle = kIdleMax - 50;
  constexpr int kIdleCycles = 150;
  constexpr uint32_t kIdleLimit = kIdleMax;
  constexpr int kFlushLength = kLanes == 2 ? 87 : 143;
  constexpr int kQuietAfter = 2000;
  Score score;
  Bench bench(71);
  Vftd_in& top = bench.top();
  ftd::Rng rng(71);
  std::printf("case %s (LANES=%d)\n", name.c_str(), kLanes);

  // Reset, apply and take a few beats
  top.rst_n = 0;
  for (int i = 0; i < 3; ++i) bench.tick();
  top.rst_n = 1;
  bench.set_profile(profile);
  top.ftd_csr_apply_shared = 1;
  bench.tick();
  top.ftd_csr_apply_shared = 0;
  for (int i = 0; i < 4; ++i) {
    top.s_axis_tvalid = 1;
    top.s_axis_tdata = rng.below(1u << (8 * kLanes));
    bench.tick();
  }
  top.s_axis_tvalid = 0;

  // Preload the idle count as after a long idle period, because counting
  // to 2^24 takes minutes, then stay idle past the count's range
  top.eval();
  top.rootp->ftd_in__DOT__idle_count = kPreloadIdle;
  top.eval();
  std::printf("  idle count preloaded to %u, then %d idle cycles with no idle limit\n",
              kPreloadIdle, kIdleCycles);
  for (int i = 0; i < kIdleCycles && score.failures == 0; ++i) {
    bench.tick();
    if (top.ftd_in_flushing) {
      score.fail("flush with no idle limit, %d cycles after the preload", i + 1);
    }
  }

  // Set the limit: the flush starts at once and runs its fixed length
  top.ftd_csr_flush_idle = kIdleLimit;
  bench.tick();
  ++score.checks;
  if (!top.ftd_in_flushing) {
    score.fail("no flush in the cycle after the idle limit of %u", kIdleLimit);
  }
  int length = 0;
  while (top.ftd_in_flushing && length <= 2 * kFlushLength) {
    ++length;
    bench.tick();
  }
  std::printf("  flush of %d cycles\n", length);
  ++score.checks;
  if (length != kFlushLength) score.fail("flush of %d cycles, expected %d", length, kFlushLength);

  // No beat since the flush, so the expired limit starts no second one
  for (int i = 0; i < kQuietAfter && score.failures == 0; ++i) {
    bench.tick();
    if (top.ftd_in_flushing) score.fail("second flush with no beat taken, %d cycles later", i + 1);
  }
  ++score.checks;
  if (bench.assertion_failed()) score.fail("assertion failed");
  top.final();

  std::printf("  %llu cycles, %ld checks\n", static_cast<unsigned long long>(bench.cycle()),
              score.checks);
  std::printf("  %s %s\n", score.failures == 0 ? "PASS" : "FAIL", name.c_str());
  return score.failures;
}

ftd::Profile load(const std::string& dir, const char* file) {
  ftd::Profile profile;
  std::string error;
  if (!ftd::read_profile(dir + "/" + file, profile, error)) {
    std::printf("cannot read profile %s: %s\n", file, error.c_str());
    std::exit(2);
  }
  return profile;
}

std::vector<CaseSpec> make_cases(const std::string& dir) {
  std::vector<CaseSpec> cases;
  ftd::Profile small = load(dir, "profile_r12_n1784.txt");
  small.n = 320;
  small.perm = "random";
  small.marker_len = 48;
  small.marker = ftd::random_marker(48, 61);

  {
    CaseSpec c;
    c.name = "gain_follows_markers";
    c.profile = small;
    c.stream.ebn0 = 2.0;
    c.stream.frames = 10;
    c.seed = 61;
    cases.push_back(c);
  }
  {
    CaseSpec c;
    c.name = "earliest_and_random_reports";
    c.profile = small;
    c.profile.gain_scale = 37;
    c.stream.ebn0 = 0.5;
    c.stream.frames = 10;
    c.stream.slips = {{3, -3}, {6, 3}};
    c.report_delay = -1;
    c.gap_percent = 30;
    c.seed = 62;
    cases.push_back(c);
  }
  {
    // Markers every 80 symbols, so switches queue up
    CaseSpec c;
    c.name = "switches_queue_up";
    c.profile = small;
    c.profile.n = 256;
    c.profile.punct_period = 4;
    c.profile.punct_mask[0] = 0x01;
    c.profile.punct_mask[1] = c.profile.punct_mask[2] = c.profile.punct_mask[3] = 0;
    c.profile.tail_mask = 0;
    c.profile.crc_en = false;
    c.profile.marker_len = 16;
    c.profile.marker = ftd::random_marker(16, 63);
    c.stream.ebn0 = 5.0;
    c.stream.frames = 40;
    c.min_reports = 30;
    c.seed = 63;
    cases.push_back(c);
  }
  {
    // Full-scale symbols leave no noise in the marker, so G saturates
    CaseSpec c;
    c.name = "full_scale_saturates";
    c.profile = small;
    c.profile.gain_scale = 255;
    c.profile.marker_len = 192;
    c.profile.marker = ftd::random_marker(192, 64);
    c.stream.ebn0 = 12.0;
    c.stream.full_scale = true;
    c.stream.frames = 8;
    c.want_saturated = true;
    c.want_max_gain = true;
    c.seed = 64;
    cases.push_back(c);
  }
  {
    CaseSpec c;
    c.name = "fixed_gain_full_scale";
    c.profile = small;
    c.profile.gain_fixed = true;
    c.profile.gain_default = 65535;
    c.stream.amplitude = 127.0;
    c.stream.frames = 6;
    c.want_saturated = true;
    c.seed = 65;
    cases.push_back(c);
  }
  {
    CaseSpec c;
    c.name = "fixed_gain_zero";
    c.profile = small;
    c.profile.gain_fixed = true;
    c.profile.gain_default = 0;
    c.stream.frames = 6;
    c.seed = 66;
    cases.push_back(c);
  }
  {
    // Apply while a marker gain still waits for its first symbol
    CaseSpec c;
    c.name = "apply_with_switch_waiting";
    c.profile = small;
    c.profile.gain_default = 20000;
    c.stream.ebn0 = 3.0;
    c.stream.frames = 10;
    c.apply_after_report = 3;
    c.seed = 67;
    cases.push_back(c);
  }
  {
    CaseSpec c;
    c.name = "reset_in_traffic";
    c.profile = small;
    c.stream.ebn0 = 3.0;
    c.stream.frames = 10;
    c.reset_after_report = 2;
    c.min_reports = 2;
    c.seed = 68;
    cases.push_back(c);
  }
  // The symbol index wraps inside a codeword and inside a marker, so that a
  // gain switch point lies past the wrap. Wrap points are multiples of eight,
  // as after a long run from reset.
  {
    const uint64_t prefix = 40;
    const uint64_t period = small.frame_len();
    auto eighth = [](uint64_t at) { return at & ~static_cast<uint64_t>(7); };
    {
      CaseSpec c;
      c.name = "index_wrap_in_codeword";
      c.profile = small;
      c.stream.ebn0 = 2.0;
      c.stream.frames = 8;
      c.stream.prefix = static_cast<int>(prefix);
      c.report_delay = -1;
      c.gap_percent = 20;
      c.wrap_at = eighth(prefix + 3 * period + small.marker_len + small.cw_len() / 2);
      c.seed = 69;
      cases.push_back(c);
    }
    {
      CaseSpec c;
      c.name = "index_wrap_in_marker";
      c.profile = small;
      c.stream.ebn0 = 2.0;
      c.stream.frames = 8;
      c.stream.prefix = static_cast<int>(prefix);
      c.wrap_at = eighth(prefix + 4 * period + small.marker_len / 2);
      c.seed = 70;
      cases.push_back(c);
    }
  }
  return cases;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  std::string dir = "dv/tests/cases";
  std::string only;
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    if (arg == "--cases" && i + 1 < argc) dir = argv[++i];
    else if (arg == "--only" && i + 1 < argc) only = argv[++i];
  }
  std::vector<CaseSpec> cases = make_cases(dir);
  int run = 0;
  int failed = 0;
  for (const CaseSpec& spec : cases) {
    if (!only.empty() && spec.name != only) continue;
    ++run;
    if (run_case(spec) != 0) ++failed;
  }
  const std::string idle_name = "idle_count_saturates";
  if (only.empty() || only == idle_name) {
    ++run;
    ftd::Profile profile = load(dir, "profile_r12_n1784.txt");
    if (run_idle_case(idle_name, profile) != 0) ++failed;
  }
  std::printf("in LANES=%d: %d of %d cases passed\n", kLanes, run - failed, run);
  if (run == 0 || failed != 0) {
    std::printf("FAIL\n");
    return 1;
  }
  std::printf("PASS\n");
  return 0;
}
