// Code slot cases of the top-level harness

#include "ftd_slots.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <string>

namespace ftd {

namespace {

constexpr uint32_t kIrqAll = (1u << reg::kIrqBits) - 1;
const char* const kCaseNames[kSlotCases] = {"traffic",  "reload",    "refused",  "regions", "liveaccess",
                                            "disabled", "unapplied", "quiesced", "setup"};

void expect(Bench& bench, bool good, const std::string& what) {
  if (!good) bench.error(what);
}

// Read SLOT_STATUS and compare the bits the test knows
void expect_slot_status(Bench& bench, uint32_t mask, uint32_t want, const std::string& when) {
  const uint32_t status = bench.read(reg::kSlotStatus);
  if ((status & mask) != want) {
    char text[200];
    std::snprintf(text, sizeof(text), "SLOT_STATUS 0x%04x %s, expected 0x%04x under mask 0x%04x", status,
                  when.c_str(), want, mask);
    bench.error(text);
  }
}

void expect_apply(Bench& bench, int slot, bool quiesce, int want, const std::string& what) {
  const int code = bench.apply_slot(slot, quiesce);
  if (code != want)
    bench.error(what + ": apply of slot " + std::to_string(slot) + " gave APPLY_ERR " + std::to_string(code) +
                ", expected " + std::to_string(want));
}

bool wait_slot_quiesced(Bench& bench, int slot, uint64_t limit) {
  const uint64_t start = bench.cycle();
  while (!bench.aborted()) {
    if (bench.read(reg::kSlotStatus) & slotreg::quiesced(slot)) return true;
    if (bench.cycle() - start > limit) {
      bench.error("SLOT_STATUS.QUIESCED" + std::to_string(slot) + " not reached within " + std::to_string(limit) +
                  " cycles (" + std::to_string(bench.outstanding_in_slot(slot)) + " frames of the slot outstanding)");
      return false;
    }
    bench.run(256);
  }
  return false;
}

// Run until the stream has passed every frame of a slot already planned
void pass_slot_frames(Bench& bench, int slot) {
  const int planned = bench.frames_sent();
  int last = -1;
  for (int frame = 0; frame < planned; ++frame)
    if (bench.sent_slot(frame) == slot) last = frame;
  if (last < 0) return;
  const uint64_t end = bench.sent_marker_position(last + 2);
  bench.run_until([&] { return bench.transmit_position() >= end; }, 4000000,
                  "the stream to pass sent frame " + std::to_string(last) + " of slot " + std::to_string(slot));
}

// Run to a point with no synchronizer decision within its lag, so that the
// decision counters and SYNC_STATE read exactly what the model decided
void run_to_settled(Bench& bench) {
  const uint64_t lanes = static_cast<uint64_t>(build_config(bench.options().build).lanes);
  const SyncModel& sync = bench.model().sync();
  bench.run_until(
      [&] {
        const uint64_t next = sync.next_decision();
        return bench.cycle() > bench.last_decision_cycle() + kLagSyncDecision + 8 &&
               (next == UINT64_MAX || next > sync.symbols() + 64 * lanes);
      },
      400ull * sync.params().frame_len + 4000000, "a point away from every synchronizer decision");
}

// Compare STAT_REFUSED and SYNC_STATE with the model, with no STATS_CLEAR since reset
void expect_sync_registers(Bench& bench, const std::string& when) {
  run_to_settled(bench);
  const SyncModel& sync = bench.model().sync();
  const uint32_t refused = bench.read(reg::kStatRefused);
  const int state = static_cast<int>((bench.read(reg::kStatus) >> reg::kStatusSyncShift) & 3);
  if (refused != static_cast<uint32_t>(sync.refused()))
    bench.error("STAT_REFUSED " + std::to_string(refused) + " " + when + ", expected " +
                std::to_string(sync.refused()));
  if (state != sync.state())
    bench.error("STATUS.SYNC_STATE " + std::to_string(state) + " " + when + ", expected " +
                std::to_string(sync.state()));
}

// Refused frames of a slot in the model, counted apart for a valid and an invalid slot
void count_refused(Bench& bench, int slot, uint64_t& valid, uint64_t& invalid) {
  valid = invalid = 0;
  for (const SyncFrame& frame : bench.model().sync().frames()) {
    if (!frame.refused || frame.slot != slot) continue;
    if (frame.invalid_slot)
      ++invalid;
    else
      ++valid;
  }
}

// Check that every sent frame of a slot from first to last has been accepted
void expect_sent_accepted(Bench& bench, int slot, int first, int last, const std::string& when) {
  std::vector<uint64_t> leads;
  for (const SyncFrame& frame : bench.model().sync().frames())
    if (frame.accepted) leads.push_back(bench.stream_position(frame.lead));
  int checked = 0;
  for (int number = first; number <= last; ++number) {
    if (bench.sent_slot(number) != slot) continue;
    // Leave out a frame whose trailing marker may not have been decided yet
    const uint64_t marker = bench.sent_marker_position(number);
    if (marker + 2ull * static_cast<uint64_t>(bench.model().sync().params().frame_len) > bench.transmit_position())
      break;
    ++checked;
    if (std::find(leads.begin(), leads.end(), marker) == leads.end())
      bench.error("sent frame " + std::to_string(number) + " of slot " + std::to_string(slot) + " " + when +
                  " was not accepted");
  }
  if (checked == 0) bench.error("no frame of slot " + std::to_string(slot) + " was sent " + when);
  bench.note(std::to_string(checked) + " sent frames of slot " + std::to_string(slot) + " checked for acceptance " +
             when);
}

// Check that the synchronizer acquires again right after the next frame of
// the invalid slot 1, and that the counters follow
void expect_acquiring_after_invalid(Bench& bench, const std::string& kind) {
  uint64_t valid = 0;
  uint64_t invalid = 0;
  count_refused(bench, 1, valid, invalid);
  const uint64_t invalid_before = invalid;
  bench.run_until(
      [&] {
        count_refused(bench, 1, valid, invalid);
        return invalid > invalid_before;
      },
      400ull * bench.model().sync().params().frame_len * 6 + 4000000, "a frame of the " + kind + " slot 1");
  bench.run(kLagSyncDecision + 8);
  const int state = static_cast<int>((bench.read(reg::kStatus) >> reg::kStatusSyncShift) & 3);
  if (bench.model().sync().state() != kSyncAcquiring)
    bench.error("the model is not acquiring after a frame of the " + kind + " slot 1");
  if (state != kSyncAcquiring)
    bench.error("STATUS.SYNC_STATE " + std::to_string(state) + " after a frame of the " + kind + " slot 1, " +
                "expected 1 (acquiring)");
  expect_sync_registers(bench, "after the frames of the " + kind + " slot 1");
}

// Acquisition attempts decided, and the one still running
uint64_t attempts_begun(Bench& bench) {
  const SyncModel& sync = bench.model().sync();
  return sync.attempts().size() + (sync.state() == kSyncAcquiring ? 1 : 0);
}

void run_accepted(Bench& bench, uint32_t target) {
  const uint64_t limit = 400ull * bench.model().sync().params().frame_len * (target + 4) + 4000000;
  bench.run_until([&] { return bench.model().sync().next_seq() >= target; }, limit,
                  std::to_string(target) + " accepted frames");
}

}  // namespace

bool parse_slot_case(const std::string& name, SlotOptions& options) {
  for (int index = 0; index < kSlotCases; ++index)
    if (name == kCaseNames[index]) {
      options.scenario = index;
      options.enabled = true;
      if (index == kSlotRegions || index == kSlotUnapplied) options.both_slots = false;
      return true;
    }
  return false;
}

bool parse_slot_check(const std::string& name, SlotOptions& options) {
  if (name == "slotchain") options.chain = true;
  else if (name == "predictedswitch") options.predicted_switch = true;
  else if (name == "slipswitch") options.slip_switch = true;
  else if (name == "slotsinflight") options.in_flight = true;
  else if (name == "copyoverlap") options.copy_overlap = true;
  else return false;
  return true;
}

const char* slot_case_names() {
  return "traffic, reload, refused, regions, liveaccess, disabled, unapplied, quiesced, setup";
}

const char* slot_check_names() { return "slotchain, predictedswitch, slipswitch, slotsinflight, copyoverlap"; }

bool both_slots_in_flight(Bench& bench, const std::string& when) {
  const uint32_t count[2] = {bench.outstanding_in_slot(0), bench.outstanding_in_slot(1)};
  bench.note(when + ": " + std::to_string(count[0]) + " frames of slot 0 and " + std::to_string(count[1]) +
             " of slot 1 in flight");
  return count[0] > 0 && count[1] > 0;
}

void slot_bases(const SlotOptions& options, const Profile& slot0, const Profile& slot1, uint32_t base[2]) {
  base[0] = options.base[0] >= 0 ? static_cast<uint32_t>(options.base[0]) : 0;
  if (options.base[1] >= 0)
    base[1] = static_cast<uint32_t>(options.base[1]);
  else if (slot1.n == slot0.n)
    base[1] = base[0];
  else
    base[1] = base[0] + static_cast<uint32_t>(slotreg::region_words(slot0.n));
}

bool configure_slots(Bench& bench, const SlotOptions& options, const Profile& slot0, const std::vector<uint16_t>& pi0,
                     const Profile& slot1, const std::vector<uint16_t>& pi1, int inject_word, int inject_kind) {
  uint32_t base[2];
  slot_bases(options, slot0, slot1, base);
  const bool shared = base[0] == base[1] && slot0.n == slot1.n;
  if (!bench.has_slot_port()) {
    bench.abort("this build has no code slots (no s_axis_tuser), so no slot case can run");
    return false;
  }
  bench.write(reg::kIrqEnable, kIrqAll);

  // Write both profiles ahead of the tables, so that the load of a shared region sets both flags
  bench.write_slot_profile(0, slot0, base[0], true, true);
  bench.write_slot_profile(1, slot1, base[1], true, false);
  bench.load_slot_table(0, pi0, options.inject_slot == 0 ? inject_word : -1, options.inject_slot == 0 ? inject_kind : 0);
  if (!shared)
    bench.load_slot_table(1, pi1, options.inject_slot == 1 ? inject_word : -1,
                          options.inject_slot == 1 ? inject_kind : 0);
  if (bench.aborted()) return false;

  // Apply slot 0, which takes the link registers, then slot 1
  int code = bench.apply_slot(0, true);
  if (code != 0) {
    bench.error("apply of slot 0 (" + slot0.name + ") refused with APPLY_ERR " + std::to_string(code));
    return false;
  }
  if (options.slot1_applied) {
    code = bench.apply_slot(1, true);
    if (code != 0) {
      bench.error("apply of slot 1 (" + slot1.name + ") refused with APPLY_ERR " + std::to_string(code));
      return false;
    }
  }
  const uint32_t valid = slotreg::valid(0) | (options.slot1_applied ? slotreg::valid(1) : 0);
  expect_slot_status(bench, slotreg::valid(0) | slotreg::valid(1), valid, "after the applies");

  bench.set_slot_source(options.source);
  bench.clear_interrupts();
  bench.set_ingress(true);
  bench.set_quiesce(false);
  char text[200];
  std::snprintf(text, sizeof(text), "slots active: 0 is %s at base %u (B %d), 1 is %s at base %u (B %d)%s%s",
                slot0.name.c_str(), base[0], slot0.frame_len(), slot1.name.c_str(), base[1], slot1.frame_len(),
                shared ? ", one shared table" : "", options.slot1_applied ? "" : ", slot 1 never applied");
  bench.note(text);
  return true;
}

// Monitor

SlotMonitor::SlotMonitor(Bench& bench, const SlotOptions& options) : bench_(bench), options_(options) {
  next_ = bench_.record_hook();
  bench_.set_record_hook(
      [this](const Record& seen, const SyncFrame* frame, const SentFrame* sent) { record(seen, frame, sent); });
}

void SlotMonitor::record(const Record& seen, const SyncFrame* frame, const SentFrame* sent) {
  if (next_) next_(seen, frame, sent);
  if (seen.type != kRecordFrame || frame == nullptr) return;
  const int slot = bench_.slot_of_lead(frame->lead);
  if (slot < 0) return;
  ++records_[slot];

  // A table error strikes the frames of its own slot only
  if (seen.reason == kReasonTable) {
    ++table_stops_[slot];
    if (!options_.table_error || slot != options_.inject_slot)
      bench_.error("frame " + std::to_string(seen.seq) + " of slot " + std::to_string(slot) +
                   " abandoned for a table error in another slot's region");
  }
  const bool switched = last_slot_ >= 0 && slot != last_slot_;
  if (switched) ++switches_;
  if (switched && (frame->flags & kFlagLeadPredicted)) {
    ++predicted_switches_;
    bench_.note("frame " + std::to_string(seen.seq) + ": switch to slot " + std::to_string(slot) +
                " at a predicted leading marker");
  }
  if (switched && !(frame->flags & kFlagLeadPredicted) && last_slip_ != 0) {
    ++slip_switches_;
    bench_.note("frame " + std::to_string(seen.seq) + ": switch to slot " + std::to_string(slot) +
                " at a located marker after a slip of " + std::to_string(last_slip_));
  }
  last_slot_ = slot;
  last_slip_ = seen.slip;

  // Check that no sent frame was skipped
  if (options_.chain && sent != nullptr) {
    if (last_sent_ >= 0 && sent->number != last_sent_ + 1) {
      ++chain_gaps_;
      bench_.error("frame " + std::to_string(seen.seq) + " leads at sent frame " + std::to_string(sent->number) +
                   ", but the record before it was sent frame " + std::to_string(last_sent_));
    }
    last_sent_ = sent->number;
  }
}

void SlotMonitor::finish() {
  const uint32_t status = bench_.read(reg::kSlotStatus);
  const uint32_t refused = bench_.read(reg::kStatRefused);
  char text[240];
  std::snprintf(text, sizeof(text),
                "slots: %llu frame records sent in slot 0, %llu in slot 1, %llu switches (%llu at a predicted "
                "leading marker), %llu SELECT writes, SLOT_STATUS 0x%04x, STAT_REFUSED %u",
                static_cast<unsigned long long>(records_[0]), static_cast<unsigned long long>(records_[1]),
                static_cast<unsigned long long>(switches_), static_cast<unsigned long long>(predicted_switches_),
                static_cast<unsigned long long>(bench_.counts().select_writes), status, refused);
  bench_.note(text);
  const BenchCounts& counts = bench_.counts();
  if (options_.both_slots && (counts.slot_records[0] == 0 || counts.slot_records[1] == 0))
    bench_.error("frame records with SLOT 0 and with SLOT 1 expected, saw " + std::to_string(counts.slot_records[0]) +
                 " and " + std::to_string(counts.slot_records[1]));
  if (options_.both_slots && counts.slot_switches == 0)
    bench_.error("no change of SLOT between consecutive frame records");
  if (options_.predicted_switch && predicted_switches_ == 0)
    bench_.error("no slot switch at a predicted leading marker");
  if (options_.slip_switch && slip_switches_ == 0)
    bench_.error("no slot switch at a located marker after a slip");
  if (options_.table_error && table_stops_[options_.inject_slot] == 0)
    bench_.error("no frame of slot " + std::to_string(options_.inject_slot) + " abandoned for its table error");
  // The next frame's termination init waits for its whole copy-in, so a first
  // half that starts sooner than one copy-in after the last half of the frame
  // before it ended had its copy-in overlap that half
  if (options_.copy_overlap) {
    const BuildConfig build = build_config(bench_.options().build);
    const int lanes = build.radix == 4 ? 16 : 8;
    const std::vector<int>& slots = counts.release_slots;
    const size_t frames = std::min(frame_starts_.size(), slots.size());
    uint64_t overlaps = 0;
    uint64_t cross = 0;
    long long gap_min = 0;
    long long gap_max = 0;
    for (size_t k = 1; k < frames; ++k) {
      const uint64_t copy = static_cast<uint64_t>((bench_.model().active_profile(slots[k]).cw_len() + lanes - 1) / lanes);
      const uint64_t end = frame_ends_[k - 1];
      if (end == 0) continue;
      const long long gap = static_cast<long long>(frame_starts_[k]) - static_cast<long long>(end + copy);
      if (k == 1 || gap < gap_min) gap_min = gap;
      if (k == 1 || gap > gap_max) gap_max = gap;
      if (gap >= 0) continue;
      ++overlaps;
      if (slots[k] != slots[k - 1]) ++cross;
    }
    bench_.note("copy-in overlap: " + std::to_string(frame_starts_.size()) + " frames in the engine, " +
                std::to_string(overlaps) + " copy-ins during the last half of the frame before, " +
                std::to_string(cross) + " of them of the other slot; first halves start " + std::to_string(gap_min) +
                " to " + std::to_string(gap_max) + " cycles after one copy-in past the last half before them");
    if (frame_starts_.size() != slots.size())
      bench_.error("copyoverlap: " + std::to_string(frame_starts_.size()) + " frames started in the engine, but " +
                   std::to_string(slots.size()) + " frame records left");
    if (cross == 0) bench_.error("no copy-in of one slot overlapped the last half of a frame of the other slot");
  }
  if (options_.source == kSlotRegister && bench_.counts().select_writes == 0 && switches_ > 0)
    bench_.error("slots switched in register mode without a SELECT write");
}

// Copy-in overlap of one engine

bool SlotMonitor::attach_halves() {
  const BuildConfig build = build_config(bench_.options().build);
  if (build.engines != 1) {
    bench_.abort("copyoverlap pairs the halves of the engine with the records in order, so it needs one engine");
    return false;
  }
  const char* names[4] = {"ftd_seq_half_start", "ftd_seq_half_first", "ftd_seq_half_c2",
                          build.radix == 4 ? "ftd_pi_xw_done" : "ftd_llr_half_done"};
  const uint8_t** values[4] = {&half_start_, &half_first_, &half_c2_, &half_end_};
  for (int k = 0; k < 4; ++k) {
    const std::vector<Bench::PublicBit> found = bench_.public_bits(names[k]);
    if (found.size() != 1) {
      bench_.abort(std::string("copyoverlap: ") + std::to_string(found.size()) + " public signals " + names[k] +
                   ", expected one");
      return false;
    }
    *values[k] = found[0].value;
  }
  return true;
}

// A frame starts at a first half of a constituent that the frame has had
// already, as the half monitor counts them, and each half end moves its
// frame's end
void SlotMonitor::sample(uint64_t cycle) {
  if (half_start_ == nullptr) return;
  if (*half_end_ && !frame_ends_.empty()) frame_ends_.back() = cycle;
  if (*half_start_) {
    const int constituent = *half_c2_ ? 2 : 1;
    if (frame_starts_.empty() || (*half_first_ && (firsts_ & constituent))) {
      frame_starts_.push_back(cycle);
      frame_ends_.push_back(0);
      firsts_ = 0;
    }
    if (*half_first_) firsts_ |= constituent;
  }
}

// Reload of slot 1 under traffic

void reload_slot(Bench& bench, const SlotOptions& options, const Profile& slot0, const Profile& reloaded,
                 const std::vector<uint16_t>& reloaded_pi, uint32_t target) {
  uint32_t base[2];
  slot_bases(options, slot0, reloaded, base);
  run_accepted(bench, target);
  if (bench.aborted()) return;

  // Send slot 0 alone and quiesce slot 1 once its frames have passed
  bench.set_slot_plan({0}, false);
  pass_slot_frames(bench, 1);
  const uint64_t locks = bench.model().sync().locks();
  const uint64_t losses = bench.model().sync().losses();
  const uint32_t accepted = bench.model().sync().next_seq();
  const int first_frame = bench.frames_sent();
  bench.note("quiescing slot 1 with slot 0 running, " + std::to_string(bench.outstanding_in_slot(1)) +
             " frames of slot 1 in flight");
  bench.set_slot_quiesce(1, true);
  wait_slot_quiesced(bench, 1, 4000000);
  expect_slot_status(bench, slotreg::quiesced(0) | slotreg::quiesced(1), slotreg::quiesced(1),
                     "with slot 1 quiesced and slot 0 running");

  // Load and apply slot 1 while slot 0 frames keep arriving
  bench.write_slot_profile(1, reloaded, base[1], true, false);
  expect_slot_status(bench, slotreg::table_loaded(0) | slotreg::table_loaded(1), slotreg::table_loaded(0),
                     "after slot 1's N or base changed");
  bench.load_slot_table(1, reloaded_pi);
  expect_slot_status(bench, slotreg::table_loaded(0) | slotreg::table_loaded(1) | slotreg::ready(0),
                     slotreg::table_loaded(0) | slotreg::table_loaded(1) | slotreg::ready(0),
                     "after slot 1's table was loaded");
  expect_apply(bench, 1, false, 0, "reload with slot 0 running");
  const int apply_frame = bench.frames_sent();
  bench.set_transmit_slot(1, reloaded, reloaded_pi);
  bench.set_slot_quiesce(1, false);
  bench.set_slot_plan({0, 1}, false);
  bench.note("slot 1 reloaded as " + reloaded.name + " with slot 0 running");

  // Check that slot 0 kept its lock and lost no frame
  run_accepted(bench, bench.model().sync().next_seq() + target);
  if (bench.model().sync().locks() != locks || bench.model().sync().losses() != losses)
    bench.error("the synchronizer lost or regained lock during the reload of slot 1");
  uint32_t slot0_sent = 0;
  for (int frame = first_frame; frame < bench.frames_sent() - 2; ++frame)
    if (bench.sent_slot(frame) == 0) ++slot0_sent;
  bench.note("reload: " + std::to_string(bench.model().sync().next_seq() - accepted) + " frames accepted after the "
             "quiesce of slot 1, " + std::to_string(slot0_sent) + " frames of slot 0 sent");

  // Check that every slot-0 frame sent while slot 1 was quiesced, loaded and applied was accepted
  expect_sent_accepted(bench, 0, first_frame, apply_frame - 1, "while slot 1 was quiesced, loaded and applied");
  if (bench.model().sync().refused() != 0)
    bench.error(std::to_string(bench.model().sync().refused()) + " frames refused during the reload of slot 1");
}

// Set-up interlock under traffic

namespace {

// One timed reload: the slots applied, in order, and the slot of the frame
// whose decision follows the applies
struct TimedReload {
  int slots[2];
  int count;
  int frame_slot;
  const char* what;
};

// Apply one slot with CTRL.QUIESCE at 0, address and data together so that
// the write is taken as soon as it can be
void apply_now(Bench& bench, int slot, const char* what) {
  bench.post_write(reg::kCtrl, reg::kCtrlApply | (slot ? reg::kCtrlApplySlot : 0), 0xf, kOrderTogether);
  if (bench.wait_axi() && bench.last_write_resp() != reg::kRespOkay)
    bench.error(std::string(what) + ": apply of slot " + std::to_string(slot) + " refused");
}

// Sent frame whose marker or codeword the stream is in
int frame_on_air(Bench& bench) {
  int frame = bench.frames_sent() - 1;
  while (frame > 0 && bench.sent_marker_position(frame) > bench.transmit_position()) --frame;
  return std::max(frame, 0);
}

// Accepted or refused frame of the model that leads at a stream position
const SyncFrame* model_frame_at(Bench& bench, uint64_t marker) {
  for (const SyncFrame& frame : bench.model().sync().frames())
    if (bench.stream_position(frame.lead) == marker) return &frame;
  return nullptr;
}

}  // namespace

void setup_interlock(Bench& bench, const SlotOptions& options, const Profile& slot0, const std::vector<uint16_t>& pi0,
                     const Profile& slot1, const std::vector<uint16_t>& pi1, uint32_t target) {
  uint32_t base[2];
  slot_bases(options, slot0, slot1, base);
  const uint64_t lanes = static_cast<uint64_t>(build_config(bench.options().build).lanes);
  const uint64_t marker_len = static_cast<uint64_t>(bench.model().sync().params().marker_len);
  Profile active[2] = {slot0, slot1};
  const std::vector<uint16_t>* tables[2] = {&pi0, &pi1};
  run_accepted(bench, target);
  if (bench.aborted()) return;
  const uint64_t locks = bench.model().sync().locks();
  const uint64_t losses = bench.model().sync().losses();

  // The quiesce clear must be taken at least this many cycles ahead of the
  // beat that decides the frame, so that the decision cannot go either way
  const uint64_t margin = 2;
  const TimedReload reloads[] = {
      {{1, 0}, 1, 0, "slot 1 applied ahead of the decision on a slot 0 frame"},
      {{1, 0}, 1, 1, "slot 1 applied ahead of the decision on its own frame"},
      {{0, 1}, 2, 0, "slot 0, then slot 1 behind its set-up, applied ahead of the decision on a slot 0 frame"},
  };
  int seeds = 0;
  for (const TimedReload& reload : reloads) {
    if (bench.aborted()) return;
    int mask = 0;
    for (int k = 0; k < reload.count; ++k) mask |= 1 << reload.slots[k];

    // Quiesce the slots away from every synchronizer decision
    run_to_settled(bench);
    const int first_frame = frame_on_air(bench);
    uint64_t start = bench.cycle();
    bench.post_slot_quiesce(mask, true);
    bench.wait_axi();
    const uint64_t quiesce_cycles = bench.cycle() - start;
    for (int k = 0; k < reload.count; ++k) wait_slot_quiesced(bench, reload.slots[k], 4000000);

    // Give each slot a new derandomizer seed. N, rate and region stay, so the
    // table and the marker period are kept.
    for (int k = 0; k < reload.count; ++k) {
      const int slot = reload.slots[k];
      Profile& profile = active[slot];
      profile.derand_en = true;
      profile.derand_len = 8;
      profile.derand_taps = 0xa9;
      profile.derand_seed = static_cast<uint32_t>(1 + (0x5b + 71 * seeds++) % 255);
      bench.write_slot_profile(slot, profile, base[slot], true, false);
      bench.set_transmit_slot(slot, profile, *tables[slot]);
    }

    // Apply each slot once now, which also times the applies made again below
    start = bench.cycle();
    for (int k = 0; k < reload.count; ++k) apply_now(bench, reload.slots[k], reload.what);
    const uint64_t lead = bench.cycle() - start + quiesce_cycles + 2 * margin;

    // Pick the first frame of the chosen slot that is not generated yet, so
    // that it is sent in the new code, and find the beat that decides it
    int frame = bench.frames_sent();
    while (bench.sent_slot(frame) != reload.frame_slot) ++frame;
    const uint64_t marker = bench.sent_marker_position(frame);
    const uint64_t decision = bench.sent_marker_position(frame + 1) + marker_len + 15;
    bench.run_until([&] { return bench.transmit_position() + lead * lanes >= decision; }, 4000000,
                    "the stream to come within " + std::to_string(lead) + " cycles of the decision on sent frame " +
                        std::to_string(frame));

    // Apply again, which starts each set-up again, then clear the quiesce requests
    const uint64_t first_apply = bench.cycle();
    for (int k = 0; k < reload.count; ++k) apply_now(bench, reload.slots[k], reload.what);
    const uint64_t applied = bench.write_taken_cycle();
    bench.post_slot_quiesce(mask, false);
    bench.run_until([&] { return bench.write_taken_cycle() > applied; }, 2000, "the quiesce clear to be taken");
    const uint64_t position = bench.transmit_position();
    const uint64_t cleared = bench.write_taken_cycle();
    bench.wait_axi();
    const long long ahead = (static_cast<long long>(decision) - static_cast<long long>(position)) /
                            static_cast<long long>(lanes);
    char text[300];
    std::snprintf(text, sizeof(text),
                  "%s: first apply taken in cycle %llu, quiesce cleared %llu cycles later and %lld cycles ahead of "
                  "the beat that decides sent frame %d",
                  reload.what, static_cast<unsigned long long>(first_apply),
                  static_cast<unsigned long long>(cleared - first_apply), ahead, frame);
    bench.note(text);
    if (ahead < static_cast<long long>(margin))
      bench.error(std::string(reload.what) + ": the quiesce clear was taken " + std::to_string(ahead) +
                  " cycles ahead of the decision, under the " + std::to_string(margin) + " the case needs");

    // Check that the frame was accepted, or refused when its own slot was
    // applied while it was tracked, and that the slots are ready again
    bench.run_until([&] { return bench.transmit_position() > decision + 64 * lanes; }, 4000000,
                    "the stream to pass the decision on sent frame " + std::to_string(frame));
    const SyncFrame* decided = model_frame_at(bench, marker);
    if (decided != nullptr && bench.stream_position(decided->decided_at) != decision)
      bench.note("the model decided sent frame " + std::to_string(frame) + " at stream position " +
                 std::to_string(bench.stream_position(decided->decided_at)) + ", not " + std::to_string(decision));
    const bool own = std::find(reload.slots, reload.slots + reload.count, reload.frame_slot) != reload.slots + reload.count;
    if (decided == nullptr || decided->accepted == own || decided->refused != own)
      bench.error(std::string(reload.what) + ": sent frame " + std::to_string(frame) + " was " +
                  (decided != nullptr && decided->accepted ? "accepted" : "not accepted") +
                  (own ? ", although its slot was applied while it was tracked" : ""));
    const uint32_t ready = slotreg::ready(0) | slotreg::ready(1);
    expect_slot_status(bench, ready | slotreg::quiesced(0) | slotreg::quiesced(1), ready,
                       std::string("after ") + reload.what);

    // Check that slot 0 lost no frame while slot 1 alone was reloaded
    if (reload.count == 1) {
      for (int number = first_frame; number <= frame; ++number) {
        if (bench.sent_slot(number) != 0) continue;
        const SyncFrame* sent = model_frame_at(bench, bench.sent_marker_position(number));
        if (sent == nullptr || !sent->accepted)
          bench.error("sent frame " + std::to_string(number) + " of slot 0 was not accepted while " + reload.what);
      }
    }
  }
  if (bench.model().sync().locks() != locks || bench.model().sync().losses() != losses)
    bench.error("the synchronizer lost or regained lock during the timed applies");

  // Run both slots on in their new codes
  run_accepted(bench, bench.model().sync().next_seq() + target);
}

// Refused frames

void refused_slots(Bench& bench, uint32_t target, bool settle) {
  uint64_t valid = 0;
  uint64_t invalid = 0;

  // Frames of slot 1 while it was never applied send the synchronizer back to acquisition
  bench.note("frames of the never-applied slot 1 with slot 0");
  const uint64_t attempts = attempts_begun(bench);
  bench.run_until([&] { return bench.frames_sent() >= static_cast<int>(2 * target); },
                  400ull * bench.model().sync().params().frame_len * (2 * target + 4) + 4000000,
                  std::to_string(2 * target) + " frames sent");
  expect_slot_status(bench, slotreg::valid(0) | slotreg::valid(1), slotreg::valid(0), "with slot 1 never applied");
  count_refused(bench, 1, valid, invalid);
  if (invalid == 0) bench.error("no frame of the never-applied slot 1 was refused");
  if (attempts_begun(bench) < attempts + invalid)
    bench.error("the synchronizer did not acquire again after each frame of the never-applied slot 1");
  bench.note(std::to_string(invalid) + " frames of the never-applied slot 1 refused, " +
             std::to_string(attempts_begun(bench) - attempts) + " acquisition attempts");

  // The unapplied case ends with the registers after one more such frame. The
  // refused case goes on at once, because its apply must meet the synchronizer
  // where it stands.
  if (settle) {
    expect_acquiring_after_invalid(bench, "never-applied");
    return;
  }

  // Apply slot 1 under its own quiesce, so its frames are refused while tracking goes on
  bench.set_slot_quiesce(1, true);
  wait_slot_quiesced(bench, 1, 400000);
  expect_apply(bench, 1, false, 0, "apply of the quiesced slot 1 with slot 0 running");
  quiesced_frames(bench, target, false);
}

// Frames of the quiesced slot 1 beside slot 0, then slot 1 released. With
// settle the quiesce is set here and the counters and SYNC_STATE are read
// while slot 1 is still quiesced.
void quiesced_frames(Bench& bench, uint32_t target, bool settle) {
  uint64_t valid = 0;
  uint64_t invalid = 0;

  // Set the quiesce away from every decision, since a decision in the same cycle may go either way
  if (settle) {
    run_to_settled(bench);
    bench.set_slot_quiesce(1, true);
  }
  const uint64_t losses = bench.model().sync().losses();
  const uint64_t locks = bench.model().sync().locks();
  const bool locked = bench.model().sync().state() == kSyncLocked;
  const uint32_t accepted = bench.model().sync().next_seq();
  const int first_frame = bench.frames_sent();
  uint64_t refused_valid = 0;
  count_refused(bench, 1, refused_valid, invalid);
  const uint64_t invalid_after = invalid;
  bench.note("frames of the quiesced slot 1 with slot 0");
  bench.run_until([&] { return bench.model().sync().next_seq() >= accepted + target; },
                  400ull * bench.model().sync().params().frame_len * (2 * target + 4) + 4000000,
                  "slot 0 frames beside the quiesced slot 1");
  if (bench.model().sync().losses() != losses) bench.error("lock lost on frames of a quiesced slot");

  // Check that frames of slot 1 were refused while the lock, or the one lock
  // that ends an acquisition running at the apply, held
  count_refused(bench, 1, valid, invalid);
  if (valid <= refused_valid) bench.error("no frame of the quiesced slot 1 was refused");
  if (invalid != invalid_after) bench.error("a frame of slot 1 counted as of an invalid slot after its apply");
  if (bench.model().sync().locks() > locks + (locked ? 0 : 1))
    bench.error("the synchronizer acquired again on frames of the quiesced slot 1 instead of tracking them");
  if (bench.model().sync().state() != kSyncLocked) bench.error("the synchronizer left lock beside the quiesced slot 1");
  expect_sent_accepted(bench, 0, first_frame, bench.frames_sent() - 1, "beside the quiesced slot 1");
  if (settle) expect_sync_registers(bench, "with slot 1 quiesced");

  // Release slot 1 and run both, so that its frames are accepted again
  bench.set_slot_quiesce(1, false);
  const uint32_t released_from = bench.model().sync().next_seq();
  run_accepted(bench, bench.model().sync().next_seq() + target);
  int slot1_accepted = 0;
  for (uint32_t seq = released_from; seq != bench.model().sync().next_seq(); ++seq) {
    const SyncFrame* frame = bench.model().frame(seq);
    if (frame != nullptr && frame->slot == 1) ++slot1_accepted;
  }
  if (slot1_accepted == 0) bench.error("no frame of slot 1 accepted after its quiesce was cleared");
}

// Frames of a disabled slot

void disabled_slot(Bench& bench, const SlotOptions& options, const Profile& slot0, const Profile& slot1,
                   uint32_t target) {
  uint32_t base[2];
  slot_bases(options, slot0, slot1, base);
  run_accepted(bench, target);
  if (bench.aborted()) return;

  // Disable slot 1 under its own quiesce while slot 0 runs
  bench.set_slot_quiesce(1, true);
  wait_slot_quiesced(bench, 1, 4000000);
  bench.write_slot_enable(1, base[1], false);
  expect_apply(bench, 1, false, 0, "disable of slot 1 with slot 0 running");
  expect_slot_status(bench, slotreg::valid(1) | slotreg::ready(1) | slotreg::table_loaded(1), slotreg::table_loaded(1),
                     "after slot 1 was disabled");
  bench.set_slot_quiesce(1, false);

  // Check that frames of the disabled slot are refused and restart acquisition
  bench.note("frames of the disabled slot 1 with slot 0");
  uint64_t valid = 0;
  uint64_t invalid = 0;
  count_refused(bench, 1, valid, invalid);
  const uint64_t attempts = attempts_begun(bench);
  const uint64_t invalid_before = invalid;
  expect_acquiring_after_invalid(bench, "disabled");
  run_accepted(bench, bench.model().sync().next_seq() + target);
  count_refused(bench, 1, valid, invalid);
  if (attempts_begun(bench) < attempts + (invalid - invalid_before))
    bench.error("the synchronizer did not acquire again after each frame of the disabled slot 1");

  // Enable slot 1 again on the table it kept, and run both
  bench.set_slot_quiesce(1, true);
  wait_slot_quiesced(bench, 1, 4000000);
  bench.write_slot_enable(1, base[1], true);
  expect_apply(bench, 1, false, 0, "enable of slot 1 on its kept table with slot 0 running");
  bench.set_slot_quiesce(1, false);
  const uint32_t enabled_from = bench.model().sync().next_seq();
  run_accepted(bench, bench.model().sync().next_seq() + target);
  int slot1_accepted = 0;
  for (uint32_t seq = enabled_from; seq != bench.model().sync().next_seq(); ++seq) {
    const SyncFrame* frame = bench.model().frame(seq);
    if (frame != nullptr && frame->slot == 1) ++slot1_accepted;
  }
  if (slot1_accepted == 0) bench.error("no frame of slot 1 accepted after it was enabled again");
}

// Regions

void slot_regions(Bench& bench, const Profile& base_profile, uint64_t seed, Profile& full,
                  std::vector<uint16_t>& full_pi) {
  auto profile_of = [&](int n, int salt) {
    Profile profile = base_profile;
    profile.n = n;
    profile.name = "n" + std::to_string(n);
    profile.perm = "random";
    profile.perm_seed = seed + static_cast<uint64_t>(salt);
    return profile;
  };
  auto load = [&](int slot, const Profile& profile, uint32_t base) {
    bench.write_slot_profile(slot, profile, base, true, slot == 0);
    bench.load_slot_table(slot, make_perm(profile));
  };
  const uint32_t both_valid = slotreg::valid(0) | slotreg::valid(1);

  // Shared region: two slots of N 4,460 at base 0
  const Profile half = profile_of(4460, 1);
  load(0, half, 0);
  bench.write_slot_profile(1, half, 0, true, false);
  bench.write(reg::kPiCommit, 0);
  expect_apply(bench, 0, true, 0, "slot 0 at N 4460, base 0");
  expect_apply(bench, 1, true, 0, "slot 1 sharing slot 0's region");
  expect_slot_status(bench, both_valid, both_valid, "with a shared region");

  // Join the ready slot 0's table without a table flag of slot 1: disable slot
  // 1, clear both flags with a PI_ADDR write that names it, and apply it again
  bench.write_slot_enable(1, 0, false);
  expect_apply(bench, 1, true, 0, "disable of slot 1 in the shared region");
  bench.write_slot_enable(1, 0, true);
  expect(bench, bench.write(reg::kPiAddr, reg::kPiAddrSlot) == reg::kRespOkay, "PI_ADDR write naming slot 1 refused");
  expect_slot_status(bench, slotreg::table_loaded(0) | slotreg::table_loaded(1) | slotreg::ready(0), slotreg::ready(0),
                     "after a PI_ADDR write naming slot 1 in the shared region");
  expect_apply(bench, 1, true, 0, "slot 1 joining the active region of the ready slot 0 with no table flag");
  expect_slot_status(bench, both_valid | slotreg::ready(1) | slotreg::table_loaded(1), both_valid | slotreg::ready(1),
                     "after slot 1 joined slot 0's table");

  // Disjoint halves of 558 words each run past word 1,114
  load(1, half, 558);
  expect_apply(bench, 1, true, reg::kApplyErrRegion, "slot 1 at N 4460, base 558, past the RAM");

  // Overlap with the valid slot 0, not the same region
  load(1, half, 100);
  expect_apply(bench, 1, true, reg::kApplyErrRegion, "slot 1 at N 4460, base 100, over slot 0");

  // Same base with another N is an overlap too
  const Profile other = profile_of(4000, 2);
  load(1, other, 0);
  expect_apply(bench, 1, true, reg::kApplyErrRegion, "slot 1 at N 4000, base 0, over slot 0 at N 4460");

  // Disable slot 1 to free its region, then fill the RAM exactly: N 1,784 in words 0 to 222 and N 7,136 in 223 to 1,114
  bench.write_slot_enable(1, 0, false);
  expect_apply(bench, 1, true, 0, "disable of slot 1");
  const Profile small = profile_of(1784, 3);
  const Profile large = profile_of(7136, 4);
  load(0, small, 0);
  expect_apply(bench, 0, true, 0, "slot 0 at N 1784, base 0");
  load(1, large, 223);
  expect_apply(bench, 1, true, 0, "slot 1 at N 7136, base 223, filling the RAM");
  expect_slot_status(bench, both_valid, both_valid, "with the RAM filled exactly");

  // N 8,920 in slot 0 overlaps the valid slot 1 until slot 1 is disabled again
  full = profile_of(8920, 5);
  full_pi = make_perm(full);
  bench.write_slot_profile(0, full, 0, true, true);
  bench.load_slot_table(0, full_pi);
  expect_apply(bench, 0, true, reg::kApplyErrRegion, "slot 0 at N 8920 beside the valid slot 1");
  bench.write_slot_enable(1, 223, false);
  expect_apply(bench, 1, true, 0, "disable of slot 1");
  expect_slot_status(bench, both_valid, slotreg::valid(0), "after slot 1 was disabled");
  expect_apply(bench, 0, true, 0, "slot 0 at N 8920 with slot 1 disabled");
  bench.note("regions: shared, past the RAM, overlap, exact fill and disable checked");
}

// Table access against live regions

void live_table_access(Bench& bench, const SlotOptions& options, const Profile& slot0, const Profile& slot1,
                       const std::vector<uint16_t>& pi1) {
  uint32_t base[2];
  slot_bases(options, slot0, slot1, base);
  if (base[0] == base[1] && slot0.n == slot1.n) {
    bench.error("the live access case needs two disjoint regions");
    return;
  }
  run_accepted(bench, 2);
  bench.note("table access with both slots running");

  // PI_ADDR into a live region is refused and keeps its value
  const uint32_t before = bench.read(reg::kPiAddr);
  for (int slot = 0; slot < 2; ++slot) {
    const uint32_t entry = (slot ? reg::kPiAddrSlot : 0) | static_cast<uint32_t>((slot ? slot1.n : slot0.n) / 2);
    expect(bench, bench.write(reg::kPiAddr, entry) == reg::kRespSlverr,
           "PI_ADDR write into the live region of slot " + std::to_string(slot) + " taken");
  }
  expect(bench, bench.read(reg::kPiAddr) == before, "PI_ADDR changed by a refused write");

  // The staged word is slot 1's last, in its live region
  expect(bench, bench.write(reg::kPiCommit, 0) == reg::kRespSlverr, "PI_COMMIT of a word in a live region taken");

  // Past the last word of the RAM, PI_ADDR is taken and PI_DATA refused
  const uint32_t past = static_cast<uint32_t>(8 * (kPiWords - static_cast<int>(base[1])));
  expect(bench, bench.write(reg::kPiAddr, reg::kPiAddrSlot | past) == reg::kRespOkay,
         "PI_ADDR write past word 1,114 refused");
  expect(bench, bench.write(reg::kPiData, 1) == reg::kRespSlverr, "PI_DATA write past word 1,114 taken");
  int resp = 0;
  uint32_t data = bench.read(reg::kPiData, &resp);
  expect(bench, resp == reg::kRespSlverr && data == 0, "PI_DATA read past word 1,114 not refused with 0");

  // A word outside both regions is taken while both slots run
  const uint32_t spare = static_cast<uint32_t>(8 * (base[1] + slotreg::region_words(slot1.n)));
  expect(bench, bench.write(reg::kPiAddr, spare) == reg::kRespOkay, "PI_ADDR write outside every region refused");
  data = bench.read(reg::kPiData, &resp);
  expect(bench, resp == reg::kRespOkay, "PI_DATA read outside every region refused");
  expect(bench, bench.write(reg::kPiData, 5) == reg::kRespOkay, "PI_DATA write outside every region refused");

  // Point PI_ADDR into slot 1's region while it is quiesced, then make the region live again
  bench.set_slot_quiesce(1, true);
  wait_slot_quiesced(bench, 1, 4000000);
  const uint32_t inside = reg::kPiAddrSlot | 8u;
  expect(bench, bench.write(reg::kPiAddr, inside) == reg::kRespOkay,
         "PI_ADDR write into the quiesced region of slot 1 refused");
  bench.set_slot_quiesce(1, false);

  // Check that PI_DATA reads and writes in the live region are refused and leave PI_ADDR and READY alone
  data = bench.read(reg::kPiData, &resp);
  expect(bench, resp == reg::kRespSlverr && data == 0, "PI_DATA read in the live region of slot 1 not refused with 0");
  expect(bench, bench.write(reg::kPiData, 3) == reg::kRespSlverr, "PI_DATA write in the live region of slot 1 taken");
  expect(bench, bench.read(reg::kPiAddr) == inside, "PI_ADDR moved by a refused PI_DATA access");
  expect_slot_status(bench, slotreg::valid(1) | slotreg::ready(1), slotreg::valid(1) | slotreg::ready(1),
                     "after the refused accesses in slot 1's live region");

  // Quiesce slot 1 and reload its own region while slot 0 runs
  bench.set_slot_quiesce(1, true);
  wait_slot_quiesced(bench, 1, 4000000);
  bench.load_slot_table(1, pi1);
  expect_slot_status(bench, slotreg::table_loaded(1) | slotreg::ready(1) | slotreg::ready(0),
                     slotreg::table_loaded(1) | slotreg::ready(0), "after slot 1's table was reloaded");
  expect_apply(bench, 1, false, 0, "apply of slot 1 after its reload");
  bench.set_slot_quiesce(1, false);
  run_accepted(bench, bench.model().sync().next_seq() + 2);
}

// Throughput of two slots

namespace {

struct PerfPhase {
  std::string name;
  double cycles_per_bit = 0.0;
  uint64_t cycles = 0;
  uint64_t bits[2] = {0, 0};     // by the SLOT bit of the records measured
  bool measured = false;
};

// Cycles per bit between frame records over whole rounds of the engines after the first
PerfPhase measure_phase(Bench& bench, const std::string& name, size_t first_record, int frames) {
  PerfPhase phase;
  phase.name = name;
  const BuildConfig build = build_config(bench.options().build);
  const size_t engines = static_cast<size_t>(build.engines);
  const size_t wanted = first_record + static_cast<size_t>(frames);
  bench.run_until([&] { return bench.counts().release_cycles.size() >= wanted; }, 400000000ull,
                  std::to_string(frames) + " frame records of " + name);
  const std::vector<uint64_t>& releases = bench.counts().release_cycles;
  const std::vector<uint64_t>& sizes = bench.counts().release_bits;
  const size_t count = releases.size() - first_record;
  const size_t rounds = count > engines ? (count - 1 - engines) / engines : 0;
  if (rounds == 0) {
    bench.error(name + ": too few frame records for a whole round of the engines");
    return phase;
  }
  const size_t from = first_record + engines;
  const size_t to = from + rounds * engines;
  for (size_t k = from + 1; k <= to; ++k) phase.bits[bench.counts().release_slots[k]] += sizes[k];
  phase.cycles = releases[to] - releases[from];
  phase.cycles_per_bit = static_cast<double>(phase.cycles) / static_cast<double>(phase.bits[0] + phase.bits[1]);
  phase.measured = true;
  std::printf("PERF build %s, %s: %.4f cycles per decoded bit over %zu whole rounds of the engines\n",
              build.name.c_str(), name.c_str(), phase.cycles_per_bit, rounds);
  std::fflush(stdout);
  return phase;
}

}  // namespace

void slot_perf(Bench& bench, const SlotOptions& options, const Profile& slot0, const std::vector<uint16_t>& pi0,
               const Profile& slot1, const std::vector<uint16_t>& pi1, const SlotPerfOptions& perf) {
  struct Run {
    std::string name;
    std::vector<int> plan;
  };
  const Run runs[] = {{"slot 0 alone (" + slot0.name + ")", {0}},
                      {"slot 1 alone (" + slot1.name + ")", {1}},
                      {"alternating slots", {0, 1}}};
  PerfPhase phases[3];
  Rng rng(0x70657266ull);
  for (int index = 0; index < 3 && !bench.aborted(); ++index) {
    // Restart the block and the stream for each phase
    bench.assert_reset();
    bench.run(8);
    bench.release_reset();
    bench.run(4);
    if (perf.restart) perf.restart();
    bench.set_slot_plan(runs[index].plan, false);
    bench.set_transmit_profile(slot0, pi0, true);
    bench.set_transmit_slot(1, slot1, pi1);
    if (!configure_slots(bench, options, slot0, pi0, slot1, pi1, -1, 0)) return;
    const size_t first = bench.counts().release_cycles.size();
    phases[index] = measure_phase(bench, runs[index].name, first, perf.frames);
  }
  if (!phases[0].measured || !phases[1].measured || !phases[2].measured) return;

  // Weigh each slot alone by the bits of its records in the alternating phase, since drops can change the mix
  const double bits0 = static_cast<double>(phases[2].bits[0]);
  const double bits1 = static_cast<double>(phases[2].bits[1]);
  if (bits0 == 0 || bits1 == 0) {
    bench.error("the alternating phase measured records of one slot only");
    return;
  }
  const double alone = (phases[0].cycles_per_bit * bits0 + phases[1].cycles_per_bit * bits1) / (bits0 + bits1);
  const double difference = 100.0 * (phases[2].cycles_per_bit - alone) / alone;
  const BuildConfig build = build_config(bench.options().build);
  std::printf("PERF build %s: alternating %.4f against %.4f cycles per decoded bit for each slot alone, %+.3f %% "
              "(limit %.1f %%)\n",
              build.name.c_str(), phases[2].cycles_per_bit, alone, difference, perf.limit_percent);
  std::fflush(stdout);

  // Hold the difference within the limit either way
  if (std::fabs(difference) > perf.limit_percent)
    bench.error("alternating slots differ by " + std::to_string(difference) +
                " % in cycles per bit from each slot alone, limit " + std::to_string(perf.limit_percent) + " %");
}

}  // namespace ftd
