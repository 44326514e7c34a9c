// Directed cases of the top-level harness

#include "ftd_directed.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <vector>

namespace ftd {

namespace {

const char* const kCaseNames[kDirectedCases] = {"none",         "heldseq",  "trackedapply", "applyflush",
                                                "selecttoggle", "slotedge", "acqapply",     "leadapply",
                                                "acqapplylower"};

constexpr uint64_t kWaitLimit = 4000000;
constexpr uint64_t kDrainLimit = 100000;
constexpr int kTrackHalf = 16;
constexpr int kPiWords = 1115;

// The apply falls this many symbols after the slot sample of the tracked frame
constexpr uint64_t kSampleMargin = 64;

// Sent frames planned after the quiesce of slot 1: the tracked frame in the
// old code, and a later frame of slot 1 in the new code
constexpr int kOldFrame = 2;
constexpr int kNewFrame = 6;
constexpr int kPlannedFrames = 10;

// Sent frame in the old code when the apply falls in the first acquisition
constexpr int kAcquiredOld = 1;

// Symbols between a SELECT toggle and the toggle back
constexpr uint64_t kToggleSpan = 24;

uint64_t records_left(Bench& bench) { return bench.counts().frame_records + bench.counts().drop_records; }

void run_accepted(Bench& bench, uint32_t target) {
  const uint64_t limit = 400ull * bench.model().sync().params().frame_len * (target + 4) + kWaitLimit;
  bench.run_until([&] { return bench.model().sync().next_seq() >= target; }, limit,
                  std::to_string(target) + " accepted frames");
}

// Run to a point with no synchronizer decision within its lag
void run_to_settled(Bench& bench) {
  const uint64_t lanes = static_cast<uint64_t>(build_config(bench.options().build).lanes);
  const SyncModel& sync = bench.model().sync();
  bench.run_until(
      [&] {
        const uint64_t next = sync.next_decision();
        return bench.cycle() > bench.last_decision_cycle() + kLagSyncDecision + 8 &&
               (next == UINT64_MAX || next > sync.symbols() + 64 * lanes);
      },
      400ull * sync.params().frame_len + kWaitLimit, "a point away from every synchronizer decision");
}

bool wait_slot_quiesced(Bench& bench, int slot) {
  const uint64_t start = bench.cycle();
  while (!bench.aborted()) {
    if (bench.read(reg::kSlotStatus) & slotreg::quiesced(slot)) return true;
    if (bench.cycle() - start > kWaitLimit) {
      bench.error("SLOT_STATUS.QUIESCED" + std::to_string(slot) + " not reached within " +
                  std::to_string(kWaitLimit) + " cycles");
      return false;
    }
    bench.run(256);
  }
  return false;
}

int apply_error(Bench& bench) {
  return static_cast<int>((bench.read(reg::kStatus) >> reg::kStatusApplyErrShift) & 0xf);
}

// Model frame, accepted or refused, whose leading marker is at a stream position
const SyncFrame* frame_led_at(Bench& bench, uint64_t marker) {
  for (const SyncFrame& frame : bench.model().sync().frames())
    if (bench.stream_position(frame.lead) == marker) return &frame;
  return nullptr;
}

// Same code on another N and table
bool other_length(Bench& bench, const Profile& base, int change, uint64_t salt, Profile& changed) {
  changed = base;
  changed.n = base.n + change;
  changed.name = "n" + std::to_string(changed.n) + "_" + base.name;
  changed.perm = "random";
  changed.perm_seed = base.perm_seed + salt;
  const std::string problem = check_profile(changed);
  if (!problem.empty()) {
    bench.error("profile " + changed.name + ": " + problem);
    return false;
  }
  return true;
}

// OUT_SEQ and STAT_FRAMES with the egress held from the start, then OUT_SEQ
// across the last word of record 0
void held_out_seq(Bench& bench, uint64_t hold) {
  if (records_left(bench) != 0 || bench.record_offered_cycle() != 0) {
    bench.error("a record was offered before the egress was held");
    return;
  }
  bench.set_egress(kEgressStall);
  bench.note("egress held from the start of traffic");

  // Wait for record 0 to be offered
  bench.run_until([&] { return bench.record_offered_cycle() != 0; }, kWaitLimit, "the first record to be offered");
  if (bench.aborted()) return;
  const uint64_t offered = bench.record_offered_cycle();

  // Read both registers while the first word waits
  uint64_t reads = 0;
  uint64_t wrong = 0;
  while (!bench.aborted() && bench.cycle() < offered + hold) {
    const uint32_t out_seq = bench.read(reg::kOutSeq);
    const uint64_t taken = bench.read_taken_cycle();
    const uint32_t frames = bench.read(reg::kStatFrames);
    ++reads;
    if ((out_seq != 0 || frames != 0) && wrong++ == 0) {
      char text[200];
      std::snprintf(text, sizeof(text),
                    "OUT_SEQ read %u and STAT_FRAMES %u from cycle %llu, while the first word of record 0 waits "
                    "since cycle %llu, expected 0 and 0",
                    out_seq, frames, static_cast<unsigned long long>(taken), static_cast<unsigned long long>(offered));
      bench.error(text);
    }
  }
  if (bench.partial_words() != 0 || records_left(bench) != 0) bench.error("a word was taken with the egress held");
  if (bench.read(reg::kNextSeq) == 0) bench.error("NEXT_SEQ reads 0 while record 0 waits");
  bench.note(std::to_string(reads) + " reads of OUT_SEQ and STAT_FRAMES while record 0 waited, " +
             std::to_string(wrong) + " of them not 0");

  // Release the egress and note the cycle of record 0's last word, which the
  // bench handles in the cycle before the hook sees the count
  uint64_t last_word = 0;
  bench.set_cycle_hook([&](uint64_t cycle) {
    if (last_word == 0 && records_left(bench) != 0) last_word = cycle - 1;
  });
  bench.set_egress(kEgressReady);
  struct Read {
    uint64_t seen;
    uint32_t value;
  };
  std::vector<Read> trace;
  const uint64_t limit = bench.cycle() + kWaitLimit;
  while (!bench.aborted() && (last_word == 0 || bench.cycle() <= last_word + 2 * kLagPortEvent)) {
    const uint32_t value = bench.read(reg::kOutSeq);
    trace.push_back({bench.read_taken_cycle() + 1, value});
    if (bench.cycle() > limit) {
      bench.error("record 0 did not leave after the egress was released");
      break;
    }
  }
  bench.set_cycle_hook(Bench::CycleHook());

  // Check each read against the cycle it shows
  uint64_t before = 0;
  uint64_t after = 0;
  for (const Read& read : trace) {
    char text[200];
    if (read.seen <= last_word) {
      ++before;
      if (read.value == 0) continue;
      std::snprintf(text, sizeof(text), "OUT_SEQ read %u for cycle %llu, before the last word of record 0 (cycle %llu)",
                    read.value, static_cast<unsigned long long>(read.seen), static_cast<unsigned long long>(last_word));
      bench.error(text);
    } else if (read.seen >= last_word + kLagPortEvent) {
      ++after;
      if (read.value != 0) continue;
      std::snprintf(text, sizeof(text), "OUT_SEQ read 0 for cycle %llu, past the lag bound of record 0 (cycle %llu)",
                    static_cast<unsigned long long>(read.seen),
                    static_cast<unsigned long long>(last_word + kLagPortEvent));
      bench.error(text);
    }
  }
  if (after == 0) bench.error("no OUT_SEQ read past the lag bound of record 0");
  bench.note("record 0 left with its last word in cycle " + std::to_string(last_word) + ", OUT_SEQ read " +
             std::to_string(before) + " times up to it and " + std::to_string(after) + " times past its lag bound");
}

// Apply of slot 1 in a new code while the synchronizer tracks a slot 1 frame
// in the old one, with QUIESCE1 cleared right after the apply
void apply_while_tracked(Bench& bench, const SlotOptions& slots, const Profile& slot0, const Profile& slot1,
                         int change, uint32_t target) {
  const SyncModel& sync = bench.model().sync();
  const uint64_t marker_len = static_cast<uint64_t>(sync.params().marker_len);
  uint32_t base[2];
  slot_bases(slots, slot0, slot1, base);
  Profile changed;
  if (!other_length(bench, slot1, change, 7, changed)) return;
  const std::vector<uint16_t> changed_pi = make_perm(changed);
  const uint32_t free_base = std::max(base[0] + slotreg::region_words(slot0.n), base[1] + slotreg::region_words(slot1.n));
  if (free_base + slotreg::region_words(changed.n) > kPiWords) {
    bench.error("no free region for N " + std::to_string(changed.n));
    return;
  }
  run_accepted(bench, target);
  if (bench.aborted()) return;

  // Quiesce slot 1 and give it the new code in a free region
  bench.set_slot_quiesce(1, true);
  if (!wait_slot_quiesced(bench, 1)) return;
  bench.write_slot_profile(1, changed, free_base, true, false);
  bench.load_slot_table(1, changed_pi);
  bench.note("slot 1 quiesced and loaded with " + changed.name + " at word " + std::to_string(free_base) + " (B " +
             std::to_string(changed.frame_len()) + " against " + std::to_string(slot1.frame_len()) + ")");

  // Plan two slot 0 frames, slot 1 in the old code, then slot 0 with one
  // frame of slot 1 in the new code
  const int first = bench.frames_sent();
  std::vector<int> plan(static_cast<size_t>(first + 4 * kPlannedFrames), 0);
  plan[first + kOldFrame] = 1;
  plan[first + kNewFrame] = 1;
  bench.set_slot_plan(plan, false);
  const uint64_t old_marker = bench.sent_marker_position(first + kOldFrame);
  const uint64_t old_trail = bench.sent_marker_position(first + kOldFrame + 1);
  bench.set_transmit_slot(1, changed, changed_pi);

  // Run past the slot sample of the old-code frame
  const uint64_t sample = old_marker + marker_len + kTrackHalf;
  bench.run_until([&] { return bench.transmit_position() >= sample + kSampleMargin; }, kWaitLimit,
                  "the slot sample of the slot 1 frame");
  if (bench.aborted()) return;
  const bool tracked = sync.state() == kSyncLocked && !sync.markers().empty() &&
                       bench.stream_position(sync.markers().back().offset) == old_marker;
  if (!tracked) {
    bench.error("the synchronizer is not tracking the slot 1 frame at stream position " + std::to_string(old_marker));
    return;
  }
  const uint64_t refused = sync.refused();

  // Apply slot 1 with QUIESCE at 0, then clear QUIESCE1 at once
  const int resp = bench.write(reg::kCtrl, reg::kCtrlApply | reg::kCtrlApplySlot);
  const uint64_t applied_at = bench.transmit_position();
  bench.set_slot_quiesce(1, false);
  const uint64_t cleared_at = bench.transmit_position();
  if (resp != reg::kRespOkay) bench.error("apply of slot 1 with its frame tracked answered " + std::to_string(resp));
  const int code = apply_error(bench);
  if (code != 0) bench.error("APPLY_ERR " + std::to_string(code) + " after the apply of slot 1");
  if (cleared_at + kTrackHalf >= old_trail)
    bench.error("QUIESCE1 cleared at stream position " + std::to_string(cleared_at) +
                ", inside the trailing window of the slot 1 frame");
  bench.note("slot 1 applied at stream position " + std::to_string(applied_at) + " and QUIESCE1 cleared at " +
             std::to_string(cleared_at) + ", with its old-code frame sampled at " + std::to_string(sample) +
             " and its trailing marker at " + std::to_string(old_trail));

  // Run past the planned frames
  const uint64_t end = bench.sent_marker_position(first + kPlannedFrames);
  bench.run_until([&] { return bench.transmit_position() >= end; }, kWaitLimit, "the planned frames");
  run_to_settled(bench);
  if (bench.aborted()) return;

  // Check the old-code frame refused and counted
  const SyncFrame* old_frame = frame_led_at(bench, old_marker);
  if (old_frame == nullptr || !old_frame->refused || old_frame->accepted)
    bench.error("the model did not refuse the slot 1 frame tracked across the apply");
  if (sync.refused() != refused + 1)
    bench.error("the model refused " + std::to_string(sync.refused() - refused) + " frames, expected 1");
  const uint32_t stat_refused = bench.read(reg::kStatRefused);
  if (stat_refused != static_cast<uint32_t>(sync.refused()))
    bench.error("STAT_REFUSED " + std::to_string(stat_refused) + ", expected " + std::to_string(sync.refused()));

  // Check that every other planned frame was accepted, and every slip in the window
  for (int number = first; number < first + kPlannedFrames - 1; ++number) {
    if (number == first + kOldFrame) continue;
    const SyncFrame* frame = frame_led_at(bench, bench.sent_marker_position(number));
    if (frame == nullptr || !frame->accepted)
      bench.error("sent frame " + std::to_string(number) + " of slot " + std::to_string(bench.sent_slot(number)) +
                  " was not accepted");
  }
  for (const SyncFrame& frame : sync.frames())
    if (frame.accepted && std::abs(frame.slip) > kTrackHalf)
      bench.error("the model accepted a frame with slip " + std::to_string(frame.slip));
  bench.note("slot 1 frame at " + std::to_string(old_marker) + " refused, STAT_REFUSED " +
             std::to_string(stat_refused) + ", the other " + std::to_string(kPlannedFrames - 2) +
             " planned frames accepted");
}

// Slot 1 quiesced and given the same code on another N in a free region
bool load_other_code(Bench& bench, const SlotOptions& slots, const Profile& slot0, const Profile& slot1, int change,
                     Profile& changed, std::vector<uint16_t>& changed_pi) {
  uint32_t base[2];
  slot_bases(slots, slot0, slot1, base);
  if (!other_length(bench, slot1, change, 7, changed)) return false;
  changed_pi = make_perm(changed);
  const uint32_t free_base = std::max(base[0] + slotreg::region_words(slot0.n), base[1] + slotreg::region_words(slot1.n));
  if (free_base + slotreg::region_words(changed.n) > kPiWords) {
    bench.error("no free region for N " + std::to_string(changed.n));
    return false;
  }
  bench.set_slot_quiesce(1, true);
  if (!wait_slot_quiesced(bench, 1)) return false;
  bench.write_slot_profile(1, changed, free_base, true, false);
  bench.load_slot_table(1, changed_pi);
  bench.note("slot 1 quiesced and loaded with " + changed.name + " at word " + std::to_string(free_base) + " (B " +
             std::to_string(changed.frame_len()) + " against " + std::to_string(slot1.frame_len()) + ")");
  return !bench.aborted();
}

// Apply slot 1 with QUIESCE at 0 and clear QUIESCE1 at once, as the one-slot
// procedure does
uint64_t apply_slot1_and_release(Bench& bench) {
  const int resp = bench.write(reg::kCtrl, reg::kCtrlApply | reg::kCtrlApplySlot);
  const uint64_t applied_at = bench.transmit_position();
  bench.set_slot_quiesce(1, false);
  if (resp != reg::kRespOkay) bench.error("apply of slot 1 answered " + std::to_string(resp));
  const int code = apply_error(bench);
  if (code != 0) bench.error("APPLY_ERR " + std::to_string(code) + " after the apply of slot 1");
  return applied_at;
}

// Stream position of a record's leading marker, from the time of its last
// symbol. In a two-lane build it may lie one symbol early.
bool record_lead(Bench& bench, const Record& seen, uint64_t& lead) {
  const SyncModel& sync = bench.model().sync();
  const uint64_t marker_len = static_cast<uint64_t>(sync.params().marker_len);
  uint64_t low = 0;
  uint64_t high = sync.symbols();
  while (low < high) {
    const uint64_t middle = low + (high - low) / 2;
    if (sync.time_at(middle) < seen.time)
      low = middle + 1;
    else
      high = middle;
  }
  if (low >= sync.symbols() || sync.time_at(low) != seen.time || low + 1 < marker_len) return false;
  lead = bench.stream_position(low + 1 - marker_len);
  return true;
}

// Check each frame record against the frame sent at its slot sample, whose
// slot and N it must carry, and the slip field against the tracking window
class SentCodeCheck {
 public:
  explicit SentCodeCheck(Bench& bench) : bench_(bench), next_(bench.record_hook()) {
    bench_.set_record_hook(
        [this](const Record& seen, const SyncFrame* frame, const SentFrame* sent) { record(seen, frame, sent); });
  }
  ~SentCodeCheck() { bench_.set_record_hook(next_); }
  uint64_t records() const { return records_; }
  uint64_t wrong() const { return wrong_; }

