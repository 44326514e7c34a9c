// Ingress and synchronizer model

#include "ftd_sync_model.h"

#include <algorithm>
#include <cstdint>
#include <cstdlib>

#include "ftd_code.h"

namespace ftd {

namespace {

constexpr int kTrackHalf = 16;
constexpr int kInvalidRestart = 64;
constexpr uint64_t kApplyBand = 8;
constexpr int kCandidates = 8;
constexpr int kLlrMax = 31;
constexpr int kResetGain = 4096;
constexpr uint32_t kSaturated16 = 65535;

}  // namespace

SlotLength slot_length(const Profile& profile) {
  SlotLength length;
  length.valid = true;
  length.cw_len = profile.cw_len();
  length.frame_len = profile.frame_len();
  return length;
}

void SyncParams::set_slot(int index, const SlotLength& length) {
  slot[index] = length;
  cw_len = slot[0].cw_len;
  frame_len = slot[0].frame_len;
  bool any = false;
  for (const SlotLength& code : slot) {
    if (code.valid && (!any || code.frame_len > frame_len)) {
      cw_len = code.cw_len;
      frame_len = code.frame_len;
      any = true;
    }
  }
}

SyncParams sync_params(const Profile& profile) {
  SyncParams params;
  params.marker_len = profile.marker_len;
  params.marker.assign(profile.marker_len, 0);
  for (int i = 0; i < profile.marker_len && i < static_cast<int>(profile.marker.size()); ++i)
    params.marker[i] = profile.marker[i] & 1;
  params.set_slot(0, slot_length(profile));
  params.conf_count = profile.conf_count;
  params.miss_limit = profile.miss_limit;
  params.acq_thresh = profile.acq_thresh;
  params.track_thresh = profile.track_thresh;
  params.gain_scale = profile.gain_scale;
  params.gain_fixed = profile.gain_fixed;
  params.gain_default = profile.gain_default;
  params.gain_avg = profile.gain_avg;
  return params;
}

SyncModel::SyncModel(const SyncOptions& options) : options_(options) { reset(); }

void SyncModel::reset() {
  params_ = SyncParams();
  active_ = false;
  accept_[0] = false;
  accept_[1] = false;
  state_ = kSyncIdle;
  polarity_ = false;
  index_base_ = 0;
  symbol_.clear();
  slot_.clear();
  time_.clear();
  energy_prefix_.assign(1, 0);
  gain_steps_.assign(1, GainStep{0, static_cast<uint16_t>(kResetGain)});
  acq_j0_ = 0;
  acq_first_ = 0;
  acq_first_end_ = 0;
  acq_interval_ = 0;
  acq_interval_start_ = 0;
  acq_interval_end_ = 0;
  acq_end_ = 0;
  acq_cut_ = false;
  interval_ended_ = false;
  ended_at_ = 0;
  moved_from_ = 0;
  moved_to_ = 0;
  cut_winner_ = 0;
  cut_winner_origin_ = 0;
  cut_from_ = 0;
  cut_to_ = 0;
  followed_ = -1;
  force_predicted_ = false;
  candidates_.clear();
  best_valid_ = false;
  best_lost_ = false;
  predicted_ = 0;
  lead_pending_ = false;
  lead_decided_ = 0;
  lead_slot_ = 0;
  trail_open_ = false;
  miss_count_ = 0;
  last_marker_ = MarkerEvent();
  first_after_acq_ = false;
  last_snr_ = 0;
  average_.restart();
  markers_.clear();
  attempts_.clear();
  frames_.clear();
  next_seq_ = 0;
  locks_ = 0;
  losses_ = 0;
  misses_ = 0;
  slips_ = 0;
  refused_ = 0;
  slot_applies_.clear();
  open_outcomes_ = 0;
  last_open_lead_ = 0;
  last_open_outcome_.clear();
  stream_start_ = 0;
  ending_ = false;
  flushes_ = 0;
}

void SyncModel::apply(const SyncParams& params) {
  params_ = params;
  active_ = true;
  polarity_ = false;
  miss_count_ = 0;
  last_snr_ = 0;
  average_.restart();
  slot_applies_.clear();
  cut_to_ = 0;
  interval_ended_ = false;

  // Default gain from the next symbol on
  uint64_t from = symbols();
  while (!gain_steps_.empty() && gain_steps_.back().from >= from) gain_steps_.pop_back();
  gain_steps_.push_back(GainStep{from, static_cast<uint16_t>(params.gain_default)});

  start_acquisition(from);
  stream_start_ = from;
}

bool SyncModel::preload_index(uint32_t index) {
  if (!symbol_.empty()) return false;
  index_base_ = index;
  return true;
}

void SyncModel::apply_slot(int slot, const SlotLength& length) {
  const SlotLength before = params_.slot[slot];
  const int longest_before = params_.frame_len;
  params_.set_slot(slot, length);

  // Keep j_a and both lengths for the frames of this slot in flight
  if (active_) {
    SlotApply entry;
    entry.slot = slot;
    entry.first = symbols();
    entry.before = before.valid ? before.frame_len : 0;
    entry.after = length.valid ? length.frame_len : 0;
    slot_applies_.push_back(entry);
  }

  // Leave the outcome open when an apply that changed B_max takes effect
  // within 8 offsets after the end of the interval that ended last, even
  // though the model has already moved on to the next interval, a new attempt
  // or a lock. The design may still be in that interval when it takes the
  // new B_max.
  const uint64_t f = params_.marker_len;
  const uint64_t next = symbols() + 1 >= f ? symbols() + 1 - f : 0;
  if (active_ && params_.frame_len != longest_before && interval_ended_ && ended_at_ + kApplyBand >= next)
    note_open(acq_j0_, "the end of a search interval depends on the offset at which an apply that changed B_max "
                       "takes effect");

  // Start the attempt that waited for a valid slot, or move the end of the
  // attempt in progress with B_max
  if (active_ && state_ == kSyncAcquiring && acq_first_ == 0)
    start_acquisition(symbols());
  else if (active_ && state_ == kSyncAcquiring && params_.frame_len != longest_before)
    move_attempt_end();
}

void SyncModel::move_attempt_end() {
  const uint64_t f = params_.marker_len;
  const uint64_t next = symbols() + 1 >= f ? symbols() + 1 - f : 0;
  const uint64_t old_end = acq_interval_end_;
  const uint64_t new_end = acq_interval_start_ + params_.frame_len - 1;
  auto near = [&](uint64_t end) { return end + kApplyBand >= next && end <= next + kApplyBand; };

  // Leave the outcome open when the apply takes effect next to either end of
  // the interval in progress, since the design may correlate a few offsets
  // before it takes the new B_max. The end of the interval before it is
  // checked in apply_slot().
  if (near(old_end) || near(new_end))
    note_open(acq_j0_, "the end of a search interval depends on the offset at which an apply that changed B_max "
                       "takes effect");

  // Take the new end, or the last offset correlated when the new B_max lies
  // below the offsets the interval has covered
  const bool cut = new_end < next;
  if (cut) acq_cut_ = true;
  const int interval = acq_interval_;
  const uint64_t old_first_end = acq_first_end_;
  set_interval_end(cut ? next - 1 : new_end);

  // Watch the offsets that only one of the two first intervals ranks. A cut
  // first interval ends within 8 offsets of the apply, and with n_conf 1 the
  // offsets around that end are checked when the attempt is decided.
  if (interval == 0) {
    if (cut) {
      moved_from_ = next >= kApplyBand ? next - kApplyBand : 0;
      moved_to_ = params_.conf_count > 1 ? next + kApplyBand + 1 : 0;
    } else {
      const uint64_t low = std::min(old_first_end, acq_first_end_);
      moved_to_ = std::max(old_first_end, acq_first_end_);
      moved_from_ = std::max(low, next >= kApplyBand ? next - kApplyBand : 0);
    }
    for (uint64_t offset = moved_from_; offset < moved_to_ && offset < next; ++offset) {
      if (!first_interval_keeps(offset)) continue;
      note_open(acq_j0_, "an offset between the first search intervals of the old and new B_max is kept");
      moved_to_ = 0;
    }
  }

  // End a cut interval at once, at the apply
  if (cut) end_interval(next - 1);
}

void SyncModel::set_interval_end(uint64_t last) {
  acq_interval_end_ = last;
  acq_end_ = last + static_cast<uint64_t>(params_.conf_count - 1 - acq_interval_) * params_.frame_len;
  if (acq_interval_ == 0) acq_first_end_ = last + 1;
}

// Leave open an attempt cut short by an apply whose outcome depends on where,
// within 8 offsets of E, the design ends it
void SyncModel::check_cut_end(uint64_t end) {
  const uint64_t low = end >= kApplyBand ? end - kApplyBand : 0;
  const uint64_t high = end + kApplyBand;
  const uint64_t sample = kTrackHalf + 1;
  const Candidate* winner = nullptr;
  for (const Candidate& kept : candidates_)
    if (best_valid_ && !best_lost_ && kept.origin == best_.origin) winner = &kept;

  // Start the next attempt only where this one surely ended
  if (winner == nullptr || std::abs(winner->acc) < params_.acq_thresh) {
    note_open(acq_j0_, "an attempt cut short by an apply that lowered B_max ends with no lock, so the next one "
                       "starts within 8 offsets of its end");
    return;
  }

  // Check the winner's offset, its last and next marker, its slot sample and its next window
  bool depends = winner->origin >= low;
  depends |= winner->last != winner->origin && winner->last >= low;
  depends |= winner->last + sample >= low && winner->last + sample <= high;
  depends |= winner->sampled && winner->next <= high;
  depends |= winner->sampled && winner->next - kTrackHalf >= low && winner->next - kTrackHalf <= high;

  // Check every chain that a confirmation just after E would complete
  const int conf = params_.conf_count;
  for (const Candidate& kept : candidates_)
    if (!kept.dropped && kept.sampled && kept.summed + 1 == conf && kept.next <= high) depends = true;
  if (depends)
    note_open(acq_j0_, "the lock of an attempt cut short by an apply that lowered B_max depends on the offsets "
                       "within 8 of its end");

  // Watch the offsets after E that the design may still rank in a first interval
  if (acq_interval_ == 0) {
    cut_winner_ = std::abs(winner->acc);
    cut_winner_origin_ = winner->origin;
    cut_from_ = end + 1;
    cut_to_ = high + 1;
  }
}

bool SyncModel::first_interval_keeps(uint64_t offset) const {
  if (candidates_.size() < kCandidates) return true;
  const int32_t magnitude = std::abs(correlation(offset));
  for (const Candidate& kept : candidates_)
    if (kept.origin == offset || stronger(magnitude, offset, kept.key, kept.origin)) return true;
  return false;
}

void SyncModel::set_accept(bool accept) {
  accept_[0] = accept;
  accept_[1] = accept;
}

void SyncModel::set_accept(int slot, bool accept) { accept_[slot] = accept; }

void SyncModel::push_beat(const int8_t* symbols, int count, uint64_t time, int slot) {
  for (int lane = 0; lane < count; ++lane) {
    int8_t y = symbols[lane];
    symbol_.push_back(y);
    slot_.push_back(static_cast<uint8_t>(slot & 1));
    time_.push_back(time);
    energy_prefix_.push_back(energy_prefix_.back() + static_cast<int64_t>(y) * y);
    uint64_t last = symbol_.size() - 1;

    // Sample the slot of the frame after the lead marker
    if (active_ && state_ == kSyncLocked && lead_pending_ &&
        last == last_marker_.offset + params_.marker_len + kTrackHalf)
      take_lead_slot(slot_[last]);

    // Offset whose last symbol just arrived
    if (active_ && last + 1 >= static_cast<uint64_t>(params_.marker_len))
      process_offset(last + 1 - params_.marker_len);
  }
}

uint16_t SyncModel::gain_at(uint64_t index) const {
  auto it = std::upper_bound(gain_steps_.begin(), gain_steps_.end(), index,
                             [](uint64_t value, const GainStep& step) { return value < step.from; });
  if (it == gain_steps_.begin()) return static_cast<uint16_t>(kResetGain);
  return (it - 1)->gain;
}

int SyncModel::llr_at(uint64_t index) const { return quantize(symbol_[index], gain_at(index)); }

int32_t SyncModel::correlation(uint64_t offset) const {
  int32_t sum = 0;
  const int8_t* y = &symbol_[offset];
  for (int i = 0; i < params_.marker_len; ++i) sum += params_.marker[i] ? -y[i] : y[i];
  return sum;
}

uint32_t SyncModel::energy(uint64_t offset) const {
  return static_cast<uint32_t>(energy_prefix_[offset + params_.marker_len] -
                               energy_prefix_[offset]);
}

int SyncModel::quantize(int symbol, int gain) {
  int64_t product = static_cast<int64_t>(symbol) * gain;
  int64_t magnitude = (std::llabs(product) + 2048) >> 12;
  int level = static_cast<int>(std::min<int64_t>(magnitude, kLlrMax));
  if (symbol < 0) return -level;
  if (symbol > 0) return level;
  return 0;
}

uint16_t SyncModel::gain_from_stats(int32_t corr, uint32_t energy, int marker_len,
                                    int gain_scale) {
  int64_t magnitude = std::llabs(static_cast<int64_t>(corr));
  int64_t spread = static_cast<int64_t>(marker_len) * energy - magnitude * magnitude;
  if (spread <= 0) return kSaturated16;
  int64_t gain = static_cast<int64_t>(gain_scale) * magnitude * marker_len * 256 / spread;
  return static_cast<uint16_t>(std::min<int64_t>(gain, kSaturated16));
}

uint16_t SyncModel::snr_from_stats(int32_t corr, uint32_t energy, int marker_len) {
  int64_t magnitude = std::llabs(static_cast<int64_t>(corr));
  int64_t spread = static_cast<int64_t>(marker_len) * energy - magnitude * magnitude;
  if (spread <= 0) return kSaturated16;
  int64_t snr = 256 * magnitude * magnitude / spread;
  return static_cast<uint16_t>(std::min<int64_t>(snr, kSaturated16));
}

bool SyncModel::stronger(int64_t magnitude_a, uint64_t offset_a, int64_t magnitude_b,
                         uint64_t offset_b) {
  if (magnitude_a != magnitude_b) return magnitude_a > magnitude_b;
  return offset_a < offset_b;
}

uint64_t SyncModel::next_decision() const {
  const uint64_t tail = kTrackHalf + params_.marker_len - 1;

  // Shortest frame of the valid slots
  uint64_t shortest = 0;
  for (const SlotLength& code : params_.slot)
    if (code.valid && (shortest == 0 || static_cast<uint64_t>(code.frame_len) < shortest)) shortest = code.frame_len;

  if (state_ == kSyncLocked) {
    if (lead_pending_) return last_marker_.offset + shortest + tail;
    return decision_offset() + params_.marker_len - 1;
  }
  if (state_ == kSyncAcquiring && acq_first_ != 0) return acq_end_ + 1 + tail;
  return UINT64_MAX;
}

void SyncModel::start_acquisition(uint64_t j0) {
  state_ = kSyncAcquiring;
  acq_j0_ = j0;
  acq_first_ = params_.frame_len;
  acq_interval_ = 0;
  acq_interval_start_ = j0;
  acq_cut_ = false;
  set_interval_end(j0 + acq_first_ - 1);
  moved_from_ = 0;
  moved_to_ = 0;
  lead_pending_ = false;
  trail_open_ = false;
  followed_ = -1;
  candidates_.clear();
  best_valid_ = false;
  best_lost_ = false;

  // Forget the applies that no marker from j0 on can be in flight across
  slot_applies_.erase(std::remove_if(slot_applies_.begin(), slot_applies_.end(),
                                     [&](const SlotApply& entry) { return entry.first + kApplyBand < j0; }),
                      slot_applies_.end());
}

void SyncModel::process_offset(uint64_t offset) {
  // Leave the lock open when an offset that a cut first interval may still rank beats its winner
  if (offset >= cut_from_ && offset < cut_to_ &&
      stronger(std::abs(correlation(offset)), offset, cut_winner_, cut_winner_origin_)) {
    note_open(acq_j0_, "an offset just after the end of an attempt cut short by an apply beats its winner");
    cut_to_ = 0;
  }

  if (state_ == kSyncAcquiring) {
    if (acq_first_ == 0 || offset < acq_j0_) return;
    acquire_offset(offset);
  } else if (state_ == kSyncLocked) {
    if (!lead_pending_ && offset == decision_offset()) track_decide();
  }
}

void SyncModel::sample_chains(uint64_t offset) {
  const uint64_t delay = params_.marker_len + kTrackHalf;
  for (size_t i = 0; i < candidates_.size(); ++i) {
    Candidate& kept = candidates_[i];
    while (!kept.dropped) {
      // Place the next marker once the slot after m has arrived
      if (!kept.sampled) {
        if (kept.last + delay >= symbols()) break;
        const SlotLength& code = params_.slot[slot_[kept.last + delay]];
        if (!code.valid) {
          kept.dropped = true;
          candidate_removed(kept);
          if (followed_ == static_cast<int>(i)) followed_ = -1;
          break;
        }
        kept.next = kept.last + code.frame_len;
        kept.sampled = true;
      }

      // Move a complete chain on at its next marker
      if (kept.summed < params_.conf_count || offset < kept.next) break;
      kept.last = kept.next;
      kept.moved = true;
      kept.sampled = false;
      if (followed_ == static_cast<int>(i)) followed_ = -1;
    }
  }
}

void SyncModel::candidate_complete(const Candidate& kept) {
  if (!best_valid_ || stronger(std::abs(kept.acc), kept.origin, std::abs(best_.acc), best_.origin)) {
    best_valid_ = true;
    best_lost_ = false;
    best_ = kept;
  }
}

void SyncModel::candidate_removed(const Candidate& kept) {
  if (best_valid_ && kept.origin == best_.origin) best_lost_ = true;
}

void SyncModel::lead_decided(uint64_t decided_at) {
  lead_pending_ = true;
  trail_open_ = false;
  lead_decided_ = decided_at;

  // Forget the applies that this marker and every later one lead past
  slot_applies_.erase(std::remove_if(slot_applies_.begin(), slot_applies_.end(),
                                     [&](const SlotApply& entry) {
                                       return entry.first + kApplyBand < last_marker_.offset;
                                     }),
                      slot_applies_.end());

  uint64_t sample = last_marker_.offset + params_.marker_len + kTrackHalf;
  if (sample < symbols()) take_lead_slot(slot_[sample]);
}

void SyncModel::take_lead_slot(int slot) {
  const int f = params_.marker_len;
  lead_pending_ = false;
  lead_slot_ = slot;
  const SlotLength& code = params_.slot[slot];
  if (code.valid) {
    predicted_ = last_marker_.offset + code.frame_len;
    return;
  }

  // Refuse the frame of an invalid slot and acquire again after the sample
  uint64_t sample = last_marker_.offset + f + kTrackHalf;
  SyncFrame frame;
  frame.refused = true;
  frame.invalid_slot = true;
  frame.slot = slot;
  frame.lead = last_marker_.offset;
  frame.decided_at = std::max(lead_decided_, sample);
  frame.time = time_[last_marker_.offset + f - 1];
  frame.inverted = last_marker_.inverted;
  frames_.push_back(frame);
  ++refused_;
  first_after_acq_ = false;
  start_acquisition(last_marker_.offset + kInvalidRestart);
}

void SyncModel::acquire_offset(uint64_t offset) {
  const uint64_t first_end = acq_first_end_;
  const int conf = params_.conf_count;
  int32_t corr = correlation(offset);
  uint32_t power = energy(offset);

  // Confirm each chain that reaches this offset
  sample_chains(offset);
  for (Candidate& kept : candidates_) {
    if (kept.dropped || !kept.sampled || kept.summed >= conf || kept.next != offset) continue;
    kept.acc += corr;
    kept.last_corr = corr;
    kept.energy = power;
    kept.last = offset;
    kept.sampled = false;
    ++kept.summed;
    if (kept.summed == conf) candidate_complete(kept);
  }

  // Follow the window of the strongest complete chain whose next marker opens here
  for (size_t i = 0; i < candidates_.size(); ++i) {
    const Candidate& kept = candidates_[i];
    if (kept.dropped || !kept.sampled || kept.summed < conf || kept.next != offset + kTrackHalf) continue;
    const Candidate* followed = followed_ < 0 ? nullptr : &candidates_[followed_];
    if (followed == nullptr || stronger(std::abs(kept.acc), kept.origin, std::abs(followed->acc), followed->origin))
      followed_ = static_cast<int>(i);
  }

  // Leave the outcome open when an offset that only one B_max ranks is kept
  if (offset >= moved_from_ && offset < moved_to_ && first_interval_keeps(offset)) {
    note_open(acq_j0_, "an offset between the first search intervals of the old and new B_max is kept");
    moved_to_ = 0;
  }

  // Keep the eight strongest of the first B_max offsets
  if (offset < first_end) {
    Candidate entry;
    entry.origin = offset;
    entry.key = std::abs(corr);
    entry.acc = corr;
    entry.last_corr = corr;
    entry.energy = power;
    entry.last = offset;
    auto position = std::find_if(candidates_.begin(), candidates_.end(), [&](const Candidate& kept) {
      return stronger(std::abs(corr), offset, kept.key, kept.origin);
    });
    if (position != candidates_.end() || candidates_.size() < kCandidates) {
      uint64_t followed_origin = followed_ < 0 ? 0 : candidates_[followed_].origin;
      bool following = followed_ >= 0;
      candidates_.insert(position, entry);
      if (conf == 1) candidate_complete(entry);
      if (candidates_.size() > kCandidates) {
        candidate_removed(candidates_.back());
        candidates_.pop_back();
      }

      // Find the followed chain again after the store moved
      followed_ = -1;
      for (size_t i = 0; following && i < candidates_.size(); ++i)
        if (candidates_[i].origin == followed_origin) followed_ = static_cast<int>(i);
    }
  }
  if (offset == acq_interval_end_) end_interval(offset);
}

void SyncModel::end_interval(uint64_t offset) {
  interval_ended_ = true;
  ended_at_ = offset;

  // Start the next search interval with the B_max in force
  if (acq_interval_ + 1 < params_.conf_count) {
    ++acq_interval_;
    acq_interval_start_ = offset + 1;
    set_interval_end(offset + params_.frame_len);
    return;
  }
  if (acq_cut_) check_cut_end(offset);

  // Pick the winner of the attempt
  AcqAttempt attempt;
  attempt.j0 = acq_j0_;
  attempt.first_len = acq_first_;
  attempt.end = acq_end_;
  attempt.decided_at = offset + params_.marker_len - 1;
  attempt.kept = static_cast<int>(candidates_.size());
  for (size_t i = 0; i < candidates_.size(); ++i) attempt.candidates[i] = candidates_[i].origin;

  // The strongest complete candidate wins only while it is still kept
  const Candidate* winner = nullptr;
  for (const Candidate& kept : candidates_)
    if (best_valid_ && !best_lost_ && kept.origin == best_.origin) winner = &kept;
  if (winner == nullptr || std::abs(winner->acc) < params_.acq_thresh) {
    if (best_valid_) {
      attempt.winner = best_.origin;
      attempt.winner_last = best_.last;
      attempt.acc = best_.acc;
    }
    attempts_.push_back(attempt);
    start_acquisition(offset + 1);
    return;
  }
  attempt.locked = true;
  attempt.winner = winner->origin;
  attempt.winner_last = winner->last;
  attempt.acc = winner->acc;
  attempts_.push_back(attempt);

  // Declare lock on the winner's marker, predicted once the chain moved on
  MarkerEvent marker;
  marker.kind = kMarkerAcquired;
  marker.offset = winner->last;
  marker.decided_at = attempt.decided_at;
  marker.corr = winner->last_corr;
  marker.acc = winner->acc;
  marker.energy = winner->energy;
  marker.strength = options_.winner_strength == kWinnerAcc ? std::abs(winner->acc)
                                                           : std::abs(winner->last_corr);
  marker.moved_on = winner->moved;
  if (marker.moved_on) marker.strength = 0;
  marker.inverted = winner->acc < 0;
  markers_.push_back(marker);
  const bool window_followed = followed_ >= 0 && &candidates_[followed_] == winner;
  const bool placed = winner->sampled;
  const uint64_t placed_next = winner->next;

  state_ = kSyncLocked;
  polarity_ = marker.inverted;
  miss_count_ = 0;
  last_marker_ = marker;
  first_after_acq_ = true;
  average_.restart();
  ++locks_;
  candidates_.clear();
  followed_ = -1;
  lead_decided(marker.decided_at);

  // Track the next marker where the winner's chain placed it, even when its
  // slot was applied since
  if (state_ == kSyncLocked && !lead_pending_ && placed) predicted_ = placed_next;

  // Leave the trailing marker open when the window of another length the
  // frame may take opened during the attempt
  if (state_ == kSyncLocked && !lead_pending_) {
    for (uint64_t position : trail_positions())
      if (std::min(position, predicted_) <= offset + kTrackHalf) trail_open_ = true;
  }

  // A next marker whose window opened unfollowed is taken as predicted
  if (state_ == kSyncLocked && !lead_pending_ && predicted_ <= offset + kTrackHalf && !window_followed) {
    force_predicted_ = true;
    track_decide();
    force_predicted_ = false;
  }
}

SyncModel::WindowPeak SyncModel::window_peak(uint64_t predicted, uint64_t received) const {
  const int f = params_.marker_len;

  // Cut the window to the offsets whose marker was received
  const int64_t first = static_cast<int64_t>(predicted) - kTrackHalf;
  int64_t last = static_cast<int64_t>(predicted) + kTrackHalf;
  if (received != UINT64_MAX) last = std::min<int64_t>(last, static_cast<int64_t>(received) - f);

  // Find the window peak
  bool found = false;
  WindowPeak peak;
  peak.offset = predicted;
  for (int64_t position = first; position <= last; ++position) {
    uint64_t offset = static_cast<uint64_t>(position);
    int32_t corr = correlation(offset);
    if (!found || stronger(std::abs(corr), offset, std::abs(peak.corr), peak.offset)) {
      found = true;
      peak.offset = offset;
      peak.corr = corr;
    }
  }
  peak.located = found && !force_predicted_ && std::abs(peak.corr) >= params_.track_thresh;
  if (!peak.located) {
    peak.offset = predicted;
    peak.corr = 0;
  }
  return peak;
}

std::vector<uint64_t> SyncModel::trail_positions() const {
  std::vector<uint64_t> positions;
  const uint64_t lead = last_marker_.offset;
  for (const SlotApply& entry : slot_applies_) {
    if (entry.slot != lead_slot_ || lead > entry.first + kApplyBand) continue;
    for (int length : {entry.before, entry.after}) {
      const uint64_t position = lead + static_cast<uint64_t>(length);
      if (length != 0 && position != predicted_ &&
          std::find(positions.begin(), positions.end(), position) == positions.end())
        positions.push_back(position);
    }
  }
  return positions;
}

uint64_t SyncModel::decision_offset() const {
  uint64_t last = predicted_;
  for (uint64_t position : trail_positions()) last = std::max(last, position);
  return last + kTrackHalf;
}

void SyncModel::note_open(uint64_t lead, const std::string& what) {
  ++open_outcomes_;
  last_open_lead_ = lead;
  last_open_outcome_ = what;
}

void SyncModel::track_decide(uint64_t received) {
  const int f = params_.marker_len;
  const WindowPeak peak = window_peak(predicted_, received);

  // Compare with the window of each other length that an apply of the slot
  // leaves the frame, and decide once the last of them is complete
  uint64_t last_position = predicted_;
  for (uint64_t position : trail_positions()) {
    last_position = std::max(last_position, position);
    const WindowPeak other = window_peak(position, received);
    if (other.located != peak.located || other.offset != peak.offset) trail_open_ = true;
  }

  MarkerEvent marker;
  marker.decided_at = received == UINT64_MAX ? last_position + kTrackHalf + f - 1 : received - 1;
  if (force_predicted_) marker.decided_at = last_marker_.decided_at;
  if (peak.located) {
    marker.kind = kMarkerLocated;
    marker.offset = peak.offset;
    marker.corr = peak.corr;
    marker.energy = energy(peak.offset);
    marker.strength = std::abs(peak.corr);
    marker.inverted = peak.corr < 0;
    marker.reported = true;

    // Sum the marker, starting afresh when its polarity changed
    int64_t magnitude = std::llabs(static_cast<int64_t>(peak.corr));
    marker.restart = marker.inverted != polarity_;
    if (marker.restart) average_.restart();
    average_.add(magnitude, static_cast<int64_t>(f) * marker.energy - magnitude * magnitude,
                 params_.gain_avg);
    marker.gain = average_.gain(f, params_.gain_scale);
    marker.snr = average_.snr();
    marker.gain_from = peak.offset + f;
    miss_count_ = 0;
  } else {
    marker.kind = kMarkerPredicted;
    marker.offset = predicted_;
    marker.strength = 0;
    marker.inverted = polarity_;
    ++miss_count_;
    ++misses_;
  }
  marker.miss_count = miss_count_;

  // Lose lock at the miss limit, which a flush does not apply
  if (marker.kind == kMarkerPredicted && miss_count_ >= params_.miss_limit && !ending_) {
    if (trail_open_) note_open(last_marker_.offset, "the loss of lock depends on the length of an applied slot");
    marker.loss = true;
    markers_.push_back(marker);
    ++losses_;
    first_after_acq_ = false;
    average_.restart();
    start_acquisition(predicted_ + kTrackHalf + 1);
    return;
  }
  markers_.push_back(marker);

  close_frame(marker);

  // Marker statistics take effect after the frame they close
  if (marker.reported) {
    last_snr_ = marker.snr;
    if (!params_.gain_fixed) {
      while (!gain_steps_.empty() && gain_steps_.back().from >= marker.gain_from)
        gain_steps_.pop_back();
      gain_steps_.push_back(GainStep{marker.gain_from, marker.gain});
    }
  }
  polarity_ = marker.inverted;
  last_marker_ = marker;
  first_after_acq_ = false;
  if (!ending_) lead_decided(marker.decided_at);
}

bool SyncModel::flush() {
  if (symbols() == stream_start_) return false;
  ++flushes_;

  // Count a miss and close no frame when the slot sample of the pending frame
  // was not received, because P is then unknown
  if (state_ == kSyncLocked && lead_pending_) {
    lead_pending_ = false;
    ++miss_count_;
    ++misses_;
  } else if (state_ == kSyncLocked) {
    // Decide the pending frame on what was received
    ending_ = true;
    track_decide(symbols());
    ending_ = false;
  }

  // Acquire again from the next symbol
  interval_ended_ = false;
  first_after_acq_ = false;
  miss_count_ = 0;
  candidates_.clear();
  if (active_) start_acquisition(symbols());
  stream_start_ = symbols();
  return true;
}

void SyncModel::close_frame(const MarkerEvent& trail) {
  const MarkerEvent& lead = last_marker_;
  const int f = params_.marker_len;
  const SlotLength& code = params_.slot[lead_slot_];
  SyncFrame frame;
  frame.slot = lead_slot_;
  frame.lead = lead.offset;
  frame.trail = trail.offset;
  frame.decided_at = trail.decided_at;
  frame.slip = static_cast<int>(static_cast<int64_t>(trail.offset) -
                                static_cast<int64_t>(lead.offset) - code.frame_len);

  // Justify by the stronger marker, the leading one on a tie
  bool left = lead.strength >= trail.strength;
  frame.start = left ? lead.offset + f : trail.offset - code.cw_len;
  frame.inverted = left ? lead.inverted : trail.inverted;
  frame.time = time_[lead.offset + f - 1];
  frame.snr = last_snr_;

  uint8_t flags = 0;
  if (frame.inverted) flags |= kFlagInverted;
  if (lead.kind == kMarkerPredicted || lead.moved_on) flags |= kFlagLeadPredicted;
  if (trail.kind == kMarkerPredicted) flags |= kFlagTrailPredicted;
  if (!left) flags |= kFlagRightJustified;
  if (first_after_acq_) flags |= kFlagFirstAfterAcq;
  frame.flags = flags;

  // Refuse a frame of a slot applied after its leading marker. Within
  // kApplyBand symbols of j_a either outcome is allowed.
  bool in_flight = false;
  bool certain = false;
  bool band = false;
  for (const SlotApply& entry : slot_applies_) {
    if (entry.slot != frame.slot) continue;
    if (lead.offset < entry.first) in_flight = true;
    if (lead.offset + kApplyBand < entry.first)
      certain = true;
    else if (lead.offset <= entry.first + kApplyBand)
      band = true;
  }

  // Discard a frame whose codeword the stream end cut
  frame.cut = ending_ && frame.start + code.cw_len > symbols();
  const bool accepting = accept_[frame.slot] && !in_flight;
  frame.accepted = accepting && !frame.cut;
  frame.refused = !accepting && !frame.cut;
  if (frame.refused) ++refused_;
  if (trail_open_) {
    frame.open = true;
    note_open(lead.offset, "its trailing marker depends on the length of an applied slot");
  } else if (band && !certain && accept_[frame.slot] && !frame.cut) {
    frame.open = true;
    note_open(lead.offset, "its leading marker lies within 8 symbols of the first symbol after an apply of its slot");
  }
  if (frame.accepted) {
    frame.seq = next_seq_++;
    if (frame.slip != 0) ++slips_;
    fill_llrs(frame);
  }
  frames_.push_back(frame);
}

void SyncModel::fill_llrs(SyncFrame& frame) const {
  const int length = params_.slot[frame.slot].cw_len;
  frame.ring_llrs.resize(length);
  frame.copy_llrs.resize(length);
  for (int i = 0; i < length; ++i) {
    int r = llr_at(frame.start + i);
    frame.ring_llrs[i] = static_cast<int8_t>(r);
    frame.copy_llrs[i] = static_cast<int8_t>(frame.inverted ? -r : r);
  }
}

}  // namespace ftd
