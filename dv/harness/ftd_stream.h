// Transmitted symbol stream

#pragma once

#include <cstdint>
#include <deque>
#include <vector>

#include "ftd_channel.h"
#include "ftd_code.h"

namespace ftd {

struct StreamOptions {
  double ebn0_db = 3.0;
  bool noiseless = false;
  double amplitude = 20.0;     // symbol value of a noiseless +1
  int saturation = 127;
  int prefix_max = 4000;       // noise-only symbols before the first marker
  int prefix_len = -1;         // exactly this many of them, drawn when negative
  int prefix_slot = -1;        // their slot bit, the first frame's when negative
  bool inverted = false;       // whole stream sent inverted
  int flip_frame = -1;         // polarity flips inside this frame's codeword
  std::vector<std::pair<int, int>> slips;  // frame, symbols inserted (> 0) or deleted (< 0)
  std::vector<int> erased;     // frames whose marker is sent as random data
  std::vector<int> slot_plan;  // slot of each frame, repeated; empty sends slot 0 only
  bool random_slots = false;   // draw each frame's slot instead
  std::vector<std::pair<int, int>> attenuated;  // frame, marker amplitude in percent
  std::vector<int8_t> lead_in; // sent in slot 0 ahead of the first frame, in place of the drawn prefix
};

// A frame as sent: marker then codeword, in stream positions
struct SentFrame {
  int number = 0;
  int profile = 0;             // index of the profile in force when it was generated
  int slot = 0;                // code slot, sent on s_axis_tuser with every symbol of the frame
  uint64_t marker_pos = 0;
  uint64_t codeword_pos = 0;
  std::vector<uint8_t> info;
  bool damaged = false;        // a slip or polarity change falls inside it
  int slip = 0;                // symbols inserted (> 0) or deleted (< 0) in its codeword
  bool inverted = false;       // sent with inverted polarity
};

class Transmitter {
 public:
  Transmitter(const StreamOptions& options, uint64_t seed);

  // Profile for the frames generated from now on, in slot 0 or in a given slot
  void set_profile(const Profile& profile, const std::vector<uint16_t>& pi);
  void set_slot_profile(int slot, const Profile& profile, const std::vector<uint16_t>& pi);
  void set_slot_plan(const std::vector<int>& plan, bool random);
  void add_slip(int frame, int symbols) { options_.slips.push_back({frame, symbols}); }

  // Drop what is generated but not yet sent, so the next profile starts now
  void flush();

  int8_t next();
  int last_slot() const { return last_slot_; }   // slot of the symbol next() returned
  uint64_t position() const { return position_; }
  int frames_started() const { return static_cast<int>(sent_.size()); }

  // Stream position of a frame's first codeword symbol, generating ahead as needed
  uint64_t codeword_position(int frame);

  // Frame whose marker starts at a stream position, or null
  const SentFrame* frame_at_marker(uint64_t marker_pos) const;
  const Profile& profile(int index) const { return profiles_[index]; }

  // Frame whose marker or codeword holds a stream position, or null
  const SentFrame* frame_at(uint64_t position) const;

  // Frame as sent, generating ahead as needed
  const SentFrame& sent_frame(int frame);
  int slot_of_frame(int frame);

 private:
  void generate();
  int draw_slot(int frame);

  StreamOptions options_;
  Rng rng_;
  AwgnChannel channel_;
  std::vector<Profile> profiles_;
  std::vector<std::vector<uint16_t>> tables_;
  std::deque<int8_t> buffer_;
  std::deque<uint8_t> slots_;  // slot of every buffered symbol
  int slot_profile_[2] = {-1, -1};
  std::vector<int> plan_slots_;
  Rng slot_rng_;
  int last_slot_ = 0;
  uint64_t position_ = 0;      // stream position of the next symbol handed out
  uint64_t generated_ = 0;     // stream position after the buffer
  bool prefix_done_ = false;
  int sign_ = 1;
  std::vector<SentFrame> sent_;
};

}  // namespace ftd
