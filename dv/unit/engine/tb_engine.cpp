// Engine harness

#include <verilated.h>

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <string>
#include <vector>

#include "Vtb_engine_top.h"
#include "ftd_channel.h"
#include "ftd_code.h"
#include "ftd_coverage.h"
#include "ftd_engine_model.h"

#ifndef FTD_LOGMAP
#error "FTD_LOGMAP must match the LOGMAP parameter of the build"
#endif
#ifndef FTD_RADIX
#error "FTD_RADIX must match the RADIX parameter of the build"
#endif

namespace {

constexpr long kWatchdogCycles = 60'000'000;
constexpr int kReasonTable = 5;
constexpr int kCrcNone = 0;
constexpr int kMaxReports = 20;
constexpr int kSteps = FTD_RADIX / 2;
constexpr int kLanes = 8 * kSteps;

// Permutation tables besides the profile's own
enum Table { kTableProfile, kTableAdversarial };

struct CaseSpec {
  const char* name;
  const char* profile;  // file in the profile folder
  int n;                // 0 keeps the profile's N
  int stop_mode;        // -1 keeps the profile's mode
  int theta;
  int crc;              // -1 keeps the profile's CRC, else 0, 16 or 32
  int bound;            // latched bound, also the cap at assignment
  int cap_after;        // 0, or the cap set once the copy is done (budget stop)
  double ebn0;
  int frames;
  bool derand;
  bool table_error;     // double error injected into permutation word 0
  bool reset_mid;       // reset in the middle of the first frame, then run it again
  int hold_release;     // frames kept unreleased before the oldest is released
  uint64_t seed;
  int acq_len = -1;     // -1 keeps the profile's V
  Table table = kTableProfile;
  bool back_to_back = false;  // copy each frame as soon as the engine is free
  bool radix4_only = false;
};

const CaseSpec kCases[] = {
    {"r13_n1784_fixed", "profile_r13_n1784.txt", 0, 0, 0, -1, 3, 0, 0.8, 3, false, false, false, 1,
     201},
    {"r13_n1792_s2", "profile_r13_n1784.txt", 1792, 1, 60, 0, 8, 0, 2.0, 3, false, false, false, 0,
     202},
    {"r12_n1784_crc16", "profile_r12_n1784.txt", 0, 2, 0, 16, 6, 0, 2.2, 3, false, false, false, 1,
     203},
    {"r16_n256_combined_derand", "profile_r16_n1784.txt", 256, 3, 30, 32, 8, 0, 0.5, 4, true, false,
     false, 1, 204},
    {"r14_n1000_s2_budget", "profile_r14_n1784.txt", 1000, 1, 4000, 0, 8, 3, 1.0, 2, true, false,
     false, 0, 205},
    {"r13_n8920_fixed", "profile_r13_n8920.txt", 0, 0, 0, -1, 2, 0, 1.0, 1, false, false, false, 0,
     206},
    {"r13_n600_table_error", "profile_r13_n1784.txt", 600, 0, 0, 0, 4, 0, 1.0, 2, false, true, false,
     0, 207},
    {"r12_n700_fixed_reset", "profile_r12_n1784.txt", 700, 0, 0, 16, 3, 0, 1.5, 2, true, false, true,
     0, 208},
    {"r13_n1000_s2_first", "profile_r13_n1784.txt", 1000, 1, 0, 0, 6, 0, 1.0, 2, false, false, false,
     1, 209},
    {"r16_n1000_crc_first", "profile_r16_n1784.txt", 1000, 2, 0, 16, 6, 0, 4.0, 2, false, false,
     false, 0, 210},
    {"r12_n512_s2_budget_tie", "profile_r12_n1784.txt", 512, 1, 0, 0, 8, 1, 1.0, 2, false, false,
     false, 0, 211},
    // Radix-4 cases: odd N and V, V at its limits, tables and back-to-back frames
    {"r13_n1001_odd_v0", "profile_r13_n1784.txt", 1001, 0, 0, 16, 3, 0, 1.0, 2, false, false, false,
     1, 212, 0, kTableProfile, false, true},
    {"r12_n777_odd_v1_s2", "profile_r12_n1784.txt", 777, 1, 50, 0, 6, 0, 1.5, 2, true, false, false,
     0, 213, 1, kTableProfile, false, true},
    {"r13_n1784_v127", "profile_r13_n1784.txt", 0, 0, 0, -1, 2, 0, 1.0, 2, false, false, false, 0,
     214, 127, kTableProfile, false, true},
    {"r16_n601_v128_crc", "profile_r16_n1784.txt", 601, 2, 0, 32, 5, 0, 3.0, 2, false, false, false,
     1, 215, 128, kTableProfile, false, true},
    {"r13_n1792_random_table", "profile_r13_n1784.txt", 1792, 0, 0, 0, 3, 0, 1.0, 2, false, false,
     false, 0, 216, -1, kTableProfile, false, true},
    {"r13_n1784_adversarial_table", "profile_r13_n1784.txt", 0, 0, 0, -1, 2, 0, 1.0, 1, false,
     false, false, 0, 217, -1, kTableAdversarial, false, true},
    {"r13_n1000_back_to_back_fixed", "profile_r13_n1784.txt", 1000, 0, 0, 0, 2, 0, 1.0, 4, false,
     false, false, 0, 218, -1, kTableProfile, true, true},
    {"r12_n1003_back_to_back_s2", "profile_r12_n1784.txt", 1003, 1, 60, 16, 6, 0, 1.2, 4, true,
     false, false, 0, 219, 128, kTableProfile, true, true},
    {"r16_n700_back_to_back_crc", "profile_r16_n1784.txt", 700, 2, 0, 16, 4, 0, 2.0, 4, false,
     false, false, 0, 220, 0, kTableProfile, true, true},
    {"r13_n512_back_to_back_held", "profile_r13_n1784.txt", 512, 0, 0, 0, 2, 0, 1.0, 4, false,
     false, false, 1, 221, -1, kTableAdversarial, true, true},
};

struct Score {
  long checks = 0;
  long failures = 0;
  int reports = 0;

