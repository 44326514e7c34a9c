// Ingress and synchronizer testbench

#include <verilated.h>

#include <algorithm>
#include <cmath>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <string>
#include <vector>

#include "Vtb_front_top.h"
#include "Vtb_front_top___024root.h"
#include "apply_sweep.h"
#include "ftd_channel.h"
#include "ftd_code.h"
#include "ftd_sync_model.h"
#include "front_bench.h"
#include "front_stream.h"
#include "handover_cases.h"
#include "slot_cases.h"
#include "sync_rate.h"

#ifndef FTD_LANES
#error "FTD_LANES must match the LANES parameter of the build"
#endif

namespace {

using front::Bench;
using front::Stream;
using front::StreamSpec;
using front::build_stream;

constexpr int kLanes = FTD_LANES;
constexpr int kDepth = 112;
constexpr int kFlushCycles = 400;
constexpr int kApplyQuietCycles = 100;
constexpr int kMaxReports = 10;
constexpr int kAcceptToggleLength = 200;
constexpr uint64_t kTimeBase = 0x0123456789ab0000ull;

// Failure accounting for one case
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

// One segment of traffic under one profile
struct Segment {
  ftd::Profile profile;
  StreamSpec stream;
  bool reset_before = false;    // reset in mid-traffic ahead of this segment
  int cut_after = -1;           // symbols of the previous segment sent before the reset
};

struct CaseSpec {
  std::string name;
  std::vector<Segment> segments;
  int gap_percent = 0;          // chance of an idle cycle
  int long_gaps = 0;            // idle stretches of several hundred cycles
  std::vector<int> accept_off;  // frames in whose codeword ftd_csr_accept falls
  std::vector<int> accept_on;   // frames in whose codeword ftd_csr_accept rises
  uint64_t seed = 1;

  // Stream symbol at which the 32-bit symbol index wraps to 0, or 0 to let
  // the index start at 0 after reset
  uint64_t wrap_at = 0;

  // What the stream must make the model do, so that the case is not empty
  int min_frames = 4;
  int min_slips = 0;
  bool want_right = false;
  bool want_predicted = false;
  int min_losses = 0;
  int min_locks = 1;
  int min_failed_attempts = 0;
  bool want_inverted = false;
  bool want_both_polarities = false;
  bool want_saturated = false;
  bool want_refused = false;    // frames closed while ftd_csr_accept was low
};

// Compare everything the pair puts out with the model, cycle by cycle
class Checker {
 public:
  Checker(Bench& bench, ftd::SyncModel& model, Score& score, uint32_t index_base)
      : bench_(bench), model_(model), score_(score), index_base_(index_base) {}

  void reset() {
    next_frame_ = 0;
    llrs_ = 0;
    locks_ = losses_ = misses_ = slips_ = 0;
    descriptors_ = 0;
  }

  void sample() {
    Vtb_front_top& top = bench_.top();
    if (top.ftd_sync_desc_valid) check_descriptor();
    if (top.ftd_in_llr_valid) check_llrs();
    locks_ += top.ftd_sync_lock;
    losses_ += top.ftd_sync_loss;
    misses_ += top.ftd_sync_miss;
    slips_ += top.ftd_sync_slip;
  }

  // After the flush, every decision the model took must have come out
  void finish(const char* when) {
    Vtb_front_top& top = bench_.top();
    const auto& frames = model_.frames();
    size_t left = 0;
    for (size_t i = next_frame_; i < frames.size(); ++i) left += frames[i].accepted ? 1 : 0;
    ++score_.checks;
    if (left != 0) score_.fail("%s: %zu accepted frames of the model never came out", when, left);
    expect_equal(when, "locks", locks_, model_.locks());
    expect_equal(when, "losses", losses_, model_.losses());
    expect_equal(when, "misses", misses_, model_.misses());
    expect_equal(when, "slipped frames", slips_, model_.slips());
    expect_equal(when, "next sequence", top.ftd_sync_next_seq, model_.next_seq());
    expect_equal(when, "sync state", top.ftd_sync_state, static_cast<uint64_t>(model_.state()));
    expect_equal(when, "polarity", top.ftd_sync_polarity,
                 static_cast<uint64_t>(model_.polarity()));
    expect_equal(when, "symbol index", top.ftd_in_symbols,
                 static_cast<uint32_t>(model_.symbols() + index_base_));
    uint64_t quantized = model_.symbols() > static_cast<uint64_t>(kDepth)
                             ? model_.symbols() - kDepth
                             : 0;
    expect_equal(when, "quantized symbols", llrs_, quantized);
    ++score_.checks;
    if (!top.ftd_sync_idle) score_.fail("%s: synchronizer not idle after the flush", when);
  }

  uint64_t descriptors() const { return descriptors_; }

 private:
  void expect_equal(const char* when, const char* what, uint64_t got, uint64_t want) {
    ++score_.checks;
    if (got != want) {
      score_.fail("%s: %s %llu, model %llu", when, what, static_cast<unsigned long long>(got),
                  static_cast<unsigned long long>(want));
    }
  }

