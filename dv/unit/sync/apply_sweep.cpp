// One-slot apply sweep for the ingress and synchronizer

#include <verilated.h>

#include <algorithm>
#include <cmath>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "Vtb_front_top.h"
#include "apply_sweep.h"
#include "ftd_channel.h"
#include "ftd_code.h"
#include "ftd_sync_model.h"
#include "front_bench.h"

#ifndef FTD_LANES
#error "FTD_LANES must match the LANES parameter of the build"
#endif

namespace {

constexpr int kLanes = FTD_LANES;
constexpr int kMarkerLen = 32;
constexpr int kHalf = 16;
constexpr int kAmplitude = 20;
constexpr double kSigma = 4.0;
constexpr int kThreshold = 448;
constexpr int kGainScale = 128;
constexpr int kGainAverage = 2;
constexpr int kGainDefault = 4096;
constexpr int kLowestN = 256;
constexpr int kResetCycles = 4;
constexpr int kTailCycles = 300;
constexpr int kEdgeReach = 24;
constexpr int kAcceptGuard = 64;
constexpr int kMaxReports = 12;
constexpr uint64_t kTimeBase = 0x0000005000000000ull;

// New B of the applied slot against the other slot's B, and what B_max does
enum Relation { kBelow, kEqual, kAbove };
enum Change { kFalls, kStays, kRises };
enum Aim { kAimAttempt, kAimEdge, kAimTracking };

const char* const kRelationName[] = {"below", "equal", "above"};
const char* const kChangeName[] = {"falls", "stays", "rises"};
const char* const kAimName[] = {"attempt", "interval edge", "tracking"};

// The pairs of relation and change that lengths can make. A rise starts
// from an old B below or above the other slot's.
struct Pair {
  Relation relation;
  Change change;
  bool old_above;
};
constexpr Pair kPairs[] = {{kBelow, kFalls, true},  {kBelow, kStays, false}, {kEqual, kFalls, true},
                           {kEqual, kStays, false}, {kAbove, kFalls, true},  {kAbove, kStays, true},
                           {kAbove, kRises, false}, {kAbove, kRises, true}};
constexpr int kPairCount = 8;
constexpr int kConfCounts = 4;
constexpr int kAims = 3;
constexpr int kCombinations = kConfCounts * kPairCount * kAims;

int codeword_length(int n) { return 2 * n + 16; }
int period(int n) { return kMarkerLen + codeword_length(n); }

// Everything one seed decides
struct Plan {
  uint64_t seed = 0;
  int conf = 1;
  Pair pair{kBelow, kFalls, true};
  Aim aim = kAimAttempt;
  int slot = 1;               // applied slot
  int n_other = 300;
  int n_old = 300;            // applied slot before the apply
  int n_new = 300;            // and after it
  bool mixed = false;         // frames of the applied slot in the stream
  bool straddle = false;      // and one of them may be in flight at the apply
  bool inverted = false;
  int prefix = 0;             // data ahead of the first marker
  int miss_limit = 3;
  int gap_permille = 0;       // chance of idle cycles ahead of a beat
  int slip_permille = 0;      // chance of a slip in a codeword
  int edge_interval = 0;
  bool edge_new = false;
  int edge_delta = 0;
  int64_t apply_offset = 0;   // first offset correlated after the apply, as aimed
  int64_t apply_at = 0;       // j_a
  int64_t quiesce_from = 0;   // accept of the applied slot low from here
  int64_t quiesce_to = 0;     // up to here
  int64_t end = 0;            // stream length

