// Output stage testbench

#include <verilated.h>

#include <algorithm>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <iterator>
#include <memory>
#include <string>
#include <vector>

#include "Vftd_llr.h"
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

constexpr int kSteps = FTD_RADIX / 2;
constexpr int kDecWordBits = 32;
constexpr int kMetricBits = 12;
constexpr int kAddrBits = 14;
constexpr int kExtBits = 7;
constexpr int kLlrBits = 6;
constexpr int kTxBits = 4;
constexpr int kDoneTimeout = 1000;

// Half done latency from the last input, hold cycles not counted
// A constituent-1 half may take one window time more for the decision reorder
// and the CRC, and four cycles for the last reads.
constexpr int kOutputStage = FTD_LOGMAP ? 13 : 16;
constexpr int kReorderBudget = 64 / kSteps + 4;
constexpr uint64_t kWatchdogCycles = 2000000;
constexpr int kMaxReports = 12;

struct CaseSpec {
  const char* name;
  const char* profile;  // file in the profile folder
  int n;                // 0 keeps the profile's N
  int kappa;            // 0 keeps the profile's kappa
  int crc;              // 0 off, 16 or 32
  bool crc_fail;        // one information bit flipped after the CRC is appended
  bool saturated;       // every LLR at +-31, a few of them with the wrong sign
  double ebn0;
  int iterations;
  int gap_percent;      // chance of an idle cycle ahead of a step
  bool reset_mid;       // reset in the middle of half 1, then run it again
  uint64_t seed;
  int hold_percent;     // chance of a hold cycle, radix-4 only
  bool abandon;         // abandon the frame in the middle of half 2
  const char* punct;    // puncture masks in place of the profile's, or null
};

// Cases run in both builds
const CaseSpec kCases[] = {
    {"r12_n1784_crc16_pass", "profile_r12_n1784.txt", 0, 0, 16, false, false, 2.5, 2, 0, false,
     101},
    {"r13_n1000_crc16_fail_derand", "profile_r13_n1000.txt", 0, 0, 16, true, false, 2.0, 2, 5,
     false, 102},
    {"r13_n8920_crc32_pass", "profile_r13_n8920.txt", 0, 0, 32, false, false, 3.0, 2, 0, false,
     103},
    {"r14_n700_kappa1_sat_crc32_fail", "profile_r14_n1784.txt", 700, 1, 32, true, true, 0.0, 2, 0,
     false, 104},
    {"r16_n1784_kappa63_sat", "profile_r16_n1784.txt", 0, 63, 0, false, true, 0.0, 2, 20, false,
     105},
    {"r13_n1784_low_snr_reset", "profile_r13_n1784.txt", 0, 63, 16, false, false, 0.3, 2, 10,
     true, 106},
    {"r12_n257_single_step_window", "profile_r12_n1784.txt", 257, 20, 16, false, false, 3.0, 2, 0,
     false, 107},
    {"r16_n320_whole_windows", "profile_r16_n1784.txt", 320, 63, 32, false, false, -0.5, 2, 30,
     false, 108},
};

