// Code slot cases for the ingress and synchronizer

#include <verilated.h>

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <string>
#include <vector>

#include "Vtb_front_top.h"
#include "ftd_channel.h"
#include "ftd_sync_model.h"
#include "front_bench.h"
#include "slot_cases.h"

#ifndef FTD_LANES
#error "FTD_LANES must match the LANES parameter of the build"
#endif

namespace {

constexpr int kLanes = FTD_LANES;
constexpr int kMarkerLen = 64;
constexpr int kAmplitude = 20;
constexpr int kNoise = 4;
constexpr int kHalf = 16;
constexpr int kSampleAhead = kHalf + 1;
constexpr int kRestartAhead = 4 * kHalf;
constexpr int kTailCycles = 400;
constexpr int kMaxReports = 8;

// One alternating-slot stream and the block's slot set-up
struct SlotCase {
  std::string name;
  std::vector<int> slots;                   // slot of each frame
  int cw_len[2] = {700, 1100};
  int conf_count = 1;
  int valid = 3;                            // VALID bits of the two slots
  int accept = 3;                           // slots that accept frames
  bool stream_mode = true;                  // slot from s_axis_tuser, else SELECT
  std::vector<std::pair<int, int>> slips;   // frame, symbols inserted (> 0) or deleted (< 0)
  int flip_frame = -1;                      // stream inverted from the middle of this codeword
  int late_frame = -1;                      // marker of this frame 2 late and attenuated
  int decoy_frame = -1;                     // weak marker copy inside this frame's codeword
  int decoy_sample = -1;                    // decoy's slot sample, relative to the next marker
  std::vector<std::pair<int, int>> marker_scale;  // frame, amplitude of its leading marker
  int copy_frame = -1;                      // full marker copies inside this frame's codeword
  int copy_count = 0;
  int copy_first = 0;                       // first copy, relative to the codeword start
  int copy_step = 0;
  int prefix = 37;                          // noise ahead of the first marker
  int max_locks = 0;                        // locks allowed, 0 for any number
  int attempts = 1;                         // acquisition attempts the lock may take
  int apply_frame = -1;                     // slot 1, never applied before, applied in this frame
  int reapply_frame = -1;                   // slot 1 applied again with a new length in this frame
  int reapply_cw_len = 0;                   // slot 1 length of the frames after that apply, 0 to disable
  int reapply_after_marker = -1;            // apply this many symbols after that frame's marker,
                                            // -1 for the middle of its codeword
  int reapply_at_symbol = -1;               // or apply slot 1 again as this symbol is taken,
                                            // in a stream with no slot 1 frame
  int lock_frame = -1;                      // frame that the lock leads, with its marker predicted
  uint32_t seed = 1;

  // Compared descriptor by descriptor with the synchronizer model
  bool against_model = true;