  void check(bool ok, const std::string& message) {
    ++checks;
    if (ok) return;
    ++failures;
    if (reports < kMaxReports) {
      std::printf("  FAIL: %s\n", message.c_str());
      ++reports;
    }
  }
};

// Expected record of one frame, from the model or, for a table error, from the specification
struct Expect {
  bool table_error = false;
  ftd::EngineResult result;
  int bound = 0;
  int n = 0;
  int slot = 0;
  long copy_cycle = 0;
};

struct Done {
  int bank = 0;
  int iter = 0;
  int bound = 0;
  int reason = 0;
  int crc = 0;
  int errors = 0;
  int slot = 0;
  int decode_slot = 0;
  long cycle = 0;
};

// Put one slot's field into a packed per-slot port of up to 64 bits
template <typename T>
void put_slot(T& port, int slot, int width, uint64_t value) {
  uint64_t mask = ((width >= 64) ? ~0ull : ((1ull << width) - 1)) << (slot * width);
  uint64_t packed = static_cast<uint64_t>(port);
  packed = (packed & ~mask) | ((value << (slot * width)) & mask);
  port = static_cast<T>(packed);
}

class Bench {
 public:
  Bench(VerilatedContext* context, Score& score) : score_(score) {
    top_ = std::make_unique<Vtb_engine_top>(context);
    // Assert reset with an edge, so the asynchronous reset acts before the first clock
    top_->clk = 0;
    top_->rst_n = 1;
    idle_inputs();
    top_->eval();
    top_->rst_n = 0;
    top_->eval();
  }

  ~Bench() { ftd::write_coverage(top_->contextp()); }

  long cycle() const { return cycle_; }
  Vtb_engine_top* top() { return top_.get(); }

  void tick() {
    top_->clk = 0;
    top_->eval();
    top_->clk = 1;
    top_->eval();
    ++cycle_;
    if (top_->hold) ++hold_cycles_;
    if (top_->starve) ++starve_cycles_;
    if (top_->join_starve) ++join_starve_cycles_;
    if (top_->setup_busy) ++setup_cycles_;
    if (top_->setup_busy && top_->in_half) ++setup_in_half_cycles_;
    if (top_->done) {
      Done done;
      done.bank = top_->done_bank;
      done.iter = top_->done_iter;
      done.bound = top_->done_bound;
      done.reason = top_->done_reason;
      done.crc = top_->done_crc;
      done.errors = top_->done_errors;
      done.slot = top_->done_slot;
      done.decode_slot = top_->eng_slot;
      done.cycle = cycle_;
      dones_.push_back(done);
    }
    if (cycle_ > kWatchdogCycles) {
      std::printf("FAIL tb_engine: watchdog after %ld cycles\n", cycle_);
      std::exit(1);
    }
  }

  void idle_inputs() {
    top_->apply = 0;
    top_->apply_slot = 0;
    top_->slot = 0;
    top_->pi_load_valid = 0;
    top_->pi_commit = 0;
    top_->pi_inject = 0;
    top_->copy_valid = 0;
    top_->copy_first = 0;
    top_->copy_last = 0;
    top_->copy_engine = 0;
    top_->release_valid = 0;
    top_->release_bank = 0;
    top_->dec_addr = 0;
    top_->dec_bank = 0;
  }

  void reset(int cycles) {
    top_->rst_n = 0;
    idle_inputs();
    for (int i = 0; i < cycles; ++i) {
      tick();
      score_.check(!top_->free && !top_->done, "engine offered or finished a frame in reset");
    }
    top_->rst_n = 1;
    dones_.clear();
  }

  // Profile bus of one slot as ftd_csr drives it
  void configure(const ftd::Profile& profile, const ftd::EngineParams& params, int slot = 0) {
    Vtb_engine_top* t = top_.get();
    put_slot(t->n, slot, 14, params.n);
    for (int w = 0; w < 4; ++w) {
      uint32_t a = 0;
      uint32_t b = 0;
      for (int i = 0; i < 8; ++i) {
        a |= static_cast<uint32_t>(params.labels[0][8 * w + i] & 0xf) << (4 * i);
        b |= static_cast<uint32_t>(params.labels[1][8 * w + i] & 0xf) << (4 * i);
      }
      t->labels_a[4 * slot + w] = a;
      t->labels_b[4 * slot + w] = b;
    }
    uint32_t masks = 0;
    for (int p = 0; p < 4; ++p) masks |= static_cast<uint32_t>(params.punct_mask[p] & 0x7f) << (7 * p);
    put_slot(t->punct_masks, slot, 28, masks);
    put_slot(t->punct_period, slot, 2, params.punct_period - 1);
    put_slot(t->tail_mask, slot, 8, params.tail_mask);
    put_slot(t->reg_len, slot, 16, profile.reg_len());
    put_slot(t->derand_en, slot, 1, params.derand_en);
    put_slot(t->derand_taps, slot, 24, params.derand_taps & 0xffffff);
    put_slot(t->derand_seed, slot, 24, params.derand_seed & 0xffffff);
    put_slot(t->derand_len, slot, 5, params.derand_len);
    put_slot(t->kappa, slot, 6, params.kappa);
    put_slot(t->acq_len, slot, 8, params.acq_len);
    put_slot(t->stop_mode, slot, 2, params.stop_mode);
    put_slot(t->theta, slot, 12, params.theta);
    put_slot(t->crc_en, slot, 1, params.crc_en);
    put_slot(t->crc_wide, slot, 1, params.crc_wide);
    put_slot(t->crc_poly, slot, 32, params.crc_poly);
    put_slot(t->crc_init, slot, 32, params.crc_init);
    uint32_t corr = 0;
    for (int i = 0; i < 8; ++i) corr |= static_cast<uint32_t>(params.corr[i] & 0xf) << (4 * i);
    t->corr = corr;
  }