// Radix-4 cases, odd N among them, with random hold
const CaseSpec kCasesRadix4[] = {
    {"r12_n1784_crc16_pass", "profile_r12_n1784.txt", 0, 0, 16, false, false, 2.5, 2, 0, false,
     201, 0, false},
    {"r12_n1784_crc16_pass_hold", "profile_r12_n1784.txt", 0, 0, 16, false, false, 2.5, 2, 10,
     false, 202, 25, false},
    {"r13_n1001_crc16_fail_derand", "profile_r13_n1000.txt", 1001, 0, 16, true, false, 2.0, 2, 5,
     false, 203, 15, false},
    {"r13_n8920_crc32_pass", "profile_r13_n8920.txt", 0, 0, 32, false, false, 3.0, 2, 3, false,
     204, 10, false},
    {"r14_n701_kappa1_sat_crc32_fail", "profile_r14_n1784.txt", 701, 1, 32, true, true, 0.0, 2, 0,
     false, 205, 30, false},
    {"r16_n1784_kappa63_sat", "profile_r16_n1784.txt", 0, 63, 0, false, true, 0.0, 2, 20, false,
     206, 40, false},
    {"r13_n1783_low_snr_reset", "profile_r13_n1784.txt", 1783, 63, 16, false, false, 0.3, 2, 10,
     true, 207, 20, false},
    {"r12_n257_single_pair_window", "profile_r12_n1784.txt", 257, 20, 16, false, false, 3.0, 2, 0,
     false, 208, 20, false},
    {"r12_n321_crc32_pass", "profile_r12_n1784.txt", 321, 30, 32, false, false, 3.0, 2, 30, false,
     209, 50, false},
    {"r16_n320_whole_windows", "profile_r16_n1784.txt", 320, 63, 32, false, false, -0.5, 2, 30,
     false, 210, 10, false},
    {"r13_n1000_abandoned", "profile_r13_n1000.txt", 0, 0, 16, false, false, 2.0, 2, 5, false,
     211, 20, true},
    {"r13_n1785_period3_crc16_pass", "profile_r13_n1784.txt", 1785, 0, 16, false, false, 3.0, 2,
     10, false, 212, 20, false, "0x03 0x11 0x05"},
    {"r13_n999_period4_crc32_fail", "profile_r13_n1784.txt", 999, 0, 32, true, false, 2.5, 2, 10,
     false, 213, 20, false, "0x03 0x11 0x05 0x21"},
};

// Failure accounting
struct Score {
  long checks = 0;
  long failures = 0;
  int reports = 0;

  void fail(const std::string& message) {
    ++failures;
    if (reports < kMaxReports) {
      std::printf("  FAIL: %s\n", message.c_str());
      ++reports;
    } else if (reports == kMaxReports) {
      std::printf("  FAIL: further failures not shown\n");
      ++reports;
    }
  }

  void expect(bool condition, const std::string& message) {
    ++checks;
    if (!condition) fail(message);
  }
};

std::string format(const char* pattern, ...) __attribute__((format(printf, 1, 2)));
std::string format(const char* pattern, ...) {
  char text[512];
  va_list args;
  va_start(args, pattern);
  std::vsnprintf(text, sizeof text, pattern, args);
  va_end(args);
  return text;
}

int sign_extend(uint32_t value, int bits) {
  uint32_t mask = 1u << (bits - 1);
  return static_cast<int>((value ^ mask) - mask);
}

template <std::size_t Words>
void set_field(VlWide<Words>& wide, int lsb, int bits, uint32_t value) {
  for (int i = 0; i < bits; ++i) {
    int position = lsb + i;
    uint32_t& word = wide[position / 32];
    uint32_t bit = 1u << (position % 32);
    word = ((value >> i) & 1) ? (word | bit) : (word & ~bit);
  }
}

class Bench {
 public:
  Bench(VerilatedContext* context, Score& score, uint64_t seed)
      : context_(context), top_(new Vftd_llr{context}), score_(score), rng_(seed) {}

  ~Bench() {
    top_->final();
    ftd::write_coverage(context_);
  }

  uint64_t cycles() const { return cycle_; }

  // Profile bus of the case
  void configure(const ftd::EngineParams& params) {
    params_ = params;
    top_->ftd_csr_n = params.n;
    for (int b = 0; b < ftd::kBranches; ++b) {
      set_field(top_->ftd_csr_labels_a, 4 * b, 4, params.labels[0][b]);
      set_field(top_->ftd_csr_labels_b, 4 * b, 4, params.labels[1][b]);
    }
    uint32_t corr = 0;
    for (int i = 0; i < 8; ++i) corr |= static_cast<uint32_t>(params.corr[i]) << (4 * i);
    top_->ftd_csr_corr = corr;
    top_->ftd_csr_kappa = params.kappa;
    uint32_t masks = 0;
    for (int p = 0; p < 4; ++p) masks |= static_cast<uint32_t>(params.punct_mask[p] & 0x7f) << (7 * p);
    top_->ftd_csr_punct_masks = masks;
    top_->ftd_csr_punct_period = params.punct_period - 1;
    top_->ftd_csr_crc_en = params.crc_en;
    top_->ftd_csr_crc_wide = params.crc_wide;
    top_->ftd_csr_crc_poly = params.crc_poly;
    top_->ftd_csr_crc_init = params.crc_init;
    bank_valid_[0] = bank_valid_[1] = false;
  }