  // Listed as an expected failure, reported but not failing the run
  bool expect_fail = false;
};

// Built stream with the true marker positions
struct SlotStream {
  std::vector<int8_t> symbols;
  std::vector<uint8_t> slot_of_symbol;
  std::vector<int64_t> markers;             // marker k leads frame k
  std::vector<uint8_t> marker_bits;
};

struct Descriptor {
  uint32_t start;
  uint32_t seq;
  int slot;
  int slip;
  int flags;
  uint64_t time;
};

int8_t clip(int value) { return static_cast<int8_t>(std::max(-128, std::min(127, value))); }

SlotStream build(const SlotCase& spec, ftd::Rng& rng) {
  SlotStream out;
  for (int i = 0; i < kMarkerLen; ++i) out.marker_bits.push_back(static_cast<uint8_t>(rng.bit()));
  auto noise = [&]() { return static_cast<int>(rng.below(2 * kNoise + 1)) - kNoise; };
  auto push = [&](int value, int slot) {
    out.symbols.push_back(clip(value));
    out.slot_of_symbol.push_back(static_cast<uint8_t>(slot));
  };
  int first_slot = spec.slots.empty() ? 0 : spec.slots[0];
  for (int i = 0; i < spec.prefix; ++i) push((rng.bit() ? kAmplitude : -kAmplitude) + noise(), first_slot);

  // Frames of marker and codeword, each carrying its own slot bit
  size_t frames = spec.slots.size();
  for (size_t frame = 0; frame <= frames; ++frame) {
    int slot = frame < frames ? spec.slots[frame] : spec.slots.back();
    if (static_cast<int>(frame) == spec.late_frame) {
      push(noise(), slot);
      push(noise(), slot);
    }
    out.markers.push_back(static_cast<int64_t>(out.symbols.size()));
    int scale = static_cast<int>(frame) == spec.late_frame ? 1 : kAmplitude;
    for (const auto& marker : spec.marker_scale) {
      if (marker.first == static_cast<int>(frame)) scale = marker.second;
    }
    for (int i = 0; i < kMarkerLen; ++i) {
      push((out.marker_bits[i] ? -scale : scale) + noise(), slot);
    }
    if (frame == frames) break;
    int length = spec.cw_len[slot];
    if (slot == 1 && spec.reapply_frame >= 0 && static_cast<int>(frame) > spec.reapply_frame) {
      length = spec.reapply_cw_len;
    }
    for (const auto& slip : spec.slips) {
      if (slip.first == static_cast<int>(frame)) length += slip.second;
    }
    for (int i = 0; i < length; ++i) push((rng.bit() ? kAmplitude : -kAmplitude) + noise(), slot);
  }
  for (int i = 0; i < 3 * kMarkerLen; ++i) push(noise(), spec.slots.back());

  // Place a weak copy of the marker so that its slot sample falls beside the
  // switch at the next marker
  if (spec.decoy_frame >= 0) {
    int64_t decoy = out.markers[spec.decoy_frame + 1] + spec.decoy_sample - kMarkerLen - kHalf;
    for (int i = 0; i < kMarkerLen; ++i) {
      out.symbols[decoy + i] = clip((out.marker_bits[i] ? -kAmplitude : kAmplitude) / 2 + noise());
    }
  }

  // Place strong copies of the marker inside one codeword
  for (int copy = 0; copy < spec.copy_count; ++copy) {
    int64_t at = out.markers[spec.copy_frame] + kMarkerLen + spec.copy_first + copy * spec.copy_step;
    for (int i = 0; i < kMarkerLen; ++i) {
      out.symbols[at + i] = clip((out.marker_bits[i] ? -kAmplitude : kAmplitude) + noise());
    }
  }

  // The late marker moves every later marker by the two symbols before it
  if (spec.flip_frame >= 0) {
    size_t from = static_cast<size_t>(out.markers[spec.flip_frame] + kMarkerLen +
                                      spec.cw_len[spec.slots[spec.flip_frame]] / 2);
    for (size_t i = from; i < out.symbols.size(); ++i) out.symbols[i] = clip(-out.symbols[i]);
  }
  return out;
}

// Correlation of the marker at one offset, written from the arithmetic chapter
int correlate(const SlotStream& stream, int64_t offset) {
  int sum = 0;
  for (int i = 0; i < kMarkerLen; ++i) {
    int64_t at = offset + i;
    if (at < 0 || at >= static_cast<int64_t>(stream.symbols.size())) continue;
    sum += (stream.marker_bits[i] ? -1 : 1) * stream.symbols[at];
  }
  return sum;
}

struct Result {
  std::vector<Descriptor> descriptors;
  int refused = 0;
  int locks = 0;
  bool assertion = false;
};

// First symbol of the beat that meets the second apply of slot 1
int64_t reapply_symbol(const SlotCase& spec, const SlotStream& stream) {
  if (spec.reapply_at_symbol >= 0) return spec.reapply_at_symbol & ~static_cast<int64_t>(kLanes - 1);
  if (spec.reapply_frame < 0) return -1;
  const int64_t marker = stream.markers[spec.reapply_frame];
  const int64_t at = spec.reapply_after_marker >= 0 ? marker + spec.reapply_after_marker
                                                    : marker + kMarkerLen + spec.cw_len[1] / 2;
  return at & ~static_cast<int64_t>(kLanes - 1);
}

Result simulate(const SlotCase& spec, const SlotStream& stream, int track_thresh) {
  Result result;
  front::Bench bench(spec.seed);
  Vtb_front_top& top = bench.top();
  for (int i = 0; i < 4; ++i) bench.tick();
  top.rst_n = 1;

  // Profile of both slots and the shared link settings
  for (int word = 0; word < 6; ++word) top.ftd_csr_marker[word] = 0;
  for (int i = 0; i < kMarkerLen; ++i) {
    if (stream.marker_bits[i]) top.ftd_csr_marker[i / 32] |= 1u << (i % 32);
  }
  top.ftd_csr_marker_len = kMarkerLen;
  const uint32_t both_cw = static_cast<uint32_t>(spec.cw_len[0]) |
                           (static_cast<uint32_t>(spec.cw_len[1]) << 16);
  const uint32_t both_frame = static_cast<uint32_t>(spec.cw_len[0] + kMarkerLen) |
                              (static_cast<uint32_t>(spec.cw_len[1] + kMarkerLen) << 16);
  const bool apply_later = spec.apply_frame >= 0;
  top.ftd_csr_cw_len = apply_later ? both_cw & 0xffffu : both_cw;
  top.ftd_csr_frame_len = apply_later ? both_frame & 0xffffu : both_frame;
  top.ftd_csr_slot_valid = apply_later ? spec.valid & 1 : spec.valid;
  top.ftd_csr_slot_source = spec.stream_mode;
  top.ftd_csr_conf_count = spec.conf_count;
  top.ftd_csr_miss_limit = 3;
  top.ftd_csr_acq_thresh = 0;
  top.ftd_csr_track_thresh = track_thresh;
  top.ftd_csr_gain_scale = 64;
  top.ftd_csr_gain_fixed = 1;
  top.ftd_csr_gain_default = 4096;
  top.ftd_csr_gain_avg = 0;
  top.ftd_csr_accept = spec.accept;
  top.ftd_csr_apply = 1;
  bench.tick();
  top.ftd_csr_apply = 0;

  auto sample = [&]() {
    if (top.ftd_sync_desc_valid) {
      Descriptor desc;
      desc.start = top.ftd_sync_desc_start;
      desc.seq = top.ftd_sync_desc_seq;
      desc.slot = top.ftd_sync_desc_slot;
      desc.slip = static_cast<int8_t>(top.ftd_sync_desc_slip);
      desc.flags = top.ftd_sync_desc_flags;
      desc.time = top.ftd_sync_desc_time;
      result.descriptors.push_back(desc);
    }
    if (top.ftd_sync_refused) ++result.refused;
    if (top.ftd_sync_lock) ++result.locks;
    if (bench.assertion_failed()) result.assertion = true;
  };

  // Apply slot 1 alone at the middle of a frame's codeword, as the register
  // file does, with no restart
  const int64_t apply_at = apply_later ? stream.markers[spec.apply_frame] + kMarkerLen +
                                             spec.cw_len[spec.slots[spec.apply_frame]] / 2
                                       : -1;

  // Apply slot 1 again in the middle of a tracked slot 1 frame, or at a
  // given symbol, under its own quiesce, which is cleared soon after the
  // apply as software does
  const int64_t reapply_at = reapply_symbol(spec, stream);
  const int64_t resume_at = reapply_at >= 0 ? reapply_at + 8 * kLanes : -1;

  // Line rate, the slot bit beside every beat
  for (size_t next = 0; next + kLanes <= stream.symbols.size(); next += kLanes) {
    if (static_cast<int64_t>(next) == (apply_at & ~static_cast<int64_t>(kLanes - 1))) {
      top.ftd_csr_cw_len = both_cw;
      top.ftd_csr_frame_len = both_frame;
      top.ftd_csr_slot_valid = spec.valid;
    }
    top.ftd_csr_slot_apply = static_cast<int64_t>(next) == reapply_at;
    top.ftd_csr_apply_slot = 1;
    if (static_cast<int64_t>(next) == reapply_at && spec.reapply_cw_len == 0) {
      std::printf("  apply slot 1 at symbol %lld disabled\n", static_cast<long long>(next));
      top.ftd_csr_slot_valid = spec.valid & 1;
    } else if (static_cast<int64_t>(next) == reapply_at) {
      std::printf("  apply slot 1 at symbol %lld with C = %d\n", static_cast<long long>(next),
                  spec.reapply_cw_len);
      top.ftd_csr_cw_len = (both_cw & 0xffffu) | (static_cast<uint32_t>(spec.reapply_cw_len) << 16);
      top.ftd_csr_frame_len = (both_frame & 0xffffu) |
                              (static_cast<uint32_t>(spec.reapply_cw_len + kMarkerLen) << 16);
    }
    if (static_cast<int64_t>(next) == resume_at) top.ftd_csr_accept = 3;
    uint32_t data = 0;
    for (int lane = 0; lane < kLanes; ++lane) {
      data |= static_cast<uint32_t>(static_cast<uint8_t>(stream.symbols[next + lane])) << (8 * lane);
    }
    int slot = stream.slot_of_symbol[next];
    top.s_axis_tvalid = 1;
    top.s_axis_tdata = data;
    top.time_in = next / kLanes;
    top.s_axis_tuser = spec.stream_mode ? slot : 0;
    top.ftd_csr_slot_select = spec.stream_mode ? 0 : slot;
    bench.tick();
    sample();
  }
  top.s_axis_tvalid = 0;
  for (int i = 0; i < kTailCycles; ++i) {
    bench.tick();
    sample();
  }
  return result;
}

// Run the synchronizer model on the same beats and profile changes
Result run_model(const SlotCase& spec, const SlotStream& stream, int track_thresh) {
  ftd::SyncParams params;
  params.marker_len = kMarkerLen;
  params.marker = stream.marker_bits;
  params.conf_count = spec.conf_count;
  params.miss_limit = 3;
  params.acq_thresh = 0;
  params.track_thresh = track_thresh;
  params.gain_scale = 64;
  params.gain_fixed = true;
  params.gain_default = 4096;
  params.gain_avg = 0;
  auto length_of = [&](int slot, bool valid) {
    ftd::SlotLength length;
    length.valid = valid;
    length.cw_len = valid ? spec.cw_len[slot] : 0;
    length.frame_len = valid ? spec.cw_len[slot] + kMarkerLen : 0;
    return length;
  };
  const bool apply_later = spec.apply_frame >= 0;
  for (int slot = 0; slot < 2; ++slot) {
    bool valid = (spec.valid >> slot) & 1;
    if (apply_later && slot == 1) valid = false;
    ftd::SlotLength length = length_of(slot, valid);
    if (!valid && !(apply_later && slot == 1)) {
      length.cw_len = spec.cw_len[slot];
      length.frame_len = spec.cw_len[slot] + kMarkerLen;
    }
    params.set_slot(slot, length);
  }

  ftd::SyncModel model;
  model.reset();
  model.apply(params);
  model.set_accept(0, spec.accept & 1);
  model.set_accept(1, (spec.accept >> 1) & 1);
  const int64_t apply_at = apply_later ? stream.markers[spec.apply_frame] + kMarkerLen +
                                             spec.cw_len[spec.slots[spec.apply_frame]] / 2
                                       : -1;
  const int64_t reapply_at = reapply_symbol(spec, stream);
  for (size_t next = 0; next + kLanes <= stream.symbols.size(); next += kLanes) {
    if (static_cast<int64_t>(next) == (apply_at & ~static_cast<int64_t>(kLanes - 1))) {
      model.apply_slot(1, length_of(1, true));
    }
    if (static_cast<int64_t>(next) == reapply_at) {
      ftd::SlotLength length;
      length.valid = spec.reapply_cw_len > 0;
      length.cw_len = spec.reapply_cw_len;
      length.frame_len = length.valid ? spec.reapply_cw_len + kMarkerLen : 0;
      model.apply_slot(1, length);
    }
    if (reapply_at >= 0 && static_cast<int64_t>(next) == reapply_at + 8 * kLanes) model.set_accept(1, true);
    model.push_beat(&stream.symbols[next], kLanes, next / kLanes, stream.slot_of_symbol[next]);
  }

  Result result;
  for (const ftd::SyncFrame& frame : model.frames()) {
    if (!frame.accepted) continue;
    Descriptor desc;
    desc.start = model.symbol_index(frame.start);
    desc.seq = frame.seq;
    desc.slot = frame.slot;
    desc.slip = frame.slip;
    desc.flags = frame.flags;
    desc.time = frame.time;
    result.descriptors.push_back(desc);
  }
  result.refused = static_cast<int>(model.refused());
  result.locks = static_cast<int>(model.locks());
  return result;
}

// Failures of one check, with the first few reported
class Failures {
 public:
  void operator()(const std::string& text) {
    ++count_;
    if (count_ <= kMaxReports) std::printf("  FAIL: %s\n", text.c_str());
  }

