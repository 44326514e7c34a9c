// Acquisition to tracking handover cases

#include "ftd_handover.h"

#include <cmath>
#include <cstdio>
#include <cstdlib>

namespace ftd {

namespace {

// Noise symbols ahead of the first marker of the late and edge cases
constexpr int kLateLead = 3;

// Flush case: weak marker, strong marker, and the symbols of the next marker that are sent
constexpr int kWeakAt = 7;
constexpr int kStrongAt = 60;
constexpr double kWeakAmplitude = 10.0;
constexpr int kPartialMarker = 2;

// Amplitude of the first marker of the late and edge cases
constexpr double kFirstAmplitude = 26.0;

constexpr int kTrackHalf = 16;
constexpr uint64_t kCaseCycles = 400000;

const char* case_name(int scenario) {
  static const char* names[] = {"none", "late", "edge", "flush"};
  return names[scenario];
}

std::string flags_text(int flags) {
  char text[8];
  std::snprintf(text, sizeof(text), "0x%02x", flags);
  return text;
}

}  // namespace

bool parse_handover_case(const std::string& name, HandoverOptions& options) {
  for (int scenario = kHandoverLate; scenario <= kHandoverFlush; ++scenario)
    if (name == case_name(scenario)) options.scenario = scenario;
  return options.scenario != kHandoverNone;
}

const char* handover_usage() {
  return "            --handover late|edge|flush (acquisition to tracking: the winner's chain moves on to its\n"
         "            next marker inside the last window of the attempt or at its last offset, or a weak\n"
         "            candidate's window is followed and the stream ends 2 symbols into the winner's next marker)\n";
}

void handover_stream(const HandoverOptions& options, const Profile& profile, uint64_t seed, StreamOptions& stream) {
  if (options.scenario == kHandoverNone) return;
  AwgnChannel channel(seed ^ 0x68616e646f766572ull);
  const double sigma = stream.noiseless ? 0.0 : ebn0_to_sigma(stream.ebn0_db, profile.rate());
  auto noise = [&]() {
    return static_cast<int8_t>(to_symbol(sigma * channel.gaussian(), stream.amplitude, stream.saturation));
  };

  // Send noise, then the first marker raised so that its chain outranks the marker at X itself
  stream.lead_in.clear();
  if (options.scenario != kHandoverFlush) {
    for (int i = 0; i < kLateLead; ++i) stream.lead_in.push_back(noise());
    stream.attenuated.push_back({0, static_cast<int>(std::lround(100.0 * kFirstAmplitude / stream.amplitude))});
    return;
  }

  // Place the weak marker between noise symbols, up to the strong marker of the first frame
  for (int i = 0; i < kStrongAt; ++i) {
    const int bit = i - kWeakAt;
    if (bit < 0 || bit >= profile.marker_len) {
      stream.lead_in.push_back(noise());
      continue;
    }
    const double sent = (profile.marker[bit] & 1) ? -kWeakAmplitude : kWeakAmplitude;
    stream.lead_in.push_back(static_cast<int8_t>(
        to_symbol(sent / stream.amplitude + sigma * channel.gaussian(), stream.amplitude, stream.saturation)));
  }
}

HandoverMonitor::HandoverMonitor(Bench& bench, const HandoverOptions& options, const Profile& slot0)
    : bench_(bench), options_(options), slot0_(slot0) {
  period_ = static_cast<uint64_t>(slot0.frame_len());
  if (options.scenario == kHandoverNone) return;
  next_ = bench_.record_hook();
  bench_.set_record_hook(
      [this](const Record& seen, const SyncFrame* frame, const SentFrame* sent) { record(seen, frame, sent); });
}

void HandoverMonitor::run() {
  if (options_.scenario == kHandoverNone || bench_.aborted()) return;
  const SyncModel& sync = bench_.model().sync();
  bench_.note(std::string("handover case ") + case_name(options_.scenario));

  // Stop the input two symbols into the marker after the strong one
  if (options_.scenario == kHandoverFlush) bench_.stop_ingress_at(bench_.sent_marker_position(1) + kPartialMarker);

  // Wait for the first attempt to end
  bench_.run_until([&] { return !sync.attempts().empty(); }, kCaseCycles, "the end of the first acquisition attempt");
  if (bench_.aborted()) return;
  if (!check_lock()) return;
  if (options_.scenario == kHandoverFlush) end_stream();
}

bool HandoverMonitor::check_lock() {
  const SyncModel& sync = bench_.model().sync();
  const AcqAttempt& attempt = sync.attempts().front();
  const uint64_t j0 = attempt.j0;
  const uint64_t end = j0 + static_cast<uint64_t>(sync.params().conf_count) * attempt.first_len - 1;
  if (position(j0) != 0) {
    bench_.error("acquisition started at stream position " + std::to_string(position(j0)) +
                 ", not at the first symbol sent");
    return false;
  }
  if (!attempt.locked || sync.markers().empty() || sync.markers().front().kind != kMarkerAcquired) {
    bench_.error("the model did not lock in the first attempt, so the stream does not set up the case");
    return false;
  }
  const MarkerEvent& lock = sync.markers().front();
  marker_x_ = lock.offset;
  locked_ = true;
  char text[240];
  std::snprintf(text, sizeof(text), "model: attempt %llu .. %llu, winner %llu, lock at %llu%s",
                static_cast<unsigned long long>(j0), static_cast<unsigned long long>(end),
                static_cast<unsigned long long>(attempt.winner), static_cast<unsigned long long>(lock.offset),
                lock.moved_on ? " (moved on, predicted)" : "");
  bench_.note(text);

  // Late and edge: the first marker's chain wins and has moved on to X
  if (options_.scenario != kHandoverFlush) {
    const uint64_t x = j0 + kLateLead + period_;
    bool ok = attempt.winner == j0 + kLateLead && lock.moved_on && lock.offset == x;
    if (options_.scenario == kHandoverLate) ok = ok && x < end && x + kTrackHalf > end;
    if (options_.scenario == kHandoverEdge) {
      const int lanes = build_config(bench_.options().build).lanes;
      const uint64_t last_symbol = x + static_cast<uint64_t>(sync.params().marker_len) - 1 - j0;
      ok = ok && x == end && lanes == 2 && last_symbol % 2 == 0;
    }
    if (!ok)
      bench_.error(std::string("the model's lock does not give the geometry of the ") + case_name(options_.scenario) +
                   " case (X " + std::to_string(x) + ", E " + std::to_string(end) + ")");
    return ok;
  }

  // Flush: the strong marker wins, and the weak one's window is the one followed at E
  const uint64_t weak = j0 + kWeakAt;
  const uint64_t strong = j0 + kStrongAt;
  bool kept = false;
  bool followed = true;
  for (int i = 0; i < attempt.kept; ++i) {
    const uint64_t origin = attempt.candidates[i];
    if (origin == weak) kept = true;
    if (origin == weak || origin + period_ - kTrackHalf > end) continue;
    if (SyncModel::stronger(std::abs(sync.correlation(origin)), origin, std::abs(sync.correlation(weak)), weak))
      followed = false;
  }
  const bool ok = attempt.winner == strong && lock.offset == strong && !lock.moved_on && kept && followed &&
                  strong + period_ - kTrackHalf > end;
  if (!ok)
    bench_.error("the model's attempt does not set up the flush case (weak candidate kept " + std::to_string(kept) +
                 ", its window the strongest open " + std::to_string(followed) + ", winner " +
                 std::to_string(attempt.winner) + ")");
  else
    bench_.note("model: the weak candidate at " + std::to_string(weak) + " is kept, and its window " +
                std::to_string(weak + period_ - kTrackHalf) + " .. " + std::to_string(weak + period_ + kTrackHalf) +
                " is followed at E");
  return ok;
}

void HandoverMonitor::end_stream() {
  const SyncModel& sync = bench_.model().sync();
  bench_.run_until([&] { return !bench_.ingress_enabled(); }, kCaseCycles, "the input to stop");
  if (bench_.aborted()) return;
  bench_.run(kLagSyncDecision);

  // Flush, and wait for FLUSHING to fall
  const uint64_t flushes = bench_.flushes();
  const uint64_t misses = sync.misses();
  const uint16_t snr = sync.last_snr();
  const uint64_t received = sync.symbols();
  const uint16_t gain = sync.gain_at(received);
  bench_.note("CTRL.FLUSH after symbol " + std::to_string(received));
  bench_.write(reg::kCtrl, reg::kCtrlFlush);
  bench_.run_until([&] { return bench_.flushes() > flushes && !bench_.flush_expected(); }, kCaseCycles,
                   "the end of the flush");
  if (bench_.aborted()) return;

  // Check the model's decision against the case
  const uint64_t predicted = marker_x_ + period_;
  if (sync.frames().empty() || sync.next_seq() != 1) {
    bench_.error("the model accepted " + std::to_string(sync.next_seq()) + " frames at the flush, expected 1");
    return;
  }
  const SyncFrame& frame = sync.frames().back();
  const int flags = kFlagTrailPredicted | kFlagFirstAfterAcq;
  if (frame.flags != flags || frame.slip != 0 || frame.trail != predicted || sync.misses() != misses + 1 ||
      sync.last_snr() != snr || sync.gain_at(received) != gain)
    bench_.error("model: the flush gave flags " + flags_text(frame.flags) + ", slip " + std::to_string(frame.slip) +
                 ", trailing marker " + std::to_string(frame.trail) + ", " + std::to_string(sync.misses() - misses) +
                 " misses, expected " + flags_text(flags) + ", slip 0, " + std::to_string(predicted) + ", 1 miss");

  // Read STAT_MISSES once its lag has passed
  bench_.run(kLagSyncDecision);
  const uint32_t seen = bench_.read(reg::kStatMisses);
  if (seen != 1) bench_.error("STAT_MISSES reads " + std::to_string(seen) + " after the flush, expected 1");

  // Wait for the record, then resume the same stream
  bench_.run_until([&] { return bench_.counts().frame_records > 0; }, 4 * kCaseCycles, "the record of the flush");
  first_after_flush_ = sync.next_seq();
  bench_.note("input resumed, acquiring again");
  bench_.set_ingress(true);
}

void HandoverMonitor::record(const Record& seen, const SyncFrame* frame, const SentFrame* sent) {
  if (next_) next_(seen, frame, sent);
  if (seen.type != kRecordFrame || frame == nullptr) return;
  const std::string name = "frame " + std::to_string(seen.seq);
  if (!locked_) {
    bench_.error(name + " left before the case checked the lock");
    return;
  }
  const int tracked = kFlagLeadPredicted | kFlagTrailPredicted | kFlagFirstAfterAcq;

  // Late and edge: the first record is led by X, and every later one by the next marker sent
  if (options_.scenario != kHandoverFlush) {
    const uint64_t lead = marker_x_ + seen.seq * period_;
    if (frame->lead != lead || sent == nullptr || sent->number != static_cast<int>(seen.seq) + 1)
      bench_.error(name + " is led by the marker at " + std::to_string(frame->lead) + ", expected " +
                   std::to_string(lead) + ", the marker of sent frame " + std::to_string(seen.seq + 1));
    const int want = kFlagLeadPredicted | kFlagRightJustified | kFlagFirstAfterAcq;
    if (seen.seq == 0 && (seen.flags != want || seen.slip != 0))
      bench_.error(name + ": flags " + flags_text(seen.flags) + ", slip " + std::to_string(seen.slip) + ", expected " +
                   flags_text(want) + ", slip 0");
    if (seen.seq > 0 && ((seen.flags & tracked) != 0 || seen.slip != 0))
      bench_.error(name + ": flags " + flags_text(seen.flags) + ", slip " + std::to_string(seen.slip) +
                   ", expected two located markers and slip 0");
    return;
  }

  // Flush: the first record closes at P, the first after the stream end reports the estimate of before it
  if (seen.seq == 0) {
    const int want = kFlagTrailPredicted | kFlagFirstAfterAcq;
    if (seen.flags != want || seen.slip != 0 || frame->lead != marker_x_ || frame->trail != marker_x_ + period_)
      bench_.error(name + ": flags " + flags_text(seen.flags) + ", slip " + std::to_string(seen.slip) +
                   ", markers " + std::to_string(frame->lead) + " and " + std::to_string(frame->trail) +
                   ", expected " + flags_text(want) + ", slip 0, markers " + std::to_string(marker_x_) + " and " +
                   std::to_string(marker_x_ + period_));
  } else if (seen.seq == first_after_flush_) {
    if (!(seen.flags & kFlagFirstAfterAcq) || seen.snr != 0 || sent == nullptr)
      bench_.error(name + ", the first after the stream end: flags " + flags_text(seen.flags) + ", SNR " +
                   std::to_string(seen.snr) + ", expected the first-frame flag and the SNR estimate 0 of the apply");
  } else if (seen.seq < first_after_flush_) {
    bench_.error(name + " accepted between the flush and the next acquisition");
  }
}

}  // namespace ftd