  // Reset with random contents everywhere
  void reset(int cycles) {
    top_->rst_n = 0;
    top_->ftd_eng_abandoned = 0;
    top_->ftd_eng_hold = 0;
    top_->ftd_siso_out_single = 0;
    drive_idle();
    top_->clk = 0;
    top_->eval();
    for (int i = 0; i < cycles; ++i) {
      tick();
      score_.expect(!top_->ftd_llr_xw_valid && !top_->ftd_llr_half_done,
                    "output active during reset");
    }
    top_->rst_n = 1;
  }

  // One half from the model's trace, optionally cut by a reset part way
  void run_half(const ftd::HalfTrace& half, bool reset_mid, bool abandon) {
    bool c2 = half.constituent == 1;
    int n = params_.n;
    int bank = static_cast<int>(rng_.below(2));
    std::vector<int> order = input_order(n);

    if (reset_mid) {
      ignore_writes_ = true;
      start_half(c2, bank);
      size_t cut = order.size() * 2 / 5;
      for (size_t i = 0; i < cut; ++i) feed(half, order[i], false);
      std::printf("  half %d: reset after %zu of %zu %s\n", half.h, cut, order.size(),
                  kSteps == 1 ? "steps" : "pairs");
      apply_reset_mid_half();
      ignore_writes_ = false;
    }

    // Expected extrinsic per address
    expected_.assign(n, 0);
    written_.assign(n, 0);
    writes_ = 0;
    half_open_ = true;
    for (int k = 0; k < n; ++k) expected_[half.steps[k].in.addr] = half.steps[k].out.extrinsic;

    start_half(c2, bank);
    size_t abandon_at = abandon ? order.size() / 2 : order.size();
    for (size_t i = 0; i < order.size(); ++i) {
      while (static_cast<int>(rng_.below(100)) < gap_percent_) idle_cycle();
      if (i == abandon_at) {
        top_->ftd_eng_abandoned = 1;
        abandoned_ = true;
        std::printf("  half %d: abandoned after %zu of %zu inputs\n", half.h, i, order.size());
      }
      feed(half, order[i], i + 1 == order.size());
    }
    drive_idle();

    // Wait for the end of the half
    int waited = 0;
    done_seen_ = false;
    while (!done_seen_ && waited < kDoneTimeout) {
      tick();
      ++waited;
    }
    score_.expect(done_seen_, format("half %d: no half done within %d cycles", half.h,
                                     kDoneTimeout));
    half_open_ = false;

    // Done no later than the budget after the last input
    int budget = kOutputStage + (c2 ? 0 : kReorderBudget);
    score_.expect(done_latency_ <= budget,
                  format("half %d: half done %d cycles after the last input, budget %d", half.h,
                         done_latency_, budget));
    if (c2 && !abandon) {
      score_.expect(done_latency_ == kOutputStage,
                    format("half %d: half done %d cycles after the last input, expected %d",
                           half.h, done_latency_, kOutputStage));
    }

    if (abandon) {
      score_.expect(abandoned_writes_ == 0,
                    format("half %d: %d writes taken while abandoned", half.h, abandoned_writes_));
      std::printf("  half %d (%s, abandoned): %d writes before the abandon, half done after %d\n",
                  half.h, c2 ? "constituent 2" : "constituent 1", writes_, done_latency_);

      // Keep the abandon past the pulse, as an abandoned frame ends there
      idle_cycle();
      settle_between_halves();
      return;
    }

    // Results valid with the pulse
    score_.expect(done_writes_ == n,
                  format("half %d: %d extrinsic writes before half done, expected %d", half.h,
                         done_writes_, n));
    score_.expect(done_min_abs_ == half.min_abs_llr,
                  format("half %d: min_abs %d, model %d", half.h, done_min_abs_,
                         half.min_abs_llr));
    if (!c2) {
      score_.expect(done_crc_pass_ == (half.crc_pass ? 1 : 0),
                    format("half %d: crc_pass %d, model %d", half.h, done_crc_pass_,
                           half.crc_pass ? 1 : 0));
      score_.expect(done_errors_ == half.errors,
                    format("half %d: errors %d, model %d", half.h, done_errors_, half.errors));

      // Expected bank contents
      bank_bits_[bank].assign(n, 0);
      for (int k = 0; k < n; ++k) bank_bits_[bank][k] = static_cast<uint8_t>(half.steps[k].out.hard);
      bank_valid_[bank] = true;
      check_banks(half.h);
    }
    std::printf("  half %d (%s, bank %d): %d writes, min_abs %d%s, done after %d\n", half.h,
                c2 ? "constituent 2" : "constituent 1", bank, writes_, done_min_abs_,
                c2 ? "" : format(", crc %s, errors %d",
                                 !params_.crc_en ? "off" : done_crc_pass_ ? "pass" : "fail",
                                 done_errors_).c_str(), done_latency_);

    settle_between_halves();
  }

