// Acquisition handover cases for the ingress and synchronizer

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
#include "ftd_channel.h"
#include "ftd_code.h"
#include "ftd_sync_model.h"
#include "front_bench.h"
#include "handover_cases.h"

#ifndef FTD_LANES
#error "FTD_LANES must match the LANES parameter of the build"
#endif

namespace {

constexpr int kLanes = FTD_LANES;
constexpr int kMarkerLen = 32;
constexpr int kHalf = 16;
constexpr int kTailSymbols = 64;
constexpr int kResumeAhead = 6;
constexpr int kResumeFrames = 4;
constexpr int kGainDefault = 4096;
constexpr int kGainScale = 128;
constexpr int kGainAverage = 2;
constexpr int kLlrMax = 31;
constexpr int kResetCycles = 4;
constexpr int kFlushRise = 8;
constexpr int kFlushLength = 400;
constexpr int kFlushSettle = 20;
constexpr int kFinalCycles = 300;
constexpr int kMaxReports = 16;
constexpr uint64_t kTimeBase = 0x0000004000000000ull;

// Frame flags of the descriptor
constexpr int kLeadPredicted = 0x02;
constexpr int kTrailPredicted = 0x04;
constexpr int kRightJustified = 0x08;
constexpr int kFirstAfterAcq = 0x10;
constexpr int kAllFlags = 0xff;

// Codeword length at rate 1/2 with masks 0x03 and 0x11 and tail mask 0x33
int codeword_length(int n) { return 2 * n + 16; }

struct Copy {
  int64_t at;
  int amplitude;
};

struct HandoverCase {
  std::string name;
  int n[2] = {308, 316};     // information bits of each slot, 0 leaves the slot invalid
  int select = 0;            // SLOT_CTRL.SELECT in register mode
  int conf_count = 1;
  int thresh = 256;          // acquisition and tracking thresholds
  int miss_limit = 15;
  int lead = 3;              // first marker, after noise from j0 = 0
  int lead_boost = 0;        // added to the amplitude of the first marker
  bool predicted_lock = false;  // the stream must make the lock a predicted one
  int frames = 5;            // whole frames from the first marker
  int cut = -1;              // symbols sent of the next marker, or -1 for all of it and a tail
  std::vector<Copy> weak;    // weak marker copies laid over the stream
  int flush_gap = 2;         // idle cycles between the last beat and the flush
  bool resume = false;       // a second stream after the flush
  uint64_t seed = 1;
};

// Symbols of the first stream, then of the stream after the flush
struct Stream {
  std::vector<int8_t> symbols;
  std::vector<int64_t> markers;  // whole markers of the first stream
  int64_t partial = -1;          // marker cut by the flush
  int64_t end = 0;               // L, the symbols before the first flush
  std::vector<int64_t> resumed;  // whole markers of the second stream
};

// Soft symbols of amplitude 20 to 26 with Gaussian noise of sigma 3 to 6
class Source {
 public:
  explicit Source(uint64_t seed) : rng_(seed), channel_(seed * 7919 + 5) {
    amplitude_ = 20 + static_cast<int>(rng_.below(7));
    sigma_ = 3.0 + 3.0 * rng_.uniform();
  }

  int amplitude() const { return amplitude_; }
  double sigma() const { return sigma_; }
  ftd::Rng& rng() { return rng_; }

  int8_t level(int mean) {
    long value = std::lround(mean + sigma_ * channel_.gaussian());
    return static_cast<int8_t>(std::max(-128L, std::min(127L, value)));
  }

  int8_t data() { return level(rng_.bit() ? -amplitude_ : amplitude_); }