  long count() const { return count_; }

 private:
  long count_ = 0;
};

// Every descriptor, the refused frames and the locks as the model has them.
// The RTL runs a few hundred cycles past the last beat, which decides no
// frame the model has not decided.
long compare_model(const Result& result, const Result& model) {
  Failures fail;
  size_t count = std::min(result.descriptors.size(), model.descriptors.size());
  for (size_t k = 0; k < count; ++k) {
    const Descriptor& got = result.descriptors[k];
    const Descriptor& want = model.descriptors[k];
    if (got.start != want.start || got.seq != want.seq || got.slot != want.slot || got.slip != want.slip ||
        got.flags != want.flags || got.time != want.time) {
      char text[240];
      std::snprintf(text, sizeof(text),
                    "descriptor %zu: seq %u start %u slot %d slip %d flags 0x%02x time %llu, model seq %u "
                    "start %u slot %d slip %d flags 0x%02x time %llu",
                    k, got.seq, got.start, got.slot, got.slip, got.flags,
                    static_cast<unsigned long long>(got.time), want.seq, want.start, want.slot, want.slip,
                    want.flags, static_cast<unsigned long long>(want.time));
      fail(text);
    }
  }
  if (result.descriptors.size() != model.descriptors.size()) {
    fail(std::to_string(result.descriptors.size()) + " descriptors, model " +
         std::to_string(model.descriptors.size()));
  }
  if (result.refused != model.refused) {
    fail(std::to_string(result.refused) + " refused, model " + std::to_string(model.refused));
  }
  if (result.locks != model.locks) {
    fail(std::to_string(result.locks) + " locks, model " + std::to_string(model.locks));
  }
  return fail.count();
}

// Expected frames from the stream as built and the rules of the specification
struct Expected {
  int64_t lead;        // leading marker, located or predicted
  bool lead_predicted;
  int slot;
  int64_t start;
  int slip;
};

long check(const SlotCase& spec, const SlotStream& stream, const Result& result, int track_thresh) {
  Failures fail;
  if (result.assertion) fail("assertion failed");

  // Follow the markers as tracking sees them. A marker whose correlation is
  // below the tracking threshold is predicted one codeword of the previous
  // frame's slot after the previous marker.
  size_t frames = spec.slots.size();
  std::vector<int64_t> lead(frames + 1);
  std::vector<bool> predicted(frames + 1, false);
  lead[0] = stream.markers[0];
  for (size_t k = 1; k <= frames; ++k) {
    int64_t truth = stream.markers[k];
    if (std::abs(correlate(stream, truth)) < track_thresh) {
      int previous_slot = stream.slot_of_symbol[lead[k - 1] + kMarkerLen + kHalf];
      lead[k] = lead[k - 1] + kMarkerLen + spec.cw_len[previous_slot];
      predicted[k] = true;
    } else {
      lead[k] = truth;
    }
  }
  std::vector<Expected> expected;
  for (size_t k = 0; k < frames; ++k) {
    Expected frame;
    frame.lead = lead[k];
    frame.lead_predicted = predicted[k];
    frame.slot = stream.slot_of_symbol[lead[k] + kMarkerLen + kHalf];
    int length = spec.cw_len[frame.slot];
    frame.slip = static_cast<int>(lead[k + 1] - lead[k] - kMarkerLen - length);
    int s0 = predicted[k] ? 0 : std::abs(correlate(stream, lead[k]));
    int s1 = predicted[k + 1] ? 0 : std::abs(correlate(stream, lead[k + 1]));
    frame.start = s0 >= s1 ? lead[k] + kMarkerLen : lead[k + 1] - length;
    expected.push_back(frame);
  }

  // Every descriptor matches one frame, and the frames after the first one
  // issued are all there unless their slot refuses them
  int first = -1;
  size_t at = 0;
  uint32_t seq = 0;
  int refused_expected = 0;
  for (const Descriptor& desc : result.descriptors) {
    int frame = -1;
    for (size_t k = 0; k < frames; ++k) {
      if (std::llabs(static_cast<int64_t>(desc.start) - (expected[k].lead + kMarkerLen)) <= 2 * kHalf) {
        frame = static_cast<int>(k);
      }
    }
    char text[200];
    if (frame < 0) {
      std::snprintf(text, sizeof(text), "descriptor seq %u start %u matches no frame", desc.seq, desc.start);
      fail(text);
      continue;
    }
    if (first < 0) {
      first = frame;
      at = static_cast<size_t>(frame);
    }
    while (static_cast<int>(at) < frame) {
      if (!((spec.accept >> expected[at].slot) & 1)) {
        ++refused_expected;
      } else {
        std::snprintf(text, sizeof(text), "frame %zu (slot %d) issued no descriptor", at, expected[at].slot);
        fail(text);
      }
      ++at;
    }
    const Expected& want = expected[frame];
    bool first_frame = frame == first;
    if (desc.slot != want.slot || desc.seq != seq ||
        (!first_frame && (static_cast<int64_t>(desc.start) != want.start || desc.slip != want.slip))) {
      std::snprintf(text, sizeof(text),
                    "frame %d: seq %u start %u slot %d slip %d, expected seq %u start %lld slot %d slip %d",
                    frame, desc.seq, desc.start, desc.slot, desc.slip, seq,
                    static_cast<long long>(want.start), want.slot, want.slip);
      fail(text);
    }
    if (!((spec.accept >> want.slot) & 1)) fail("descriptor for a slot that does not accept frames");
    if (spec.flip_frame >= 0 && frame > spec.flip_frame && (desc.flags & 1) == 0) {
      fail("frame after the polarity flip not marked inverted");
    }
    ++seq;
    at = static_cast<size_t>(frame) + 1;
  }

  // Trailing frames of refused slots up to the end
  while (first >= 0 && at < frames) {
    if (!((spec.accept >> expected[at].slot) & 1)) ++refused_expected;
    ++at;
  }

  // Lock within the attempt's span of n_conf intervals of the longer B, at
  // the latest on the last marker inside it, since a chain moves on to it
  int bound = spec.conf_count + 2;
  int longest = std::max(spec.valid & 1 ? spec.cw_len[0] : 0, spec.valid & 2 ? spec.cw_len[1] : 0);
  int64_t attempt_end = static_cast<int64_t>(spec.attempts) * spec.conf_count * (longest + kMarkerLen) - 1;
  for (size_t k = 0; k < frames; ++k) {
    if (stream.markers[k] <= attempt_end) bound = std::max(bound, static_cast<int>(k));
  }
  if (first < 0) {
    fail("no descriptor");
  } else if (first > bound) {
    char text[120];
    std::snprintf(text, sizeof(text), "first descriptor at frame %d, later than frame %d", first, bound);
    fail(text);
  }
  // Lock where the winner's chain has moved on to, so the first frame is led
  // by a predicted marker
  if (spec.lock_frame >= 0 && first >= 0) {
    const Descriptor& lock = result.descriptors.front();
    const int lead_flags = ftd::kFlagLeadPredicted | ftd::kFlagFirstAfterAcq;
    if (first != spec.lock_frame || (lock.flags & lead_flags) != lead_flags) {
      char text[160];
      std::snprintf(text, sizeof(text), "lock leads frame %d with flags 0x%02x, expected frame %d as predicted",
                    first, lock.flags, spec.lock_frame);
      fail(text);
    }
  }
  if (spec.max_locks > 0 && result.locks > spec.max_locks) {
    char text[120];
    std::snprintf(text, sizeof(text), "%d locks, expected at most %d", result.locks, spec.max_locks);
    fail(text);
  }
  if (result.refused < refused_expected) {
    char text[120];
    std::snprintf(text, sizeof(text), "%d frames refused, expected at least %d", result.refused,
                  refused_expected);
    fail(text);
  }
  std::printf("  %zu frames, %zu descriptors from frame %d, %d refused, %d locks\n", frames,
              result.descriptors.size(), first, result.refused, result.locks);
  return fail.count();
}

// A frame of an invalid slot sends the synchronizer back to acquisition at
// P + 64, so it locks again on the frames that follow
long check_invalid(const SlotCase& spec, const SlotStream& stream, const Result& result) {
  long failures = 0;
  auto fail = [&](const char* text) {
    ++failures;
    std::printf("  FAIL: %s\n", text);
  };
  if (result.assertion) fail("assertion failed");
  int invalid_frame = -1;
  for (size_t k = 0; k < spec.slots.size(); ++k) {
    if (!((spec.valid >> spec.slots[k]) & 1)) {
      invalid_frame = static_cast<int>(k);
      break;
    }
  }
  int64_t restart = stream.markers[invalid_frame] + kRestartAhead;
  bool before = false;
  bool after = false;
  for (const Descriptor& desc : result.descriptors) {
    if (!((spec.valid >> desc.slot) & 1)) fail("descriptor of an invalid slot");
    if (static_cast<int64_t>(desc.start) < stream.markers[invalid_frame]) before = true;
    if (static_cast<int64_t>(desc.start) > restart) after = true;
  }
  if (!before) fail("no frame accepted ahead of the invalid slot");
  if (!after) fail("no frame accepted after the new acquisition");
  if (result.refused < 1) fail("frame of the invalid slot not counted");
  if (result.locks < 2) fail("synchronizer did not lock again");
  std::printf("  %zu descriptors, %d refused, %d locks\n", result.descriptors.size(), result.refused,
              result.locks);
  return failures;
}

// The frame tracked while its slot was applied again is refused, and every
// other frame from the first descriptor on is issued with a slip in the
// window, slot 1 frames after the apply with the new length
long check_reapply(const SlotCase& spec, const SlotStream& stream, const Result& result) {
  Failures fail;
  if (result.assertion) fail("assertion failed");
  size_t frames = spec.slots.size();
  int first = -1;
  int next = 0;
  uint32_t seq = 0;
  for (const Descriptor& desc : result.descriptors) {
    int frame = -1;
    for (size_t k = 0; k < frames; ++k) {
      if (std::llabs(static_cast<int64_t>(desc.start) - (stream.markers[k] + kMarkerLen)) <= 2 * kHalf) {
        frame = static_cast<int>(k);
      }
    }
    char text[200];
    std::snprintf(text, sizeof(text), "descriptor seq %u start %u slot %d slip %d", desc.seq, desc.start,
                  desc.slot, desc.slip);
    if (frame < 0) {
      fail(std::string(text) + " matches no frame");
      continue;
    }
    if (first < 0) {
      first = frame;
      next = frame;
    }
    if (desc.slip < -kHalf || desc.slip > kHalf) fail(std::string(text) + ": slip outside the window");
    if (frame == spec.reapply_frame) fail(std::string(text) + ": frame tracked through the apply was accepted");
    if (desc.slot != spec.slots[frame] || desc.seq != seq) {
      fail(std::string(text) + ": expected slot " + std::to_string(spec.slots[frame]) + " seq " +
           std::to_string(seq));
    }
    if (desc.slip != 0 || desc.start != static_cast<uint32_t>(stream.markers[frame] + kMarkerLen)) {
      fail(std::string(text) + ": expected slip 0 and start " +
           std::to_string(stream.markers[frame] + kMarkerLen));
    }
    for (; next < frame; ++next) {
      if (next != spec.reapply_frame) fail("frame " + std::to_string(next) + " issued no descriptor");
    }
    next = frame + 1;
    ++seq;
  }
  if (first < 0 || first >= spec.reapply_frame) fail("no descriptor ahead of the apply");
  if (next < static_cast<int>(frames)) fail("frames after " + std::to_string(next - 1) + " issued no descriptor");
  if (result.refused != 1) fail(std::to_string(result.refused) + " refused, expected 1");
  if (result.locks != 1) fail(std::to_string(result.locks) + " locks, expected 1");
  std::printf("  %zu frames, %zu descriptors from frame %d, %d refused, %d locks\n", frames,
              result.descriptors.size(), first, result.refused, result.locks);
  return fail.count();
}

std::vector<SlotCase> make_slot_cases() {
  std::vector<SlotCase> cases;
  std::vector<int> alternate;
  for (int k = 0; k < 12; ++k) alternate.push_back(k % 2);

  // Tracking through switches, after an acquisition on frames of the slot
  // with the longer B, which no chain rule can disturb
  SlotCase base;
  base.slots = {1, 1, 1, 1, 1, 0, 1, 0, 0, 1, 0, 1, 1, 0};
  base.name = "slots_track_alternate";
  base.seed = 11;
  cases.push_back(base);

  SlotCase select = base;
  select.name = "slots_track_register_mode";
  select.stream_mode = false;
  select.seed = 12;
  cases.push_back(select);

  SlotCase slip = base;
  slip.name = "slots_slip_at_switch";
  slip.slips = {{4, 2}, {5, -3}, {7, 1}};
  slip.seed = 13;
  cases.push_back(slip);

  SlotCase flip = base;
  flip.name = "slots_flip_at_switch";
  flip.flip_frame = 5;
  flip.seed = 14;
  cases.push_back(flip);

  SlotCase late = base;
  late.name = "slots_late_predicted_at_switch";
  late.late_frame = 5;
  late.seed = 15;
  cases.push_back(late);

  SlotCase refused = base;
  refused.name = "slots_refused_slot";
  refused.accept = 2;
  refused.seed = 16;
  cases.push_back(refused);

  // Acquisition on alternating slots at every confirmation count
  for (int conf = 1; conf <= 4; ++conf) {
    SlotCase acquire;
    acquire.name = "slots_acquire_conf" + std::to_string(conf);
    acquire.slots = alternate;
    acquire.conf_count = conf;
    acquire.seed = 20 + conf;
    cases.push_back(acquire);
    SlotCase select_acquire = acquire;
    select_acquire.name += "_register_mode";
    select_acquire.stream_mode = false;
    select_acquire.seed = 30 + conf;
    cases.push_back(select_acquire);
  }

  // Random slots and a random start at every confirmation count
  ftd::Rng pick(45);
  for (int conf = 1; conf <= 4; ++conf) {
    for (int round = 0; round < 2; ++round) {
      SlotCase random;
      random.name = "slots_acquire_random_conf" + std::to_string(conf) + "_" + std::to_string(round);
      for (int k = 0; k < 12; ++k) random.slots.push_back(pick.bit());
      random.conf_count = conf;
      random.prefix = static_cast<int>(pick.next() % 1200);
      random.stream_mode = round == 0;
      random.max_locks = 1;
      random.seed = 50 + 2 * conf + static_cast<uint32_t>(round);
      cases.push_back(random);
    }
  }

  // Winner's next marker 6 past the attempt's end, after a frame of the
  // longer slot, so its window opens before the lock
  SlotCase window_at_end;
  window_at_end.name = "slots_acquire_window_at_end_conf2";
  window_at_end.slots = alternate;
  window_at_end.conf_count = 2;
  window_at_end.prefix = 405;
  window_at_end.max_locks = 1;
  window_at_end.seed = 44;
  cases.push_back(window_at_end);

  // A false candidate whose slot sample is the last symbol before a switch,
  // and one whose sample is the first symbol after it
  for (int side = 0; side < 2; ++side) {
    for (int conf = 1; conf <= 3; conf += 2) {
      SlotCase decoy;
      decoy.name = std::string("slots_decoy_sample_") + (side == 0 ? "before" : "after") + "_switch_conf" +
                   std::to_string(conf);
      decoy.slots = alternate;
      decoy.conf_count = conf;
      decoy.decoy_frame = 0;
      decoy.decoy_sample = side - 1;
      decoy.seed = 60 + 2 * conf + static_cast<uint32_t>(side);
      cases.push_back(decoy);
    }
  }

  // Slot 1 applied alone during an attempt whose candidates met its frames
  // while it was never applied. Those candidates stay dropped.
  for (int conf = 2; conf <= 3; ++conf) {
    SlotCase applied;
    applied.name = "slots_applied_during_acquisition_conf" + std::to_string(conf);
    applied.slots = {1, 0, 1, 0, 0, 0, 0, 0, 0, 0, 0, 0};
    applied.cw_len[0] = 1100;
    applied.cw_len[1] = 700;
    applied.accept = 1;
    applied.conf_count = conf;
    applied.apply_frame = 0;
    applied.seed = 70 + conf;
    cases.push_back(applied);
  }

  // The winner's next marker 5 offsets before the attempt's end. The chain
  // moves on at that marker, inside its window, so the lock is declared on
  // it as predicted.
  SlotCase late_move;
  late_move.name = "slots_chain_moves_inside_last_window_conf2";
  late_move.slots = {0, 0, 0, 1, 1, 1, 0, 1, 0, 1, 0, 0};
  late_move.conf_count = 2;
  late_move.prefix = 30;
  late_move.max_locks = 1;
  late_move.seed = 48;
  cases.push_back(late_move);

  // The strongest complete candidate, a weak first marker confirmed on the
  // full one a short codeword later, is pushed out of the eight by seven
  // strong marker copies later in the first interval. The marker after the
  // full one is weak, so no other chain passes it. The attempt ends with no
  // lock, and the next one locks.
  SlotCase pushed_out;
  pushed_out.name = "slots_pushed_out_winner_conf2";
  pushed_out.slots = {0, 1, 1, 0, 1, 0, 0, 1, 0, 1, 0, 0, 1, 1};
  pushed_out.cw_len[1] = 2000;
  pushed_out.conf_count = 2;
  pushed_out.prefix = 30;
  pushed_out.marker_scale = {{0, 15}, {2, 5}};
  pushed_out.copy_frame = 1;
  pushed_out.copy_count = 7;
  pushed_out.copy_first = 42;
  pushed_out.copy_step = 140;
  pushed_out.max_locks = 1;
  pushed_out.attempts = 2;
  pushed_out.seed = 49;
  cases.push_back(pushed_out);

  // Slot 1 alone valid, so the synchronizer runs on slot 1's lengths
  SlotCase only_high;
  only_high.name = "slots_only_slot1_valid";
  only_high.slots = std::vector<int>(10, 1);
  only_high.valid = 2;
  only_high.accept = 2;
  only_high.conf_count = 2;
  only_high.seed = 42;
  cases.push_back(only_high);

  // Frames of the shorter slot only while both slots are valid
  SlotCase short_only;
  short_only.name = "slots_short_stream_both_valid_conf2";
  short_only.slots = std::vector<int>(12, 0);
  short_only.conf_count = 2;
  short_only.seed = 43;
  cases.push_back(short_only);

  // Frames of the shorter slot only, with codewords of N = 1,784 and 7,136
  // at rate 1/3, so that the first interval holds four of its markers
  for (int conf = 1; conf <= 2; ++conf) {
    SlotCase own;
    own.name = "slots_short_stream_own_tables_conf" + std::to_string(conf);
    own.slots = std::vector<int>(14, 0);
    own.cw_len[0] = 5364;
    own.cw_len[1] = 21420;
    own.conf_count = conf;
    own.max_locks = 1;
    own.seed = 46 + conf;
    cases.push_back(own);
  }

  // Equal lengths in both slots, where the chains stay in step
  SlotCase equal;
  equal.name = "slots_acquire_equal_lengths_conf3";
  equal.slots = alternate;
  equal.cw_len[1] = equal.cw_len[0];
  equal.conf_count = 3;
  equal.seed = 41;
  cases.push_back(equal);

  // Slot 1 applied with a codeword 140 longer, and then 140 shorter, while
  // a slot 1 frame of the old code is tracked. The slot 1 frame after it is
  // sent in the new code.
  for (int sign = -1; sign <= 1; sign += 2) {
    SlotCase reapply;
    reapply.name = std::string("slots_apply_while_tracked_") + (sign > 0 ? "longer" : "shorter");
    reapply.slots = {0, 0, 0, 1, 0, 0, 1, 0, 0};
    reapply.accept = 1;
    reapply.reapply_frame = 3;
    reapply.reapply_cw_len = reapply.cw_len[1] + sign * 140;
    reapply.seed = 80 + static_cast<uint32_t>(sign + 1);
    cases.push_back(reapply);
  }

  // Slot 1 applied again, with its lengths unchanged, 24 symbols after the
  // marker of a slot 1 frame, before that marker is decided and before the
  // frame's slot sample. The frame is still refused, since its marker lies
  // before the apply. The model accepts it, so the case is checked against
  // the rule alone.
  SlotCase lead_apply;
  lead_apply.name = "slots_apply_inside_lead_window";
  lead_apply.slots = {0, 0, 0, 1, 0, 0, 1, 0, 0};
  lead_apply.accept = 1;
  lead_apply.reapply_frame = 3;
  lead_apply.reapply_cw_len = lead_apply.cw_len[1];
  lead_apply.reapply_after_marker = 24;
  lead_apply.against_model = false;
  lead_apply.seed = 83;
  cases.push_back(lead_apply);

  // Slot 1 applied alone with B lowered from 1,200 to 800 when the last
  // search interval has covered about 1,000 offsets, in a stream of slot 0
  // frames with B = 664. The interval ends at once, and the lock is declared
  // as predicted on the marker that the winner's chain has moved on to. The
  // last marker of the chain from frame 1 is weaker, so the chain from
  // frame 0 wins.
  for (int conf = 1; conf <= 2; ++conf) {
    SlotCase lower;
    lower.name = "slots_apply_lowers_b_max_past_end_conf" + std::to_string(conf);
    lower.slots = std::vector<int>(8, 0);
    lower.cw_len[0] = 600;
    lower.cw_len[1] = 1136;
    lower.conf_count = conf;
    lower.prefix = 30;
    lower.accept = 1;
    lower.marker_scale = {{conf, 16}};
    lower.reapply_at_symbol = (conf - 1) * 1200 + 1072;
    lower.reapply_cw_len = 736;
    lower.lock_frame = 2 * conf - 1;
    lower.max_locks = 1;
    lower.seed = 84 + static_cast<uint32_t>(conf);
    cases.push_back(lower);
  }

  // Slot 1, the longer B, disabled or applied shorter alone during an
  // attempt on slot 0 frames, after a search interval has passed the last
  // offset that the new B_max gives it. B0 is 664 and B1 1,200.
  SlotCase lower;
  lower.slots = std::vector<int>(12, 0);
  lower.cw_len[0] = 600;
  lower.cw_len[1] = 1136;
  lower.accept = 1;
  lower.prefix = 300;
  lower.max_locks = 1;

  SlotCase lower_disable = lower;
  lower_disable.name = "slots_disable_longer_past_end_conf1";
  lower_disable.reapply_at_symbol = 900 + kMarkerLen;
  lower_disable.reapply_cw_len = 0;
  lower_disable.seed = 90;
  cases.push_back(lower_disable);

  // n_conf 3, applied 100 offsets past the new last offset of the first
  // interval, which is not the attempt's last
  SlotCase lower_first = lower;
  lower_first.name = "slots_shorten_longer_past_first_interval_conf3";
  lower_first.conf_count = 3;
  lower_first.reapply_at_symbol = 900 + kMarkerLen;
  lower_first.reapply_cw_len = 736;
  lower_first.seed = 91;
  cases.push_back(lower_first);

  // n_conf 2, applied 500 offsets into the second interval, which then ends
  // at its own offset 799 (1,999), not at j0 + 2*B_max - 1 = 1,599 of the
  // new B_max. The slot 0 marker at 1,728 lies between the two.
  SlotCase lower_inside = lower;
  lower_inside.name = "slots_shorten_longer_inside_second_conf2";
  lower_inside.conf_count = 2;
  lower_inside.prefix = 400;
  lower_inside.reapply_at_symbol = 1200 + 500 + kMarkerLen;
  lower_inside.reapply_cw_len = 736;
  lower_inside.seed = 93;
  cases.push_back(lower_inside);
  return cases;
}

}  // namespace