  void set_gap_percent(int percent) { gap_percent_ = percent; }
  void set_hold_percent(int percent) { hold_percent_ = percent; }

 private:
  // Steps, or pairs by their low step, in the order of the core output
  static std::vector<int> input_order(int n) {
    std::vector<int> order;
    for (int k : ftd::output_order(n)) {
      if (k % kSteps == 0) order.push_back(k);
    }
    return order;
  }

  // Random spacing before the next half, often none
  void settle_between_halves() {
    int spacing = static_cast<int>(rng_.below(4));
    for (int i = 0; i < spacing; ++i) idle_cycle();
  }

  void start_half(bool c2, int bank) {
    drive_idle();
    top_->ftd_seq_half_start = 1;
    top_->ftd_seq_half_c2 = c2;
    top_->ftd_seq_dec_bank = bank;
    top_->ftd_eng_abandoned = 0;
    abandoned_ = false;
    abandoned_writes_ = 0;
    results_fixed_ = false;
    tick();
    top_->ftd_seq_half_start = 0;
  }

  // Reset in mid-traffic, then start again in the first cycle after it
  void apply_reset_mid_half() {
    drive_idle();
    top_->rst_n = 0;
    top_->eval();
    score_.expect(!top_->ftd_llr_xw_valid && !top_->ftd_llr_half_done,
                  "outputs not cleared by asynchronous reset");
    for (int i = 0; i < 3; ++i) {
      tick();
      score_.expect(!top_->ftd_llr_xw_valid && !top_->ftd_llr_half_done,
                    "output active during reset");
    }
    top_->rst_n = 1;
    bank_valid_[0] = bank_valid_[1] = false;
  }

  // Present one step or pair until a cycle without hold takes it
  void feed(const ftd::HalfTrace& half, int k, bool last) {
    int n = params_.n;
    top_->ftd_siso_out_valid = 1;
    top_->ftd_siso_out_k = k;
    top_->ftd_siso_out_last = last;
    top_->ftd_siso_out_single = (kSteps > 1 && k + 1 == n) ? 1 : 0;
    uint64_t apri = 0, rs = 0, r1 = 0, r2 = 0, r3 = 0, tx = 0, addr = 0;
    for (int lane = 0; lane < kSteps; ++lane) {
      bool present = k + lane < n;
      const ftd::StepTrace* step = present ? &half.steps[k + lane] : nullptr;
      for (int s = 0; s < ftd::kStates; ++s) {
        int bit = kMetricBits * (ftd::kStates * lane + s);
        set_field(top_->ftd_siso_out_alpha, bit, kMetricBits,
                  present ? step->alpha[s] : rng_.below(4096));
        set_field(top_->ftd_siso_out_beta, bit, kMetricBits,
                  present ? step->beta[s] : rng_.below(4096));
      }
      uint64_t lane_apri = present ? static_cast<uint32_t>(step->in.apri) & 0x7f : rng_.below(128);
      uint64_t lane_rs = present ? static_cast<uint32_t>(step->in.rs) & 0x3f : rng_.below(64);
      uint64_t lane_r1 = present ? static_cast<uint32_t>(step->in.r[0]) & 0x3f : rng_.below(64);
      uint64_t lane_r2 = present ? static_cast<uint32_t>(step->in.r[1]) & 0x3f : rng_.below(64);
      uint64_t lane_r3 = present ? static_cast<uint32_t>(step->in.r[2]) & 0x3f : rng_.below(64);
      uint64_t lane_tx = present ? step->in.tx : rng_.below(16);
      uint64_t lane_addr = present ? step->in.addr : rng_.below(1u << kAddrBits);
      apri |= lane_apri << (kExtBits * lane);
      rs |= lane_rs << (kLlrBits * lane);
      r1 |= lane_r1 << (kLlrBits * lane);
      r2 |= lane_r2 << (kLlrBits * lane);
      r3 |= lane_r3 << (kLlrBits * lane);
      tx |= lane_tx << (kTxBits * lane);
      addr |= lane_addr << (kAddrBits * lane);
    }
    top_->ftd_siso_out_apri = apri;
    top_->ftd_siso_out_rs = rs;
    top_->ftd_siso_out_r1 = r1;
    top_->ftd_siso_out_r2 = r2;
    top_->ftd_siso_out_r3 = r3;
    top_->ftd_siso_out_tx = tx;
    top_->ftd_siso_out_addr = addr;
    drive_read_port_random();
    do {
      tick();
    } while (hold_taken_);
    last_input_cycle_ = cycle_;
    held_since_input_ = 0;
  }