  int b_other() const { return period(n_other); }
  int b_old() const { return period(n_old); }
  int b_new() const { return period(n_new); }
  int b_max_old() const { return std::max(b_other(), b_old()); }
  int b_max_new() const { return std::max(b_other(), b_new()); }
};

// Delta in N, a few bits or a few hundred
int draw_delta(ftd::Rng& rng, int most) {
  most = std::max(1, most);
  if (rng.below(3) == 0) return 1 + static_cast<int>(rng.below(std::min(8, most)));
  return 1 + static_cast<int>(rng.below(most));
}

Plan make_plan(uint64_t seed) {
  Plan plan;
  plan.seed = seed;
  const uint64_t index = seed % kCombinations;
  plan.conf = 1 + static_cast<int>(index % kConfCounts);
  plan.pair = kPairs[(index / kConfCounts) % kPairCount];
  plan.aim = static_cast<Aim>(index / (kConfCounts * kPairCount));

  ftd::Rng rng(seed * 0x9e3779b97f4a7c15ull + 77);
  plan.slot = rng.bit();
  plan.n_other = 300 + static_cast<int>(rng.below(181));
  const int other = plan.n_other;
  const int room_below = other - kLowestN;
  switch (plan.pair.relation * 3 + plan.pair.change) {
    case kBelow * 3 + kFalls:
      plan.n_old = other + draw_delta(rng, 200);
      plan.n_new = other - draw_delta(rng, room_below);
      break;
    case kBelow * 3 + kStays:
      plan.n_old = other - draw_delta(rng, room_below);
      plan.n_new = other - draw_delta(rng, room_below);
      break;
    case kEqual * 3 + kFalls:
      plan.n_old = other + draw_delta(rng, 200);
      plan.n_new = other;
      break;
    case kEqual * 3 + kStays:
      plan.n_old = other - draw_delta(rng, room_below);
      plan.n_new = other;
      break;
    case kAbove * 3 + kFalls:
      plan.n_new = other + draw_delta(rng, 200);
      plan.n_old = plan.n_new + draw_delta(rng, 200);
      break;
    case kAbove * 3 + kStays:
      plan.n_old = other + draw_delta(rng, 200);
      plan.n_new = plan.n_old;
      break;
    default:
      plan.n_old = plan.pair.old_above ? other + draw_delta(rng, 200) : other - draw_delta(rng, room_below);
      plan.n_new = std::max(other, plan.n_old) + draw_delta(rng, 200);
      break;
  }
  plan.mixed = rng.below(2) == 0;
  plan.straddle = plan.mixed && rng.bit();
  plan.inverted = rng.below(4) == 0;
  plan.prefix = static_cast<int>(rng.below(plan.b_max_old()));
  const int limits[] = {1, 2, 3, 15};
  plan.miss_limit = limits[rng.below(4)];
  plan.gap_permille = rng.below(3) == 0 ? 60 : 0;
  plan.slip_permille = rng.below(3) == 0 ? 150 : 0;

  // Aim the apply from an attempt that starts at j0 = 0
  const int64_t old_max = plan.b_max_old();
  const int64_t new_max = plan.b_max_new();
  const int64_t old_end = static_cast<int64_t>(plan.conf) * old_max - 1;
  switch (plan.aim) {
    case kAimAttempt:
      plan.apply_offset = static_cast<int64_t>(rng.below(static_cast<uint32_t>(old_end + 9)));
      break;
    case kAimEdge:
      plan.edge_interval = static_cast<int>(rng.below(plan.conf));
      plan.edge_new = old_max != new_max && rng.bit();
      plan.edge_delta = static_cast<int>(rng.below(2 * kEdgeReach + 1)) - kEdgeReach;
      plan.apply_offset = (plan.edge_new ? plan.edge_interval * old_max + new_max - 1
                                         : (plan.edge_interval + 1) * old_max - 1) +
                          plan.edge_delta;
      break;
    case kAimTracking:
      plan.apply_offset = old_end + kMarkerLen + 24 + static_cast<int64_t>(rng.below(static_cast<uint32_t>(3 * old_max)));
      break;
  }
  plan.apply_offset = std::max<int64_t>(0, plan.apply_offset);
  plan.apply_at = (plan.apply_offset + kMarkerLen - 1) & ~static_cast<int64_t>(kLanes - 1);

  const int64_t longest = std::max(old_max, new_max);
  plan.end = std::max(plan.apply_at + 3 * longest, plan.prefix + (plan.conf + 4) * longest);
  plan.quiesce_from = plan.apply_at - static_cast<int64_t>(rng.below(static_cast<uint32_t>(2 * old_max)));
  plan.quiesce_to = plan.apply_at + kLanes * (1 + static_cast<int64_t>(rng.below(16)));
  return plan;
}

// Stream as built, with the true markers
struct SweepStream {
  std::vector<int8_t> symbols;
  std::vector<uint8_t> slots;
  std::vector<int64_t> markers;
  std::vector<int> marker_slot;
  std::vector<uint8_t> marker_bits;
};

SweepStream build(Plan& plan) {
  SweepStream out;
  ftd::Rng rng(plan.seed * 0xbf58476d1ce4e5b9ull + 3);
  ftd::AwgnChannel channel(plan.seed * 7919 + 11);
  for (int i = 0; i < kMarkerLen; ++i) out.marker_bits.push_back(static_cast<uint8_t>(rng.bit()));
  const int sign = plan.inverted ? -1 : 1;
  auto push = [&](int mean, int slot) {
    long value = std::lround(sign * mean + kSigma * channel.gaussian());
    out.symbols.push_back(static_cast<int8_t>(std::max(-128L, std::min(127L, value))));
    out.slots.push_back(static_cast<uint8_t>(slot));
  };
  auto data = [&]() { return rng.bit() ? kAmplitude : -kAmplitude; };
  const int other = 1 - plan.slot;

  // Data ahead of the first marker, then frames, the applied slot's in its
  // new code once they start at or after j_a
  for (int i = 0; i < plan.prefix; ++i) push(data(), other);
  while (static_cast<int64_t>(out.symbols.size()) < plan.end) {
    const int64_t lead = static_cast<int64_t>(out.symbols.size());
    int slot = plan.mixed && rng.bit() ? plan.slot : other;
    if (!plan.straddle && lead < plan.apply_at + kHalf && lead + plan.b_old() + kHalf >= plan.apply_at) slot = other;
    int length = codeword_length(slot == other ? plan.n_other : lead >= plan.apply_at ? plan.n_new : plan.n_old);
    if (plan.slip_permille > 0 && static_cast<int>(rng.below(1000)) < plan.slip_permille) {
      const int slip = 1 + static_cast<int>(rng.below(3));
      length += rng.bit() ? slip : -slip;
    }
    out.markers.push_back(lead);
    out.marker_slot.push_back(slot);
    for (int i = 0; i < kMarkerLen; ++i) push(out.marker_bits[i] ? -kAmplitude : kAmplitude, slot);
    for (int i = 0; i < length; ++i) push(data(), slot);
  }
  out.markers.push_back(static_cast<int64_t>(out.symbols.size()));
  out.marker_slot.push_back(other);
  for (int i = 0; i < kMarkerLen; ++i) push(out.marker_bits[i] ? -kAmplitude : kAmplitude, other);
  for (int i = 0; i < 2 * kMarkerLen; ++i) push(data(), other);
  while (out.symbols.size() % kLanes != 0) push(data(), other);

  // Keep the quiesce edges clear of every tracking decision the stream can
  // make, since a decision near an edge may take either acceptance
  std::vector<int64_t> decisions;
  for (size_t k = 0; k < out.markers.size(); ++k) {
    decisions.push_back(out.markers[k] + kMarkerLen + kHalf - 1);
    if (out.marker_slot[k] != plan.slot) continue;
    decisions.push_back(out.markers[k] + plan.b_old() + kMarkerLen + kHalf - 1);
    decisions.push_back(out.markers[k] + plan.b_new() + kMarkerLen + kHalf - 1);
  }
  auto clear = [&](int64_t at) {
    for (int64_t decision : decisions) {
      if (std::llabs(at - decision) < kAcceptGuard) return false;
    }
    return true;
  };
  plan.quiesce_from = std::max<int64_t>(0, plan.quiesce_from) & ~static_cast<int64_t>(kLanes - 1);
  while (plan.quiesce_from > 0 && !clear(plan.quiesce_from)) plan.quiesce_from -= kLanes;
  plan.quiesce_from = std::max<int64_t>(0, plan.quiesce_from);
  while (!clear(plan.quiesce_to)) plan.quiesce_to += kLanes;
  return out;
}

// One clock cycle of the drive: a beat or an idle cycle
struct Cycle {
  int64_t beat = -1;
  bool apply = false;
  bool accept = true;         // ftd_csr_accept of the applied slot
};

std::vector<Cycle> schedule(const Plan& plan, const SweepStream& stream) {
  std::vector<Cycle> cycles;
  ftd::Rng rng(plan.seed * 0x94d049bb133111ebull + 5);
  const int64_t beats = static_cast<int64_t>(stream.symbols.size()) / kLanes;
  bool accept = plan.quiesce_from > 0;
  for (int64_t beat = 0; beat < beats; ++beat) {
    const int64_t first = beat * kLanes;
    int idle = 0;
    if (plan.gap_permille > 0 && static_cast<int>(rng.below(1000)) < plan.gap_permille) {
      idle = 1 + static_cast<int>(rng.below(3));
    }
    const int apply_cycle = first == plan.apply_at ? static_cast<int>(rng.below(idle + 1)) : -1;
    for (int i = 0; i < idle; ++i) {
      Cycle cycle;
      cycle.apply = i == apply_cycle;
      cycle.accept = accept;
      cycles.push_back(cycle);
    }
    accept = first < plan.quiesce_from || first >= plan.quiesce_to;
    Cycle cycle;
    cycle.beat = beat;
    cycle.apply = idle == apply_cycle;
    cycle.accept = accept;
    cycles.push_back(cycle);
  }
  return cycles;
}

ftd::SyncParams sync_params(const Plan& plan, const SweepStream& stream) {
  ftd::SyncParams params;
  params.marker_len = kMarkerLen;
  params.marker = stream.marker_bits;
  for (int slot = 0; slot < 2; ++slot) {
    const int n = slot == plan.slot ? plan.n_old : plan.n_other;
    ftd::SlotLength length;
    length.valid = true;
    length.cw_len = codeword_length(n);
    length.frame_len = period(n);
    params.set_slot(slot, length);
  }
  params.conf_count = plan.conf;
  params.miss_limit = plan.miss_limit;
  params.acq_thresh = kThreshold;
  params.track_thresh = kThreshold;
  params.gain_scale = kGainScale;
  params.gain_fixed = false;
  params.gain_default = kGainDefault;
  params.gain_avg = kGainAverage;
  return params;
}

ftd::SlotLength new_length(const Plan& plan) {
  ftd::SlotLength length;
  length.valid = true;
  length.cw_len = codeword_length(plan.n_new);
  length.frame_len = period(plan.n_new);
  return length;
}

struct Descriptor {
  uint32_t start;
  uint32_t seq;
  uint64_t time;
  unsigned snr;
  int slip;
  int flags;
  int slot;
};

// What came out of one side
struct Outcome {
  std::vector<Descriptor> descriptors;
  uint64_t locks = 0;
  uint64_t losses = 0;
  uint64_t misses = 0;
  uint64_t slips = 0;
  uint64_t refused = 0;
  uint64_t next_seq = 0;
  uint64_t state = 0;
  uint64_t polarity = 0;
  uint64_t first_lock = 0;    // symbol or cycle of the first lock, 0 for none
  bool assertion = false;
  long llr_mismatches = 0;
  uint32_t first_bad_llr = 0;
};

// Model side, with its state at the apply
struct Modelled {
  Outcome outcome;
  int state_at_apply = ftd::kSyncIdle;
  uint64_t open = 0;
  std::string open_reason;
  std::vector<ftd::AcqAttempt> attempts;
};

Modelled run_model(const Plan& plan, const SweepStream& stream, const std::vector<Cycle>& cycles,
                   ftd::SyncModel& model) {
  Modelled out;
  model.apply(sync_params(plan, stream));
  model.set_accept(true);
  bool accept = true;
  uint64_t cycle_number = 0;
  for (const Cycle& cycle : cycles) {
    if (cycle.apply) {
      out.state_at_apply = model.state();
      model.apply_slot(plan.slot, new_length(plan));
    }
    if (cycle.accept != accept) {
      accept = cycle.accept;
      model.set_accept(plan.slot, accept);
    }
    if (cycle.beat >= 0) {
      const uint64_t time = kTimeBase + (plan.seed << 24) + cycle_number;
      const int64_t first = cycle.beat * kLanes;
      model.push_beat(&stream.symbols[first], kLanes, time, stream.slots[first]);
      if (out.outcome.first_lock == 0 && model.locks() > 0) out.outcome.first_lock = static_cast<uint64_t>(first);
    }
    ++cycle_number;
  }
  for (const ftd::SyncFrame& frame : model.frames()) {
    if (!frame.accepted) continue;
    out.outcome.descriptors.push_back({model.symbol_index(frame.start), frame.seq, frame.time, frame.snr, frame.slip,
                                       frame.flags, frame.slot});
  }
  out.outcome.locks = model.locks();
  out.outcome.losses = model.losses();
  out.outcome.misses = model.misses();
  out.outcome.slips = model.slips();
  out.outcome.refused = model.refused();
  out.outcome.next_seq = model.next_seq();
  out.outcome.state = static_cast<uint64_t>(model.state());
  out.outcome.polarity = model.polarity();
  out.open = model.open_outcomes();
  out.open_reason = model.last_open_outcome();
  out.attempts = model.attempts();
  return out;
}

// Port value of two 16-bit slot fields
uint32_t pack(int slot0, int slot1) { return static_cast<uint32_t>(slot0) | (static_cast<uint32_t>(slot1) << 16); }

Outcome run_rtl(const Plan& plan, const SweepStream& stream, const std::vector<Cycle>& cycles,
                const ftd::SyncModel& reference, bool coverage) {
  Outcome out;
  front::Bench bench(plan.seed, coverage ? front::Bench::Close::kWriteCoverage : front::Bench::Close::kRunFinal);
  Vtb_front_top& top = bench.top();
  for (int i = 0; i < kResetCycles; ++i) bench.tick();
  top.rst_n = 1;

  // Shared profile and both slots, stream mode
  for (int word = 0; word < front::kMarkerWords; ++word) top.ftd_csr_marker[word] = 0;
  for (int i = 0; i < kMarkerLen; ++i) {
    if (stream.marker_bits[i]) top.ftd_csr_marker[i / 32] |= 1u << (i % 32);
  }
  int n_before[2];
  int n_after[2];
  n_before[plan.slot] = plan.n_old;
  n_before[1 - plan.slot] = plan.n_other;
  n_after[plan.slot] = plan.n_new;
  n_after[1 - plan.slot] = plan.n_other;
  top.ftd_csr_marker_len = kMarkerLen;
  top.ftd_csr_cw_len = pack(codeword_length(n_before[0]), codeword_length(n_before[1]));
  top.ftd_csr_frame_len = pack(period(n_before[0]), period(n_before[1]));
  top.ftd_csr_slot_valid = 3;
  top.ftd_csr_slot_source = 1;
  top.ftd_csr_slot_select = 0;
  top.ftd_csr_conf_count = plan.conf;
  top.ftd_csr_miss_limit = plan.miss_limit;
  top.ftd_csr_acq_thresh = kThreshold;
  top.ftd_csr_track_thresh = kThreshold;
  top.ftd_csr_gain_scale = kGainScale;
  top.ftd_csr_gain_fixed = 0;
  top.ftd_csr_gain_default = kGainDefault;
  top.ftd_csr_gain_avg = kGainAverage;
  top.ftd_csr_accept = 3;
  top.ftd_csr_apply_slot = plan.slot;

  // Apply with no beat, so that j0 is 0
  top.ftd_csr_apply = 1;
  bench.tick();
  top.ftd_csr_apply = 0;

  auto sample = [&]() {
    if (top.ftd_sync_desc_valid) {
      out.descriptors.push_back({top.ftd_sync_desc_start, top.ftd_sync_desc_seq, top.ftd_sync_desc_time,
                                 top.ftd_sync_desc_snr, static_cast<int8_t>(top.ftd_sync_desc_slip),
                                 top.ftd_sync_desc_flags, top.ftd_sync_desc_slot});
    }
    if (top.ftd_in_llr_valid) {
      for (int lane = 0; lane < kLanes; ++lane) {
        int value = static_cast<int>((top.ftd_in_llr_data >> (6 * lane)) & 0x3f);
        if (value >= 32) value -= 64;
        const uint32_t index = top.ftd_in_llr_index + lane;
        if (index >= reference.symbols() || value != reference.llr_at(index)) {
          if (out.llr_mismatches == 0) out.first_bad_llr = index;
          ++out.llr_mismatches;
        }
      }
    }
    if (top.ftd_sync_lock && out.locks == 0) out.first_lock = top.ftd_in_symbols;
    out.locks += top.ftd_sync_lock;
    out.losses += top.ftd_sync_loss;
    out.misses += top.ftd_sync_miss;
    out.slips += top.ftd_sync_slip;
    out.refused += top.ftd_sync_refused;
    if (bench.assertion_failed()) out.assertion = true;
  };

  uint64_t cycle_number = 0;
  const int accept_other = 1 << (1 - plan.slot);
  for (const Cycle& cycle : cycles) {
    top.ftd_csr_accept = accept_other | (cycle.accept ? 1 << plan.slot : 0);
    top.ftd_csr_slot_apply = cycle.apply;
    if (cycle.apply) {
      top.ftd_csr_cw_len = pack(codeword_length(n_after[0]), codeword_length(n_after[1]));
      top.ftd_csr_frame_len = pack(period(n_after[0]), period(n_after[1]));
    }
    if (cycle.beat >= 0) {
      const int64_t first = cycle.beat * kLanes;
      uint32_t data = 0;
      for (int lane = 0; lane < kLanes; ++lane) {
        data |= static_cast<uint32_t>(static_cast<uint8_t>(stream.symbols[first + lane])) << (8 * lane);
      }
      top.s_axis_tvalid = 1;
      top.s_axis_tdata = data;
      top.s_axis_tuser = stream.slots[first];
      top.time_in = kTimeBase + (plan.seed << 24) + cycle_number;
    } else {
      top.s_axis_tvalid = 0;
    }
    bench.tick();
    sample();
    ++cycle_number;
  }
  top.ftd_csr_slot_apply = 0;
  top.s_axis_tvalid = 0;
  for (int i = 0; i < kTailCycles; ++i) {
    bench.tick();
    sample();
  }
  out.next_seq = top.ftd_sync_next_seq;
  out.state = top.ftd_sync_state;
  out.polarity = top.ftd_sync_polarity;
  if (coverage) top.final();
  return out;
}

long compare(const Outcome& got, const Outcome& want) {
  front::Score score("    ", kMaxReports);
  const size_t count = std::min(got.descriptors.size(), want.descriptors.size());
  for (size_t k = 0; k < count; ++k) {
    const Descriptor& a = got.descriptors[k];
    const Descriptor& b = want.descriptors[k];
    if (a.start != b.start || a.seq != b.seq || a.time != b.time || a.snr != b.snr || a.slip != b.slip ||
        a.flags != b.flags || a.slot != b.slot) {
      score.fail("descriptor %zu: seq %u start %u slot %d slip %d flags 0x%02x snr %u time +%llu; model seq %u start "
                 "%u slot %d slip %d flags 0x%02x snr %u time +%llu",
                 k, a.seq, a.start, a.slot, a.slip, a.flags, a.snr,
                 static_cast<unsigned long long>(a.time - kTimeBase), b.seq, b.start, b.slot, b.slip, b.flags, b.snr,
                 static_cast<unsigned long long>(b.time - kTimeBase));
    }
  }
  if (got.descriptors.size() != want.descriptors.size()) {
    score.fail("%zu descriptors, model %zu", got.descriptors.size(), want.descriptors.size());
  }
  auto same = [&](const char* what, uint64_t a, uint64_t b) {
    if (a != b) {
      score.fail("%s %llu, model %llu", what, static_cast<unsigned long long>(a), static_cast<unsigned long long>(b));
    }
  };
  same("locks", got.locks, want.locks);
  same("losses", got.losses, want.losses);
  same("misses", got.misses, want.misses);
  same("slipped frames", got.slips, want.slips);
  same("refused frames", got.refused, want.refused);
  same("next sequence", got.next_seq, want.next_seq);
  same("sync state", got.state, want.state);
  same("polarity", got.polarity, want.polarity);
  if (got.llr_mismatches != 0) {
    score.fail("%ld LLRs differ from the model, the first of symbol %u", got.llr_mismatches, got.first_bad_llr);
  }
  if (got.assertion) score.fail("assertion failed");
  return score.failures();
}

// Tallies per state at the apply, change of B_max and confirmation count
struct Tally {
  long compared = 0;
  long failed = 0;
  long skipped = 0;
};

const char* state_name(int state) {
  return state == ftd::kSyncAcquiring ? "acquiring" : state == ftd::kSyncLocked ? "locked" : "idle";
}

// Markers as sent, and the model's attempts, marker decisions and frames
void print_detail(const SweepStream& stream, const ftd::SyncModel& model, const Modelled& modelled) {
  std::printf("  markers sent:");
  for (size_t k = 0; k < stream.markers.size(); ++k) {
    std::printf(" %lld/%d", static_cast<long long>(stream.markers[k]), stream.marker_slot[k]);
  }
  std::printf("\n");
  for (const ftd::AcqAttempt& attempt : modelled.attempts) {
    std::printf("  model attempt from j0 %llu to E %llu: %s, winner %llu with acc %d, last marker %llu\n",
                static_cast<unsigned long long>(attempt.j0), static_cast<unsigned long long>(attempt.end),
                attempt.locked ? "lock" : "no lock", static_cast<unsigned long long>(attempt.winner), attempt.acc,
                static_cast<unsigned long long>(attempt.winner_last));
  }
  const char* const kinds[] = {"acquired", "located", "predicted"};
  for (const ftd::MarkerEvent& marker : model.markers()) {
    std::printf("  model marker %s at %llu, decided by %llu, c %d, miss count %d%s%s\n", kinds[marker.kind],
                static_cast<unsigned long long>(marker.offset), static_cast<unsigned long long>(marker.decided_at),
                marker.corr, marker.miss_count, marker.moved_on ? ", moved on" : "", marker.loss ? ", loss" : "");
  }
  for (const ftd::SyncFrame& frame : model.frames()) {
    std::printf("  model frame slot %d lead %llu trail %llu: %s\n", frame.slot,
                static_cast<unsigned long long>(frame.lead), static_cast<unsigned long long>(frame.trail),
                frame.accepted ? "accepted" : frame.refused ? "refused" : "discarded");
  }
}

std::string cell_name(const char* state, int change, int conf) {
  char text[80];
  std::snprintf(text, sizeof(text), "%-9s B_max %-5s n_conf %d", state, kChangeName[change], conf);
  return text;
}

struct Options {
  uint64_t first = 0;
  uint64_t runs = kCombinations;
  std::set<uint64_t> expect_fail;
  bool need_every_cell = true;
  bool coverage = false;      // a coverage file is named, so every run writes its data
  bool detail = false;        // print the stream's markers and the model's decisions
};

Options parse(int argc, char** argv) {
  Options options;
  for (int i = 1; i < argc; ++i) {
    const std::string arg = argv[i];
    if (arg.rfind("+verilator+coverage+file+", 0) == 0) options.coverage = true;
    if (arg == "--detail") options.detail = true;
    if (arg == "--first" && i + 1 < argc) {
      options.first = std::strtoull(argv[++i], nullptr, 10);
    } else if (arg == "--runs" && i + 1 < argc) {
      options.runs = std::strtoull(argv[++i], nullptr, 10);
    } else if (arg == "--seed" && i + 1 < argc) {
      options.first = std::strtoull(argv[++i], nullptr, 10);
      options.runs = 1;
    } else if (arg == "--expect-fail" && i + 1 < argc) {
      std::string list = argv[++i];
      size_t from = 0;
      while (from < list.size()) {
        size_t comma = list.find(',', from);
        if (comma == std::string::npos) comma = list.size();
        if (comma > from) options.expect_fail.insert(std::strtoull(list.substr(from, comma - from).c_str(), nullptr, 10));
        from = comma + 1;
      }
    }
  }
  options.need_every_cell = options.runs >= static_cast<uint64_t>(kCombinations);
  return options;
}

}  // namespace

