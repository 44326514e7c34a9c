// Corner-case checks of the top-level harness

#include "ftd_corners.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>

namespace ftd {

namespace {

constexpr int kSymbolLimit = 127;
constexpr int kLlrLimit = 31;
constexpr uint64_t kRingPoll = 256;

// A saturated run must put at least this share of its codeword symbols at
// each limit, so that a stream that only grazes the limits does not pass.
constexpr double kMinSaturatedShare = 0.25;

// heldmax must see every engine busy with the fill within this many words of
// the drop guard. The margin covers the fill that passes between two polls
// and the frame that is dropped just before one.
constexpr uint32_t kFillMargin = 512;

// nogap must see the sink become ready inside a record this many times
constexpr uint64_t kMinReadyResumes = 20;

const char* kCheckNames =
    "heldmax, slips, flip, saturated, firststop, resetbeat, lagsync, lagout, nogap, droprun, ringwrap";

struct LagRegister {
  uint32_t address;
  const char* name;
};

const LagRegister kSyncLagRegisters[] = {{reg::kStatus, "STATUS"},          {reg::kNextSeq, "NEXT_SEQ"},
                                         {reg::kSymbols, "SYMBOLS"},        {reg::kStatLocks, "STAT_LOCKS"},
                                         {reg::kStatLosses, "STAT_LOSSES"}, {reg::kStatMisses, "STAT_MISSES"},
                                         {reg::kStatSlips, "STAT_SLIPS"},   {reg::kIrqStatus, "IRQ_STATUS"}};
const LagRegister kOutLagRegisters[] = {{reg::kStatFrames, "STAT_FRAMES"},   {reg::kStatDropped, "STAT_DROPPED"},
                                        {reg::kStatCrcFail, "STAT_CRC_FAIL"}, {reg::kStatIterations, "STAT_ITERATIONS"},
                                        {reg::kOutSeq, "OUT_SEQ"},           {reg::kIrqStatus, "IRQ_STATUS"}};

// Frames one drop record covers at most
constexpr int kDropRecordMax = 65535;

// Decision banks of one engine. A held egress leaves results in both.
constexpr uint64_t kDecisionBanks = 2;

}  // namespace

bool parse_corner_check(const std::string& name, CornerOptions& options) {
  if (name == "heldmax") options.held_max = true;
  else if (name == "slips") options.slips = true;
  else if (name == "flip") options.flip = true;
  else if (name == "saturated") options.saturated = true;
  else if (name == "firststop") options.first_stop = true;
  else if (name == "resetbeat") options.first_beat = true;
  else if (name == "lagsync") options.lag_sync = true;
  else if (name == "lagout") options.lag_out = true;
  else if (name == "nogap") options.no_gap = true;
  else if (name == "droprun") options.drop_run = true;
  else if (name == "ringwrap") options.ring_wrap = true;
  else return false;
  return true;
}

const char* corner_check_names() { return kCheckNames; }

CornerMonitor::CornerMonitor(Bench& bench, const CornerOptions& options, const StreamOptions& stream,
                             const Profile& profile)
    : bench_(bench), options_(options), stream_(stream), profile_(profile) {
  engines_ = build_config(bench.options().build).engines;
  if (options_.slips && stream_.slips.empty()) bench_.error("--check slips needs at least one --slip");
  if (options_.flip && stream_.flip_frame < 2)
    bench_.error("--check flip needs --flip 2 or later, so that the flip falls after the first accepted frame");
  if (options_.ring_wrap && options_.wrap_frame >= 0)
    bench_.error("--check ringwrap counts ring positions from symbol 0, so it takes no --index-wrap");
  if (options_.drop_run_frames >= 0 && !options_.drop_run) bench_.error("--drop-run needs --check droprun");
  bench_.set_record_hook(
      [this](const Record& seen, const SyncFrame* frame, const SentFrame* sent) { record(seen, frame, sent); });
}

int32_t CornerMonitor::marker_correlation(uint64_t offset) const {
  const SyncModel& sync = bench_.model().sync();
  int32_t sum = 0;
  for (int i = 0; i < profile_.marker_len; ++i) {
    int y = sync.symbol_at(offset + static_cast<uint64_t>(i));
    sum += profile_.marker[i] ? -y : y;
  }
  return sum;
}

void CornerMonitor::count_saturation(const SyncFrame& frame) {
  const SyncModel& sync = bench_.model().sync();
  for (size_t i = 0; i < frame.ring_llrs.size(); ++i) {
    int symbol = sync.symbol_at(frame.start + i);
    if (std::abs(symbol) >= kSymbolLimit) ++symbols_at_limit_;
    if (std::abs(static_cast<int>(frame.ring_llrs[i])) == kLlrLimit) ++llrs_at_limit_;
  }
  codeword_symbols_ += frame.ring_llrs.size();
}

void CornerMonitor::record(const Record& seen, const SyncFrame* frame, const SentFrame* sent) {
  std::string tag = "frame " + std::to_string(seen.seq) + ": ";

  // Check that one record covers each accepted frame
  if (seen.seq != next_seq_)
    bench_.error(tag + "record starts at sequence " + std::to_string(seen.seq) + ", the last one covered was " +
                 std::to_string(next_seq_) + " - 1");
  if (seen.type == kRecordDrop) {
    ++drop_records_;
    dropped_frames_ += static_cast<uint64_t>(std::max(seen.count, 0));
    next_seq_ = seen.seq + static_cast<uint32_t>(std::max(seen.count, 1));
    if (options_.drop_run) held_run_record(seen, frame);
    return;
  }
  ++frame_records_;
  next_seq_ = seen.seq + 1;
  if (options_.drop_run && held_run_open_) close_held_run();

  // Check iterations against the bound and the bound against the maximum of the frame's slot
  const int slot = frame != nullptr ? frame->slot : 0;
  const int maximum = bench_.model().active_profile(slot).iter_max;
  if (seen.iterations > seen.bound || seen.bound > maximum) {
    ++over_bound_;
    bench_.error(tag + std::to_string(seen.iterations) + " iterations with bound " + std::to_string(seen.bound) +
                 " and iteration maximum " + std::to_string(maximum));
  }

  // Count frames held at the maximum
  if (options_.held_max) {
    if (seen.iterations == profile_.iter_max && seen.bound == profile_.iter_max && seen.reason == kReasonLimit)
      ++held_at_maximum_;
    else
      bench_.error(tag + "not held at the maximum: " + seen.header_text());
  }

  // Count stops at the first evaluation of the mode's rule
  if (options_.first_stop) {
    const int mode = bench_.model().active_profile(slot).stop_mode;
    const int reason = mode == kStopCrc ? kReasonCrc : mode == kStopCombined ? kReasonCombined : kReasonS2;
    if (seen.iterations == 1 && seen.reason == reason)
      ++first_stops_;
    else
      bench_.error(tag + "expected reason " + std::to_string(reason) + " after iteration 1, saw " +
                   std::to_string(seen.iterations) + " iterations with reason " + std::to_string(seen.reason));
  }

  if (frame == nullptr) return;
  if (options_.saturated) count_saturation(*frame);

  // Count frames whose codeword spans the index wrap
  const uint64_t codeword = static_cast<uint64_t>(profile_.cw_len());
  if (options_.wrap_frame >= 0 && frame->start < wrap_position_ && frame->start + codeword > wrap_position_) {
    const SyncModel& sync = bench_.model().sync();
    const bool as_sent = sent != nullptr && !sent->damaged && pack_decisions(sent->info) == seen.payload;
    ++wrap_frames_;
    if (as_sent) ++wrap_as_sent_;
    std::printf("[%10llu] frame %u: codeword from symbol index 0x%08x to 0x%08x, across the wrap%s\n",
                static_cast<unsigned long long>(bench_.cycle()), seen.seq, sync.symbol_index(frame->start),
                sync.symbol_index(frame->start + codeword - 1), as_sent ? ", decoded as sent" : "");
  }
  // Count frames whose codeword runs past the end of the ring. The ring
  // writes every symbol received in turn from position 0 after reset, so
  // this holds only for a stream with no flush.
  if (options_.ring_wrap && frame->start / kRingSymbols != (frame->start + codeword - 1) / kRingSymbols) {
    ++ring_wrap_frames_;
    std::printf("[%10llu] frame %u: codeword from ring position %llu across the end of the ring\n",
                static_cast<unsigned long long>(bench_.cycle()), seen.seq,
                static_cast<unsigned long long>(frame->start % kRingSymbols));
  }
  if (sent == nullptr || (!options_.slips && !options_.flip)) return;

  // Check the slip field against the slip inserted
  if (options_.slips) {
    if (seen.slip != sent->slip) {
      ++slips_wrong_;
      bench_.error(tag + "slip " + std::to_string(seen.slip) + ", expected " + std::to_string(sent->slip));
    } else if (sent->slip != 0) {
      ++slips_seen_[sent->slip];
    }
  }

  // Take both marker strengths where the markers were sent. The trailing
  // marker is the next one sent, one frame of this frame's slot on and moved
  // by the slip inserted into this codeword. A predicted marker and a winner
  // confirmed over several markers have strengths that one correlation does
  // not give, so they are left out.
  const uint64_t lead = frame->lead;
  const uint64_t trail = lead + (bench_.sent_marker_position(sent->number + 1) - sent->marker_pos);
  const bool predicted = (seen.flags & (kFlagLeadPredicted | kFlagTrailPredicted)) != 0;
  const bool known = trail + static_cast<uint64_t>(profile_.marker_len) <= bench_.model().sync().symbols() &&
                     !predicted && !((seen.flags & kFlagFirstAfterAcq) && profile_.conf_count != 1);
  if (!known) bench_.note(tag + "marker strengths unknown, justification and polarity taken from the model");
  const int32_t lead_corr = known ? marker_correlation(lead) : 0;
  const int32_t trail_corr = known ? marker_correlation(trail) : 0;
  const bool right = known ? std::abs(lead_corr) < std::abs(trail_corr) : (frame->flags & kFlagRightJustified) != 0;
  const bool inverted = known ? (right ? trail_corr : lead_corr) < 0 : frame->inverted;

  // Check flag 3 against the stronger marker
  if (options_.slips) {
    bool seen_right = (seen.flags & kFlagRightJustified) != 0;
    if (seen_right != right)
      bench_.error(tag + (seen_right ? "right" : "left") + "-justified, the stronger marker gives " +
                   (right ? "right" : "left") + " (markers " + std::to_string(lead_corr) + " and " +
                   std::to_string(trail_corr) + ")");
    if (sent->slip != 0) {
      if (seen_right) ++right_justified_;
      else ++left_justified_;
      std::printf("[%10llu] frame %u: slip %+d sent, %+d taken, %s-justified (lead %d, trail %d)\n",
                  static_cast<unsigned long long>(bench_.cycle()), seen.seq, sent->slip, seen.slip,
                  seen_right ? "right" : "left", lead_corr, trail_corr);
    }
  }

  // Check flag 0 and count its changes
  if (options_.flip) {
    int polarity = (seen.flags & kFlagInverted) ? 1 : 0;
    if (polarity != (inverted ? 1 : 0))
      bench_.error(tag + "flag 0 is " + std::to_string(polarity) + ", the stronger marker gives " +
                   std::to_string(inverted ? 1 : 0));
    bool before = sent->number < stream_.flip_frame;
    bool after = sent->number > stream_.flip_frame;
    if ((before && polarity != (stream_.inverted ? 1 : 0)) || (after && polarity == (stream_.inverted ? 1 : 0)))
      bench_.error(tag + "flag 0 is " + std::to_string(polarity) + " in sent frame " + std::to_string(sent->number) +
                   " with the flip in sent frame " + std::to_string(stream_.flip_frame));
    if (last_polarity_ >= 0 && polarity != last_polarity_) {
      ++polarity_changes_;
      change_seq_ = seen.seq;
      std::printf("[%10llu] frame %u: polarity changes to %d (sent frame %d, flip in sent frame %d)\n",
                  static_cast<unsigned long long>(bench_.cycle()), seen.seq, polarity, sent->number,
                  stream_.flip_frame);
    }
    last_polarity_ = polarity;
  }
}

void CornerMonitor::watch_ring(uint32_t target) {
  const uint32_t all = (1u << engines_) - 1;
  const uint64_t limit = 400ull * static_cast<uint64_t>(profile_.frame_len()) * (target + 4) + 2000000;
  const uint64_t start = bench_.cycle();
  bench_.note("reading STATUS and RING_FILL every " + std::to_string(kRingPoll) + " cycles");
  while (bench_.model().sync().next_seq() < target && !bench_.aborted()) {
    if (bench_.cycle() - start > limit) {
      bench_.error("timed out waiting for " + std::to_string(target) + " accepted frames");
      return;
    }
    bench_.run(kRingPoll);
    uint32_t status = bench_.read(reg::kStatus);
    uint32_t fill = bench_.read(reg::kRingFill) & 0x3fff;
    ++ring_samples_;
    if (((status >> reg::kStatusBusyShift) & all) != all) continue;
    ++all_busy_samples_;
    if (fill > peak_fill_all_busy_) {
      peak_fill_all_busy_ = fill;
      if (fill % 2048 < 64) bench_.note("ring fill " + std::to_string(fill) + " words with every engine busy");
    }
  }
}

void CornerMonitor::preload_wrap() {
  const uint64_t codeword = static_cast<uint64_t>(profile_.cw_len());

  // Put index 0 on a ring word boundary, as after a long run from reset
  wrap_position_ = (bench_.symbols_before_codeword(options_.wrap_frame) + codeword / 2) & ~static_cast<uint64_t>(7);
  preloaded_index_ = static_cast<uint32_t>((1ull << 32) - wrap_position_);
  bench_.note("index wrap: sent frame " + std::to_string(options_.wrap_frame) + " has its codeword " +
              std::to_string(bench_.symbols_before_codeword(options_.wrap_frame)) + " symbols from the first beat, " +
              "the index wraps " + std::to_string(wrap_position_) + " symbols from it");
  if (!bench_.preload_index(preloaded_index_)) return;

  // Check that SYMBOLS reads the preloaded index
  uint32_t symbols = bench_.read(reg::kSymbols);
  if (symbols != preloaded_index_) {
    char text[120];
    std::snprintf(text, sizeof(text), "SYMBOLS reads 0x%08x after the preload, expected 0x%08x", symbols,
                  preloaded_index_);
    bench_.error(text);
  }
}

void CornerMonitor::check_polarity(bool inverted, const std::string& when) {
  // Read the status at the lag bound after the model's last decision
  const uint64_t due = bench_.last_decision_cycle() + kLagSyncDecision;
  bench_.run_until([&] { return bench_.cycle() + 2 >= due; }, kLagSyncDecision, "the status lag bound");
  uint32_t status = bench_.read(reg::kStatus);
  int state = static_cast<int>((status >> reg::kStatusSyncShift) & 3);
  bool polarity = (status & reg::kStatusPolarity) != 0;
  ++polarity_reads_;
  bench_.note("STATUS " + when + ": sync state " + std::to_string(state) + ", polarity " + std::to_string(polarity));
  if (state != kSyncLocked) bench_.error("STATUS " + when + ": not locked");
  else if (polarity != inverted)
    bench_.error("STATUS.POLARITY " + when + " is " + std::to_string(polarity) + ", expected " +
                 std::to_string(inverted));
}

// The egress is held from the start, so every drop up to the first frame
// after the run belongs to one run. The run must leave as records of 65,535
// frames and a last shorter one, each with the time of the run's first frame.
void CornerMonitor::held_run_record(const Record& seen, const SyncFrame* frame) {
  const std::string tag = "drop record at sequence " + std::to_string(seen.seq) + ": ";
  if (held_run_closed_) return;
  if (!held_run_open_) {
    held_run_open_ = true;
    held_run_first_ = seen.seq;
    held_run_time_ = frame != nullptr ? frame->time : 0;
    if (frame == nullptr) bench_.error(tag + "first frame of the run unknown to the model");
  } else if (held_run_last_count_ != kDropRecordMax) {
    bench_.error(tag + "follows a record of " + std::to_string(held_run_last_count_) +
                 " frames inside one run, only the last record of a run may cover fewer than 65,535");
  }
  if (seen.count < 1) bench_.error(tag + "covers " + std::to_string(seen.count) + " frames");
  if (seen.time != held_run_time_) {
    char text[160];
    std::snprintf(text, sizeof(text), "time 0x%016llx, expected 0x%016llx of frame %u, the first of the run",
                  static_cast<unsigned long long>(seen.time), static_cast<unsigned long long>(held_run_time_),
                  held_run_first_);
    bench_.error(tag + text);
  }
  ++held_run_records_;
  held_run_frames_ += static_cast<uint64_t>(std::max(seen.count, 0));
  held_run_last_count_ = seen.count;
  bench_.note("droprun: record " + std::to_string(held_run_records_) + " of the held run covers " +
              std::to_string(seen.count) + " frames from sequence " + std::to_string(seen.seq));
}

void CornerMonitor::close_held_run() {
  held_run_open_ = false;
  held_run_closed_ = true;
  const uint64_t end = held_run_first_ + held_run_frames_;
  bench_.note("droprun: held run of " + std::to_string(held_run_frames_) + " frames from sequence " +
              std::to_string(held_run_first_) + " in " + std::to_string(held_run_records_) + " records");

  // Check that the run holds every frame the queue and the engines could not keep
  const uint64_t engine_held = 4ull * static_cast<uint64_t>(engines_);
  const uint64_t kept = static_cast<uint64_t>(kQueueDepth) + engine_held;
  if (egress_released_ && end + kept < accepted_at_release_)
    bench_.error("droprun: the held run ends at sequence " + std::to_string(end) + ", but " +
                 std::to_string(accepted_at_release_) + " frames were accepted before the egress was released");

  // Check that the run starts once the engines are full. The head of the
  // queue is the frame to drop, so a later start means newer frames went first.
  if (held_run_first_ > engine_held)
    bench_.error("droprun: the held run starts at sequence " + std::to_string(held_run_first_) +
                 ", after more frames than the engines hold (" + std::to_string(engine_held) + ")");
  if (options_.drop_run_frames >= 0) check_exact_run();
}

// With the release timed after the last acceptance, the engines keep the
// first frames in their decision banks, the queue keeps the newest frames and
// every frame between them is dropped into the one held run.
void CornerMonitor::check_exact_run() {
  const uint64_t banks = kDecisionBanks * static_cast<uint64_t>(engines_);
  const uint64_t kept = banks + static_cast<uint64_t>(kQueueDepth);
  const uint64_t wanted = static_cast<uint64_t>(options_.drop_run_frames);
  const uint64_t expected = accepted_at_release_ > kept ? accepted_at_release_ - kept : 0;
  const uint64_t records = (wanted + kDropRecordMax - 1) / kDropRecordMax;
  const uint64_t last = wanted - (records - 1) * kDropRecordMax;
  char text[240];
  std::snprintf(text, sizeof(text),
                "droprun: %u frames accepted at the release, %llu kept, so a run of %llu frames from sequence %llu "
                "in %llu records, the last of %llu frames",
                accepted_at_release_, static_cast<unsigned long long>(kept), static_cast<unsigned long long>(expected),
                static_cast<unsigned long long>(banks), static_cast<unsigned long long>(records),
                static_cast<unsigned long long>(last));
  bench_.note(text);
  if (expected != wanted)
    bench_.error("droprun: the frames accepted put the held run at " + std::to_string(expected) + " frames, not " +
                 std::to_string(wanted) + " as --drop-run asks");
  if (held_run_first_ != banks)
    bench_.error("droprun: the held run starts at sequence " + std::to_string(held_run_first_) + ", expected " +
                 std::to_string(banks));
  if (held_run_frames_ != expected)
    bench_.error("droprun: the held run covers " + std::to_string(held_run_frames_) + " frames, expected " +
                 std::to_string(expected));
  if (held_run_records_ != records || held_run_last_count_ != static_cast<int>(last))
    bench_.error("droprun: the held run left in " + std::to_string(held_run_records_) + " records, the last of " +
                 std::to_string(held_run_last_count_) + " frames, expected " + std::to_string(records) +
                 " records, the last of " + std::to_string(last));
}

void CornerMonitor::release_egress(uint32_t accepted) {
  egress_released_ = true;
  accepted_at_release_ = accepted;
  bench_.note("droprun: egress released with " + std::to_string(accepted) + " frames accepted");
}

void CornerMonitor::finish() {
  if (bench_.aborted()) return;
  const uint32_t accepted = bench_.model().sync().next_seq();
  char text[240];

  // Report the record totals
  std::snprintf(text, sizeof(text),
                "records: %u frames accepted, %llu frame records, %llu frames in %llu drop records, %llu over the "
                "bound",
                accepted, static_cast<unsigned long long>(frame_records_),
                static_cast<unsigned long long>(dropped_frames_), static_cast<unsigned long long>(drop_records_),
                static_cast<unsigned long long>(over_bound_));
  bench_.note(text);
  if (next_seq_ != accepted || frame_records_ + dropped_frames_ < accepted)
    bench_.error("records cover sequence numbers up to " + std::to_string(next_seq_) + ", " +
                 std::to_string(accepted) + " frames were accepted");

  if (options_.drop_run) {
    if (held_run_open_) close_held_run();
    std::snprintf(text, sizeof(text), "droprun: %llu frames in %llu records in the held run",
                  static_cast<unsigned long long>(held_run_frames_),
                  static_cast<unsigned long long>(held_run_records_));
    bench_.note(text);
    if (!egress_released_) bench_.error("droprun needs --egress stall");
    if (options_.drop_run_frames < 0 &&
        (held_run_records_ < 2 || held_run_frames_ <= static_cast<uint64_t>(kDropRecordMax)))
      bench_.error("droprun: the held run was not split over several records");
    if (held_run_records_ == 0) bench_.error("droprun: no drop record left");
  }

  if (options_.held_max) {
    const uint32_t guard_words = static_cast<uint32_t>(kRingGuardLimit / 8);
    std::snprintf(text, sizeof(text),
                  "heldmax: %llu frames held at %d iterations, %llu frames dropped, every engine busy in %llu of %llu "
                  "samples, peak fill %u words with every engine busy (guard %u)",
                  static_cast<unsigned long long>(held_at_maximum_), profile_.iter_max,
                  static_cast<unsigned long long>(dropped_frames_), static_cast<unsigned long long>(all_busy_samples_),
                  static_cast<unsigned long long>(ring_samples_), peak_fill_all_busy_, guard_words);
    bench_.note(text);
    if (held_at_maximum_ < static_cast<uint64_t>(engines_))
      bench_.error("heldmax: fewer frames held at the maximum than there are engines");
    if (dropped_frames_ == 0) bench_.error("heldmax: no frame was dropped");
    if (peak_fill_all_busy_ + kFillMargin < guard_words)
      bench_.error("heldmax: the ring never came within " + std::to_string(kFillMargin) +
                   " words of the guard while every engine was busy");
  }

  if (options_.slips) {
    std::map<int, int> wanted;
    for (const auto& slip : stream_.slips) ++wanted[slip.second];
    std::string counts;
    for (const auto& entry : slips_seen_) counts += " " + std::to_string(entry.first) + ":" + std::to_string(entry.second);
    bench_.note("slips seen by size and sign:" + (counts.empty() ? std::string(" none") : counts) + ", " +
                std::to_string(left_justified_) + " left- and " + std::to_string(right_justified_) +
                " right-justified, " + std::to_string(slips_wrong_) + " wrong");
    for (const auto& entry : wanted)
      if (slips_seen_[entry.first] != entry.second)
        bench_.error("slip " + std::to_string(entry.first) + " sent " + std::to_string(entry.second) +
                     " times, seen " + std::to_string(slips_seen_[entry.first]) + " times");
    if (left_justified_ == 0 || right_justified_ == 0)
      bench_.error("slips: both justifications must be seen");
  }

  if (options_.flip) {
    bench_.note("flip: " + std::to_string(polarity_changes_) + " polarity change in the records, at frame " +
                std::to_string(change_seq_) + ", " + std::to_string(polarity_reads_) + " STATUS reads");
    if (polarity_changes_ != 1) bench_.error("flip: expected exactly one polarity change in the records");
    if (polarity_reads_ < 2) bench_.error("flip: STATUS.POLARITY was not read on both sides of the flip");
  }

  // Check that every register of the case was read at its lag bound
  auto lag_check = [&](const char* name, const LagRegister* registers, size_t count) {
    std::string line = std::string(name) + ": reads at the lag bound:";
    bool missing = false;
    for (size_t i = 0; i < count; ++i) {
      uint64_t hits = bench_.probes_at_bound(registers[i].address);
      line += " " + std::string(registers[i].name) + " " + std::to_string(hits);
      if (hits == 0) missing = true;
    }
    bench_.note(line);
    if (missing) bench_.error(std::string(name) + ": a register was never read at its lag bound");
  };
  if (options_.lag_sync) lag_check("lagsync", kSyncLagRegisters, sizeof(kSyncLagRegisters) / sizeof(kSyncLagRegisters[0]));
  if (options_.lag_out) lag_check("lagout", kOutLagRegisters, sizeof(kOutLagRegisters) / sizeof(kOutLagRegisters[0]));

  if (options_.no_gap) {
    const BenchCounts& counts = bench_.counts();
    bench_.note("nogap: " + std::to_string(counts.ready_resumes) + " times the sink became ready inside a record, " +
                std::to_string(counts.ready_gaps) + " gap cycles with the sink ready");
    if (counts.ready_resumes < kMinReadyResumes)
      bench_.error("nogap: the sink became ready inside a record fewer than " + std::to_string(kMinReadyResumes) +
                   " times");
  }

  if (options_.saturated) {
    double symbol_share = codeword_symbols_ ? static_cast<double>(symbols_at_limit_) / codeword_symbols_ : 0.0;
    double llr_share = codeword_symbols_ ? static_cast<double>(llrs_at_limit_) / codeword_symbols_ : 0.0;
    int kappa = static_cast<int>(bench_.model().active_profile().kappa);
    std::snprintf(text, sizeof(text),
                  "saturated: kappa %d, %llu codeword symbols, %llu (%.1f %%) at +-%d, %llu (%.1f %%) quantized "
                  "to +-%d",
                  kappa, static_cast<unsigned long long>(codeword_symbols_),
                  static_cast<unsigned long long>(symbols_at_limit_), 100.0 * symbol_share, kSymbolLimit,
                  static_cast<unsigned long long>(llrs_at_limit_), 100.0 * llr_share, kLlrLimit);
    bench_.note(text);
    if (kappa != 63) bench_.error("saturated: kappa is " + std::to_string(kappa) + ", not 63");
    if (symbol_share < kMinSaturatedShare || llr_share < kMinSaturatedShare)
      bench_.error("saturated: fewer than " + std::to_string(static_cast<int>(100 * kMinSaturatedShare)) +
                   " % of the codeword symbols at a limit");
  }

  if (options_.wrap_frame >= 0) {
    const SyncModel& sync = bench_.model().sync();
    std::snprintf(text, sizeof(text),
                  "index wrap: preloaded 0x%08x, %llu symbols received, SYMBOLS now 0x%08x, %llu frame records "
                  "across the wrap, %llu decoded as sent",
                  preloaded_index_, static_cast<unsigned long long>(sync.symbols()),
                  sync.symbol_index(sync.symbols()), static_cast<unsigned long long>(wrap_frames_),
                  static_cast<unsigned long long>(wrap_as_sent_));
    bench_.note(text);
    if (sync.symbols() <= wrap_position_) bench_.error("index wrap: the input stopped before the index wrapped");
    if (wrap_frames_ == 0) bench_.error("index wrap: no frame record has its codeword across the wrap");
  }

  if (options_.ring_wrap) {
    bench_.note("ringwrap: " + std::to_string(ring_wrap_frames_) + " frame records with the codeword across the end "
                "of the ring");
    if (ring_wrap_frames_ == 0) bench_.error("ringwrap: no frame record has its codeword across the end of the ring");
  }

  if (options_.first_stop) {
    bench_.note("firststop: N " + std::to_string(profile_.n) + " (" + std::to_string(profile_.n % kWindow) +
                " steps in the last window), theta " + std::to_string(profile_.theta) + ", " +
                std::to_string(first_stops_) + " of " + std::to_string(frame_records_) +
                " frame records stopped at the first evaluation, after iteration 1");
    if (profile_.n % kWindow == 0) bench_.error("firststop: N is a multiple of the window");
    if (profile_.stop_mode == kStopFixed) bench_.error("firststop: fixed mode has no stopping rule");
    if (first_stops_ == 0 || first_stops_ != frame_records_)
      bench_.error("firststop: not every frame stopped at the first evaluation");
  }
}

void reset_with_first_transfers(Bench& bench, Rng& rng) {
  const uint32_t value = 0x0321;
  const int lanes = build_config(bench.options().build).lanes;
  const int pattern = bench.options().ingress;

  // Present beats and both accesses through the reset
  bench.assert_reset();
  bench.set_ingress_pattern(kIngressLine);
  bench.set_ingress(true);
  bench.run(4 + rng.below(12));
  bench.post_read(reg::kId);
  bench.post_write(reg::kProfN, value, 0xf, kOrderTogether);
  bench.run(3);

  // Release and stop the beats after the first active cycle
  bench.release_reset();
  bench.step();
  bench.step();
  bench.set_ingress(false);
  bench.wait_axi(100);
  bench.set_ingress_pattern(pattern);
  bench.run(16);

  // Check that both accesses and one beat were taken then
  const uint64_t first = bench.first_active_cycle();
  if (bench.read_taken_cycle() != first)
    bench.error("read presented in reset taken in cycle " + std::to_string(bench.read_taken_cycle()) +
                ", not the first cycle after reset (" + std::to_string(first) + ")");
  if (bench.write_taken_cycle() != first)
    bench.error("write presented in reset taken in cycle " + std::to_string(bench.write_taken_cycle()) +
                ", not the first cycle after reset (" + std::to_string(first) + ")");
  if (bench.last_read_data() != reg::kIdValue) bench.error("ID read in the first cycle after reset is wrong");
  if (bench.read(reg::kProfN) != value) bench.error("PROF_N written in the first cycle after reset lost its value");
  uint32_t symbols = bench.read(reg::kSymbols);
  if (symbols != static_cast<uint32_t>(lanes) || bench.model().sync().symbols() != static_cast<uint64_t>(lanes))
    bench.error("SYMBOLS reads " + std::to_string(symbols) + " after one beat in the first cycle after reset, " +
                "expected " + std::to_string(lanes));
  bench.note("read, write and a beat of " + std::to_string(lanes) + " symbols taken in cycle " +
             std::to_string(first) + ", the first after reset; SYMBOLS " + std::to_string(symbols));
}

}  // namespace ftd