  // Apply one slot and go on at once. The bench then gives a frame of a slot
  // only while that slot's set-up is over, as the scheduler does.
  void apply(int slot = 0) {
    top_->apply = 1;
    top_->apply_slot = slot;
    tick();
    top_->apply = 0;
    top_->apply_slot = 0;
    top_->eval();
    score_.check((top_->setup_busy >> slot) & 1, "no set-up after the apply of slot " +
                                                     std::to_string(slot));
  }

  // Load the table entry by entry, with a double error in one word when asked
  void load_table(const std::vector<uint16_t>& pi, int error_word) {
    int n = static_cast<int>(pi.size());
    for (int i = 0; i < n; ++i) {
      top_->pi_load_valid = 1;
      top_->pi_load_index = i;
      top_->pi_load_data = pi[i];
      top_->pi_inject = (i / 8 == error_word) ? ((3u << 16) | (50u << 8) | 3u) : 0u;
      tick();
      top_->pi_load_valid = 0;
      wait_load_done("entry " + std::to_string(i));
    }
    if (n % 8 != 0) {
      top_->pi_commit = 1;
      tick();
      top_->pi_commit = 0;
      wait_load_done("commit");
    }
    top_->pi_inject = 0;
    for (int i = 0; i < 4; ++i) tick();
  }

  // Hand the table port one access at a time, as the register file does
  void wait_load_done(const std::string& what) {
    int waited = 0;
    while (!top_->pi_load_done && waited < 64) {
      tick();
      ++waited;
    }
    score_.check(top_->pi_load_done, "table " + what + " taken within 64 cycles");
    tick();
  }

  // Free for a frame of the slot, with that slot's set-up over
  bool can_take(int slot) {
    top_->eval();
    return top_->free && !((top_->setup_busy >> slot) & 1);
  }

  bool wait_free(long limit, int slot = 0) {
    for (long i = 0; i < limit; ++i) {
      if (can_take(slot)) return true;
      tick();
    }
    return false;
  }

  // Copy one frame, one word per cycle, the bound and slot with the first word
  void copy(const std::vector<int>& llr, int bound, int cap, int slot = 0) {
    int words = static_cast<int>((llr.size() + kLanes - 1) / kLanes);
    top_->eval();
    score_.check(!((top_->setup_busy >> slot) & 1), "copy-in of slot " + std::to_string(slot) +
                                                        " during its own set-up");
    if ((top_->setup_busy >> (slot ^ 1)) & 1) ++copies_beside_setup_;
    top_->bound = bound;
    top_->cap = cap;
    top_->slot = slot;
    for (int j = 0; j < words; ++j) {
      uint32_t word[3] = {0, 0, 0};
      for (int i = 0; i < kLanes; ++i) {
        size_t index = static_cast<size_t>(kLanes * j + i);
        uint64_t value = static_cast<uint64_t>((index < llr.size() ? llr[index] : 0) & 0x3f) << (6 * i % 32);
        word[6 * i / 32] |= static_cast<uint32_t>(value);
        if (6 * i % 32 > 26) word[6 * i / 32 + 1] |= static_cast<uint32_t>(value >> 32);
      }
      top_->copy_valid = 1;
      top_->copy_engine = 1;
      top_->copy_first = (j == 0);
      top_->copy_last = (j == words - 1);
#if FTD_RADIX == 4
      for (int w = 0; w < 3; ++w) top_->copy_data[w] = word[w];
#else
      top_->copy_data = static_cast<uint64_t>(word[0]) | (static_cast<uint64_t>(word[1]) << 32);
#endif
      tick();
      if (j == 0) score_.check(!top_->free, "engine still free after the first copy word");
      score_.check(static_cast<int>(top_->copy_slot) == slot,
                   "copy slot " + std::to_string(top_->copy_slot) + " during a copy-in of slot " +
                       std::to_string(slot));
    }
    top_->copy_valid = 0;
    top_->copy_engine = 0;
    top_->copy_first = 0;
    top_->copy_last = 0;
  }

  std::vector<uint8_t> read_decisions(int bank, int n) {
    std::vector<uint8_t> bits(n);
    int words = (n + 31) / 32;
    for (int j = 0; j < words; ++j) {
      top_->dec_addr = j;
      top_->dec_bank = bank;
      tick();
      uint32_t word = top_->dec_data;
      for (int i = 0; i < 32 && 32 * j + i < n; ++i) bits[32 * j + i] = (word >> (31 - i)) & 1;
    }
    return bits;
  }

  void release(int bank) {
    top_->release_valid = 1;
    top_->release_bank = bank;
    tick();
    top_->release_valid = 0;
  }

  std::deque<Done>& dones() { return dones_; }
  long hold_cycles() const { return hold_cycles_; }
  long starve_cycles() const { return starve_cycles_; }
  long join_starve_cycles() const { return join_starve_cycles_; }
  long setup_cycles() const { return setup_cycles_; }
  long copies_beside_setup() const { return copies_beside_setup_; }
  long setup_in_half_cycles() const { return setup_in_half_cycles_; }

