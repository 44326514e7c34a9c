// Front-end bench top and its clock

#pragma once

#include <verilated.h>

#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <memory>

#include "Vtb_front_top.h"
#ifdef FTD_TRACE
#include <verilated_vcd_c.h>
#endif
#include "ftd_code.h"
#include "ftd_coverage.h"

namespace front {

constexpr int kMarkerWords = 192 / 32;

// Count failures and print the first few of them, each behind an indent
class Score {
 public:
  Score(const char* indent, long max_reports) : indent_(indent), max_reports_(max_reports) {}
  void fail(const char* format, ...) __attribute__((format(printf, 2, 3)));
  void check(bool ok, const char* what) {
    ++checks_;
    if (!ok) fail("%s", what);
  }
  long failures() const { return failures_; }
  long checks() const { return checks_; }
  void count() { ++checks_; }

 private:
  const char* indent_;
  long max_reports_;
  long failures_ = 0;
  long checks_ = 0;
};

inline void Score::fail(const char* format, ...) {
  if (failures_ < max_reports_) {
    char text[400];
    va_list args;
    va_start(args, format);
    std::vsnprintf(text, sizeof(text), format, args);
    va_end(args);
    std::printf("%sFAIL: %s\n", indent_, text);
  } else if (failures_ == max_reports_) {
    std::printf("%sFAIL: further failures not shown\n", indent_);
  }
  ++failures_;
}

// Hold every input of the bench top low, in reset
inline void hold_inputs(Vtb_front_top& top) {
  top.clk = 0;
  top.rst_n = 0;
  top.s_axis_tvalid = 0;
  top.s_axis_tuser = 0;
  top.ftd_csr_slot_source = 0;
  top.ftd_csr_slot_select = 0;
  top.ftd_csr_apply = 0;
  top.ftd_csr_slot_apply = 0;
  top.ftd_csr_apply_slot = 0;
  top.ftd_csr_accept = 0;
  top.ftd_csr_flush = 0;
  top.ftd_csr_flush_idle = 0;
  top.eval();
}

// Drive the code profile of slot 0 and mark the slot valid. The gain
// averaging exponent is left to the caller.
inline void set_profile(Vtb_front_top& top, const ftd::Profile& profile) {
  for (int word = 0; word < kMarkerWords; ++word) top.ftd_csr_marker[word] = 0;
  for (int i = 0; i < profile.marker_len; ++i) {
    if (profile.marker[i] & 1) top.ftd_csr_marker[i / 32] |= 1u << (i % 32);
  }
  top.ftd_csr_marker_len = profile.marker_len;
  top.ftd_csr_cw_len = profile.cw_len();
  top.ftd_csr_frame_len = profile.frame_len();
  top.ftd_csr_slot_valid = 1;
  top.ftd_csr_conf_count = profile.conf_count;
  top.ftd_csr_miss_limit = profile.miss_limit;
  top.ftd_csr_acq_thresh = profile.acq_thresh;
  top.ftd_csr_track_thresh = profile.track_thresh;
  top.ftd_csr_gain_scale = profile.gain_scale;
  top.ftd_csr_gain_fixed = profile.gain_fixed;
  top.ftd_csr_gain_default = profile.gain_default;
}

// Bench top on its own context, with random initial state from the seed
class Bench {
 public:
  // What the bench does with its model when it closes
  enum class Close { kWriteCoverage, kRunFinal };

  explicit Bench(uint64_t seed, Close close = Close::kWriteCoverage) : close_(close) {
    context_ = std::make_unique<VerilatedContext>();
    context_->randReset(2);
    context_->randSeed(static_cast<int>(seed & 0x7fffffff));
    context_->fatalOnError(false);
    top_ = std::make_unique<Vtb_front_top>(context_.get());
#ifdef FTD_TRACE
    context_->traceEverOn(true);
    trace_ = std::make_unique<VerilatedVcdC>();
    top_->trace(trace_.get(), 99);
    trace_->open("sync_trace.vcd");
#endif
    hold_inputs(*top_);
  }

  ~Bench() {
    if (close_ == Close::kRunFinal) top_->final();
    else ftd::write_coverage(context_.get());
  }

  Vtb_front_top& top() { return *top_; }
  bool assertion_failed() const { return context_->gotError(); }
  uint64_t cycle() const { return cycle_; }

  void tick() {
    top_->clk = 1;
    top_->eval();
#ifdef FTD_TRACE
    trace_->dump(10 * cycle_ + 5);
#endif
    top_->clk = 0;
    top_->eval();
#ifdef FTD_TRACE
    trace_->dump(10 * cycle_ + 10);
    trace_->flush();
#endif
    ++cycle_;
  }

 private:
  Close close_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vtb_front_top> top_;
#ifdef FTD_TRACE
  std::unique_ptr<VerilatedVcdC> trace_;
#endif
  uint64_t cycle_ = 0;
};

}  // namespace front
