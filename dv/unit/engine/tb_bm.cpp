// Channel memory harness

#include <algorithm>
#include <array>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <string>
#include <vector>

#include "Vtb_bm_top.h"
#include "ftd_channel.h"
#include "ftd_code.h"
#include "ftd_coverage.h"
#include "ftd_engine_model.h"
#include "verilated.h"

#ifndef FTD_RADIX
#define FTD_RADIX 2
#endif

namespace {

constexpr long kWatchdogCycles = 20'000'000;

struct Harness {
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vtb_bm_top> top;
  long cycle = 0;
  long watchdog_from = 0;
  int errors = 0;
  int slot = 1;

  void tick() {
    top->clk = 0;
    top->eval();
    top->clk = 1;
    top->eval();
    ++cycle;
    if (cycle - watchdog_from > kWatchdogCycles) {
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

  // Apply each case to the other slot, so that both slots' set-ups are used
  h.slot ^= 1;
  top->slot = h.slot;
  top->apply = 1;
  h.tick();
  top->apply = 0;
  top->eval();
  if (!(top->setup_busy & (1u << h.slot))) h.error("no set-up reported after the apply");
  if (top->setup_busy & (1u << (h.slot ^ 1))) h.error("set-up reported for the other slot");
  int setup = 0;
  for (; (top->setup_busy & (1u << h.slot)) && setup < 100; ++setup) h.tick();
  for (int i = 0; top->busy && i < 100; ++i) h.tick();
  if (top->busy) h.error("busy after the profile was applied");
  if (h.cycle < 200) std::printf("[%ld] slot %d set-up took %d cycles\n", h.cycle, h.slot, setup + 1);
}

// Compare the tail bus with the model's fields
void check_tail(Harness& h, const std::array<int, 32>& fields) {
  Vtb_bm_top* top = h.top.get();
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
}

#if FTD_RADIX == 2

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

  check_tail(h, fields);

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
      if (top->pair_valid || top->read_done) h.error("pair stream active at radix-2");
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

#else

// Copy words of 16 symbols for this engine, mixed with gaps and words for
// other engines, driven one cycle at a time
struct CopyDriver {
  std::vector<int> symbols;
  int words = 0;
  int next = 0;
  int gap_percent = 0;

  void start(const std::vector<int>& frame, int gaps) {
    symbols = frame;
    words = static_cast<int>((symbols.size() + 15) / 16);
    next = 0;
    gap_percent = gaps;
  }

  bool active() const { return next < words; }

  void drive(Harness& h, ftd::Rng& rng) {
    Vtb_bm_top* top = h.top.get();
    top->copy_valid = 0;
    top->copy_engine = 0;
    top->copy_first = 0;
    top->copy_last = 0;
    if (!active()) return;
    if (static_cast<int>(rng.below(100)) < gap_percent) {
      top->copy_valid = rng.bit();
      top->copy_first = rng.bit();
      top->copy_last = rng.bit();
      for (int i = 0; i < 3; ++i) top->copy_data[i] = static_cast<uint32_t>(rng.next());
      return;
    }
    unsigned __int128 word = 0;
    for (int i = 0; i < 16; ++i) {
      size_t index = static_cast<size_t>(16 * next + i);
      int value = index < symbols.size() ? symbols[index] : static_cast<int>(rng.below(63)) - 31;
      word |= static_cast<unsigned __int128>(value & 0x3f) << (6 * i);
    }
    for (int i = 0; i < 3; ++i) top->copy_data[i] = static_cast<uint32_t>(word >> (32 * i));
    top->copy_valid = 1;
    top->copy_engine = 1;
    top->copy_first = (next == 0);
    top->copy_last = (next == words - 1);
    ++next;
  }
};

// One half on the pair stream, checked pair by pair against the model
struct HalfCheck {
  const ftd::FrameInput* expected = nullptr;
  int half = 0;
  int constituent = 0;
  int n = 0;
  int pairs = 0;
  int next_pair = 0;
  int words_expected = 0;
  int words_read = 0;
  int read_done_pulses = 0;
  int waiting_at_done = -1;

  void begin(const ftd::FrameInput& frame, int half_number, int c, int steps, int words) {
    expected = &frame;
    half = half_number;
    constituent = c;
    n = steps;
    pairs = (steps + 1) / 2;
    next_pair = 0;
    words_expected = words;
    words_read = 0;
    read_done_pulses = 0;
    waiting_at_done = -1;
  }

  bool done() const { return next_pair >= pairs; }

  // Sample the outputs after the inputs of the cycle are set
  void sample(Harness& h) {
    Vtb_bm_top* top = h.top.get();
    int reads = (top->bank_reads & 1) + ((top->bank_reads >> 1) & 1);
    if (top->read_done) {
      ++read_done_pulses;
      if (read_done_pulses > 1) h.error(label() + ": second read_done pulse");
      if (words_read != words_expected) {
        h.error(label() + ": read_done after " + std::to_string(words_read) + " of " +
                std::to_string(words_expected) + " words");
      }
      waiting_at_done = pairs - next_pair;
    }
    if (reads && read_done_pulses) h.error(label() + ": bank read after read_done");
    words_read += reads;
    if (words_read > words_expected) {
      h.error(label() + ": " + std::to_string(words_read) + " words read, the regular part has " +
              std::to_string(words_expected));
    }
    if (top->step_valid || top->channel_en) h.error(label() + ": radix-2 port active");
    if (!(top->pair_valid && top->pair_ready)) return;
    if (done()) {
      h.error(label() + ": pair offered past the end of the half");
      return;
    }
    compare_pair(h);
    ++next_pair;
  }

  void compare_pair(Harness& h) {
    Vtb_bm_top* top = h.top.get();
    int k = 2 * next_pair;
    bool single = (k + 1 == n);
    ftd::StepInput none;
    const ftd::StepInput& low = expected->steps[constituent][k];
    const ftd::StepInput& high = single ? none : expected->steps[constituent][k + 1];
    int got[2][4];
    for (int step = 0; step < 2; ++step) {
      got[step][0] = sign6(top->pair_rs >> (6 * step));
      got[step][1] = sign6(top->pair_r1 >> (6 * step));
      got[step][2] = sign6(top->pair_r2 >> (6 * step));
      got[step][3] = sign6(top->pair_r3 >> (6 * step));
    }
    const ftd::StepInput* want[2] = {&low, &high};
    bool match = top->pair_k == k && top->pair_single == single &&
                 top->pair_last == (next_pair == pairs - 1) &&
                 top->pair_tx == ((high.tx << 4) | low.tx);
    for (int step = 0; step < 2; ++step) {
      match = match && got[step][0] == want[step]->rs && got[step][1] == want[step]->r[0] &&
              got[step][2] == want[step]->r[1] && got[step][3] == want[step]->r[2];
    }
    if (match) return;
    std::string text = label() + " pair " + std::to_string(k) + ": got k " +
                       std::to_string(top->pair_k) + " single " +
                       std::to_string(top->pair_single) + " last " +
                       std::to_string(top->pair_last) + " tx " + std::to_string(top->pair_tx);
    for (int step = 0; step < 2; ++step) {
      text += " [" + std::to_string(got[step][0]) + " " + std::to_string(got[step][1]) + " " +
              std::to_string(got[step][2]) + " " + std::to_string(got[step][3]) + "]";
    }
    text += ", expected tx " + std::to_string((high.tx << 4) | low.tx);
    for (int step = 0; step < 2; ++step) {
      text += " [" + std::to_string(want[step]->rs) + " " + std::to_string(want[step]->r[0]) +
              " " + std::to_string(want[step]->r[1]) + " " + std::to_string(want[step]->r[2]) +
              "]";
    }
    h.error(text);
  }

  std::string label() const {
    return "half " + std::to_string(half) + " (constituent " + std::to_string(constituent + 1) +
           ")";
  }
};

// One received frame: random bits through the encoder, the channel and the
// quantizer, as the ring would copy it
std::vector<int> real_frame(const ftd::Profile& profile, ftd::Rng& rng, ftd::AwgnChannel& channel) {
  std::vector<uint16_t> pi = ftd::make_perm(profile);
  std::vector<uint8_t> bits = ftd::random_block(profile, rng);
  std::vector<uint8_t> codeword = ftd::encode_codeword(profile, pi, bits);
  double sigma = ftd::ebn0_to_sigma(1.0, profile.rate());
  ftd::ReceivedFrame received = ftd::receive_frame(profile, codeword, channel, sigma, 32.0, 127);
  return received.llr;
}

std::vector<int> random_frame(const ftd::Profile& profile, ftd::Rng& rng) {
  std::vector<int> symbols(profile.cw_len());
  for (int& symbol : symbols) symbol = static_cast<int>(rng.below(63)) - 31;
  return symbols;
}

struct CaseStats {
  long copy_cycles = 0;
  long slowest_half = 0;
  int most_waiting = 0;
};

// Run the halves of one frame. In the last half the next frame's copy-in
// starts a random delay after read_done, and its load_done is waited for.
void run_halves(Harness& h, ftd::Rng& rng, const ftd::Profile& profile,
                const ftd::FrameInput& frame, int halves, int ready_percent,
                const std::vector<int>* next_frame, int gap_percent, CaseStats& stats) {
  Vtb_bm_top* top = h.top.get();
  int n = profile.n;
  int words = (profile.reg_len() + 7) / 8;
  CopyDriver copy;
  bool next_loaded = false;
  for (int half = 0; half < halves; ++half) {
    bool overlap = next_frame != nullptr && half == halves - 1;
    int delay = overlap ? static_cast<int>(rng.below(4) == 0 ? 0 : rng.below(40)) : -1;
    int constituent = (half % 2 == 0) ? 1 : 0;
    HalfCheck check;
    check.begin(frame, half, constituent, n, words);
    top->half_c2 = constituent;
    top->half_start = 1;
    h.tick();
    top->half_start = 0;
    long start = h.cycle;
    long done_cycle = -1;
    long cycles = 0;
    bool copy_pending = overlap;
    while (!check.done() || copy.active() || (copy_pending && done_cycle >= 0)) {
      if (copy_pending && done_cycle >= 0 && h.cycle >= done_cycle + delay) {
        copy.start(*next_frame, gap_percent);
        copy_pending = false;
      }
      copy.drive(h, rng);
      top->pair_ready = static_cast<int>(rng.below(100)) < ready_percent;
      top->eval();
      if (top->read_done && done_cycle < 0) done_cycle = h.cycle;
      if (!check.done()) {
        check.sample(h);
        if (check.done()) cycles = h.cycle + 1 - start;
      } else if (top->pair_valid) {
        h.error(check.label() + ": pair offered past the end of the half");
      }
      if (top->load_done && copy.words == 0) h.error(check.label() + ": load_done without a copy-in");
      if (top->load_done) next_loaded = true;
      h.tick();
      if (h.cycle - start > 40L * n + 20000) {
        h.error(check.label() + ": stalled at pair " + std::to_string(check.next_pair));
        break;
      }
    }
    copy.drive(h, rng);
    top->pair_ready = 1;
    for (int i = 0; i < 4; ++i) {
      top->eval();
      if (top->pair_valid) h.error(check.label() + ": pair offered past the end of the half");
      if (top->read_done) h.error(check.label() + ": read_done after the last pair");
      if (top->load_done && copy.words == 0) h.error(check.label() + ": load_done without a copy-in");
      if (top->load_done) next_loaded = true;
      h.tick();
    }
    if (check.read_done_pulses != 1) {
      h.error(check.label() + ": " + std::to_string(check.read_done_pulses) +
              " read_done pulses");
    }
    stats.most_waiting = std::max(stats.most_waiting, check.waiting_at_done);
    if (ready_percent == 100 && cycles > check.pairs + 8) {
      h.error(check.label() + " took " + std::to_string(cycles) + " cycles for " +
              std::to_string(check.pairs) + " pairs with ready held");
    }
    if (ready_percent == 100) stats.slowest_half = std::max(stats.slowest_half, cycles - check.pairs);
  }
  top->pair_ready = 0;
  if (next_frame == nullptr) return;
  for (int waited = 0; !next_loaded && waited < 200; ++waited) {
    top->eval();
    if (top->load_done) next_loaded = true;
    h.tick();
  }
  if (!next_loaded) h.error("load_done of the overlapped copy-in never came");
}

// Copy one frame alone and wait for its tail split
void copy_alone(Harness& h, ftd::Rng& rng, const std::vector<int>& symbols, int gap_percent,
                CaseStats& stats) {
  Vtb_bm_top* top = h.top.get();
  CopyDriver copy;
  copy.start(symbols, gap_percent);
  long start = h.cycle;
  bool loaded = false;
  while (copy.active()) {
    copy.drive(h, rng);
    h.tick();
  }
  copy.drive(h, rng);
  for (int waited = 0; !loaded && waited < 200; ++waited) {
    top->eval();
    loaded = top->load_done;
    h.tick();
  }
  if (!loaded) h.error("load_done never came");
  stats.copy_cycles = h.cycle - start;
}

// Two frames of one profile: the second is copied during the first's last half
void run_case_radix4(Harness& h, ftd::Rng& rng, ftd::AwgnChannel& channel,
                     const ftd::Profile& profile, bool real, int gap_percent, int ready_percent,
                     CaseStats& total) {
  int n = profile.n;
  std::vector<uint16_t> identity(n);
  for (int k = 0; k < n; ++k) identity[k] = static_cast<uint16_t>(k);
  ftd::EngineParams params = ftd::engine_params(profile, true, identity);
  int errors_before = h.errors;
  h.watchdog_from = h.cycle;

  set_profile(h, profile);

  std::vector<int> first = real ? real_frame(profile, rng, channel) : random_frame(profile, rng);
  std::vector<int> second = real ? real_frame(profile, rng, channel) : random_frame(profile, rng);
  ftd::FrameInput first_expected = ftd::split_frame(params, first);
  ftd::FrameInput second_expected = ftd::split_frame(params, second);

  CaseStats stats;
  copy_alone(h, rng, first, gap_percent, stats);
  check_tail(h, ftd::tail_fields(first_expected));
  run_halves(h, rng, profile, first_expected, 4, ready_percent, &second, gap_percent, stats);
  check_tail(h, ftd::tail_fields(second_expected));
  run_halves(h, rng, profile, second_expected, 2, ready_percent, nullptr, gap_percent, stats);

  total.most_waiting = std::max(total.most_waiting, stats.most_waiting);
  total.slowest_half = std::max(total.slowest_half, stats.slowest_half);
  std::printf("[%ld] %s N %d P %d masks %02x %02x %02x %02x tail %02x derand %d/%d C %d ready %d%%: "
              "copy %ld cycles, %d pairs left at read_done, %s\n",
              h.cycle, real ? "frame" : "random", n, profile.punct_period, profile.punct_mask[0],
              profile.punct_mask[1], profile.punct_mask[2], profile.punct_mask[3],
              profile.tail_mask, profile.derand_en, profile.derand_len, profile.cw_len(),
              ready_percent, stats.copy_cycles, stats.most_waiting,
              h.errors == errors_before ? "ok" : "MISMATCH");
}

void random_derandomizer(ftd::Rng& rng, ftd::Profile& profile) {
  profile.derand_en = true;
  profile.derand_len = 1 + static_cast<int>(rng.below(24));
  profile.derand_taps = static_cast<uint32_t>(rng.next() & 0xffffff);
  profile.derand_seed = static_cast<uint32_t>(rng.next() & 0xffffff);
}

void run_radix4(Harness& h, ftd::Rng& rng, int cases, const std::string& folder) {
  ftd::AwgnChannel channel(rng.next());
  CaseStats total;
  const char* files[] = {"profile_r12_n1784.txt", "profile_r13_n1784.txt", "profile_r14_n1784.txt",
                         "profile_r16_n1784.txt", "profile_r13_n1000.txt", "profile_r13_n8920.txt"};
  int file_count = static_cast<int>(sizeof(files) / sizeof(files[0]));
  for (int c = 0; c < cases; ++c) {
    ftd::Profile profile;
    bool real = c < 2 * file_count;
    if (real) {
      // Each rate as given, then at an odd N with the derandomizer on
      std::string error;
      std::string path = folder + "/" + files[c % file_count];
      if (!ftd::read_profile(path, profile, error)) {
        h.error("profile: " + error);
        return;
      }
      if (c >= file_count) {
        profile.n = (c % 2 == 0) ? profile.n - 1 : 257 + 2 * static_cast<int>(rng.below(4300));
        profile.perm = "random";
        profile.crc_en = false;
        random_derandomizer(rng, profile);
      }
    } else {
      switch (c - 2 * file_count) {
        case 0:  // six symbols per step at N = 8,920, which fills both banks
          profile.n = 8920;
          profile.punct_period = 1;
          profile.punct_mask[0] = 0x7e;
          profile.tail_mask = 0xff;
          profile.derand_en = true;
          profile.derand_len = 24;
          profile.derand_taps = 0xe10000 | 0x87;
          profile.derand_seed = 0x123456;
          break;
        case 1:  // one symbol every four steps, so most pairs carry none
          profile.n = 8919;
          profile.punct_period = 4;
          profile.punct_mask[0] = 0x01;
          profile.tail_mask = 0x11;
          break;
        case 2:  // short odd N, one-bit derandomizer, no tail
          profile.n = 257;
          profile.punct_period = 3;
          profile.punct_mask[0] = 0x03;
          profile.punct_mask[1] = 0x05;
          profile.punct_mask[2] = 0x09;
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
          if (rng.below(4) != 0) random_derandomizer(rng, profile);
          break;
      }
    }
    int gap_percent = (c % 4 == 1) ? 30 : 0;
    int ready_percent = (c % 2 == 0) ? 100 : 20 + static_cast<int>(rng.below(80));
    run_case_radix4(h, rng, channel, profile, real, gap_percent, ready_percent, total);
  }
  std::printf("tb_bm: at most %d pairs left at read_done, at most %ld cycles over the pairs of a "
              "half with ready held\n",
              total.most_waiting, total.slowest_half);
}

#endif

}  // namespace

int main(int argc, char** argv) {
  Harness h;
  h.context = std::make_unique<VerilatedContext>();
  h.context->commandArgs(argc, argv);
  h.context->randReset(2);
  h.top = std::make_unique<Vtb_bm_top>(h.context.get());

  uint64_t seed = 5;
  int cases = 24;
  std::string folder = "dv/tests/cases";
  for (int i = 1; i < argc; ++i) {
    if (!std::strcmp(argv[i], "--seed") && i + 1 < argc) seed = std::strtoull(argv[++i], nullptr, 0);
    if (!std::strcmp(argv[i], "--cases") && i + 1 < argc) cases = std::atoi(argv[++i]);
    if (!std::strcmp(argv[i], "--profiles") && i + 1 < argc) folder = argv[++i];
  }
  ftd::Rng rng(seed);
  std::printf("tb_bm: radix %d, seed %llu, %d cases\n", FTD_RADIX,
              static_cast<unsigned long long>(seed), cases);

  Vtb_bm_top* top = h.top.get();
  top->clk = 0;
  top->rst_n = 1;
  top->eval();
  top->rst_n = 0;
  top->apply = 0;
  top->copy_valid = 0;
  top->half_start = 0;
  top->step_ready = 0;
  top->pair_ready = 0;
  for (int i = 0; i < 4; ++i) h.tick();
  top->rst_n = 1;
  h.tick();

#if FTD_RADIX == 4
  run_radix4(h, rng, cases, folder);
#else
  (void)folder;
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
#endif

  top->final();
  ftd::write_coverage(h.context.get());
  if (h.errors == 0) {
    std::printf("PASS tb_bm (%d cases)\n", cases);
    return 0;
  }
  std::printf("FAIL tb_bm: %d errors\n", h.errors);
  return 1;
}