  // Garbage on every data input while no step is valid
  void drive_idle() {
    top_->ftd_siso_out_valid = 0;
    top_->ftd_siso_out_k = rng_.below(1u << 14);
    for (int s = 0; s < kSteps * ftd::kStates; ++s) {
      set_field(top_->ftd_siso_out_alpha, kMetricBits * s, kMetricBits, rng_.below(4096));
      set_field(top_->ftd_siso_out_beta, kMetricBits * s, kMetricBits, rng_.below(4096));
    }
    top_->ftd_siso_out_apri = random_bits(kSteps * kExtBits);
    top_->ftd_siso_out_rs = random_bits(kSteps * kLlrBits);
    top_->ftd_siso_out_r1 = random_bits(kSteps * kLlrBits);
    top_->ftd_siso_out_r2 = random_bits(kSteps * kLlrBits);
    top_->ftd_siso_out_r3 = random_bits(kSteps * kLlrBits);
    top_->ftd_siso_out_tx = random_bits(kSteps * kTxBits);
    top_->ftd_siso_out_addr = random_bits(kSteps * kAddrBits);
    top_->ftd_siso_out_last = rng_.below(2);
    if (kSteps > 1) top_->ftd_siso_out_single = rng_.below(2);
    drive_read_port_random();
  }

  uint64_t random_bits(int bits) {
    uint64_t value = 0;
    for (int done = 0; done < bits; done += 14) {
      int chunk = std::min(14, bits - done);
      value |= static_cast<uint64_t>(rng_.below(1u << chunk)) << done;
    }
    return value;
  }

  // Random hold with bursts, radix-4 only
  void choose_hold() {
    if (kSteps == 1) return;
    bool hold = false;
    if (hold_burst_ > 0) {
      --hold_burst_;
      hold = true;
    } else if (hold_percent_ > 0 && rng_.below(100) < 2) {
      hold_burst_ = 3 + static_cast<int>(rng_.below(16));
      hold = true;
    } else {
      hold = static_cast<int>(rng_.below(100)) < hold_percent_;
    }
    top_->ftd_eng_hold = hold;
  }

  void idle_cycle() {
    drive_idle();
    tick();
  }

  // The output unit may read either bank at any time
  void drive_read_port_random() {
    top_->ftd_out_dec_addr = rng_.below(1024);
    top_->ftd_out_dec_bank = rng_.below(2);
  }