 private:
  ftd::Rng rng_;
  ftd::AwgnChannel channel_;
  int amplitude_;
  double sigma_;
};

int frame_len(const HandoverCase& spec, int slot) { return kMarkerLen + codeword_length(spec.n[slot]); }

int longest_frame(const HandoverCase& spec) {
  int longest = 0;
  for (int slot = 0; slot < 2; ++slot) {
    if (spec.n[slot] > 0) longest = std::max(longest, frame_len(spec, slot));
  }
  return longest;
}

Stream build(const HandoverCase& spec, const std::vector<uint8_t>& marker, Source& source) {
  Stream out;
  std::vector<bool> in_marker;
  auto push = [&](int8_t value, bool marker_symbol) {
    out.symbols.push_back(value);
    in_marker.push_back(marker_symbol);
  };
  auto push_marker = [&](int count, int boost) {
    int level = source.amplitude() + boost;
    for (int i = 0; i < count; ++i) push(source.level(marker[i] ? -level : level), true);
  };
  auto push_data = [&](int count) {
    for (int i = 0; i < count; ++i) push(source.data(), false);
  };
  const int codeword = codeword_length(spec.n[spec.select]);

  // Noise, whole frames and the last marker
  push_data(spec.lead);
  for (int frame = 0; frame < spec.frames; ++frame) {
    out.markers.push_back(static_cast<int64_t>(out.symbols.size()));
    push_marker(kMarkerLen, frame == 0 ? spec.lead_boost : 0);
    push_data(codeword);
  }
  if (spec.cut < 0) {
    out.markers.push_back(static_cast<int64_t>(out.symbols.size()));
    push_marker(kMarkerLen, 0);
    push_data(kTailSymbols);
    if (out.symbols.size() % kLanes != 0) push_data(1);
  } else {
    out.partial = static_cast<int64_t>(out.symbols.size());
    push_marker(spec.cut, 0);
  }

  // Lay weak copies over the noise, and add them where they meet a marker
  for (const Copy& copy : spec.weak) {
    for (int i = 0; i < kMarkerLen; ++i) {
      size_t at = static_cast<size_t>(copy.at + i);
      if (at >= out.symbols.size()) break;
      int value = marker[i] ? -copy.amplitude : copy.amplitude;
      if (in_marker[at]) {
        out.symbols[at] = static_cast<int8_t>(std::max(-128, std::min(127, out.symbols[at] + value)));
      } else {
        out.symbols[at] = source.level(value);
      }
    }
  }
  out.end = static_cast<int64_t>(out.symbols.size());
  if (!spec.resume) return out;

  // Second stream after the flush
  push_data(kResumeAhead);
  for (int frame = 0; frame <= kResumeFrames; ++frame) {
    out.resumed.push_back(static_cast<int64_t>(out.symbols.size()));
    push_marker(kMarkerLen, 0);
    push_data(frame < kResumeFrames ? codeword : kTailSymbols);
  }
  if (out.symbols.size() % kLanes != 0) push_data(1);
  return out;
}

// Frames the specification issues, from the stream as built
struct ExpectedFrame {
  int64_t lead;
  int slip_low;
  int slip_high;
  int flags_set;
  int flags_clear;
};

struct Expectation {
  std::vector<ExpectedFrame> frames;
  size_t first_stream_frames = 0;
  int misses_first = 0;          // misses up to the end of the first flush
  bool flush_miss = false;       // the first flush takes its marker at P
  bool snr_zero_after = false;   // nothing located before the second stream's lock
  int64_t default_gain_until = 0;
  int locks = 1;
};

// Correlation of the marker at one offset, written from the arithmetic chapter
int correlate(const Stream& stream, const std::vector<uint8_t>& marker, int64_t offset) {
  int sum = 0;
  for (int i = 0; i < kMarkerLen; ++i) {
    size_t at = static_cast<size_t>(offset + i);
    if (at < stream.symbols.size()) sum += marker[i] ? -stream.symbols[at] : stream.symbols[at];
  }
  return sum;
}

// Marker at which lock is declared for an attempt from j0 whose strongest
// chain starts at the first marker. A complete chain moves on to every next
// marker at E or before, and the lock is then declared there as predicted.
// With one confirmation, a marker X inside the first interval is a candidate
// of its own, and when it is the stronger one the lock is declared on it as
// its own last confirmation.
int64_t lock_marker(const HandoverCase& spec, const Stream& stream, const std::vector<uint8_t>& marker, int64_t j0,
                    int64_t first, bool& moved) {
  const int64_t period = frame_len(spec, spec.select);
  const int64_t interval_end = j0 + longest_frame(spec) - 1;
  const int64_t end = j0 + static_cast<int64_t>(spec.conf_count) * longest_frame(spec) - 1;
  int64_t at = first + (spec.conf_count - 1) * period;
  moved = false;
  while (at + period <= end) {
    at += period;
    moved = true;
  }
  if (moved && spec.conf_count == 1 && at <= interval_end) {
    int chain = std::abs(correlate(stream, marker, first));
    int own = std::abs(correlate(stream, marker, at));
    if (!ftd::SyncModel::stronger(chain, static_cast<uint64_t>(first), own, static_cast<uint64_t>(at))) moved = false;
  }
  return at;
}

void add_run(const HandoverCase& spec, int64_t lock, bool moved, int64_t last_whole, Expectation& want) {
  const int64_t period = frame_len(spec, spec.select);
  for (int64_t lead = lock; lead + period <= last_whole; lead += period) {
    ExpectedFrame frame{lead, 0, 0, 0, kAllFlags & ~kRightJustified};
    if (lead == lock) {
      frame.flags_set = moved ? kFirstAfterAcq | kLeadPredicted | kRightJustified : kFirstAfterAcq;
      frame.flags_clear = moved ? kAllFlags & ~frame.flags_set : kAllFlags & ~(kFirstAfterAcq | kRightJustified);
    }
    want.frames.push_back(frame);
  }
}

Expectation expect(const HandoverCase& spec, const Stream& stream, const std::vector<uint8_t>& marker) {
  Expectation want;
  const int64_t period = frame_len(spec, spec.select);
  bool moved = false;
  int64_t lock = lock_marker(spec, stream, marker, 0, stream.markers.front(), moved);
  add_run(spec, lock, moved, stream.markers.back(), want);
  bool located = !want.frames.empty();

  // The frame closed by the flush, on the offsets whose whole marker came
  int64_t trail = lock + period;
  for (int64_t marker : stream.markers) trail = std::max(trail, marker + period);
  want.flush_miss = spec.cut < kHalf;
  if (stream.partial >= 0) {
    ExpectedFrame frame{trail - period, 0, 0, 0, 0};
    bool first = want.frames.empty();
    if (spec.cut < kHalf) {
      frame.flags_set = kTrailPredicted | (first ? kFirstAfterAcq : 0);
      frame.flags_clear = kAllFlags & ~frame.flags_set;
    } else {
      frame.slip_low = spec.cut >= kMarkerLen ? 0 : -kHalf;
      frame.slip_high = std::min(0, spec.cut - kMarkerLen);
      frame.flags_set = first ? kFirstAfterAcq : 0;
      frame.flags_clear = kLeadPredicted | kTrailPredicted | (first ? 0 : kFirstAfterAcq) | 0xe0;
      located = true;
    }
    want.frames.push_back(frame);
  }
  want.first_stream_frames = want.frames.size();
  want.misses_first = want.flush_miss ? 1 : 0;

  // Default gain up to the symbol after the first located marker
  if (!want.frames.empty() && want.frames.front().flags_set != (kTrailPredicted | kFirstAfterAcq)) {
    want.default_gain_until = want.frames.front().lead + period + want.frames.front().slip_low + kMarkerLen;
  } else if (!stream.resumed.empty()) {
    want.default_gain_until = stream.resumed[1] + kMarkerLen;
  } else {
    want.default_gain_until = stream.end;
  }
  want.snr_zero_after = !located;

  if (!stream.resumed.empty()) {
    int64_t again = lock_marker(spec, stream, marker, stream.end, stream.resumed.front(), moved);
    add_run(spec, again, moved, stream.resumed.back(), want);
    ++want.locks;
  }
  return want;
}

struct Descriptor {
  uint32_t start;
  uint32_t seq;
  uint64_t time;
  unsigned snr;
  int slip;
  int flags;
  int slot;
  uint64_t cycle;
};

struct Llr {
  uint32_t index;
  int value;
};

// Everything the pair put out, with the events up to the end of the first
// flush apart from the later ones
struct Seen {
  std::vector<Descriptor> descriptors;
  std::vector<Llr> llrs;
  uint64_t locks[2] = {0, 0};
  uint64_t losses[2] = {0, 0};
  uint64_t misses[2] = {0, 0};
  uint64_t slips[2] = {0, 0};
  uint64_t refused[2] = {0, 0};
  unsigned snr_in_force = 0;     // model, before the first flush
  unsigned snr_after_flush = 0;
  uint64_t assertion_cycle = 0;
  bool assertion = false;
};

// Quantizer of the arithmetic chapter, kept apart from the model's
int quantize(int symbol, int gain) {
  long product = static_cast<long>(symbol) * gain;
  long level = std::min<long>((std::labs(product) + 2048) >> 12, kLlrMax);
  return symbol < 0 ? static_cast<int>(-level) : static_cast<int>(level);
}

long run_case(const HandoverCase& spec) {
  front::Score score("  ", kMaxReports);
  Source source(spec.seed);
  std::vector<uint8_t> marker;
  for (int i = 0; i < kMarkerLen; ++i) marker.push_back(static_cast<uint8_t>(source.rng().bit()));
  Stream stream = build(spec, marker, source);
  std::printf("case %s (LANES=%d): amplitude %d, sigma %.1f, L %lld\n", spec.name.c_str(), kLanes,
              source.amplitude(), source.sigma(), static_cast<long long>(stream.end));
  if (stream.end % kLanes != 0) {
    score.fail("the first stream ends inside a beat");
    return score.failures();
  }

  // Profile of both slots, register mode
  ftd::SyncParams params;
  params.marker_len = kMarkerLen;
  params.marker = marker;
  for (int slot = 0; slot < 2; ++slot) {
    ftd::SlotLength length;
    length.valid = spec.n[slot] > 0;
    length.cw_len = length.valid ? codeword_length(spec.n[slot]) : 0;
    length.frame_len = length.valid ? frame_len(spec, slot) : 0;
    params.set_slot(slot, length);
  }
  params.conf_count = spec.conf_count;
  params.miss_limit = spec.miss_limit;
  params.acq_thresh = spec.thresh;
  params.track_thresh = spec.thresh;
  params.gain_scale = kGainScale;
  params.gain_fixed = false;
  params.gain_default = kGainDefault;
  params.gain_avg = kGainAverage;

  front::Bench bench(spec.seed);
  Vtb_front_top& top = bench.top();
  for (int i = 0; i < kResetCycles; ++i) bench.tick();
  top.rst_n = 1;
  for (int word = 0; word < 6; ++word) top.ftd_csr_marker[word] = 0;
  for (int i = 0; i < kMarkerLen; ++i) {
    if (marker[i]) top.ftd_csr_marker[i / 32] |= 1u << (i % 32);
  }
  top.ftd_csr_marker_len = kMarkerLen;
  uint32_t codewords = 0;
  uint32_t frames = 0;
  int valid = 0;
  for (int slot = 0; slot < 2; ++slot) {
    codewords |= static_cast<uint32_t>(params.slot[slot].cw_len) << (16 * slot);
    frames |= static_cast<uint32_t>(params.slot[slot].frame_len) << (16 * slot);
    valid |= params.slot[slot].valid ? 1 << slot : 0;
  }
  top.ftd_csr_cw_len = codewords;
  top.ftd_csr_frame_len = frames;
  top.ftd_csr_slot_valid = valid;
  top.ftd_csr_slot_source = 0;
  top.ftd_csr_slot_select = spec.select;
  top.ftd_csr_conf_count = spec.conf_count;
  top.ftd_csr_miss_limit = spec.miss_limit;
  top.ftd_csr_acq_thresh = spec.thresh;
  top.ftd_csr_track_thresh = spec.thresh;
  top.ftd_csr_gain_scale = kGainScale;
  top.ftd_csr_gain_fixed = 0;
  top.ftd_csr_gain_default = kGainDefault;
  top.ftd_csr_gain_avg = kGainAverage;
  top.ftd_csr_accept = 3;

  // Apply with no beat, so that j0 is 0
  ftd::SyncModel model;
  top.ftd_csr_apply = 1;
  bench.tick();
  top.ftd_csr_apply = 0;
  model.apply(params);
  model.set_accept(true);

  Seen seen;
  int phase = 0;
  std::vector<uint64_t> time_of(stream.symbols.size(), 0);
  auto sample = [&]() {
    if (top.ftd_sync_desc_valid) {
      Descriptor desc;
      desc.start = top.ftd_sync_desc_start;
      desc.seq = top.ftd_sync_desc_seq;
      desc.time = top.ftd_sync_desc_time;
      desc.snr = top.ftd_sync_desc_snr;
      desc.slip = static_cast<int8_t>(top.ftd_sync_desc_slip);
      desc.flags = top.ftd_sync_desc_flags;
      desc.slot = top.ftd_sync_desc_slot;
      desc.cycle = bench.cycle();
      seen.descriptors.push_back(desc);
    }
    if (top.ftd_in_llr_valid) {
      for (int lane = 0; lane < kLanes; ++lane) {
        int value = static_cast<int>((top.ftd_in_llr_data >> (6 * lane)) & 0x3f);
        seen.llrs.push_back({top.ftd_in_llr_index + lane, value >= 32 ? value - 64 : value});
      }
    }
    seen.locks[phase] += top.ftd_sync_lock;
    seen.losses[phase] += top.ftd_sync_loss;
    seen.misses[phase] += top.ftd_sync_miss;
    seen.slips[phase] += top.ftd_sync_slip;
    seen.refused[phase] += top.ftd_sync_refused;
    if (bench.assertion_failed() && !seen.assertion) {
      seen.assertion = true;
      seen.assertion_cycle = bench.cycle();
    }
  };
  auto idle = [&](int cycles) {
    top.s_axis_tvalid = 0;
    for (int i = 0; i < cycles; ++i) {
      bench.tick();
      sample();
    }
  };
  auto send = [&](int64_t from, int64_t to) {
    for (int64_t next = from; next + kLanes <= to; next += kLanes) {
      uint64_t time = kTimeBase + (spec.seed << 24) + bench.cycle();
      uint32_t data = 0;
      for (int lane = 0; lane < kLanes; ++lane) {
        data |= static_cast<uint32_t>(static_cast<uint8_t>(stream.symbols[next + lane])) << (8 * lane);
        time_of[next + lane] = time;
      }
      top.s_axis_tvalid = 1;
      top.s_axis_tdata = data;
      top.time_in = time;
      model.push_beat(&stream.symbols[next], kLanes, time, spec.select);
      bench.tick();
      sample();
    }
  };

  // The model decides the stream end when the request is made; the RTL
  // decides it while FLUSHING is high
  auto flush = [&](const char* which) {
    idle(spec.flush_gap);
    top.ftd_csr_flush = 1;
    model.flush();
    bench.tick();
    sample();
    top.ftd_csr_flush = 0;
    int cycles = 0;
    while (!top.ftd_in_flushing && cycles++ < kFlushRise) {
      bench.tick();
      sample();
    }
    if (!top.ftd_in_flushing) score.fail("%s flush: FLUSHING did not rise", which);
    cycles = 0;
    while (top.ftd_in_flushing && cycles++ < kFlushLength) {
      bench.tick();
      sample();
    }
    if (top.ftd_in_flushing) score.fail("%s flush: FLUSHING still high after %d cycles", which, kFlushLength);
    idle(kFlushSettle);
  };

  send(0, stream.end);
  seen.snr_in_force = model.last_snr();
  flush("first");
  seen.snr_after_flush = top.ftd_in_snr;
  const uint64_t model_misses_first = model.misses();
  const uint64_t model_locks_first = model.locks();
  phase = 1;
  if (spec.resume) {
    send(stream.end, static_cast<int64_t>(stream.symbols.size()));
    flush("second");
  }
  idle(kFinalCycles);
  top.final();

  auto total = [](const uint64_t (&count)[2]) { return count[0] + count[1]; };

  // Frames the model accepted
  std::vector<const ftd::SyncFrame*> accepted;
  for (const ftd::SyncFrame& frame : model.frames()) {
    if (frame.accepted) accepted.push_back(&frame);
  }
  // Outcome the specification gives for the stream as built
  Expectation want = expect(spec, stream, marker);
  const int64_t period = frame_len(spec, spec.select);
  const int codeword = codeword_length(spec.n[spec.select]);
  if (spec.predicted_lock) {
    score.check(!want.frames.empty() && (want.frames.front().flags_set & kLeadPredicted) != 0,
                "the stream does not make the lock a predicted one");
  }
  auto check_rules = [&](const char* who, const std::vector<Descriptor>& descriptors, uint64_t misses_first,
                         uint64_t locks_first, uint64_t locks, uint64_t losses) {
    score.count();
    if (descriptors.size() != want.frames.size()) {
      score.fail("%s: %zu descriptors, the rules issue %zu", who, descriptors.size(), want.frames.size());
    }
    for (size_t k = 0; k < std::min(descriptors.size(), want.frames.size()); ++k) {
      const Descriptor& got = descriptors[k];
      const ExpectedFrame& frame = want.frames[k];
      int slip = std::max(frame.slip_low, std::min(frame.slip_high, got.slip));
      int64_t start = (got.flags & kRightJustified) ? frame.lead + period + slip - codeword
                                                     : frame.lead + kMarkerLen;
      uint64_t time = time_of[frame.lead + kMarkerLen - 1];
      score.count();
      if (got.seq != k || got.slot != spec.select || got.slip < frame.slip_low || got.slip > frame.slip_high ||
          (got.flags & frame.flags_set) != frame.flags_set || (got.flags & frame.flags_clear) != 0 ||
          got.start != static_cast<uint32_t>(start) || got.time != time) {
        score.fail("%s: descriptor %zu: seq %u start %u slip %d flags 0x%02x time +%llu; the rules give the frame "
                   "led by %lld: seq %zu start %lld slip %d to %d flags with 0x%02x and without 0x%02x time +%llu",
                   who, k, got.seq, got.start, got.slip, got.flags,
                   static_cast<unsigned long long>(got.time - kTimeBase), static_cast<long long>(frame.lead), k,
                   static_cast<long long>(start), frame.slip_low, frame.slip_high, frame.flags_set,
                   frame.flags_clear, static_cast<unsigned long long>(time - kTimeBase));
      }
    }
    score.count();
    if (misses_first != static_cast<uint64_t>(want.misses_first)) {
      score.fail("%s: %llu misses up to the end of the first flush, the rules give %d", who,
                 static_cast<unsigned long long>(misses_first), want.misses_first);
    }
    score.count();
    if (locks_first != 1 || locks != static_cast<uint64_t>(want.locks) || losses != 0) {
      score.fail("%s: %llu locks and %llu losses, the rules give %d locks and no loss", who,
                 static_cast<unsigned long long>(locks), static_cast<unsigned long long>(losses), want.locks);
    }
  };

  // The model first, then the RTL
  std::vector<Descriptor> modelled;
  for (const ftd::SyncFrame* frame : accepted) {
    modelled.push_back({model.symbol_index(frame->start), frame->seq, frame->time, frame->snr, frame->slip,
                        frame->flags, frame->slot, 0});
  }
  check_rules("model", modelled, model_misses_first, model_locks_first, model.locks(), model.losses());
  check_rules("RTL", seen.descriptors, seen.misses[0], seen.locks[0], total(seen.locks), total(seen.losses));

  // Compare every descriptor with the model
  score.count();
  if (seen.descriptors.size() != accepted.size()) {
    score.fail("%zu descriptors, model %zu", seen.descriptors.size(), accepted.size());
  }
  for (size_t k = 0; k < std::min(seen.descriptors.size(), accepted.size()); ++k) {
    const Descriptor& got = seen.descriptors[k];
    const ftd::SyncFrame& want = *accepted[k];
    score.count();
    if (got.start != model.symbol_index(want.start) || got.seq != want.seq || got.time != want.time ||
        got.snr != want.snr || got.slip != want.slip || got.flags != want.flags || got.slot != want.slot) {
      score.fail("descriptor %zu: seq %u start %u time +%llu snr %u slip %d flags 0x%02x slot %d; model seq %u "
                 "start %llu time +%llu snr %u slip %d flags 0x%02x slot %d (lead %llu trail %llu)",
                 k, got.seq, got.start, static_cast<unsigned long long>(got.time - kTimeBase), got.snr, got.slip,
                 got.flags, got.slot, want.seq, static_cast<unsigned long long>(want.start),
                 static_cast<unsigned long long>(want.time - kTimeBase), want.snr, want.slip, want.flags, want.slot,
                 static_cast<unsigned long long>(want.lead), static_cast<unsigned long long>(want.trail));
    }
  }

  // Events and state against the model
  auto same = [&](const char* what, uint64_t got, uint64_t want) {
    score.count();
    if (got != want) {
      score.fail("%s %llu, model %llu", what, static_cast<unsigned long long>(got),
                 static_cast<unsigned long long>(want));
    }
  };
  same("locks", total(seen.locks), model.locks());
  same("losses", total(seen.losses), model.losses());
  same("misses", total(seen.misses), model.misses());
  same("slipped frames", total(seen.slips), model.slips());
  same("refused frames", total(seen.refused), model.refused());
  same("next sequence", top.ftd_sync_next_seq, model.next_seq());
  same("sync state", top.ftd_sync_state, static_cast<uint64_t>(model.state()));
  same("polarity", top.ftd_sync_polarity, model.polarity());
  same("SNR estimate", top.ftd_in_snr, model.last_snr());
  same("symbol index", top.ftd_in_symbols, model.symbols());
  same("quantized symbols", seen.llrs.size(), model.symbols());
  score.check(top.ftd_sync_idle, "synchronizer not idle at the end");
  for (const Llr& llr : seen.llrs) {
    score.count();
    if (llr.index >= model.symbols()) {
      score.fail("LLR of symbol %u, which was never sent", llr.index);
    } else if (llr.value != model.llr_at(llr.index)) {
      score.fail("LLR of symbol %u (y %d) is %d, model %d with gain %u", llr.index, model.symbol_at(llr.index),
                 llr.value, model.llr_at(llr.index), model.gain_at(llr.index));
    }
  }
  if (seen.assertion) {
    score.fail("assertion failed at cycle %llu", static_cast<unsigned long long>(seen.assertion_cycle));
  }

  if (want.flush_miss) {
    score.count();
    if (seen.snr_after_flush != seen.snr_in_force) {
      score.fail("SNR estimate %u after a flush that took its marker as a miss, %u in force before it",
                 seen.snr_after_flush, seen.snr_in_force);
    }
  }
  if (want.snr_zero_after) {
    score.count();
    if (seen.snr_after_flush != 0) score.fail("SNR estimate %u after the flush, 0 since the apply", seen.snr_after_flush);
    if (want.frames.size() > want.first_stream_frames) {
      unsigned snr = seen.descriptors.size() > want.first_stream_frames
                         ? seen.descriptors[want.first_stream_frames].snr
                         : 0;
      score.check(snr == 0, "first frame after the flush reports an SNR estimate other than 0");
    }
  }
  long wrong_gain = 0;
  for (int64_t index = 0; index < std::min<int64_t>(want.default_gain_until, model.symbols()); ++index) {
    score.count();
    if (model.llr_at(index) != quantize(stream.symbols[index], kGainDefault)) ++wrong_gain;
  }
  if (wrong_gain != 0) {
    score.fail("model: %ld LLRs below symbol %lld not quantized with the default gain", wrong_gain,
               static_cast<long long>(want.default_gain_until));
  }
  wrong_gain = 0;
  for (const Llr& llr : seen.llrs) {
    if (static_cast<int64_t>(llr.index) >= want.default_gain_until || llr.index >= stream.symbols.size()) continue;
    score.count();
    if (llr.value != quantize(stream.symbols[llr.index], kGainDefault)) ++wrong_gain;
  }
  if (wrong_gain != 0) {
    score.fail("RTL: %ld LLRs below symbol %lld not quantized with the default gain", wrong_gain,
               static_cast<long long>(want.default_gain_until));
  }

  std::printf("  %zu descriptors, %llu locks, %llu misses, %zu LLRs, %ld checks\n", seen.descriptors.size(),
              static_cast<unsigned long long>(total(seen.locks)),
              static_cast<unsigned long long>(total(seen.misses)), seen.llrs.size(), score.checks());
  std::printf("  %s %s\n", score.failures() == 0 ? "PASS" : "FAIL", spec.name.c_str());
  return score.failures();
}

std::vector<HandoverCase> make_cases() {
  std::vector<HandoverCase> cases;
  auto add = [&](HandoverCase spec, const std::string& name, int seeds) {
    for (int round = 0; round < seeds; ++round) {
      spec.name = name + "_seed" + std::to_string(round);
      spec.seed = 9000 + 31 * cases.size() + round;
      cases.push_back(spec);
    }
  };

  // Slot 0 with N = 308 under B_max of slot 1 with N = 316, so E = 679 and
  // the chain of marker m reaches X = m + 664. X at E - 12 is the first case
  // of the handover. Lead 4 puts X in the high lane, 15 puts it at E, 16 just
  // past E with its window followed, 31 opens the window at E and 32 after it.
  // With one confirmation X is a candidate of its own and wins when it is
  // the stronger marker, so the first marker is raised by 4 in the cases
  // that must lock on X as predicted.
  HandoverCase two_lengths;
  for (int lead : {3, 4}) {
    HandoverCase spec = two_lengths;
    spec.lead = lead;
    add(spec, "handover_x_at_e_minus_" + std::to_string(15 - lead), 2);
    spec.lead_boost = 4;
    spec.predicted_lock = true;
    add(spec, "handover_x_at_e_minus_" + std::to_string(15 - lead) + "_predicted", 3);
  }
  for (int lead : {0, 1, 14, 15, 16, 31, 32}) {
    HandoverCase spec = two_lengths;
    spec.lead = lead;
    spec.lead_boost = lead % 2 == 0 ? 0 : 4;
    add(spec, "handover_lead" + std::to_string(lead) + "_x_minus_e_" + std::to_string(lead - 15), 2);
  }

  // Slot 1 carries the frames, the shorter code in the high slot
  HandoverCase high_slot = two_lengths;
  high_slot.n[0] = 316;
  high_slot.n[1] = 308;
  high_slot.select = 1;
  for (int lead : {3, 15}) {
    HandoverCase spec = high_slot;
    spec.lead = lead;
    add(spec, "handover_slot1_lead" + std::to_string(lead), 2);
  }

  // Two confirmations: E = 1359 and the chain reaches X = m + 1328
  for (int lead : {19, 31, 32}) {
    HandoverCase spec = two_lengths;
    spec.conf_count = 2;
    spec.lead = lead;
    add(spec, "handover_conf2_lead" + std::to_string(lead), 2);
  }

  // N = 354 and 356, so E = 759 = X for the marker at 3, X in the low lane
  // of the beat whose high lane starts the next attempt
  HandoverCase at_end = two_lengths;
  at_end.n[0] = 354;
  at_end.n[1] = 356;
  add(at_end, "handover_x_at_e_low_lane", 2);
  at_end.lead_boost = 4;
  at_end.predicted_lock = true;
  add(at_end, "handover_x_at_e_low_lane_predicted", 3);
  at_end.lead_boost = 0;
  at_end.predicted_lock = false;
  for (int lead : {0, 2, 4}) {
    HandoverCase spec = at_end;
    spec.lead = lead;
    add(spec, "handover_x_at_e_lead" + std::to_string(lead), 2);
  }

  // One slot, N = 256, thresholds 0. A weak marker's window is followed
  // during the attempt, the winner's next marker is cut after 2 symbols by
  // the flush, and a second stream follows.
  HandoverCase weak;
  weak.n[0] = 256;
  weak.n[1] = 0;
  weak.thresh = 0;
  weak.lead = 60;
  weak.frames = 1;
  weak.cut = 2;
  weak.weak = {{7, 10}};
  weak.resume = true;
  add(weak, "handover_weak_window_flush_miss", 3);

  // Weak windows that overlap the winner's next window, or open at E and
  // just after it. The lock needs symbol E + F - 1 = 590, so a winner at 12
  // has its next window cut after 20 symbols.
  const int overlaps[][3] = {{3, 12, 20}, {8, 30, 2}, {14, 40, 2}, {15, 60, 2}, {16, 60, 2}, {17, 60, 2}};
  for (const auto& pair : overlaps) {
    HandoverCase spec = weak;
    spec.weak = {{pair[0], 10}};
    spec.lead = pair[1];
    spec.cut = pair[2];
    add(spec, "handover_weak" + std::to_string(pair[0]) + "_winner" + std::to_string(pair[1]), 2);
  }

  // The flush cut inside the winner's next window
  for (int cut : {12, 16, 20, 30, 32, 40}) {
    HandoverCase spec = weak;
    spec.cut = cut;
    add(spec, "handover_weak_window_cut" + std::to_string(cut), 2);
  }

  // The flush long after the last beat
  HandoverCase late = weak;
  late.flush_gap = 60;
  add(late, "handover_weak_window_late_flush", 1);
  return cases;
}

}  // namespace

int run_handover_cases(int argc, char** argv) {
  std::string only;
  for (int i = 1; i < argc; ++i) {
    if (std::string(argv[i]) == "--only" && i + 1 < argc) only = argv[i + 1];
  }
  int run = 0;
  int failed = 0;
  for (const HandoverCase& spec : make_cases()) {
    if (!only.empty() && spec.name != only) continue;
    ++run;
    if (run_case(spec) != 0) ++failed;
  }
  std::printf("sync handover LANES=%d: %d of %d cases passed\n", kLanes, run - failed, run);
  if (run == 0 || failed != 0) {
    std::printf("FAIL\n");
    return 1;
  }
  std::printf("PASS\n");
  return 0;
}