 private:
  void record(const Record& seen, const SyncFrame* frame, const SentFrame* sent) {
    if (next_) next_(seen, frame, sent);
    if (seen.type != kRecordFrame) return;
    ++records_;
    const uint64_t marker_len = static_cast<uint64_t>(bench_.model().sync().params().marker_len);
    char text[300];
    uint64_t lead = 0;
    const SentFrame* holder = nullptr;
    if (record_lead(bench_, seen, lead)) holder = bench_.sent_frame_at(lead + marker_len + kTrackHalf);
    if (holder == nullptr) {
      bench_.error("frame record " + std::to_string(seen.seq) + ": no sent frame at its slot sample");
      return;
    }
    const int sent_n = bench_.sent_n(*holder);
    std::snprintf(text, sizeof(text),
                  "record %u: slot %d, N %d, flags 0x%02x, slip %d, crc %d, lead at %llu; sent frame %d of slot %d "
                  "with N %d, marker at %llu",
                  seen.seq, seen.slot, seen.count, seen.flags, seen.slip, seen.crc, static_cast<unsigned long long>(lead),
                  holder->number, holder->slot, sent_n, static_cast<unsigned long long>(holder->marker_pos));
    bench_.note(text);
    if (seen.count != sent_n || seen.slot != holder->slot) {
      ++wrong_;
      std::snprintf(text, sizeof(text),
                    "frame record %u decoded as slot %d with N %d, but sent frame %d at its slot sample is slot %d "
                    "with N %d",
                    seen.seq, seen.slot, seen.count, holder->number, holder->slot, sent_n);
      bench_.error(text);
    }
    if (std::abs(seen.slip) > kTrackHalf)
      bench_.error("frame record " + std::to_string(seen.seq) + " has slip " + std::to_string(seen.slip));
  }

