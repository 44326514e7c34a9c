// Channel memory harness

#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <string>
#include <vector>

#include "Vtb_bm_top.h"
#include "ftd_code.h"
#include "ftd_coverage.h"
#include "ftd_engine_model.h"
#include "verilated.h"

namespace {

constexpr long kWatchdogCycles = 20'000'000;

struct Harness {
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vtb_bm_top> top;
  long cycle = 0;
  int errors = 0;

  void tick() {
    top->clk = 0;
    top->eval();
    top->clk = 1;
    top->eval();
    ++cycle;
    if (cycle > kWatchdogCycles) {
      std::printf("FAIL tb_bm: watchdog after %ld cycles\n", cycle);
      std::exit(1);
    }
  }

  void error(const std::string& what) {
    ++errors;
    if (errors <= 20) std::printf("[%ld] ERROR %s\n", cycle, what.c_str());
  }
};

int sign6(int value) { return (value & 0x20) ? (value | ~0x3f) : (value & 0x3f); }

// Random puncturing with at most six symbols per step on average and one nonzero phase
void random_puncture(ftd::Rng& rng, ftd::Profile& profile) {
  for (;;) {
    profile.punct_period = 1 + static_cast<int>(rng.below(4));
    int total = 0;
    for (int p = 0; p < 4; ++p) {
      profile.punct_mask[p] = static_cast<uint8_t>(rng.below(128));
      if (rng.below(4) == 0) profile.punct_mask[p] = 0x7f;
      if (rng.below(6) == 0) profile.punct_mask[p] = 0;
      if (p < profile.punct_period) total += __builtin_popcount(profile.punct_mask[p]);
    }
    if (total > 0 && total <= 6 * profile.punct_period) return;
  }
}

void set_profile(Harness& h, const ftd::Profile& profile) {
  Vtb_bm_top* top = h.top.get();
  top->n = profile.n;
  uint32_t masks = 0;
  for (int p = 0; p < 4; ++p) masks |= static_cast<uint32_t>(profile.punct_mask[p] & 0x7f) << (7 * p);
  top->punct_masks = masks;
  top->punct_period = profile.punct_period - 1;
  top->tail_mask = profile.tail_mask;
  top->reg_len = profile.reg_len();
  top->derand_en = profile.derand_en;
  top->derand_taps = profile.derand_taps & 0xffffff;
  top->derand_seed = profile.derand_seed & 0xffffff;
  top->derand_len = profile.derand_len;
  top->apply = 1;
  h.tick();
  top->apply = 0;
  for (int i = 0; i < 40; ++i) h.tick();
}

// Copy one frame, with gaps and words for other engines mixed in
void copy_frame(Harness& h, ftd::Rng& rng, const std::vector<int>& symbols, int gap_percent) {
  Vtb_bm_top* top = h.top.get();
  int words = static_cast<int>((symbols.size() + 7) / 8);
  for (int j = 0; j < words; ++j) {
    while (static_cast<int>(rng.below(100)) < gap_percent) {
      top->copy_valid = rng.bit();
      top->copy_engine = 0;
      top->copy_first = rng.bit();
      top->copy_last = rng.bit();
      uint64_t noise = rng.next() & 0xffffffffffffull;
      top->copy_data = noise;
      h.tick();
    }
    uint64_t word = 0;
    for (int i = 0; i < 8; ++i) {
      size_t index = static_cast<size_t>(8 * j + i);
      int value = index < symbols.size() ? symbols[index] : static_cast<int>(rng.below(63)) - 31;
      word |= static_cast<uint64_t>(value & 0x3f) << (6 * i);
    }
    top->copy_valid = 1;
    top->copy_engine = 1;
    top->copy_first = (j == 0);
    top->copy_last = (j == words - 1);
    top->copy_data = word;
    h.tick();
  }
  top->copy_valid = 0;
  top->copy_engine = 0;
  top->copy_first = 0;
  top->copy_last = 0;
}

// Run one case and compare the tail and both step streams with the model
void run_case(Harness& h, ftd::Rng& rng, const ftd::Profile& profile, int gap_percent,
              int ready_percent) {
  Vtb_bm_top* top = h.top.get();
  int n = profile.n;
  std::vector<uint16_t> identity(n);
  for (int k = 0; k < n; ++k) identity[k] = static_cast<uint16_t>(k);
  ftd::EngineParams params = ftd::engine_params(profile, true, identity);
  int errors_before = h.errors;

  set_profile(h, profile);

  // Random LLRs, the full range included
  int length = profile.cw_len();
  std::vector<int> symbols(length);
  for (int i = 0; i < length; ++i) symbols[i] = static_cast<int>(rng.below(63)) - 31;
  ftd::FrameInput expected = ftd::split_frame(params, symbols);
  std::array<int, 32> fields = ftd::tail_fields(expected);

  long start = h.cycle;
  copy_frame(h, rng, symbols, gap_percent);
  long waited = 0;
  bool done = false;
  while (waited < 200) {
    done = done || top->load_done;
    if (done) break;
    h.tick();
    ++waited;
  }
  if (!done) {
    h.error("load_done never came");
    return;
  }
  long copy_cycles = h.cycle - start;

  // Tail fields
  for (int f = 0; f < 32; ++f) {
    uint64_t bits = 0;
    for (int b = 0; b < 6; ++b) {
      int bit = 6 * f + b;
      bits |= static_cast<uint64_t>((top->tail[bit / 32] >> (bit % 32)) & 1) << b;
    }
    int got = sign6(static_cast<int>(bits));
    if (got != fields[f]) {
      h.error("tail field " + std::to_string(f) + " is " + std::to_string(got) + ", expected " +
              std::to_string(fields[f]));
    }
  }

  // Halves in decoding order, constituent 2 first, twice over
  for (int half = 0; half < 4; ++half) {
    int constituent = (half % 2 == 0) ? 1 : 0;
    top->half_c2 = constituent;
    top->half_start = 1;
    h.tick();
    top->half_start = 0;
    int k = 0;
    long half_start = h.cycle;
    while (k < n) {
      top->step_ready = static_cast<int>(rng.below(100)) < ready_percent;
      top->eval();
      if (top->step_valid && top->step_ready) {
        const ftd::StepInput& want = expected.steps[constituent][k];
        int rs = sign6(top->step_rs);
        int r1 = sign6(top->step_r1);
        int r2 = sign6(top->step_r2);
        int r3 = sign6(top->step_r3);
        if (rs != want.rs || r1 != want.r[0] || r2 != want.r[1] || r3 != want.r[2] ||
            top->step_tx != want.tx || top->step_k != k || top->step_last != (k == n - 1)) {
          h.error("half " + std::to_string(half) + " step " + std::to_string(k) + ": got " +
                  std::to_string(rs) + " " + std::to_string(r1) + " " + std::to_string(r2) + " " +
                  std::to_string(r3) + " tx " + std::to_string(top->step_tx) + " k " +
                  std::to_string(top->step_k) + ", expected " + std::to_string(want.rs) + " " +
                  std::to_string(want.r[0]) + " " + std::to_string(want.r[1]) + " " +
                  std::to_string(want.r[2]) + " tx " + std::to_string(want.tx));
        }
        ++k;
      }
      h.tick();
      if (h.cycle - half_start > 40L * n + 1000) {
        h.error("half " + std::to_string(half) + " stalled at step " + std::to_string(k));
        break;
      }
    }
    long half_cycles = h.cycle - half_start;
    top->step_ready = 1;
    for (int i = 0; i < 4; ++i) {
      top->eval();
      if (top->step_valid) h.error("step offered past the end of the half");
      h.tick();
    }
    if (ready_percent == 100 && half_cycles > n + 8) {
      h.error("half took " + std::to_string(half_cycles) + " cycles for " + std::to_string(n) +
              " steps with ready held");
    }
  }
  top->step_ready = 0;

  std::printf("[%ld] N %d P %d masks %02x %02x %02x %02x tail %02x derand %d/%d C %d: copy %ld cycles, %s\n",
              h.cycle, n, profile.punct_period, profile.punct_mask[0], profile.punct_mask[1],
              profile.punct_mask[2], profile.punct_mask[3], profile.tail_mask, profile.derand_en,
              profile.derand_len, length, copy_cycles, h.errors == errors_before ? "ok" : "MISMATCH");
}

}  // namespace