  // Read back both banks through the output port
  void check_banks(int h) {
    int n = params_.n;
    int words = (n + kDecWordBits - 1) / kDecWordBits;
    drive_idle();
    for (int bank = 0; bank < 2; ++bank) {
      if (!bank_valid_[bank]) continue;
      std::vector<uint32_t> packed = ftd::pack_decisions(bank_bits_[bank]);
      int wrong = 0;
      for (int j = 0; j < words; ++j) {
        top_->ftd_out_dec_addr = j;
        top_->ftd_out_dec_bank = bank;
        tick();
        uint32_t word = top_->ftd_eng_dec_data;
        for (int i = 0; i < kDecWordBits && kDecWordBits * j + i < n; ++i) {
          int expected = bank_bits_[bank][kDecWordBits * j + i];
          int actual = (word >> (kDecWordBits - 1 - i)) & 1;
          ++score_.checks;
          if (actual != expected) {
            ++wrong;
            if (wrong == 1) {
              score_.fail(format("half %d: bank %d decision %d is %d, model %d", h, bank,
                                 kDecWordBits * j + i, actual, expected));
            }
          }
        }

        // Pad the last word with zeros past N
        if (j == words - 1) {
          ++score_.checks;
          if (word != packed[j]) {
            score_.fail(format("half %d: bank %d last word is %08x, model %08x", h, bank, word,
                               packed[j]));
          }
        }
      }
      if (wrong > 1) score_.fail(format("half %d: bank %d has %d wrong decisions", h, bank, wrong));
    }
  }

  void tick() {
    choose_hold();
    top_->clk = 0;
    top_->eval();
    hold_taken_ = kSteps > 1 && top_->ftd_eng_hold;
    if (kSteps > 1) take_writes();
    if (hold_taken_ && half_open_ && writes_ < params_.n) ++held_since_input_;
    top_->clk = 1;
    top_->eval();
    ++cycle_;
    if (context_->gotError()) {
      score_.fail(format("assertion failed near cycle %llu",
                         static_cast<unsigned long long>(cycle_)));
      context_->gotError(false);
    }
    if (cycle_ > kWatchdogCycles) {
      std::printf("FAIL: watchdog expired after %llu cycles\n",
                  static_cast<unsigned long long>(cycle_));
      std::exit(1);
    }
    monitor();
  }

  // Check one extrinsic write against the model
  void record_write(int addr, int value) {
    if (abandoned_) {
      ++abandoned_writes_;
      score_.fail(format("extrinsic write to %d after the abandon", addr));
    } else if (!half_open_) {
      score_.fail(format("extrinsic write to %d outside a half", addr));
    } else if (addr >= params_.n) {
      score_.fail(format("extrinsic write to %d, N is %d", addr, params_.n));
    } else {
      ++score_.checks;
      if (written_[addr]) score_.fail(format("extrinsic address %d written twice", addr));
      if (value != expected_[addr]) {
        score_.fail(format("extrinsic at %d is %d, model %d", addr, value, expected_[addr]));
      }
      written_[addr] = 1;
      ++writes_;
    }
  }

  // Writes of a radix-4 cycle, taken only while the hold is low
  void take_writes() {
    if (!top_->rst_n || ignore_writes_ || hold_taken_) return;
    for (int lane = 0; lane < kSteps; ++lane) {
      if (!((top_->ftd_llr_xw_valid >> lane) & 1)) continue;
      int addr = static_cast<int>((static_cast<uint64_t>(top_->ftd_llr_xw_addr) >>
                                   (kAddrBits * lane)) & ((1u << kAddrBits) - 1));
      int value = sign_extend((static_cast<uint32_t>(top_->ftd_llr_xw_data) >> (kExtBits * lane)) &
                                  ((1u << kExtBits) - 1),
                              kExtBits);
      record_write(addr, value);
    }
  }

  void monitor() {
    if (!top_->rst_n || ignore_writes_) return;
    if (kSteps == 1 && top_->ftd_llr_xw_valid) {
      record_write(top_->ftd_llr_xw_addr, sign_extend(top_->ftd_llr_xw_data, kExtBits));
    }

    // Results stay put until the next half starts
    if (results_fixed_) {
      ++score_.checks;
      if (top_->ftd_llr_min_abs != done_min_abs_ || top_->ftd_llr_crc_pass != done_crc_pass_ ||
          top_->ftd_llr_errors != done_errors_) {
        score_.fail(format("results changed %llu cycles after half done: min_abs %d, crc %d, "
                           "errors %d",
                           static_cast<unsigned long long>(cycle_ - done_cycle_),
                           top_->ftd_llr_min_abs, top_->ftd_llr_crc_pass,
                           top_->ftd_llr_errors));
        results_fixed_ = false;
      }
    }

    if (top_->ftd_llr_half_done) {
      if (!half_open_ || done_seen_) score_.fail("unexpected half done");
      done_seen_ = true;
      done_writes_ = writes_;
      done_min_abs_ = top_->ftd_llr_min_abs;
      done_crc_pass_ = top_->ftd_llr_crc_pass;
      done_errors_ = top_->ftd_llr_errors;
      done_cycle_ = cycle_;
      done_latency_ = static_cast<int>(cycle_ - last_input_cycle_) + 1 - held_since_input_;
      results_fixed_ = true;
    }
  }

