// Transmitted symbol stream

#include "ftd_stream.h"

#include <algorithm>
#include <cstdint>

namespace ftd {

Transmitter::Transmitter(const StreamOptions& options, uint64_t seed)
    : options_(options), rng_(seed), channel_(seed ^ 0x6368616e6e656cull), slot_rng_(seed ^ 0x736c6f7473ull) {
  sign_ = options.inverted ? -1 : 1;
  set_slot_plan(options.slot_plan, options.random_slots);

  // Queue the lead-in as it is given
  if (!options.lead_in.empty()) {
    buffer_.assign(options.lead_in.begin(), options.lead_in.end());
    slots_.assign(options.lead_in.size(), 0);
    generated_ = options.lead_in.size();
    prefix_done_ = true;
  }
}

void Transmitter::set_profile(const Profile& profile, const std::vector<uint16_t>& pi) { set_slot_profile(0, profile, pi); }

void Transmitter::set_slot_profile(int slot, const Profile& profile, const std::vector<uint16_t>& pi) {
  profiles_.push_back(profile);
  tables_.push_back(pi);
  slot_profile_[slot & 1] = static_cast<int>(profiles_.size()) - 1;
}

void Transmitter::set_slot_plan(const std::vector<int>& plan, bool random) {
  plan_slots_ = plan;
  options_.random_slots = random;
}

// Keep the slot generator apart from the stream's own, so that a stream of
// one slot is the same as before slots existed
int Transmitter::draw_slot(int frame) {
  if (options_.random_slots) return static_cast<int>(slot_rng_.below(2));
  if (plan_slots_.empty()) return 0;
  return plan_slots_[static_cast<size_t>(frame) % plan_slots_.size()] & 1;
}

const SentFrame* Transmitter::frame_at(uint64_t position) const {
  auto it = std::upper_bound(sent_.begin(), sent_.end(), position,
                             [](uint64_t pos, const SentFrame& frame) { return pos < frame.marker_pos; });
  if (it == sent_.begin()) return nullptr;
  return &*(it - 1);
}

const SentFrame& Transmitter::sent_frame(int frame) {
  while (static_cast<int>(sent_.size()) <= frame) generate();
  return sent_[frame];
}

int Transmitter::slot_of_frame(int frame) { return sent_frame(frame).slot; }

void Transmitter::flush() {
  generated_ -= buffer_.size();
  buffer_.clear();
  slots_.clear();
  while (!sent_.empty() && sent_.back().marker_pos >= generated_) sent_.pop_back();
  if (!sent_.empty()) sent_.back().damaged = true;
}

int8_t Transmitter::next() {
  while (buffer_.empty()) generate();
  int8_t symbol = buffer_.front();
  buffer_.pop_front();
  last_slot_ = slots_.front();
  slots_.pop_front();
  ++position_;
  return symbol;
}

uint64_t Transmitter::codeword_position(int frame) {
  while (static_cast<int>(sent_.size()) <= frame) generate();
  return sent_[frame].codeword_pos;
}

const SentFrame* Transmitter::frame_at_marker(uint64_t marker_pos) const {
  auto it = std::lower_bound(sent_.begin(), sent_.end(), marker_pos,
                             [](const SentFrame& frame, uint64_t pos) { return frame.marker_pos < pos; });
  if (it == sent_.end() || it->marker_pos != marker_pos) return nullptr;
  return &*it;
}

void Transmitter::generate() {
  // Pick the frame's slot. A slot with no profile of its own is sent with slot 0's code.
  const int number = static_cast<int>(sent_.size());
  const int slot = draw_slot(number);
  const int index = slot_profile_[slot] >= 0 ? slot_profile_[slot] : slot_profile_[0];
  const Profile& profile = profiles_[index];
  double sigma = options_.noiseless ? 0.0 : ebn0_to_sigma(options_.ebn0_db, profile.rate());
  int amplitude = static_cast<int>(options_.amplitude);

  // Send random data ahead of the first marker. Keep it shorter than a frame
  // so that the first search interval holds a marker.
  if (!prefix_done_) {
    prefix_done_ = true;
    int longest = std::min(options_.prefix_max, profile.cw_len() / 2);
    int count = longest > 0 ? static_cast<int>(rng_.below(longest + 1)) : 0;
    std::vector<uint8_t> bits(count);
    for (auto& bit : bits) bit = static_cast<uint8_t>(rng_.bit());
    std::vector<int> symbols = to_symbols(channel_.transmit(bits, sigma), options_.amplitude, options_.saturation);
    for (int value : symbols) {
      buffer_.push_back(static_cast<int8_t>(sign_ * value));
      slots_.push_back(static_cast<uint8_t>(slot));
    }
    generated_ += symbols.size();
    if (count > 0) return;
  }

  // Encode one frame
  SentFrame frame;
  frame.number = number;
  frame.profile = index;
  frame.slot = slot;
  frame.info = random_block(profile, rng_);
  std::vector<uint8_t> codeword = encode_codeword(profile, tables_[index], frame.info);
  std::vector<uint8_t> bits = frame_bits(profile, codeword);
  std::vector<int> symbols = to_symbols(channel_.transmit(bits, sigma), options_.amplitude, options_.saturation);
  frame.marker_pos = generated_;
  frame.codeword_pos = generated_ + profile.marker_len;
  frame.inverted = sign_ < 0;

  // Replace the marker with random data
  if (std::find(options_.erased.begin(), options_.erased.end(), frame.number) != options_.erased.end()) {
    for (int i = 0; i < profile.marker_len; ++i) symbols[i] = rng_.bit() ? -amplitude : amplitude;
  }

  // Scale the marker down, noise included, so that it falls below the tracking threshold
  for (const auto& weak : options_.attenuated) {
    if (weak.first != frame.number) continue;
    for (int i = 0; i < profile.marker_len; ++i) symbols[i] = symbols[i] * weak.second / 100;
  }

  // Insert or delete symbols late in the codeword
  size_t flip_at = SIZE_MAX;
  for (const auto& slip : options_.slips) {
    if (slip.first != frame.number) continue;
    size_t position = profile.marker_len + (3 * static_cast<size_t>(profile.cw_len())) / 4;
    slip_symbols(symbols, position, slip.second, rng_, amplitude);
    frame.slip += slip.second;
    frame.damaged = true;
  }
  if (frame.number == options_.flip_frame) {
    flip_at = profile.marker_len + static_cast<size_t>(profile.cw_len()) / 2;
    frame.damaged = true;
  }
  for (size_t i = 0; i < symbols.size(); ++i) {
    if (i == flip_at) sign_ = -sign_;
    buffer_.push_back(static_cast<int8_t>(sign_ * symbols[i]));
    slots_.push_back(static_cast<uint8_t>(slot));
  }
  generated_ += symbols.size();
  sent_.push_back(frame);
}

}  // namespace ftd