int main(int argc, char** argv) {
  Harness h;
  h.context = std::make_unique<VerilatedContext>();
  h.context->commandArgs(argc, argv);
  h.context->randReset(2);
  h.top = std::make_unique<Vtb_bm_top>(h.context.get());

  uint64_t seed = 5;
  int cases = 24;
  for (int i = 1; i < argc; ++i) {
    if (!std::strcmp(argv[i], "--seed") && i + 1 < argc) seed = std::strtoull(argv[++i], nullptr, 0);
    if (!std::strcmp(argv[i], "--cases") && i + 1 < argc) cases = std::atoi(argv[++i]);
  }
  ftd::Rng rng(seed);
  std::printf("tb_bm: seed %llu, %d cases\n", static_cast<unsigned long long>(seed), cases);

  Vtb_bm_top* top = h.top.get();
  top->clk = 0;
  top->rst_n = 1;
  top->eval();
  top->rst_n = 0;
  top->apply = 0;
  top->copy_valid = 0;
  top->half_start = 0;
  top->step_ready = 0;
  for (int i = 0; i < 4; ++i) h.tick();
  top->rst_n = 1;
  h.tick();

  for (int c = 0; c < cases; ++c) {
    ftd::Profile profile;
    switch (c) {
      case 0:  // rate 1/3, no derandomizer, N a multiple of 64
        profile.n = 1792;
        profile.punct_period = 1;
        profile.punct_mask[0] = 0x13;
        profile.tail_mask = 0x33;
        break;
      case 1:  // rate 1/6 at the largest N, every output sent
        profile.n = 8920;
        profile.punct_period = 1;
        profile.punct_mask[0] = 0x3f;
        profile.tail_mask = 0xff;
        profile.derand_en = true;
        profile.derand_len = 8;
        profile.derand_taps = 0xa9;
        profile.derand_seed = 0xff;
        break;
      case 2:  // seven symbols in one step, fewer in the next
        profile.n = 1784;
        profile.punct_period = 2;
        profile.punct_mask[0] = 0x7f;
        profile.punct_mask[1] = 0x09;
        profile.tail_mask = 0x11;
        profile.derand_en = true;
        profile.derand_len = 24;
        profile.derand_taps = 0xe10000 | 0x87;
        profile.derand_seed = 0xabcdef;
        break;
      case 3:  // shortest N, one-bit derandomizer, no tail
        profile.n = 256;
        profile.punct_period = 4;
        profile.punct_mask[0] = 0x03;
        profile.punct_mask[1] = 0x11;
        profile.punct_mask[2] = 0x00;
        profile.punct_mask[3] = 0x21;
        profile.tail_mask = 0x00;
        profile.derand_en = true;
        profile.derand_len = 1;
        profile.derand_taps = 1;
        profile.derand_seed = 1;
        break;
      default:
        profile.n = 256 + static_cast<int>(rng.below(8920 - 256 + 1));
        if (c % 3 == 0) profile.n = 256 + static_cast<int>(rng.below(600));
        random_puncture(rng, profile);
        profile.tail_mask = static_cast<uint8_t>(rng.below(256));
        profile.derand_en = rng.below(4) != 0;
        profile.derand_len = 1 + static_cast<int>(rng.below(24));
        profile.derand_taps = static_cast<uint32_t>(rng.next() & 0xffffff);
        profile.derand_seed = static_cast<uint32_t>(rng.next() & 0xffffff);
        break;
    }
    int gap_percent = (c % 4 == 1) ? 30 : 0;
    int ready_percent = (c % 2 == 0) ? 100 : 20 + static_cast<int>(rng.below(80));
    run_case(h, rng, profile, gap_percent, ready_percent);
  }

  top->final();
  ftd::write_coverage(h.context.get());
  if (h.errors == 0) {
    std::printf("PASS tb_bm (%d cases)\n", cases);
    return 0;
  }
  std::printf("FAIL tb_bm: %d errors\n", h.errors);
  return 1;
}