int run_slot_cases() {
  int run = 0;
  int failed = 0;
  int expected_failures = 0;
  std::vector<SlotCase> cases = make_slot_cases();

  // A frame of an invalid slot in the middle of slot 0 traffic
  SlotCase invalid;
  invalid.name = "slots_invalid_slot";
  invalid.slots = {0, 0, 0, 0, 0, 1, 0, 0, 0, 0, 0, 0, 0};
  invalid.valid = 1;
  invalid.accept = 1;
  invalid.against_model = false;
  invalid.seed = 17;

  // The same stream against the model. The attempt after the invalid frame
  // lies inside that frame's codeword, so every candidate, the strongest
  // one included, is dropped at its slot sample and the attempt ends with
  // no lock.
  SlotCase invalid_model = invalid;
  invalid_model.name = "slots_invalid_slot_against_model";
  invalid_model.against_model = true;

  int track_thresh = kMarkerLen * kAmplitude / 2;
  for (size_t number = 0; number < cases.size() + 2; ++number) {
    const SlotCase& spec = number < cases.size() ? cases[number]
                           : number == cases.size() ? invalid
                                                    : invalid_model;
    std::printf("case %s (LANES=%d)\n", spec.name.c_str(), kLanes);
    ftd::Rng rng(spec.seed);
    SlotStream stream = build(spec, rng);
    Result result = simulate(spec, stream, track_thresh);
    long failures = number >= cases.size()   ? check_invalid(spec, stream, result)
                    : spec.reapply_frame >= 0 ? check_reapply(spec, stream, result)
                                              : check(spec, stream, result, track_thresh);
    if (spec.against_model) failures += compare_model(result, run_model(spec, stream, track_thresh));
    ++run;
    if (failures == 0 && spec.expect_fail) {
      std::printf("  XPASS %s: passes, take it off the expected failures\n", spec.name.c_str());
    } else if (failures == 0) {
      std::printf("  PASS %s\n", spec.name.c_str());
    } else if (spec.expect_fail) {
      std::printf("  XFAIL %s: listed as an expected failure\n", spec.name.c_str());
      ++expected_failures;
    } else {
      std::printf("  FAIL %s\n", spec.name.c_str());
      ++failed;
    }
  }
  std::printf("sync slots LANES=%d: %d passed, %d failed, %d expected failures\n", kLanes,
              run - failed - expected_failures, failed, expected_failures);
  return failed == 0 ? 0 : 1;
}