  VerilatedContext* context_;
  std::unique_ptr<Vftd_llr> top_;
  Score& score_;
  ftd::Rng rng_;
  ftd::EngineParams params_;
  uint64_t cycle_ = 0;
  int gap_percent_ = 0;
  int hold_percent_ = 0;
  int hold_burst_ = 0;
  bool hold_taken_ = false;
  uint64_t last_input_cycle_ = 0;
  int held_since_input_ = 0;

  std::vector<int> expected_;
  std::vector<uint8_t> written_;
  int writes_ = 0;
  bool half_open_ = false;
  bool ignore_writes_ = false;
  bool done_seen_ = false;
  int done_writes_ = 0;
  int done_min_abs_ = 0;
  int done_crc_pass_ = 0;
  int done_errors_ = 0;
  uint64_t done_cycle_ = 0;
  int done_latency_ = 0;
  bool results_fixed_ = false;
  bool abandoned_ = false;
  int abandoned_writes_ = 0;

  std::vector<uint8_t> bank_bits_[2];
  bool bank_valid_[2] = {false, false};
};

// Codeword LLRs of the case as the copy bus carries them
std::vector<int> make_llrs(const CaseSpec& spec, const ftd::Profile& profile,
                           const std::vector<uint8_t>& codeword, ftd::Rng& rng) {
  if (spec.saturated) {
    std::vector<uint8_t> sent = ftd::frame_bits(profile, codeword);
    std::vector<int> llr;
    for (size_t i = profile.marker.size(); i < sent.size(); ++i) {
      int value = sent[i] ? -31 : 31;
      if (rng.below(100) < 4) value = -value;
      llr.push_back(value);
    }
    return llr;
  }
  ftd::AwgnChannel channel(spec.seed * 7919);
  double sigma = ftd::ebn0_to_sigma(spec.ebn0, profile.rate());
  ftd::ReceivedFrame frame = ftd::receive_frame(profile, codeword, channel, sigma, 32.0, 127);
  return frame.llr;
}