  void check_descriptor() {
    Vtb_front_top& top = bench_.top();
    const auto& frames = model_.frames();
    ++descriptors_;
    while (next_frame_ < frames.size() && !frames[next_frame_].accepted) ++next_frame_;
    ++score_.checks;
    if (next_frame_ >= frames.size()) {
      score_.fail("descriptor seq %u at cycle %llu that the model did not issue",
                  top.ftd_sync_desc_seq, static_cast<unsigned long long>(bench_.cycle()));
      return;
    }
    const ftd::SyncFrame& want = frames[next_frame_++];
    int slip = static_cast<int8_t>(top.ftd_sync_desc_slip);
    bool same = top.ftd_sync_desc_start == static_cast<uint32_t>(want.start + index_base_) &&
                top.ftd_sync_desc_seq == want.seq && top.ftd_sync_desc_time == want.time &&
                top.ftd_sync_desc_snr == want.snr && slip == want.slip &&
                top.ftd_sync_desc_flags == want.flags;
    if (!same) {
      score_.fail(
          "descriptor seq %u: start %u time %llx snr %u slip %d flags %02x; model seq %u "
          "start %llu time %llx snr %u slip %d flags %02x (lead %llu trail %llu)",
          top.ftd_sync_desc_seq, top.ftd_sync_desc_start,
          static_cast<unsigned long long>(top.ftd_sync_desc_time), top.ftd_sync_desc_snr, slip,
          top.ftd_sync_desc_flags, want.seq,
          static_cast<unsigned long long>(static_cast<uint32_t>(want.start + index_base_)),
          static_cast<unsigned long long>(want.time), want.snr, want.slip, want.flags,
          static_cast<unsigned long long>(want.lead),
          static_cast<unsigned long long>(want.trail));
    }
  }

  void check_llrs() {
    Vtb_front_top& top = bench_.top();
    for (int lane = 0; lane < kLanes; ++lane) {
      int64_t index_signed = static_cast<int32_t>(top.ftd_in_llr_index - index_base_) + lane;

      // Skip symbols from before the index was preloaded. A long run from
      // reset would have sent them, so the quantizer may put them out.
      if (index_signed < 0) continue;

      uint64_t index = static_cast<uint64_t>(index_signed);
      int got = static_cast<int>((top.ftd_in_llr_data >> (6 * lane)) & 0x3f);
      if (got >= 32) got -= 64;
      ++score_.checks;
      ++llrs_;
      if (index >= model_.symbols()) {
        score_.fail("LLR for symbol %llu, which was never sent",
                    static_cast<unsigned long long>(index));
        continue;
      }
      int want = model_.llr_at(index);
      if (got != want) {
        score_.fail("LLR of symbol %llu (y %d) is %d, model %d with gain %u",
                    static_cast<unsigned long long>(index), model_.symbol_at(index), got, want,
                    model_.gain_at(index));
      }
    }
  }