 private:
  std::unique_ptr<Vtb_engine_top> top_;
  Score& score_;
  long cycle_ = 0;
  long hold_cycles_ = 0;
  long starve_cycles_ = 0;
  long join_starve_cycles_ = 0;
  long setup_cycles_ = 0;
  long copies_beside_setup_ = 0;
  long setup_in_half_cycles_ = 0;
  std::deque<Done> dones_;
};

ftd::Profile case_profile(const CaseSpec& spec, const std::string& folder, std::string& error) {
  ftd::Profile profile;
  if (!ftd::read_profile(folder + "/" + spec.profile, profile, error)) return profile;
  if (spec.n) {
    profile.n = spec.n;
    profile.perm = "random";
    profile.perm_seed = spec.seed;
  }
  if (spec.stop_mode >= 0) profile.stop_mode = spec.stop_mode;
  profile.theta = spec.theta;
  if (spec.crc >= 0) {
    profile.crc_en = spec.crc != 0;
    profile.crc_wide = spec.crc == 32;
    profile.crc_poly = spec.crc == 32 ? 0x04c11db7u : 0x1021u;
    profile.crc_init = spec.crc == 32 ? 0xffffffffu : 0xffffu;
  }
  profile.iter_max = spec.bound;
  if (spec.acq_len >= 0) profile.acq_len = spec.acq_len;
  if (spec.derand) {
    profile.derand_en = true;
    profile.derand_len = 13;
    profile.derand_taps = 0x1b5b;
    profile.derand_seed = 0x0abc;
  }
  error = ftd::check_profile(profile);
  return profile;
}

// Compare one record and its decisions with the expectation
void check_record(Bench& bench, Score& score, const Expect& want, const Done& got,
                  const std::string& label) {
  score.check(got.slot == want.slot, label + ": done slot " + std::to_string(got.slot) +
                                         ", expected " + std::to_string(want.slot));
  score.check(got.decode_slot == want.slot, label + ": decode slot " +
                                                std::to_string(got.decode_slot) + " at its end");
  if (want.table_error) {
    score.check(got.reason == kReasonTable,
                label + ": stop reason " + std::to_string(got.reason) + ", expected table error");
    score.check(got.crc == kCrcNone, label + ": CRC result given for an abandoned frame");
    score.check(got.bound == want.bound, label + ": bound " + std::to_string(got.bound));
    score.check(got.iter >= 1 && got.iter <= want.bound,
                label + ": iterations " + std::to_string(got.iter) + " outside the bound");
    return;
  }
  const ftd::EngineResult& r = want.result;
  score.check(got.iter == r.iterations, label + ": iterations " + std::to_string(got.iter) +
                                            ", model " + std::to_string(r.iterations));
  score.check(got.reason == r.reason, label + ": stop reason " + std::to_string(got.reason) +
                                          ", model " + std::to_string(r.reason));
  score.check(got.crc == r.crc_result, label + ": CRC result " + std::to_string(got.crc) +
                                           ", model " + std::to_string(r.crc_result));
  score.check(got.errors == r.errors, label + ": channel errors " + std::to_string(got.errors) +
                                          ", model " + std::to_string(r.errors));
  score.check(got.bound == want.bound, label + ": bound " + std::to_string(got.bound) +
                                           ", expected " + std::to_string(want.bound));
  std::vector<uint8_t> bits = bench.read_decisions(got.bank, want.n);
  int wrong = 0;
  int first_wrong = -1;
  for (int k = 0; k < want.n; ++k) {
    if (bits[k] != r.bits[k]) {
      if (first_wrong < 0) first_wrong = k;
      ++wrong;
    }
  }
  score.check(wrong == 0, label + ": " + std::to_string(wrong) + " decisions differ, first at " +
                              std::to_string(first_wrong));
}

// Copy each frame as soon as the engine is free. At radix-4 the next frame
// then overlaps the last half of the frame before it whenever that half was
// known in advance to be the last (limit, S2 or budget).
bool run_back_to_back(const CaseSpec& spec, const ftd::Profile& profile, Bench& bench,
                      Score& score, const std::vector<std::vector<int>>& frames,
                      std::vector<Expect>& expects) {
  size_t count = frames.size();
  size_t next = 0;
  size_t checked = 0;
  std::deque<size_t> in_flight;
  std::deque<int> held;
  int overlaps = 0;
  int known_early = 0;
  long start = bench.cycle();
  long limit = start + static_cast<long>(count) * (400L * profile.n * spec.bound + 100000);
  // A frame at its bound reports CRC or combined if its CRC passes in the last half
  auto known = [&](size_t f) {
    if (expects[f].table_error) return false;
    int reason = expects[f].result.reason;
    return reason == ftd::kReasonLimit || reason == ftd::kReasonS2 ||
           reason == ftd::kReasonBudget || expects[f].result.iterations == spec.bound;
  };
  for (size_t f = 0; f + 1 < count; ++f) {
    if (known(f)) ++known_early;
  }

  while (checked < count && bench.cycle() < limit) {
    Vtb_engine_top* t = bench.top();
    t->eval();

    // Check each record against the oldest frame in flight
    if (!bench.dones().empty()) {
      Done got = bench.dones().front();
      bench.dones().pop_front();
      if (in_flight.empty()) {
        score.check(false, "record with no frame in flight");
        break;
      }
      size_t f = in_flight.front();
      in_flight.pop_front();
      std::string label = std::string(spec.name) + " frame " + std::to_string(f);
      check_record(bench, score, expects[f], got, label);
      score.check(got.bank == static_cast<int>(f & 1), label + ": bank " + std::to_string(got.bank));
      std::printf("  [%ld] frame %zu: %d iterations, reason %d, CRC %d, errors %d, %ld cycles\n",
                  bench.cycle(), f, got.iter, got.reason, got.crc, got.errors,
                  got.cycle - expects[f].copy_cycle);
      ++checked;
      held.push_back(got.bank);
      if (static_cast<int>(held.size()) > spec.hold_release) {
        bench.release(held.front());
        held.pop_front();
      }
      continue;
    }

    // Copy the next frame once the engine is free
    if (next < count && bench.can_take(0)) {
      if (!in_flight.empty()) {
        size_t old = in_flight.back();
        ++overlaps;
        score.check(FTD_RADIX == 4 && known(old),
                    std::string(spec.name) + ": frame " + std::to_string(next) +
                        " copied before frame " + std::to_string(old) + " ended");
        std::printf("  [%ld] frame %zu copied during the last half of frame %zu\n", bench.cycle(),
                    next, old);
      }
      expects[next].copy_cycle = bench.cycle();
      bench.copy(frames[next], spec.bound, spec.bound);
      in_flight.push_back(next);
      ++next;
      continue;
    }
    bench.tick();
  }

  score.check(checked == count, "only " + std::to_string(checked) + " of " +
                                    std::to_string(count) + " frames finished");
  int expected = FTD_RADIX == 4 ? known_early : 0;
  if (spec.hold_release == 0) {
    score.check(overlaps == expected, "next frame overlapped " + std::to_string(overlaps) +
                                          " last halves, expected " + std::to_string(expected));
  } else {
    score.check(overlaps <= expected, "next frame overlapped " + std::to_string(overlaps) +
                                          " last halves, at most " + std::to_string(expected));
  }
  while (!held.empty()) {
    bench.release(held.front());
    held.pop_front();
  }
  for (int i = 0; i < 4; ++i) bench.tick();
  score.check(bench.top()->idle, "engine not idle after every bank was released");
  score.check(bench.dones().empty(), "unexpected extra record");
  std::printf("  %zu frames in %ld cycles, %d overlaps of %d known last halves\n", count,
              bench.cycle() - start, overlaps, known_early);
  if (kSteps > 1) {
    std::printf("  stalls: hold %ld cycles, core starve %ld cycles, join starve %ld cycles\n",
                bench.hold_cycles(), bench.starve_cycles(), bench.join_starve_cycles());
  }
  bench.top()->final();
  std::printf("  %ld checks, %ld failures, %ld cycles\n", score.checks, score.failures,
              bench.cycle());
  return score.failures == 0;
}

// Two code slots sharing one table. Each slot has its own profile, and
// frames of both follow each other as soon as the engine is free, so at
// radix-4 a frame of one slot is copied in during the last half of a frame
// of the other. Slot 1 is given a new profile while a slot-0 frame decodes.
struct SlotSpec {
  const char* profile;
  int stop_mode;
  int theta;
  int crc;
  int bound;
  bool derand;
  int acq_len;
  int kappa;  // 0 keeps the profile's kappa
};

struct TwoSlotSpec {
  const char* name;
  int n;  // 0 keeps slot 0's N, which both slots then use
  SlotSpec slots[2];
  SlotSpec slot1_later;        // slot 1 after its second apply
  const char* pattern;         // slot of each frame
  int reapply_before;          // frame from which slot 1 uses slot1_later
  double ebn0;
  uint64_t seed;
};

const TwoSlotSpec kTwoSlotCases[] = {
    {"two_slots_r13_r12_n1784",
     0,
     {{"profile_r13_n1784.txt", 0, 0, 0, 3, false, 80, 0},
      {"profile_r12_n1784.txt", 1, 60, 16, 5, true, 32, 40}},
     {"profile_r12_n1784.txt", 0, 0, 32, 2, true, 127, 20},
     "01010011",
     6,
     1.5,
     301},
    {"two_slots_r16_r14_n1001",
     1001,
     {{"profile_r16_n1784.txt", 3, 30, 32, 6, true, 0, 0},
      {"profile_r14_n1784.txt", 0, 0, 16, 2, false, 128, 0}},
     {"profile_r14_n1784.txt", 1, 40, 0, 4, true, 1, 0},
     "0110100101",
     7,
     1.0,
     302},
};

ftd::Profile slot_profile(const SlotSpec& slot, int n, uint64_t seed, const std::string& folder,
                          std::string& error) {
  CaseSpec spec{};
  spec.name = "slot";
  spec.profile = slot.profile;
  spec.n = n;
  spec.stop_mode = slot.stop_mode;
  spec.theta = slot.theta;
  spec.crc = slot.crc;
  spec.bound = slot.bound;
  spec.derand = slot.derand;
  spec.acq_len = slot.acq_len;
  spec.seed = seed;
  ftd::Profile profile = case_profile(spec, folder, error);
  if (slot.kappa) profile.kappa = slot.kappa;
  if (error.empty()) error = ftd::check_profile(profile);
  return profile;
}

bool run_two_slots(const TwoSlotSpec& spec, const std::string& folder, VerilatedContext* context,
                   Score& total) {
  Score score;
  std::string error;
  ftd::Profile profiles[3];
  profiles[0] = slot_profile(spec.slots[0], spec.n, spec.seed, folder, error);
  int n = profiles[0].n;
  if (error.empty()) profiles[1] = slot_profile(spec.slots[1], n, spec.seed, folder, error);
  if (error.empty()) profiles[2] = slot_profile(spec.slot1_later, n, spec.seed, folder, error);
  if (error.empty() && profiles[2].derand_en) {
    profiles[2].derand_seed = 0x1357;
    error = ftd::check_profile(profiles[2]);
  }
  if (!error.empty()) {
    std::printf("  FAIL: profile: %s\n", error.c_str());
    ++total.failures;
    return false;
  }

  // One table for both slots, from slot 0's profile
  std::vector<uint16_t> pi = ftd::make_perm(profiles[0]);
  ftd::EngineParams params[3];
  for (int p = 0; p < 3; ++p) params[p] = ftd::engine_params(profiles[p], FTD_LOGMAP != 0, pi);

  // Give every slot slot 0's correction table, which the slots share
  for (int p = 1; p < 3; ++p) std::memcpy(params[p].corr, params[0].corr, sizeof(params[0].corr));

  // Frames with their slots and the model's results
  ftd::Rng rng(spec.seed);
  ftd::AwgnChannel channel(spec.seed * 7919);
  size_t count = std::strlen(spec.pattern);
  std::vector<std::vector<int>> frames;
  std::vector<Expect> expects;
  std::vector<int> bounds;
  for (size_t f = 0; f < count; ++f) {
    int slot = spec.pattern[f] - '0';
    int version = (slot == 1 && static_cast<int>(f) >= spec.reapply_before) ? 2 : slot;
    const ftd::Profile& profile = profiles[version];
    double sigma = ftd::ebn0_to_sigma(spec.ebn0, profile.rate());
    std::vector<uint8_t> bits = ftd::random_block(profile, rng);
    std::vector<uint8_t> codeword = ftd::encode_codeword(profile, pi, bits);
    ftd::ReceivedFrame received = ftd::receive_frame(profile, codeword, channel, sigma, 32.0, 127);
    Expect want;
    want.n = n;
    want.slot = slot;
    want.bound = profile.iter_max;
    ftd::EngineOptions options;
    options.bound = profile.iter_max;
    want.result = ftd::decode_frame(params[version], received.llr, options);
    frames.push_back(received.llr);
    expects.push_back(want);
    bounds.push_back(profile.iter_max);
  }

  // Both slots applied back to back, then the first frame at the first free cycle
  Bench bench(context, score);
  bench.reset(4);
  bench.configure(profiles[0], params[0], 0);
  bench.configure(profiles[1], params[1], 1);
  bench.load_table(pi, -1);
  long applied = bench.cycle();
  bench.apply(0);
  bench.apply(1);
  bool free = bench.wait_free(1000, expects[0].slot);
  score.check(free, "engine never free after the two applies");
  std::printf("  [%ld] both slots applied, engine free %ld cycles after the first apply\n",
              bench.cycle(), bench.cycle() - applied);

  size_t next = 0;
  size_t checked = 0;
  std::deque<size_t> in_flight;
  int overlaps = 0;
  int mixed_overlaps = 0;
  bool reapplied = false;
  bool reapplied_under_slot0 = false;
  long start = bench.cycle();
  long limit = start + static_cast<long>(count) * (400L * n * 8 + 100000);
  while (checked < count && bench.cycle() < limit) {
    Vtb_engine_top* t = bench.top();
    t->eval();

    // Check each record against the oldest frame in flight
    if (!bench.dones().empty()) {
      Done got = bench.dones().front();
      bench.dones().pop_front();
      if (in_flight.empty()) {
        score.check(false, "record with no frame in flight");
        break;
      }
      size_t f = in_flight.front();
      in_flight.pop_front();
      std::string label = std::string(spec.name) + " frame " + std::to_string(f);
      check_record(bench, score, expects[f], got, label);
      std::printf("  [%ld] frame %zu, slot %d: %d iterations, reason %d, CRC %d, errors %d\n",
                  bench.cycle(), f, got.slot, got.iter, got.reason, got.crc, got.errors);
      ++checked;
      bench.release(got.bank);
      continue;
    }

    // Give slot 1 its new profile once no slot-1 frame is left in the engine,
    // in the first half of the slot-0 frame copied last
    if (!reapplied && static_cast<int>(next) == spec.reapply_before) {
      bool slot1_busy = false;
      for (size_t f : in_flight) slot1_busy = slot1_busy || expects[f].slot == 1;
      long copy_words = static_cast<long>((frames[next - 1].size() + kLanes - 1) / kLanes);
      bool in_half = bench.cycle() > expects[next - 1].copy_cycle + copy_words + n / (2 * kSteps);
      if (!slot1_busy && (in_half || in_flight.empty())) {
        for (size_t f : in_flight) reapplied_under_slot0 = reapplied_under_slot0 || expects[f].slot == 0;
        bench.configure(profiles[2], params[2], 1);
        bench.apply(1);
        reapplied = true;
        std::printf("  [%ld] slot 1 applied again with %zu slot-0 frames in the engine\n",
                    bench.cycle(), in_flight.size());
        continue;
      }
    }

    // Copy the next frame once the engine is free
    if (next < count && bench.can_take(expects[next].slot) &&
        (reapplied || static_cast<int>(next) != spec.reapply_before)) {
      if (!in_flight.empty()) {
        ++overlaps;
        if (expects[in_flight.back()].slot != expects[next].slot) ++mixed_overlaps;
        std::printf("  [%ld] frame %zu (slot %d) copied during the last half of frame %zu (slot %d)\n",
                    bench.cycle(), next, expects[next].slot, in_flight.back(),
                    expects[in_flight.back()].slot);
      }
      expects[next].copy_cycle = bench.cycle();
      bench.copy(frames[next], bounds[next], bounds[next], expects[next].slot);
      in_flight.push_back(next);
      ++next;
      continue;
    }
    bench.tick();
  }

  score.check(checked == count, "only " + std::to_string(checked) + " of " +
                                    std::to_string(count) + " frames finished");
  score.check(reapplied, "slot 1 was never applied again");
  score.check(reapplied_under_slot0, "slot 1 was applied again with no slot-0 frame decoding");
  score.check(bench.setup_in_half_cycles() > 0, "no set-up ran during a half");
  score.check(bench.copies_beside_setup() > 0, "no copy-in ran during the other slot's set-up");
  if (FTD_RADIX == 4) {
    score.check(mixed_overlaps > 0, "no copy-in overlapped a frame of the other slot");
  } else {
    score.check(overlaps == 0, "a copy-in overlapped a frame at radix-2");
  }
  for (int i = 0; i < 4; ++i) bench.tick();
  score.check(bench.top()->idle, "engine not idle after every bank was released");
  score.check(bench.dones().empty(), "unexpected extra record");
  std::printf("  %zu frames in %ld cycles, %d overlaps, %d of them across slots, %ld set-up cycles,"
              " %ld of them in a half, %ld copy-ins beside a set-up\n",
              count, bench.cycle() - start, overlaps, mixed_overlaps, bench.setup_cycles(),
              bench.setup_in_half_cycles(), bench.copies_beside_setup());
  bench.top()->final();
  std::printf("  %ld checks, %ld failures, %ld cycles\n", score.checks, score.failures,
              bench.cycle());
  total.checks += score.checks;
  total.failures += score.failures;
  return score.failures == 0;
}


bool run_case(const CaseSpec& spec, const std::string& folder, VerilatedContext* context,
              Score& total) {
  Score score;
  std::string error;
  ftd::Profile profile = case_profile(spec, folder, error);
  if (!error.empty()) {
    std::printf("  FAIL: profile: %s\n", error.c_str());
    ++total.failures;
    return false;
  }
  std::vector<uint16_t> pi = ftd::make_perm(profile);
  if (spec.table == kTableAdversarial) {
    // Runs of steps in one extrinsic bank: pi(k) = 8(k mod M) + floor(k / M), M = N / 8
    int m = profile.n / 8;
    for (int k = 0; k < profile.n; ++k) pi[k] = static_cast<uint16_t>(8 * (k % m) + k / m);
    if (profile.n % 8 != 0 || !ftd::is_permutation(pi, profile.n)) {
      std::printf("  FAIL: adversarial table is not a permutation of N = %d\n", profile.n);
      ++total.failures;
      return false;
    }
  }
  ftd::EngineParams params = ftd::engine_params(profile, FTD_LOGMAP != 0, pi);
  ftd::Rng rng(spec.seed);
  ftd::AwgnChannel channel(spec.seed * 7919);
  double sigma = ftd::ebn0_to_sigma(spec.ebn0, profile.rate());

  Bench bench(context, score);
  bench.reset(4);
  bench.configure(profile, params);
  // A bad word in the middle of the table stops the first half part way
  bench.load_table(pi, spec.table_error ? profile.n / 16 : -1);
  bench.apply();

  // Frames and their expectations
  std::vector<std::vector<int>> frames;
  std::vector<Expect> expects;
  for (int f = 0; f < spec.frames; ++f) {
    std::vector<uint8_t> bits = ftd::random_block(profile, rng);
    std::vector<uint8_t> codeword = ftd::encode_codeword(profile, pi, bits);
    ftd::ReceivedFrame received =
        ftd::receive_frame(profile, codeword, channel, sigma, 32.0, 127);
    Expect want;
    want.n = profile.n;
    want.bound = spec.bound;
    want.table_error = spec.table_error && f == 0;
    if (!want.table_error) {
      ftd::EngineOptions options;
      options.bound = spec.bound;
      if (spec.cap_after) {
        int cap = spec.cap_after;
        int bound = spec.bound;
        options.budget_pending = [cap, bound](int i) { return cap < bound && cap <= i; };
      }
      want.result = ftd::decode_frame(params, received.llr, options);
    }
    frames.push_back(received.llr);
    expects.push_back(want);
  }

  if (spec.back_to_back) {
    bool ok = run_back_to_back(spec, profile, bench, score, frames, expects);
    total.checks += score.checks;
    total.failures += score.failures;
    return ok;
  }

  // Reset in the middle of the first frame, then start over
  if (spec.reset_mid) {
    bench.wait_free(1000);
    bench.copy(frames[0], spec.bound, spec.bound);
    int wait = profile.n * 2 + static_cast<int>(rng.below(profile.n));
    for (int i = 0; i < wait; ++i) bench.tick();
    bench.reset(3);
    Vtb_engine_top* t = bench.top();
    t->eval();
    score.check(t->idle && !t->done, "engine not idle in the first cycle after reset");
    bench.tick();
    score.check(t->free, "engine not free one cycle after reset");
    std::printf("  [%ld] reset under a frame, reloading\n", bench.cycle());
    bench.load_table(pi, -1);
    bench.apply();
  }

  // Run the frames, holding some decision banks before releasing them
  std::deque<int> held;
  std::deque<int> held_frame;
  size_t checked = 0;
  long long half_overhead = 0;
  long long halves = 0;
  for (int f = 0; f < spec.frames; ++f) {
    if (f == 1 && spec.table_error) {
      // The table is repaired before the next frame, as software would
      bench.load_table(pi, -1);
    }
    bool free = bench.wait_free(400L * profile.n * spec.bound + 100000);
    score.check(free, "engine never became free for frame " + std::to_string(f));
    if (!free) break;
    score.check(static_cast<int>(bench.top()->next_bank) == (f & 1),
                "next bank " + std::to_string(bench.top()->next_bank) + " for frame " +
                    std::to_string(f));
    expects[f].copy_cycle = bench.cycle();
    bench.copy(frames[f], spec.bound, spec.bound);
    if (spec.cap_after) bench.top()->cap = spec.cap_after;

    // Read a held bank again while this frame decodes into the other one
    if (!held.empty() && !expects[held_frame.front()].table_error) {
      for (int i = 0; i < profile.n; ++i) bench.tick();
      const Expect& old = expects[held_frame.front()];
      std::vector<uint8_t> bits = bench.read_decisions(held.front(), old.n);
      score.check(bits == old.result.bits, std::string(spec.name) + " frame " +
                                               std::to_string(held_frame.front()) +
                                               ": held decisions changed during the next frame");
    }

    // Wait for this frame's record
    long limit = bench.cycle() + 400L * profile.n * spec.bound + 100000;
    while (bench.dones().empty() && bench.cycle() < limit) bench.tick();
    if (bench.dones().empty()) {
      score.check(false, "frame " + std::to_string(f) + " never finished");
      break;
    }
    Done got = bench.dones().front();
    bench.dones().pop_front();
    std::string label = std::string(spec.name) + " frame " + std::to_string(f);
    check_record(bench, score, expects[f], got, label);
    score.check(got.bank == (f & 1), label + ": bank " + std::to_string(got.bank));
    ++checked;
    int frame_halves = expects[f].table_error ? 1 : expects[f].result.halves;
    long frame_cycles = got.cycle - expects[f].copy_cycle;
    long copy_cycles = (static_cast<long>(frames[f].size()) + kLanes - 1) / kLanes;
    if (!expects[f].table_error) {
      half_overhead += (frame_cycles - copy_cycles) -
                       static_cast<long long>(frame_halves) * ((profile.n + kSteps - 1) / kSteps);
      halves += frame_halves;
    }
    std::printf("  [%ld] frame %d: %d iterations, reason %d, CRC %d, errors %d, %ld cycles\n",
                bench.cycle(), f, got.iter, got.reason, got.crc, got.errors, frame_cycles);

    // Both banks full: the engine must not take a frame
    held.push_back(got.bank);
    held_frame.push_back(f);
    if (static_cast<int>(held.size()) > spec.hold_release) {
      if (held.size() == 2) {
        for (int i = 0; i < 3; ++i) bench.tick();
        score.check(!bench.top()->free, "engine free with both decision banks full");
      }
      bench.release(held.front());
      held.pop_front();
      held_frame.pop_front();
    }
  }
  while (!held.empty()) {
    bench.release(held.front());
    held.pop_front();
    held_frame.pop_front();
  }
  for (int i = 0; i < 4; ++i) bench.tick();
  score.check(bench.top()->idle, "engine not idle after every bank was released");
  score.check(bench.dones().empty(), "unexpected extra record");
  score.check(checked == static_cast<size_t>(spec.frames), "not every frame was checked");

  if (halves > 0) {
    std::printf("  %lld cycles per half beyond %s\n", half_overhead / halves,
                kSteps == 1 ? "N" : "ceil(N/2)");
  }
  if (kSteps > 1) {
    std::printf("  stalls: hold %ld cycles, core starve %ld cycles, join starve %ld cycles\n",
                bench.hold_cycles(), bench.starve_cycles(), bench.join_starve_cycles());
  }
  bench.top()->final();
  std::printf("  %ld checks, %ld failures, %ld cycles\n", score.checks, score.failures,
              bench.cycle());
  total.checks += score.checks;
  total.failures += score.failures;
  return score.failures == 0;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->randReset(2);
  std::string folder = "dv/tests/cases";
  std::string only;
  std::string skip;
  for (int i = 1; i < argc; ++i) {
    if (!std::strcmp(argv[i], "--profiles") && i + 1 < argc) {
      folder = argv[++i];
    } else if (!std::strcmp(argv[i], "--case") && i + 1 < argc) {
      only = argv[++i];
    } else if (!std::strcmp(argv[i], "--skip") && i + 1 < argc) {
      skip = argv[++i];
    } else if (argv[i][0] != '+') {
      std::printf("usage: %s [--profiles DIR] [--case NAME] [--skip NAME]\n", argv[0]);
      return 2;
    }
  }

  const char* build = FTD_RADIX == 4 ? (FTD_LOGMAP ? "log-MAP radix-4" : "max-log radix-4")
                                     : (FTD_LOGMAP ? "log-MAP" : "max-log");
  std::printf("tb_engine: %s build\n", build);
  Score total;
  int passed = 0;
  int failed = 0;
  for (const CaseSpec& spec : kCases) {
    if (!only.empty() && only != spec.name) continue;
    if (skip == spec.name) continue;
    if (spec.radix4_only && FTD_RADIX != 4) continue;
    std::printf("case %s\n", spec.name);
    if (run_case(spec, folder, context.get(), total)) {
      ++passed;
    } else {
      ++failed;
    }
  }
  for (const TwoSlotSpec& spec : kTwoSlotCases) {
    if (!only.empty() && only != spec.name) continue;
    if (skip == spec.name) continue;
    std::printf("case %s\n", spec.name);
    if (run_two_slots(spec, folder, context.get(), total)) {
      ++passed;
    } else {
      ++failed;
    }
  }
  if (passed + failed == 0) {
    std::printf("FAIL tb_engine (%s): no case ran\n", build);
    return 1;
  }
  if (failed == 0) {
    std::printf("PASS tb_engine (%s): %d cases, %ld checks\n", build, passed, total.checks);
    return 0;
  }
  std::printf("FAIL tb_engine (%s): %d of %d cases failed, %ld failed checks\n", build, failed,
              passed + failed, total.failures);
  return 1;
}