bool run_case(const CaseSpec& spec, const std::string& folder, VerilatedContext* context,
              Score& total, long& halves) {
  Score score;
  std::string error;
  ftd::Profile profile;
  if (!ftd::read_profile(folder + "/" + spec.profile, profile, error)) {
    std::printf("  FAIL: %s\n", error.c_str());
    return false;
  }
  if (spec.n) {
    profile.n = spec.n;
    profile.perm = "random";
    profile.perm_seed = spec.seed;
  }
  if (spec.kappa) profile.kappa = spec.kappa;
  if (spec.punct) {
    char* end = nullptr;
    const char* text = spec.punct;
    profile.punct_period = 0;
    for (long mask = std::strtol(text, &end, 0); end != text && profile.punct_period < 4;
         mask = std::strtol(text, &end, 0)) {
      profile.punct_mask[profile.punct_period++] = static_cast<uint8_t>(mask);
      text = end;
    }
  }
  profile.crc_en = spec.crc != 0;
  if (spec.crc == 16 && profile.crc_poly == 0) {
    profile.crc_poly = 0x1021;
    profile.crc_init = 0xffff;
  }
  if (spec.crc == 32) {
    profile.crc_wide = true;
    profile.crc_poly = 0x04c11db7;
    profile.crc_init = 0xffffffff;
  }
  std::string problem = ftd::check_profile(profile);
  if (!problem.empty()) {
    std::printf("  FAIL: profile refused: %s\n", problem.c_str());
    return false;
  }

  // Frame through the model
  ftd::Rng rng(spec.seed);
  std::vector<uint16_t> pi = ftd::make_perm(profile);
  std::vector<uint8_t> bits = ftd::random_block(profile, rng);
  if (spec.crc_fail) bits[rng.below(profile.n - profile.crc_width())] ^= 1;
  std::vector<uint8_t> codeword = ftd::encode_codeword(profile, pi, bits);
  std::vector<int> llr = make_llrs(spec, profile, codeword, rng);
  ftd::EngineParams params = ftd::engine_params(profile, FTD_LOGMAP != 0, pi);
  ftd::EngineOptions options;
  options.bound = spec.iterations;
  options.trace = true;
  ftd::EngineResult result = ftd::decode_frame(params, llr, options);
  std::printf("  model: N %d, rate %.3f, kappa %d, crc %d, %d halves, crc result %d, errors %d\n",
              profile.n, profile.rate(), profile.kappa, spec.crc, result.halves,
              result.crc_result, result.errors);
  if (spec.crc_fail && result.crc_result != ftd::kCrcFail) {
    score.fail("case meant to fail its CRC passes in the model");
  }
  if (spec.crc && !spec.crc_fail && spec.ebn0 >= 1.5 && result.crc_result != ftd::kCrcPass) {
    score.fail("case meant to pass its CRC fails in the model");
  }

  // Same frame through the RTL, one half at a time
  Bench bench(context, score, spec.seed ^ 0x5eed);
  bench.configure(params);
  bench.set_gap_percent(spec.gap_percent);
  bench.set_hold_percent(spec.hold_percent);
  bench.reset(4);
  for (const ftd::HalfTrace& half : result.trace) {
    bench.run_half(half, spec.reset_mid && half.h == 1, spec.abandon && half.h == 2);
    ++halves;
  }
  std::printf("  %ld checks, %ld failures, %llu cycles\n", score.checks, score.failures,
              static_cast<unsigned long long>(bench.cycles()));
  total.checks += score.checks;
  total.failures += score.failures;
  return score.failures == 0;
}

}  // namespace

int main(int argc, char** argv) {
  std::string folder = "dv/tests/cases";
  std::string only;
  uint64_t seed = 1;
  for (int i = 1; i < argc; ++i) {
    if (!std::strcmp(argv[i], "--profiles") && i + 1 < argc) {
      folder = argv[++i];
    } else if (!std::strcmp(argv[i], "--case") && i + 1 < argc) {
      only = argv[++i];
    } else if (!std::strcmp(argv[i], "--seed") && i + 1 < argc) {
      seed = std::strtoull(argv[++i], nullptr, 0);
    } else if (argv[i][0] != '+') {
      std::printf("usage: %s [--profiles DIR] [--case NAME] [--seed S]\n", argv[0]);
      return 2;
    }
  }

  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  context->randReset(2);
  context->randSeed(static_cast<int>(seed));

  const char* build = kSteps == 1 ? (FTD_LOGMAP ? "logmap" : "maxlog")
                                   : (FTD_LOGMAP ? "radix-4 logmap" : "radix-4 maxlog");
  Score total;
  long halves = 0;
  int passed = 0;
  int failed = 0;
  std::vector<CaseSpec> cases;
  if (kSteps == 1) {
    cases.assign(std::begin(kCases), std::end(kCases));
  } else {
    cases.assign(std::begin(kCasesRadix4), std::end(kCasesRadix4));
  }
  for (const CaseSpec& spec : cases) {
    if (!only.empty() && only != spec.name) continue;
    std::printf("llr %s: case %s\n", build, spec.name);
    std::fflush(stdout);
    if (run_case(spec, folder, context.get(), total, halves)) {
      ++passed;
    } else {
      ++failed;
      std::printf("  case %s FAILED\n", spec.name);
    }
    std::fflush(stdout);
  }

  if (passed + failed == 0) {
    std::printf("FAIL: llr %s: no case selected\n", build);
    return 1;
  }
  std::printf("%s: llr %s: %d of %d cases passed, %ld halves, %ld checks, %ld failures\n",
              failed ? "FAIL" : "PASS", build, passed, passed + failed, halves, total.checks,
              total.failures);
  return failed ? 1 : 0;
}