int run_apply_sweep(int argc, char** argv) {
  const Options options = parse(argc, argv);
  std::map<std::string, Tally> cells;
  std::map<std::string, long> skip_reasons;
  long compared = 0;
  long failed = 0;
  long expected_failures = 0;
  long skipped = 0;
  std::vector<uint64_t> failing;
  std::vector<uint64_t> passing_expected;

  for (uint64_t seed = options.first; seed < options.first + options.runs; ++seed) {
    Plan plan = make_plan(seed);
    const SweepStream stream = build(plan);
    const std::vector<Cycle> cycles = schedule(plan, stream);

    // The model decides what the RTL must do and whether the run is order free
    ftd::SyncModel reference;
    const Modelled modelled = run_model(plan, stream, cycles, reference);
    const int old_max = plan.b_max_old();
    const int new_max = plan.b_max_new();
    const Change change = new_max < old_max ? kFalls : new_max > old_max ? kRises : kStays;
    std::printf("run %llu (LANES=%d): n_conf %d, slot %d applied while %s at j_a %lld (aimed at offset %lld, %s",
                static_cast<unsigned long long>(seed), kLanes, plan.conf, plan.slot,
                state_name(modelled.state_at_apply), static_cast<long long>(plan.apply_at),
                static_cast<long long>(plan.apply_offset), kAimName[plan.aim]);
    if (plan.aim == kAimEdge) {
      std::printf(" of interval %d, %s end %+d", plan.edge_interval + 1, plan.edge_new ? "new" : "old",
                  plan.edge_delta);
    }
    std::printf(")\n  B other %d, applied %d to %d (%s), B_max %s %d to %d, %s stream, quiesce %lld to %lld, "
                "miss limit %d%s%s%s\n",
                plan.b_other(), plan.b_old(), plan.b_new(), kRelationName[plan.pair.relation], kChangeName[change],
                old_max, new_max, !plan.mixed ? "other slot's" : plan.straddle ? "mixed" : "mixed, none in flight,", static_cast<long long>(plan.quiesce_from),
                static_cast<long long>(plan.quiesce_to), plan.miss_limit, plan.inverted ? ", inverted" : "",
                plan.gap_permille > 0 ? ", gaps" : "", plan.slip_permille > 0 ? ", slips" : "");

    if (options.detail) print_detail(stream, reference, modelled);
    Tally& tally = cells[cell_name(state_name(modelled.state_at_apply), change, plan.conf)];

    // Skip only a run whose outcome the specification leaves free
    if (modelled.open != 0) {
      std::printf("  SKIP run %llu: order free, %s\n", static_cast<unsigned long long>(seed),
                  modelled.open_reason.c_str());
      ++skipped;
      ++tally.skipped;
      ++skip_reasons[modelled.open_reason];
      continue;
    }

    const Outcome seen = run_rtl(plan, stream, cycles, reference, options.coverage);
    const long failures = compare(seen, modelled.outcome);
    ++compared;
    ++tally.compared;
    std::printf("  model: %llu locks (first at symbol %llu), %zu descriptors, %llu refused, %llu misses, %llu "
                "losses; RTL: %llu locks (first by symbol %llu), %zu descriptors\n",
                static_cast<unsigned long long>(modelled.outcome.locks),
                static_cast<unsigned long long>(modelled.outcome.first_lock), modelled.outcome.descriptors.size(),
                static_cast<unsigned long long>(modelled.outcome.refused),
                static_cast<unsigned long long>(modelled.outcome.misses),
                static_cast<unsigned long long>(modelled.outcome.losses), static_cast<unsigned long long>(seen.locks),
                static_cast<unsigned long long>(seen.first_lock), seen.descriptors.size());
    const bool listed = options.expect_fail.count(seed) != 0;
    if (failures == 0) {
      std::printf("  %s run %llu\n", listed ? "XPASS" : "PASS", static_cast<unsigned long long>(seed));
      if (listed) passing_expected.push_back(seed);
    } else if (listed) {
      std::printf("  XFAIL run %llu: listed as an expected failure\n", static_cast<unsigned long long>(seed));
      ++expected_failures;
    } else {
      for (const ftd::AcqAttempt& attempt : modelled.attempts) {
        std::printf("  model attempt from j0 %llu to E %llu: %s, winner %llu with acc %d, last marker %llu\n",
                    static_cast<unsigned long long>(attempt.j0), static_cast<unsigned long long>(attempt.end),
                    attempt.locked ? "lock" : "no lock", static_cast<unsigned long long>(attempt.winner), attempt.acc,
                    static_cast<unsigned long long>(attempt.winner_last));
      }
      std::printf("  FAIL run %llu\n", static_cast<unsigned long long>(seed));
      ++failed;
      ++tally.failed;
      failing.push_back(seed);
    }
  }

  // Summary by state at the apply, change of B_max and confirmation count
  std::printf("sync apply sweep LANES=%d, runs %llu to %llu:\n", kLanes, static_cast<unsigned long long>(options.first),
              static_cast<unsigned long long>(options.first + options.runs - 1));
  for (const auto& entry : cells) {
    std::printf("  %s: %ld compared, %ld failed, %ld skipped\n", entry.first.c_str(), entry.second.compared,
                entry.second.failed, entry.second.skipped);
  }
  for (const auto& entry : skip_reasons) {
    std::printf("  skipped %ld as order free: %s\n", entry.second, entry.first.c_str());
  }

  // A full cycle of the seeds must compare runs of every kind, in
  // acquisition and in tracking
  long empty = 0;
  if (options.need_every_cell) {
    for (const char* state : {"acquiring", "locked"}) {
      for (int change = 0; change < 3; ++change) {
        long count = 0;
        for (int conf = 1; conf <= kConfCounts; ++conf) count += cells[cell_name(state, change, conf)].compared;
        if (count == 0) {
          std::printf("  FAIL: no run compared with the apply %s and B_max %s\n", state, kChangeName[change]);
          ++empty;
        }
      }
      for (int conf = 1; conf <= kConfCounts; ++conf) {
        long count = 0;
        for (int change = 0; change < 3; ++change) count += cells[cell_name(state, change, conf)].compared;
        if (count == 0) {
          std::printf("  FAIL: no run compared with the apply %s and n_conf %d\n", state, conf);
          ++empty;
        }
      }
    }
  }
  std::string list;
  for (uint64_t seed : failing) list += (list.empty() ? "" : ",") + std::to_string(seed);
  std::printf("sync apply sweep LANES=%d: %ld compared, %ld passed, %ld failed, %ld expected failures, %ld skipped as "
              "order free%s%s\n",
              kLanes, compared, compared - failed - expected_failures, failed, expected_failures, skipped,
              list.empty() ? "" : ", failing runs ", list.c_str());
  for (uint64_t seed : passing_expected) {
    std::printf("XPASS run %llu passes, take it off the expected failures\n", static_cast<unsigned long long>(seed));
  }
  if (compared == 0 || failed != 0 || empty != 0) {
    std::printf("FAIL\n");
    return 1;
  }
  std::printf("PASS\n");
  return 0;
}