  Bench& bench_;
  ftd::SyncModel& model_;
  Score& score_;
  size_t next_frame_ = 0;
  uint64_t llrs_ = 0;
  uint64_t locks_ = 0;
  uint64_t losses_ = 0;
  uint64_t misses_ = 0;
  uint64_t slips_ = 0;
  uint64_t descriptors_ = 0;
  uint32_t index_base_ = 0;
};

// Run one case; returns the failures
long run_case(const CaseSpec& spec) {
  Score score;
  ftd::Rng rng(spec.seed);
  ftd::AwgnChannel channel(spec.seed * 7919 + 3);
  Bench bench(spec.seed);
  Vtb_front_top& top = bench.top();
  ftd::SyncModel model;
  uint32_t index_base = static_cast<uint32_t>(0x100000000ull - spec.wrap_at);
  Checker checker(bench, model, score, index_base);
  uint64_t total_symbols = 0;
  uint64_t watchdog = 0;

  std::printf("case %s (LANES=%d)\n", spec.name.c_str(), kLanes);

  // Hold reset for a few cycles with beats offered, which must be ignored
  top.rst_n = 0;
  top.s_axis_tvalid = 1;
  top.s_axis_tdata = 0x5a;
  for (int i = 0; i < 4; ++i) bench.tick();
  model.reset();
  checker.reset();

  // Preload the symbol index of both units once, before the first clock edge
  // after reset, because reaching the wrap takes 2^32 symbols
  if (spec.wrap_at != 0) {
    top.rst_n = 1;
    top.eval();
    top.rootp->tb_front_top__DOT__u_in__DOT__ftd_in_symbols = index_base;
    top.rootp->tb_front_top__DOT__u_sync__DOT__u_prep__DOT__count = index_base;
    top.eval();
    std::printf("  symbol index preloaded to 0x%08x, wrapping at stream symbol %llu\n",
                index_base, static_cast<unsigned long long>(spec.wrap_at));
  }

  bool accept = false;
  for (size_t number = 0; number < spec.segments.size(); ++number) {
    const Segment& segment = spec.segments[number];
    Stream stream = build_stream(segment.profile, segment.stream, rng, channel);
    watchdog += 8 * stream.symbols.size() / kLanes + 20000 + spec.long_gaps * 2000;
    std::printf("  segment %zu: F %d, C %d, confirmations %d, miss limit %d, thresholds %d %d\n",
                number, segment.profile.marker_len, segment.profile.cw_len(),
                segment.profile.conf_count, segment.profile.miss_limit,
                segment.profile.acq_thresh, segment.profile.track_thresh);
    std::string why = ftd::check_profile(segment.profile);
    if (!why.empty()) {
      score.fail("segment %zu: profile refused: %s", number, why.c_str());
      break;
    }

    if (segment.reset_before) {
      // Reset in mid-traffic, beats still offered
      top.rst_n = 0;
      top.s_axis_tvalid = 1;
      top.eval();
      for (int i = 0; i < 3; ++i) bench.tick();
      model.reset();
      checker.reset();
      accept = false;
    }
    top.rst_n = 1;

    // Quiet input so that no decision is in flight at the apply
    if (number > 0 && !segment.reset_before) {
      top.s_axis_tvalid = 0;
      for (int i = 0; i < kApplyQuietCycles; ++i) {
        bench.tick();
        checker.sample();
      }
    }

    // Profile and apply, with a beat in the same cycle as the apply and in the
    // first cycle after a reset
    front::set_profile(top, segment.profile);
    top.ftd_csr_gain_avg = segment.profile.gain_avg;
    size_t next = 0;
    bool applied = false;
    int apply_delay = segment.reset_before ? 1 : 0;
    size_t gap_left = 0;
    std::vector<size_t> long_gap_at;
    for (int i = 0; i < spec.long_gaps; ++i) {
      long_gap_at.push_back(rng.below(static_cast<uint32_t>(stream.symbols.size())));
    }

    while (next + kLanes <= stream.symbols.size()) {
      if (bench.cycle() > watchdog) {
        score.fail("watchdog: case ran past %llu cycles",
                   static_cast<unsigned long long>(bench.cycle()));
        break;
      }

      // Acceptance changes in the middle of chosen codewords, far from any
      // marker decision, where the order against a decision is free
      auto reaches_middle = [&](int frame) {
        if (frame >= static_cast<int>(stream.markers.size()) - 1) return false;
        uint64_t middle = stream.markers[frame] + segment.profile.marker_len +
                          static_cast<uint64_t>(segment.profile.cw_len() / 2);
        return next <= middle && middle < next + kLanes;
      };
      for (int frame : spec.accept_off) {
        if (reaches_middle(frame)) accept = false;
      }
      for (int frame : spec.accept_on) {
        if (reaches_middle(frame)) accept = true;
      }

      bool beat = true;
      if (gap_left > 0) {
        --gap_left;
        beat = false;
      } else if (spec.gap_percent > 0 && static_cast<int>(rng.below(100)) < spec.gap_percent) {
        beat = false;
      }
      for (size_t at : long_gap_at) {
        if (beat && next <= at && at < next + kLanes && gap_left == 0) {
          gap_left = 300 + rng.below(700);
        }
      }

      bool apply = !applied && apply_delay == 0;
      if (!applied && apply_delay > 0) --apply_delay;

      uint64_t time = kTimeBase + spec.seed * 0x100000000ull + 5 * bench.cycle();
      top.s_axis_tvalid = beat;
      top.ftd_csr_apply = apply;
      top.ftd_csr_accept = accept;
      top.time_in = time;
      uint32_t data = 0;
      if (beat) {
        for (int lane = 0; lane < kLanes; ++lane) {
          data |= static_cast<uint32_t>(static_cast<uint8_t>(stream.symbols[next + lane]))
                  << (8 * lane);
        }
      }
      top.s_axis_tdata = data;

      // The model sees the beat of the apply cycle before the apply
      if (beat) {
        model.push_beat(&stream.symbols[next], kLanes, time);
        next += kLanes;
        total_symbols += kLanes;
      }
      if (apply) {
        model.apply(ftd::sync_params(segment.profile));
        applied = true;
        accept = true;
      }
      model.set_accept(accept);
      bench.tick();
      top.ftd_csr_apply = 0;
      checker.sample();
      if (bench.assertion_failed()) {
        score.fail("assertion failed at cycle %llu", static_cast<unsigned long long>(bench.cycle()));
        break;
      }

      // Cut the segment short where the next one resets in mid-traffic
      if (number + 1 < spec.segments.size() && spec.segments[number + 1].reset_before &&
          spec.segments[number + 1].cut_after >= 0 &&
          next >= static_cast<size_t>(spec.segments[number + 1].cut_after)) {
        break;
      }
    }
    if (score.failures != 0) break;
    std::printf("  segment %zu: %zu symbols sent, %zu frames decided so far\n", number, next,
                model.frames().size());
  }

  // Flush the pipelines
  top.s_axis_tvalid = 0;
  for (int i = 0; i < kFlushCycles && score.failures == 0; ++i) {
    bench.tick();
    checker.sample();
    if (bench.assertion_failed()) score.fail("assertion failed during the flush");
  }
  if (score.failures == 0) checker.finish(spec.name.c_str());
  top.final();

  // Show the model's decisions behind a failure
  if (score.failures != 0) {
    int shown = 0;
    for (const auto& attempt : model.attempts()) {
      if (shown++ == kMaxReports) break;
      std::printf("  model attempt from %llu decided at %llu: %s winner %llu acc %d\n",
                  static_cast<unsigned long long>(attempt.j0),
                  static_cast<unsigned long long>(attempt.decided_at),
                  attempt.locked ? "locked," : "failed,",
                  static_cast<unsigned long long>(attempt.winner), attempt.acc);
    }
    shown = 0;
    for (const auto& marker : model.markers()) {
      if (shown++ == kMaxReports) break;
      std::printf("  model marker %llu kind %d decided at %llu corr %d strength %u\n",
                  static_cast<unsigned long long>(marker.offset), marker.kind,
                  static_cast<unsigned long long>(marker.decided_at), marker.corr,
                  marker.strength);
    }
  }

  // The case must have exercised what it is named after
  const auto& frames = model.frames();
  int accepted = 0, slipped = 0, right = 0, predicted = 0, inverted = 0, normal = 0;
  int refused = 0;
  for (const auto& frame : frames) {
    if (!frame.accepted) {
      ++refused;
      continue;
    }
    ++accepted;
    if (frame.slip != 0) ++slipped;
    if (frame.flags & ftd::kFlagRightJustified) ++right;
    if (frame.flags & (ftd::kFlagLeadPredicted | ftd::kFlagTrailPredicted)) ++predicted;
    if (frame.inverted) ++inverted;
    else ++normal;
  }
  int failed_attempts = 0;
  for (const auto& attempt : model.attempts()) failed_attempts += attempt.locked ? 0 : 1;
  int saturated = 0;
  for (uint64_t i = 0; i < model.symbols(); ++i) saturated += std::abs(model.llr_at(i)) == 31;
  auto require = [&](bool ok, const char* what) {
    ++score.checks;
    if (!ok) score.fail("the stream did not produce %s", what);
  };
  require(accepted >= spec.min_frames, "enough accepted frames");
  require(slipped >= spec.min_slips, "the slipped frames");
  require(!spec.want_right || right > 0, "a right-justified frame");
  require(!spec.want_predicted || predicted > 0, "a predicted marker");
  require(model.losses() >= static_cast<uint64_t>(spec.min_losses), "the losses of lock");
  require(model.locks() >= static_cast<uint64_t>(spec.min_locks), "the locks");
  require(failed_attempts >= spec.min_failed_attempts, "the failed acquisitions");
  require(!spec.want_inverted || inverted > 0, "an inverted frame");
  require(!spec.want_both_polarities || (inverted > 0 && normal > 0), "both polarities");
  require(!spec.want_saturated || saturated > 0, "saturated LLRs");
  require(!spec.want_refused || refused > 0, "frames closed while not accepting");

  std::printf(
      "  %llu symbols, %llu cycles, %d frames (%d slipped, %d right, %d predicted, %d "
      "inverted), %llu locks, %llu losses, %d failed attempts, %ld checks\n",
      static_cast<unsigned long long>(total_symbols),
      static_cast<unsigned long long>(bench.cycle()), accepted, slipped, right, predicted,
      inverted, static_cast<unsigned long long>(model.locks()),
      static_cast<unsigned long long>(model.losses()), failed_attempts, score.checks);
  std::printf("  %s %s\n", score.failures == 0 ? "PASS" : "FAIL", spec.name.c_str());
  return score.failures;
}

// Profile helpers
ftd::Profile load(const std::string& dir, const char* file) {
  ftd::Profile profile;
  std::string error;
  if (!ftd::read_profile(dir + "/" + file, profile, error)) {
    std::printf("cannot read profile %s: %s\n", file, error.c_str());
    std::exit(2);
  }
  return profile;
}

void set_marker(ftd::Profile& profile, int length, uint64_t seed) {
  profile.marker_len = length;
  profile.marker = ftd::random_marker(length, seed);
}

void set_short(ftd::Profile& profile, int n) {
  profile.n = n;
  profile.perm = "random";
}

std::vector<CaseSpec> make_cases(const std::string& dir) {
  std::vector<CaseSpec> cases;
  ftd::Profile r12 = load(dir, "profile_r12_n1784.txt");
  ftd::Profile r13 = load(dir, "profile_r13_n1784.txt");

  // Small frames keep the cases short
  ftd::Profile small = r12;
  set_short(small, 320);
  set_marker(small, 48, 21);
  small.track_thresh = 48 * 20 / 2;

  {
    CaseSpec c;
    c.name = "acquire_single_high_snr";
    Segment s;
    s.profile = small;
    s.stream.ebn0 = 4.0;
    s.stream.frames = 10;
    c.segments.push_back(s);
    c.seed = 11;
    cases.push_back(c);
  }
  {
    CaseSpec c;
    c.name = "acquire_single_low_snr";
    Segment s;
    s.profile = small;
    s.profile.track_thresh = 0;
    s.stream.ebn0 = 0.0;
    s.stream.frames = 10;
    c.segments.push_back(s);
    c.seed = 12;
    cases.push_back(c);
  }
  {
    CaseSpec c;
    c.name = "acquire_conf2_mid_snr";
    Segment s;
    s.profile = small;
    s.profile.conf_count = 2;
    s.stream.ebn0 = 2.0;
    s.stream.frames = 10;
    c.segments.push_back(s);
    c.seed = 13;
    cases.push_back(c);
  }
  {
    CaseSpec c;
    c.name = "acquire_conf4_low_snr_f192";
    Segment s;
    s.profile = small;
    set_marker(s.profile, 192, 14);
    s.profile.conf_count = 4;
    s.profile.track_thresh = 0;
    s.stream.ebn0 = -1.0;
    s.stream.frames = 10;
    c.segments.push_back(s);
    c.seed = 14;
    cases.push_back(c);
  }
  {
    CaseSpec c;
    c.name = "acquire_conf3_f16_retry";
    Segment s;
    s.profile = small;
    set_marker(s.profile, 16, 15);
    s.profile.conf_count = 3;
    s.profile.acq_thresh = 3 * 16 * 20 * 7 / 8;
    s.profile.track_thresh = 0;
    s.stream.ebn0 = 1.0;
    s.stream.frames = 16;
    s.stream.prefix = 2 * small.frame_len() + 100;
    c.segments.push_back(s);
    c.min_failed_attempts = 1;
    c.seed = 15;
    cases.push_back(c);
  }
  {
    CaseSpec c;
    c.name = "slips_inserted_and_deleted";
    Segment s;
    s.profile = small;
    s.stream.ebn0 = 1.5;
    s.stream.frames = 16;
    s.stream.slips = {{2, 1}, {4, -1}, {6, 2}, {8, -2}, {10, 3}, {12, -3}, {13, 3}, {14, -3}};
    c.segments.push_back(s);
    c.min_slips = 6;
    c.want_right = true;
    c.seed = 16;
    cases.push_back(c);
  }
  {
    CaseSpec c;
    c.name = "polarity_flip";
    Segment s;
    s.profile = small;
    s.stream.ebn0 = 2.0;
    s.stream.frames = 12;
    s.stream.flip_frame = 5;
    c.segments.push_back(s);
    c.want_both_polarities = true;
    c.seed = 17;
    cases.push_back(c);
  }
  {
    CaseSpec c;
    c.name = "missed_marker";
    Segment s;
    s.profile = small;
    s.profile.miss_limit = 3;
    s.stream.ebn0 = 3.0;
    s.stream.frames = 12;
    s.stream.erased = {5, 8, 9};
    c.segments.push_back(s);
    c.want_predicted = true;
    c.seed = 18;
    cases.push_back(c);
  }
  {
    CaseSpec c;
    c.name = "loss_and_reacquire";
    Segment s;
    s.profile = small;
    s.profile.miss_limit = 2;
    s.stream.ebn0 = 3.0;
    s.stream.frames = 16;
    s.stream.erased = {5, 6, 7};
    c.segments.push_back(s);
    c.min_losses = 1;
    c.min_locks = 2;
    c.want_predicted = true;
    c.seed = 19;
    cases.push_back(c);
  }
  {
    CaseSpec c;
    c.name = "inverted_stream";
    Segment s;
    s.profile = small;
    s.profile.conf_count = 2;
    s.stream.ebn0 = 2.5;
    s.stream.frames = 10;
    s.stream.inverted = true;
    c.segments.push_back(s);
    c.want_inverted = true;
    c.seed = 20;
    cases.push_back(c);
  }
  {
    CaseSpec c;
    c.name = "gaps_and_long_idle";
    Segment s;
    s.profile = small;
    s.stream.ebn0 = 2.0;
    s.stream.frames = 10;
    s.stream.slips = {{4, 2}};
    c.segments.push_back(s);
    c.gap_percent = 40;
    c.long_gaps = 6;
    c.seed = 21;
    cases.push_back(c);
  }
  {
    // Markers every 80 symbols give the gain path the least time
    CaseSpec c;
    c.name = "shortest_frames";
    Segment s;
    s.profile = small;
    s.profile.n = 256;
    s.profile.punct_period = 4;
    s.profile.punct_mask[0] = 0x01;
    s.profile.punct_mask[1] = s.profile.punct_mask[2] = s.profile.punct_mask[3] = 0;
    s.profile.tail_mask = 0;
    s.profile.crc_en = false;
    set_marker(s.profile, 16, 22);
    s.profile.track_thresh = 0;
    s.stream.ebn0 = 6.0;
    s.stream.frames = 60;
    s.stream.slips = {{20, -2}, {30, 3}};
    c.segments.push_back(s);
    c.min_frames = 40;
    c.seed = 22;
    cases.push_back(c);
  }
  {
    CaseSpec c;
    c.name = "fixed_gain";
    Segment s;
    s.profile = small;
    s.profile.gain_fixed = true;
    s.profile.gain_default = 9000;
    s.stream.ebn0 = 2.0;
    s.stream.frames = 8;
    c.segments.push_back(s);
    c.seed = 23;
    cases.push_back(c);
  }
  {
    CaseSpec c;
    c.name = "full_scale_high_gain";
    Segment s;
    s.profile = small;
    s.profile.gain_scale = 255;
    s.profile.gain_default = 65535;
    s.stream.ebn0 = 1.0;
    s.stream.amplitude = 100.0;
    s.stream.frames = 8;
    c.segments.push_back(s);
    c.want_saturated = true;
    c.seed = 24;
    cases.push_back(c);
  }
  {
    CaseSpec c;
    c.name = "accept_toggled";
    Segment s;
    s.profile = small;
    s.stream.ebn0 = 3.0;
    s.stream.frames = 12;
    c.segments.push_back(s);
    c.accept_off = {4};
    c.accept_on = {7};
    c.want_refused = true;
    c.seed = 25;
    cases.push_back(c);
  }
  {
    CaseSpec c;
    c.name = "reset_in_traffic";
    Segment first;
    first.profile = small;
    first.stream.ebn0 = 3.0;
    first.stream.frames = 8;
    c.segments.push_back(first);
    Segment second;
    second.profile = small;
    set_marker(second.profile, 64, 26);
    second.profile.conf_count = 2;
    second.stream.ebn0 = 3.0;
    second.stream.frames = 8;
    second.reset_before = true;
    second.cut_after = 5 * small.frame_len();
    c.segments.push_back(second);
    c.seed = 26;
    cases.push_back(c);
  }
  {
    CaseSpec c;
    c.name = "apply_new_profile";
    Segment first;
    first.profile = small;
    first.stream.ebn0 = 3.0;
    first.stream.frames = 6;
    c.segments.push_back(first);
    Segment second;
    second.profile = r13;
    set_short(second.profile, 500);
    set_marker(second.profile, 96, 27);
    second.profile.conf_count = 2;
    second.profile.gain_scale = 96;
    second.profile.gain_default = 3000;
    second.stream.ebn0 = 2.0;
    second.stream.frames = 6;
    c.segments.push_back(second);
    c.min_locks = 2;
    c.seed = 27;
    cases.push_back(c);
  }
  {
    CaseSpec c;
    c.name = "rate_third_n1784";
    Segment s;
    s.profile = r13;
    s.profile.track_thresh = 96 * 20 / 2;
    s.stream.ebn0 = 1.0;
    s.stream.frames = 5;
    s.stream.slips = {{2, -1}};
    c.segments.push_back(s);
    c.min_frames = 3;
    c.seed = 28;
    cases.push_back(c);
  }
  // Crafted streams, where the acquisition starts at symbol LANES because the
  // beat of the apply cycle comes before it
  const uint64_t start = kLanes;
  ftd::Profile quiet = small;
  set_marker(quiet, 32, 31);
  quiet.track_thresh = 0;
  while (quiet.cw_len() % 2 != 0) ++quiet.n;
  const uint64_t period = quiet.frame_len();
  {
    // Two equal offsets in the first interval: the smaller one wins
    CaseSpec c;
    c.name = "tie_in_acquisition";
    Segment s;
    s.profile = quiet;
    s.stream.crafted_length = static_cast<int>(8 * period);
    s.stream.copies = {{start + 10, 20}, {start + 50, 20}};
    for (int k = 1; k < 7; ++k) s.stream.copies.push_back({start + 10 + k * period, 20});
    c.segments.push_back(s);
    c.seed = 41;
    cases.push_back(c);
  }
  {
    // Equal peaks at both ends of a window, and a predicted marker after it
    CaseSpec c;
    c.name = "tie_in_window";
    Segment s;
    s.profile = quiet;
    s.profile.track_thresh = 32 * 10;
    s.stream.crafted_length = static_cast<int>(8 * period);
    uint64_t lead = start + 40;
    s.stream.copies = {{lead, 20}, {lead + period - 16, -15}, {lead + period + 16, 15}};
    uint64_t next = lead + 2 * period - 16;
    for (int k = 1; k < 5; ++k) {
      if (k != 2) s.stream.copies.push_back({next + k * period, 20});
    }
    c.segments.push_back(s);
    c.want_predicted = true;
    c.min_frames = 3;
    c.seed = 42;
    cases.push_back(c);
  }
  for (uint64_t second = 70; second <= 71; ++second) {
    // Equal sums after confirmation: the smaller original offset wins
    CaseSpec c;
    c.name = "tie_in_confirmation_" + std::to_string(second);
    Segment s;
    s.profile = quiet;
    s.profile.conf_count = 2;
    s.stream.crafted_length = static_cast<int>(8 * period);
    s.stream.copies = {{start + 30, 20}, {start + second, -10}, {start + 30 + period, 10},
                       {start + second + period, -20}};
    for (int k = 2; k < 7; ++k) s.stream.copies.push_back({start + 30 + k * period, 20});
    c.segments.push_back(s);
    c.seed = 43;
    cases.push_back(c);
  }
  for (uint64_t lead = 0; lead < 4; ++lead) {
    // The first tracked marker arrives before the lock is declared
    CaseSpec c;
    c.name = "marker_before_lock_" + std::to_string(lead);
    Segment s;
    s.profile = quiet;
    s.stream.crafted_length = static_cast<int>(6 * period);
    s.stream.copies = {{start + lead, 20}};
    for (int k = 1; k < 6; ++k) s.stream.copies.push_back({start + lead + k * period - 5, 20});
    c.segments.push_back(s);
    c.min_slips = 1;
    c.seed = 46 + lead;
    cases.push_back(c);
  }
  {
    // The last offset of the first interval pushes out the candidate that the
    // first offset of the next interval would have confirmed; the two meet in
    // one beat of the large build
    CaseSpec c;
    c.name = "evicted_at_interval_end";
    Segment s;
    s.profile = quiet;
    s.profile.conf_count = 2;
    s.profile.acq_thresh = 32 * 10 / 2;
    s.stream.crafted_length = static_cast<int>(3 * period);
    s.stream.copies = {{start, 10}, {start + period - 1, 15}, {start + 2 * period - 1, -15}};
    for (int k = 0; k < 7; ++k) {
      uint64_t at = start + 100 + 40 * k;
      s.stream.copies.push_back({at, 20});
      s.stream.copies.push_back({at + period, -20});
    }
    c.segments.push_back(s);
    c.min_frames = 0;
    c.min_locks = 0;
    c.min_failed_attempts = 1;
    c.seed = 44;
    cases.push_back(c);
  }
  {
    // A predicted marker whose window opened before the lock was declared
    CaseSpec c;
    c.name = "predicted_in_early_window";
    Segment s;
    s.profile = quiet;
    s.profile.track_thresh = 32 * 10;
    s.stream.crafted_length = static_cast<int>(6 * period);
    s.stream.copies = {{start + 3, 20}};
    for (int k = 2; k < 6; ++k) s.stream.copies.push_back({start + 3 + k * period, 20});
    c.segments.push_back(s);
    c.want_predicted = true;
    c.min_frames = 3;
    c.seed = 45;
    cases.push_back(c);
  }

  // The symbol index wraps inside a codeword, inside a marker and inside the
  // first search interval. Wrap points are multiples of eight, as after a
  // long run from reset.
  {
    const uint64_t prefix = 40;
    const uint64_t period = small.frame_len();
    const uint64_t marker = small.marker_len;
    const uint64_t codeword = small.cw_len();
    auto eighth = [](uint64_t at) { return at & ~static_cast<uint64_t>(7); };
    {
      CaseSpec c;
      c.name = "index_wrap_in_codeword";
      Segment s;
      s.profile = small;
      s.stream.ebn0 = 3.0;
      s.stream.frames = 8;
      s.stream.prefix = static_cast<int>(prefix);
      s.stream.slips = {{3, -2}, {5, 3}};
      c.segments.push_back(s);
      c.wrap_at = eighth(prefix + 3 * period + marker + codeword / 2);
      c.min_slips = 2;
      c.want_right = true;
      c.seed = 51;
      cases.push_back(c);
    }
    {
      CaseSpec c;
      c.name = "index_wrap_in_marker";
      Segment s;
      s.profile = small;
      s.stream.ebn0 = 3.0;
      s.stream.frames = 8;
      s.stream.prefix = static_cast<int>(prefix);
      s.stream.inverted = true;
      c.segments.push_back(s);
      c.wrap_at = eighth(prefix + 4 * period + marker / 2);
      c.want_inverted = true;
      c.seed = 52;
      cases.push_back(c);
    }
    {
      CaseSpec c;
      c.name = "index_wrap_in_acquisition";
      Segment s;
      s.profile = small;
      s.profile.conf_count = 2;
      s.stream.ebn0 = 2.0;
      s.stream.frames = 8;
      s.stream.prefix = static_cast<int>(prefix);
      c.segments.push_back(s);
      c.wrap_at = eighth(prefix + period / 2);
      c.seed = 53;
      cases.push_back(c);
    }
  }

  // Winners near the start of the attempt have windows that open before the
  // acquisition decision
  const int early_prefix[] = {0, 1, 2, 3, 4, 5, 7, 16, 23, 24, 25, 26, 27, 31};
  for (int conf = 1; conf <= 3; conf += 2) {
    for (int prefix : early_prefix) {
      CaseSpec c;
      c.name = "early_window_conf" + std::to_string(conf) + "_prefix" + std::to_string(prefix);
      Segment s;
      s.profile = small;
      s.profile.conf_count = conf;
      s.stream.ebn0 = 3.0;
      s.stream.frames = conf + 3;
      s.stream.prefix = prefix;
      s.stream.slips = {{conf - 1, -3}, {conf, prefix % 2 ? 3 : -3}};
      c.segments.push_back(s);
      c.min_frames = 2;
      c.seed = 100 + 10 * conf + prefix;
      cases.push_back(c);
    }
  }
  return cases;
}

// Seeded random cases over the profile and the stream
CaseSpec random_case(const std::string& dir, int number) {
  static const char* const kProfiles[] = {"profile_r12_n1784.txt", "profile_r13_n1784.txt",
                                          "profile_r14_n1784.txt", "profile_r16_n1784.txt"};
  static const int kMarkerLengths[] = {16, 17, 23, 32, 47, 48, 63, 96, 127, 160, 191, 192};
  uint64_t seed = 5000 + number;
  ftd::Rng rng(seed);
  CaseSpec c;
  c.name = "random_" + std::to_string(number);
  c.seed = seed;
  c.min_frames = 0;
  c.min_locks = 0;

  int segments = rng.below(5) == 0 ? 2 : 1;
  bool reset_second = rng.bit();
  for (int k = 0; k < segments; ++k) {
    Segment s;
    s.profile = load(dir, kProfiles[rng.below(4)]);
    set_short(s.profile, 256 + static_cast<int>(rng.below(400)));
    if (rng.below(4) == 0) {
      s.profile.punct_period = 4;
      s.profile.punct_mask[0] = 0x01;
      s.profile.punct_mask[1] = s.profile.punct_mask[2] = s.profile.punct_mask[3] = 0;
      s.profile.tail_mask = 0;
      s.profile.crc_en = false;
    }
    set_marker(s.profile, kMarkerLengths[rng.below(12)], seed + k);
    int f = s.profile.marker_len;
    s.profile.conf_count = 1 + static_cast<int>(rng.below(4));
    s.profile.miss_limit = 1 + static_cast<int>(rng.below(4));
    s.profile.acq_thresh = rng.below(3) == 0
        ? static_cast<int>(rng.below(static_cast<uint32_t>(s.profile.conf_count * f * 20)))
        : 0;
    s.profile.track_thresh = rng.below(2) ? static_cast<int>(rng.below(f * 16)) : 0;
    s.profile.gain_scale = 1 + static_cast<int>(rng.below(255));
    s.profile.gain_fixed = rng.below(5) == 0;
    s.profile.gain_default = static_cast<int>(rng.below(65536));

    s.stream.ebn0 = -1.0 + 6.0 * rng.uniform();
    s.stream.amplitude = 8.0 + 60.0 * rng.uniform();
    s.stream.frames = 3 + static_cast<int>(rng.below(8));
    switch (rng.below(3)) {
      case 0: s.stream.prefix = static_cast<int>(rng.below(40)); break;
      case 1: s.stream.prefix = -1; break;
      default: s.stream.prefix = static_cast<int>(rng.below(3 * s.profile.frame_len())); break;
    }
    s.stream.inverted = rng.below(4) == 0;
    if (rng.below(3) == 0) s.stream.flip_frame = static_cast<int>(rng.below(s.stream.frames));
    int slips = static_cast<int>(rng.below(4));
    for (int i = 0; i < slips; ++i) {
      int amount = 1 + static_cast<int>(rng.below(3));
      s.stream.slips.push_back({static_cast<int>(rng.below(s.stream.frames)),
                                rng.bit() ? amount : -amount});
    }
    int erased = static_cast<int>(rng.below(3));
    for (int i = 0; i < erased; ++i) {
      s.stream.erased.push_back(static_cast<int>(rng.below(s.stream.frames)));
    }
    s.stream.full_scale = rng.below(10) == 0;
    if (k > 0) {
      s.reset_before = reset_second;
      s.cut_after = reset_second ? static_cast<int>(rng.below(4000)) : -1;
    }
    c.segments.push_back(s);
  }
  c.gap_percent = rng.below(3) == 0 ? static_cast<int>(rng.below(60)) : 0;
  c.long_gaps = static_cast<int>(rng.below(3));
  bool long_codewords = true;
  for (const Segment& segment : c.segments) {
    long_codewords = long_codewords && segment.profile.cw_len() >= kAcceptToggleLength;
  }
  if (rng.below(4) == 0 && long_codewords) {
    c.accept_off = {1};
    c.accept_on = {3};
  }
  return c;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  for (int i = 1; i < argc; ++i) {
    if (std::string(argv[i]) == "--rate") return run_sync_rate(argc, argv);
    if (std::string(argv[i]) == "--slots") return run_slot_cases();
    if (std::string(argv[i]) == "--handover") return run_handover_cases(argc, argv);
    if (std::string(argv[i]) == "--sweep") return run_apply_sweep(argc, argv);
  }

  std::string dir = "dv/tests/cases";
  std::string only;
  int random_cases = 60;
  int random_first = 0;
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    if (arg == "--cases" && i + 1 < argc) dir = argv[++i];
    else if (arg == "--only" && i + 1 < argc) only = argv[++i];
    else if (arg == "--random" && i + 1 < argc) random_cases = std::atoi(argv[++i]);
    else if (arg == "--random-first" && i + 1 < argc) random_first = std::atoi(argv[++i]);
  }

  std::vector<CaseSpec> cases = make_cases(dir);
  for (int i = 0; i < random_cases; ++i) cases.push_back(random_case(dir, random_first + i));
  int run = 0;
  int failed = 0;
  for (const CaseSpec& spec : cases) {
    if (!only.empty() && spec.name != only) continue;
    ++run;
    if (run_case(spec) != 0) ++failed;
  }
  std::printf("sync LANES=%d: %d of %d cases passed\n", kLanes, run - failed, run);
  if (run == 0 || failed != 0) {
    std::printf("FAIL\n");
    return 1;
  }
  std::printf("PASS\n");
  return 0;
}