  Bench& bench_;
  Bench::RecordHook next_;
  uint64_t records_ = 0;
  uint64_t wrong_ = 0;
};

// Let every frame accepted so far leave, and check what the model decided
// around the old-code frame and STAT_REFUSED. The input keeps running,
// because the last symbols received stay in the delay line until later beats
// or a flush push them into the ring.
void finish_apply(Bench& bench, SentCodeCheck& check, uint64_t old_marker) {
  const SyncModel& sync = bench.model().sync();
  run_to_settled(bench);
  const uint32_t accepted = sync.next_seq();
  bench.run_until([&] { return bench.expected_seq() >= accepted; }, kDrainLimit, "every accepted frame to leave");
  if (bench.aborted()) return;

  // List the model's frames from the old-code frame on
  for (const SyncFrame& frame : sync.frames()) {
    const uint64_t lead = bench.stream_position(frame.lead);
    if (lead + static_cast<uint64_t>(sync.params().frame_len) < old_marker) continue;
    char text[200];
    std::snprintf(text, sizeof(text), "model frame led at %llu: slot %d, %s, slip %d, flags 0x%02x, trail at %llu",
                  static_cast<unsigned long long>(lead), frame.slot,
                  frame.accepted ? ("sequence " + std::to_string(frame.seq)).c_str()
                                 : (frame.refused ? "refused" : "discarded"),
                  frame.slip, frame.flags, static_cast<unsigned long long>(bench.stream_position(frame.trail)));
    bench.note(text);
    if (frame.accepted && std::abs(frame.slip) > kTrackHalf)
      bench.error("the model accepted a frame with slip " + std::to_string(frame.slip));
  }

  const uint32_t stat_refused = bench.read(reg::kStatRefused);
  if (stat_refused != static_cast<uint32_t>(sync.refused()))
    bench.error("STAT_REFUSED " + std::to_string(stat_refused) + ", expected " + std::to_string(sync.refused()));
  bench.note("STAT_REFUSED " + std::to_string(stat_refused) + " (model " + std::to_string(sync.refused()) + "), " +
             std::to_string(check.records()) + " frame records, " + std::to_string(check.wrong()) +
             " of them decoded with another code than the one sent");
}

// Apply of slot 1 in a new code while the synchronizer acquires. The first
// frames are slot 0 and then slot 1 in the old code, and the apply falls
// apply_at symbols after that frame's marker, before the attempt ends.
void apply_while_acquiring(Bench& bench, const DirectedOptions& options, const SlotOptions& slots,
                           const Profile& slot0, const Profile& slot1) {
  const SyncModel& sync = bench.model().sync();
  const int marker_len = sync.params().marker_len;
  SentCodeCheck check(bench);

  // Hold the input while slot 1 is quiesced and loaded
  bench.set_ingress(false);
  Profile changed;
  std::vector<uint16_t> changed_pi;
  if (!load_other_code(bench, slots, slot0, slot1, options.change, changed, changed_pi)) return;

  // Plan slot 0, slot 1 in the old code, then slot 0 with one frame of slot 1 in the new code
  if (bench.frames_sent() > kAcquiredOld) {
    bench.error("sent frame " + std::to_string(kAcquiredOld) + " was generated before its slot was planned");
    return;
  }
  std::vector<int> plan(static_cast<size_t>(4 * kPlannedFrames), 0);
  plan[kAcquiredOld] = 1;
  plan[kNewFrame] = 1;
  bench.set_slot_plan(plan, false);
  const uint64_t old_marker = bench.sent_marker_position(kAcquiredOld);
  bench.set_transmit_slot(1, changed, changed_pi);
  bench.set_ingress(true);

  // Apply while the attempt runs
  const int apply_at = options.apply_at >= 0 ? options.apply_at : marker_len + kTrackHalf + 4;
  bench.run_until([&] { return bench.transmit_position() >= old_marker + static_cast<uint64_t>(apply_at); },
                  kWaitLimit, "the apply point");
  if (bench.aborted()) return;
  if (sync.state() != kSyncAcquiring) {
    bench.error("the synchronizer is not acquiring at the apply point");
    return;
  }
  const uint64_t locks = sync.locks();
  const uint64_t applied_at = apply_slot1_and_release(bench);
  bench.note("slot 1 applied at stream position " + std::to_string(applied_at) + " while acquiring, " +
             std::to_string(applied_at - old_marker) + " symbols after the marker of the old-code frame at " +
             std::to_string(old_marker) + " (slot sample at " +
             std::to_string(old_marker + static_cast<uint64_t>(marker_len + kTrackHalf)) + ")");
  if (sync.locks() != locks) bench.error("the model locked before the apply was taken");

  // Run past the planned frames and report the lock
  const uint64_t end = bench.sent_marker_position(kPlannedFrames);
  bench.run_until([&] { return bench.transmit_position() >= end; }, kWaitLimit, "the planned frames");
  if (bench.aborted()) return;
  for (const AcqAttempt& attempt : sync.attempts())
    if (attempt.locked)
      bench.note("model lock: attempt from " + std::to_string(bench.stream_position(attempt.j0)) + " to " +
                 std::to_string(bench.stream_position(attempt.end)) + ", winner " +
                 std::to_string(bench.stream_position(attempt.winner)) + " at marker " +
                 std::to_string(bench.stream_position(attempt.winner_last)) + ", |acc| " +
                 std::to_string(std::abs(attempt.acc)));
  finish_apply(bench, check, old_marker);
}

// Apply of slot 1 alone in a shorter code while the synchronizer acquires on
// slot 0 frames, at a stream position where the search interval in progress
// has covered more offsets than the new B_max. The interval must end at once.
void apply_lowering_while_acquiring(Bench& bench, const DirectedOptions& options, const SlotOptions& slots,
                                    const Profile& slot0, const Profile& slot1) {
  const SyncModel& sync = bench.model().sync();
  const uint64_t conf = static_cast<uint64_t>(sync.params().conf_count);
  const int old_longest = sync.params().frame_len;
  if (options.apply_at < 0) {
    bench.error("acqapplylower needs the stream position of the apply (--apply-at)");
    return;
  }

  // Hold the input while slot 1 is quiesced and loaded
  bench.set_ingress(false);
  Profile changed;
  std::vector<uint16_t> changed_pi;
  if (!load_other_code(bench, slots, slot0, slot1, options.change, changed, changed_pi)) return;
  if (changed.frame_len() >= old_longest || changed.frame_len() <= slot0.frame_len()) {
    bench.error("slot 1's new B " + std::to_string(changed.frame_len()) + " does not lower B_max from " +
                std::to_string(old_longest) + " and stay above B0 " + std::to_string(slot0.frame_len()));
    return;
  }
  bench.set_ingress(true);

  // Apply once the stream has reached the given position
  const uint64_t apply_at = static_cast<uint64_t>(options.apply_at);
  bench.run_until([&] { return bench.transmit_position() >= apply_at; }, kWaitLimit, "the apply point");
  if (bench.aborted()) return;
  if (sync.state() != kSyncAcquiring || sync.locks() != 0) {
    bench.error("the synchronizer is not in its first acquisition attempt at the apply point");
    return;
  }
  const size_t attempts = sync.attempts().size();
  const uint64_t applied_at = apply_slot1_and_release(bench);
  bench.note("slot 1 applied at stream position " + std::to_string(applied_at) + " while acquiring, B_max " +
             std::to_string(old_longest) + " lowered to " + std::to_string(sync.params().frame_len));

  // Run until the model decides the attempt
  bench.run_until([&] { return sync.attempts().size() > attempts; }, kWaitLimit, "the end of the attempt");
  if (bench.aborted()) return;
  const AcqAttempt& attempt = sync.attempts()[attempts];
  const uint64_t first_len = static_cast<uint64_t>(attempt.first_len);
  const uint64_t last_start = attempt.j0 + (conf - 1) * first_len;
  const uint64_t covered = attempt.end + 1 - last_start;
  bench.note("model attempt from " + std::to_string(bench.stream_position(attempt.j0)) + " to " +
             std::to_string(bench.stream_position(attempt.end)) + ", " + std::to_string(covered) +
             " offsets of its last search interval against a new B_max of " + std::to_string(changed.frame_len()) +
             ", winner " + std::to_string(bench.stream_position(attempt.winner)) + " at marker " +
             std::to_string(bench.stream_position(attempt.winner_last)) + ", |acc| " +
             std::to_string(std::abs(attempt.acc)));

  // Check the geometry that the case depends on
  if (attempt.end + 1 >= attempt.j0 + conf * first_len || covered <= static_cast<uint64_t>(changed.frame_len()))
    bench.error("the apply did not fall in the last search interval after its new end");
  if (!attempt.locked) {
    bench.error("the model did not lock at the end of the attempt");
    return;
  }
  const MarkerEvent* lock = nullptr;
  for (const MarkerEvent& marker : sync.markers())
    if (marker.kind == kMarkerAcquired) lock = &marker;
  const uint64_t lock_at = lock != nullptr ? bench.stream_position(lock->offset) : 0;
  const SentFrame* sent = bench.sent_frame_at(lock_at);
  if (lock == nullptr || !lock->moved_on || sent == nullptr || sent->marker_pos != lock_at)
    bench.error("the model did not lock at a sent marker that the winner's chain moved on to");
  else
    bench.note("model lock at the marker of sent frame " + std::to_string(sent->number) + " (" +
               std::to_string(lock_at) + "), predicted");
}

// Apply of slot 1 in a new code between the marker of a tracked slot 1 frame
// in the old code and that frame's slot sample
void apply_before_sample(Bench& bench, const DirectedOptions& options, const SlotOptions& slots,
                         const Profile& slot0, const Profile& slot1, uint32_t target) {
  const SyncModel& sync = bench.model().sync();
  const int marker_len = sync.params().marker_len;
  SentCodeCheck check(bench);
  run_accepted(bench, target);
  if (bench.aborted()) return;
  Profile changed;
  std::vector<uint16_t> changed_pi;
  if (!load_other_code(bench, slots, slot0, slot1, options.change, changed, changed_pi)) return;

  // Plan two slot 0 frames, slot 1 in the old code, then slot 0 with one
  // frame of slot 1 in the new code
  const int first = bench.frames_sent();
  std::vector<int> plan(static_cast<size_t>(first + 4 * kPlannedFrames), 0);
  plan[first + kOldFrame] = 1;
  plan[first + kNewFrame] = 1;
  bench.set_slot_plan(plan, false);
  if (options.lead_slip != 0) bench.add_slip(first + kOldFrame - 1, options.lead_slip);
  const uint64_t old_marker = bench.sent_marker_position(first + kOldFrame);
  bench.set_transmit_slot(1, changed, changed_pi);

  // Apply after the marker and before its slot sample
  const int apply_at = options.apply_at >= 0 ? options.apply_at : kTrackHalf;
  bench.run_until([&] { return bench.transmit_position() >= old_marker + static_cast<uint64_t>(apply_at); },
                  kWaitLimit, "the apply point");
  if (bench.aborted()) return;
  if (sync.state() != kSyncLocked) {
    bench.error("the synchronizer is not locked at the apply point");
    return;
  }
  const bool early = sync.markers().empty() || bench.stream_position(sync.markers().back().offset) != old_marker;
  const size_t markers_before = early ? sync.markers().size() : sync.markers().size() - 1;
  const uint64_t applied_at = apply_slot1_and_release(bench);
  const bool decided = sync.markers().size() > markers_before;
  const uint64_t sample = old_marker + static_cast<uint64_t>(marker_len + kTrackHalf);
  bench.note("slot 1 applied at stream position " + std::to_string(applied_at) + ", " +
             std::to_string(applied_at - old_marker) + " symbols after the marker of the old-code frame at " +
             std::to_string(old_marker) + ", whose slot sample is at " + std::to_string(sample) +
             (decided ? ", with that marker decided" : ", before that marker was decided"));
  if (applied_at > sample) bench.error("the apply was taken after the slot sample");

  const uint64_t end = bench.sent_marker_position(first + kPlannedFrames);
  bench.run_until([&] { return bench.transmit_position() >= end; }, kWaitLimit, "the planned frames");
  if (bench.aborted()) return;
  finish_apply(bench, check, old_marker);
}

// Apply written with QUIESCE and FLUSH while quiesced, with beats taken since
// the last apply, then frames of the new code
void apply_with_flush(Bench& bench, const Profile& profile, int change, uint32_t target) {
  run_accepted(bench, target);
  bench.quiesce_between_frames();
  bench.wait_quiesced(kWaitLimit);
  if (bench.aborted()) return;
  if (!bench.model().sync().flush_armed()) {
    bench.error("no beat taken since the last apply, so the write starts no flush");
    return;
  }

  // Load a code of another N while quiesced
  Profile second;
  if (!other_length(bench, profile, change, 5, second)) return;
  const std::vector<uint16_t> second_pi = make_perm(second);
  bench.set_transmit_profile(second, second_pi, true);
  bench.write_profile(second);
  bench.load_table(second_pi);

  // Apply and flush with one write
  const uint64_t flushes = bench.flushes();
  const int resp = bench.write(reg::kCtrl, reg::kCtrlQuiesce | reg::kCtrlApply | reg::kCtrlFlush);
  if (resp != reg::kRespOkay) bench.error("CTRL with QUIESCE, APPLY and FLUSH answered " + std::to_string(resp));
  const int code = apply_error(bench);
  if (code != 0) bench.error("APPLY_ERR " + std::to_string(code) + " after the apply with a flush");
  if (bench.flushes() == flushes && !bench.flush_expected()) bench.error("the write started no flush");
  bench.note("apply with a flush taken in cycle " + std::to_string(bench.write_taken_cycle()) + ", FLUSHING from " +
             std::to_string(bench.flush_start_cycle()) + " to " + std::to_string(bench.flush_end_cycle()));
  bench.run_until([&] { return bench.flushes() > flushes && !bench.flushing_now(); }, kWaitLimit, "the flush to end");
  bench.wait_quiesced(kWaitLimit);

  // Run frames of the new code and count their records
  const uint64_t records = bench.counts().release_bits.size();
  bench.set_quiesce(false);
  run_accepted(bench, bench.model().sync().next_seq() + target);
  bench.quiesce_between_frames();
  bench.wait_quiesced(kWaitLimit);
  const std::vector<uint64_t>& bits = bench.counts().release_bits;
  const auto taken = std::count(bits.begin() + static_cast<long>(records), bits.end(), static_cast<uint64_t>(second.n));
  if (taken == 0) bench.error("no frame record of N " + std::to_string(second.n) + " after the apply");
  bench.note(std::to_string(taken) + " frame records of N " + std::to_string(second.n) + " after the apply");
}

// SELECT toggled right after the slot sample of a tracked frame and back a
// little later. A gap in the input on either side of each write keeps every
// beat clear of the cycle whose slot bit is free.
void toggle_select(Bench& bench, int toggles) {
  const SyncModel& sync = bench.model().sync();
  const uint64_t marker_len = static_cast<uint64_t>(sync.params().marker_len);
  run_accepted(bench, 1);
  if (bench.aborted()) return;

  // Stop the input after the beat at a stream position, write SLOT_CTRL with
  // SELECT inverted or not, and start the input again
  auto write_at = [&](uint64_t position, bool invert) {
    bench.run_until([&] { return bench.transmit_position() >= position; }, kWaitLimit, "a toggle point");
    bench.set_ingress(false);
    bench.run(1);
    const uint32_t value = bench.slot_ctrl() ^ (invert ? reg::kSlotCtrlSelect : 0);
    bench.post_write(reg::kSlotCtrl, value, 0xf, kOrderTogether);
    bench.wait_axi();
    bench.set_ingress(true);
  };

  int done = 0;
  int frame = bench.frames_sent() - 1;
  while (done < toggles && !bench.aborted()) {
    // Take the next frame whose sample is still ahead
    const uint64_t sample = bench.sent_marker_position(frame) + marker_len + kTrackHalf;
    if (sample <= bench.transmit_position()) {
      ++frame;
      continue;
    }

    // Toggle after the beat that carries the sample, then toggle back
    write_at(sample + 1, true);
    const int selects = static_cast<int>(bench.counts().select_writes);
    write_at(sample + 1 + kToggleSpan, false);
    if (static_cast<int>(bench.counts().select_writes) != selects)
      bench.error("the bench wrote SELECT for its slot plan during a toggle");
    bench.note("SELECT toggled after the slot sample of sent frame " + std::to_string(frame) + " at stream position " +
               std::to_string(sample));
    ++done;
    ++frame;
  }
}

// Frames of the never-applied slot 1 behind noise of slot 0, with a frame of
// slot 0 now and then. Each frame of slot 1 is refused and the synchronizer
// acquires again.
void slot_edge(Bench& bench, uint32_t target) {
  const SyncModel& sync = bench.model().sync();
  run_accepted(bench, target);
  run_to_settled(bench);
  if (bench.aborted()) return;
  uint64_t invalid = 0;
  for (const SyncFrame& frame : sync.frames())
    if (frame.invalid_slot) ++invalid;
  if (invalid == 0) bench.error("no frame of the invalid slot 1 was refused");
  const uint32_t refused = bench.read(reg::kStatRefused);
  if (refused != static_cast<uint32_t>(sync.refused()))
    bench.error("STAT_REFUSED " + std::to_string(refused) + ", expected " + std::to_string(sync.refused()));

  // Check that the first attempt kept the offset whose slot sample is the last symbol before the edge
  uint64_t edge = 0;
  while (edge + 1 < sync.symbols() && sync.slot_at(edge + 1) == sync.slot_at(0)) ++edge;
  const uint64_t offset = edge - static_cast<uint64_t>(sync.params().marker_len + kTrackHalf);
  bool kept = false;
  if (!sync.attempts().empty())
    for (int k = 0; k < sync.attempts()[0].kept; ++k) kept |= sync.attempts()[0].candidates[k] == offset;
  if (!kept)
    bench.error("the first acquisition attempt did not keep offset " + std::to_string(offset) +
                ", whose slot sample is the last symbol before the slot bit changes");
  bench.note(std::to_string(invalid) + " frames of slot 1 refused, " + std::to_string(sync.attempts().size()) +
             " acquisition attempts, " + std::to_string(sync.next_seq()) + " frames of slot 0 accepted");
}

}  // namespace

bool parse_directed_option(const std::string& arg, const std::function<std::string()>& next,
                           DirectedOptions& options, StreamOptions& stream, SlotOptions& slots) {
  if (arg == "--case") {
    const std::string name = next();
    for (int index = 1; index < kDirectedCases; ++index)
      if (name == kCaseNames[index]) options.scenario = index;
    if (options.scenario == kDirectedNone) {
      std::printf("ERROR unknown case %s\n", name.c_str());
      std::exit(2);
    }
    if (options.scenario == kDirectedSlotEdge || options.scenario == kDirectedAcquireLower) slots.both_slots = false;
  } else if (arg == "--change") {
    options.change = std::atoi(next().c_str());
  } else if (arg == "--hold") {
    options.hold = std::strtoull(next().c_str(), nullptr, 0);
  } else if (arg == "--lead-slip") {
    options.lead_slip = std::atoi(next().c_str());
  } else if (arg == "--apply-at") {
    options.apply_at = std::atoi(next().c_str());
  } else if (arg == "--toggles") {
    options.toggles = std::atoi(next().c_str());
  } else if (arg == "--prefix") {
    stream.prefix_len = std::atoi(next().c_str());
  } else if (arg == "--prefix-slot") {
    stream.prefix_slot = std::atoi(next().c_str()) & 1;
  } else {
    return false;
  }
  return true;
}

const char* directed_usage() {
  return "  directed  --case heldseq [--hold C] | trackedapply [--change D] | applyflush [--change D] |\n"
         "            selecttoggle [--toggles K] | slotedge, --prefix L --prefix-slot S (noise ahead of the first\n"
         "            marker) | acqapply | leadapply, [--change D] [--apply-at K] (apply K symbols after the\n"
         "            marker of the old-code frame) [--lead-slip S] (S symbols inserted ahead of it) |\n"
         "            acqapplylower --change D --apply-at K (apply at stream position K, lowering B_max)\n";
}

void run_directed_case(Bench& bench, const DirectedOptions& options, const SlotOptions& slots, const Profile& slot0,
                       const Profile& slot1, uint32_t target) {
  bench.note(std::string("directed case ") + kCaseNames[options.scenario]);
  switch (options.scenario) {
    case kDirectedHeldSeq:
      held_out_seq(bench, options.hold);
      break;
    case kDirectedTrackedApply:
      apply_while_tracked(bench, slots, slot0, slot1, options.change, target);
      break;
    case kDirectedApplyFlush:
      apply_with_flush(bench, slot0, options.change, target);
      break;
    case kDirectedSelectToggle:
      toggle_select(bench, options.toggles);
      break;
    case kDirectedSlotEdge:
      slot_edge(bench, target);
      break;
    case kDirectedAcquireApply:
      apply_while_acquiring(bench, options, slots, slot0, slot1);
      break;
    case kDirectedLeadApply:
      apply_before_sample(bench, options, slots, slot0, slot1, target);
      break;
    case kDirectedAcquireLower:
      apply_lowering_while_acquiring(bench, options, slots, slot0, slot1);
      break;
    default:
      break;
  }
}

void finish_directed_case(Bench& bench, const DirectedOptions& options) {
  if (options.scenario != kDirectedAcquireLower) return;

  // Check that every frame the model accepted after the lock left as a frame record
  const uint64_t records = bench.counts().frame_records;
  const uint32_t accepted = bench.model().sync().next_seq();
  if (accepted == 0 || records != accepted)
    bench.error(std::to_string(records) + " frame records left, the model accepted " + std::to_string(accepted) +
                " frames after the lock");
  bench.note(std::to_string(records) + " frame records after the lock, " + std::to_string(accepted) +
             " accepted by the model");
}

}  // namespace ftd
