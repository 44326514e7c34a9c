// Ingress and synchronizer model

#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "ftd_channel.h"

namespace ftd {

struct Profile;

constexpr int kSlots = 2;

// Codeword length of one code slot as ftd_sync uses it
struct SlotLength {
  bool valid = false;
  int cw_len = 0;                // C_s
  int frame_len = 0;             // B_s = F + C_s
};

// Active profile as ftd_in and ftd_sync see it, one field per ftd_csr_* value
struct SyncParams {
  int marker_len = 96;           // F
  std::vector<uint8_t> marker;   // m_0 first, F bits
  int cw_len = 0;                // C of the longer frame of the valid slots
  int frame_len = 0;             // B_max, the longer B of the valid slots
  SlotLength slot[kSlots];
  int conf_count = 1;            // confirmation count, 1 to 4
  int miss_limit = 3;            // 1 to 15
  int acq_thresh = 0;            // on |acc|
  int track_thresh = 0;          // on |c_peak|
  int gain_scale = 128;          // K
  bool gain_fixed = false;
  int gain_default = 4096;
  int gain_avg = 4;              // A, averaging over 2^A markers

  // Set one slot and update B_max, which is slot 0's B when no slot is valid
  void set_slot(int index, const SlotLength& length);
  int frame_len_of(int index) const { return slot[index].frame_len; }
};

// Shared fields from the profile, with the profile's code in slot 0 and slot 1 invalid
SyncParams sync_params(const Profile& profile);
SlotLength slot_length(const Profile& profile);

// STATUS.SYNC_STATE encoding
enum SyncState { kSyncIdle = 0, kSyncAcquiring = 1, kSyncLocked = 2 };

// How a marker position was decided
enum MarkerKind {
  kMarkerAcquired = 0,   // acquisition winner, lock declared there
  kMarkerLocated = 1,    // window peak at or above the tracking threshold
  kMarkerPredicted = 2   // miss: taken at P with the previous polarity
};

// Strength of the acquisition winner when it leads a frame. The candidate
// store keeps only acc, so the default is |acc|; the other choice is |c| at
// the winning offset itself. Both agree when the confirmation count is 1.
enum WinnerStrength { kWinnerAcc = 0, kWinnerLastCorr = 1 };

struct SyncOptions {
  int winner_strength = kWinnerAcc;
};

// One marker decision, in stream order
struct MarkerEvent {
  int kind = kMarkerLocated;
  uint64_t offset = 0;       // M, index of the first marker symbol
  uint64_t decided_at = 0;   // index of the last symbol the decision needed
  int32_t corr = 0;          // c at M (0 when predicted)
  int32_t acc = 0;           // acquisition sum (acquired only)
  uint32_t energy = 0;       // e at M (0 when predicted)
  uint32_t strength = 0;     // s used for justification
  bool inverted = false;     // marker polarity
  int miss_count = 0;        // after this decision
  bool loss = false;         // this miss reached the limit; no frame issued
  bool reported = false;     // located in tracking: position, |c| and e go to ftd_in
  uint16_t gain = 0;         // G after summing this marker (reported only)
  uint16_t snr = 0;          // E after summing this marker (reported only)
  bool restart = false;      // polarity change: this marker restarted the average
  bool moved_on = false;     // acquired after the winner's chain moved on, so predicted
  uint64_t gain_from = 0;    // M + F, first index quantized with gain (reported only)
};

// One acquisition attempt of n_conf search intervals from j0, each ending at
// its own offset B_max - 1 with the B_max in force. Each candidate follows its
// own chain of markers.
struct AcqAttempt {
  uint64_t j0 = 0;
  int first_len = 0;         // B_max at the start of the attempt
  uint64_t end = 0;          // E, the last offset of the last interval
  uint64_t decided_at = 0;   // index of the last symbol of offset E
  bool locked = false;
  uint64_t winner = 0;       // original offset l of the winner
  uint64_t winner_last = 0;  // offset of the winner's last confirmed marker
  int32_t acc = 0;
  uint64_t candidates[8] = {};  // kept offsets, strongest first
  int kept = 0;
};

// Frame flags, header word 0 bits 23:16
enum FrameFlag {
  kFlagInverted = 1 << 0,
  kFlagLeadPredicted = 1 << 1,
  kFlagTrailPredicted = 1 << 2,
  kFlagRightJustified = 1 << 3,
  kFlagFirstAfterAcq = 1 << 4
};

// A frame closed by a tracked marker. Frames closed while ftd_csr_accept of
// their slot is low are listed as refused, with no sequence number. A frame
// whose slot is invalid is listed as refused with no trailing marker.
struct SyncFrame {
  bool accepted = false;
  bool refused = false;      // counted in STAT_REFUSED
  bool invalid_slot = false; // slot not valid, so no trail and no codeword
  int slot = 0;              // slot bit of symbol lead + F + 16
  uint32_t seq = 0;          // ftd_sync_desc_seq
  uint64_t start = 0;        // ftd_sync_desc_start is symbol_index(start)
  uint64_t lead = 0;         // M0
  uint64_t trail = 0;        // M1
  uint64_t decided_at = 0;   // index of the last symbol the trailing window needed
  uint64_t time = 0;         // ftd_sync_desc_time
  uint16_t snr = 0;          // ftd_sync_desc_snr
  int slip = 0;              // ftd_sync_desc_slip
  uint8_t flags = 0;         // ftd_sync_desc_flags
  bool inverted = false;
  bool cut = false;          // stream ended inside its codeword; discarded
  bool open = false;         // outcome left open by a one-slot apply, see open_outcomes()
  std::vector<int8_t> ring_llrs;  // C LLRs as the ring holds them
  std::vector<int8_t> copy_llrs;  // C LLRs as ftd_ring_copy_data carries them
};

// Bit-exact model of ftd_in and ftd_sync. Feed it every ingress beat taken
// after reset, and the apply and accept changes at the point in the stream
// where they fall; results are available as soon as the symbols that decide
// them have been pushed.
class SyncModel {
 public:
  explicit SyncModel(const SyncOptions& options = SyncOptions());

  // rst_n: symbol index 0, idle, default gain, estimate 0, sequence 0
  void reset();

  // Successful apply. j0 is the index of the next symbol pushed, so call it
  // after the beat of the write-response cycle and before the beats after it.
  void apply(const SyncParams& params);

  // Apply of one slot that leaves the shared registers, the lock and the
  // candidates alone. j_a is the index of the next symbol pushed, as j0 is
  // for apply(). A slot sample taken before j_a keeps the old length and
  // one from j_a on takes the new. The specification leaves a sample within
  // 12 symbols before j_a order free, which the model does not flag. A frame
  // of that slot led by a marker before j_a whose trailing marker
  // is decided later is refused. An attempt in progress takes the new B_max
  // for the end of its search interval in progress and for the intervals
  // after it. When the interval has already passed its new end, it ends at
  // once on the last offset correlated, and a lock is declared in this call.
  void apply_slot(int slot, const SlotLength& length);

  // ftd_csr_accept of both slots, or of one, for every frame decided by a
  // symbol pushed from now on
  void set_accept(bool accept);
  void set_accept(int slot, bool accept);
  bool accepting(int slot) const { return accept_[slot]; }

  // One ingress beat of count symbols (the lower index first), its time and
  // the slot bit that ftd_in carries with it
  void push_beat(const int8_t* symbols, int count, uint64_t time, int slot = 0);

  // End of stream after the last symbol pushed. The pending frame is decided
  // on the markers received, and acquisition restarts at the next symbol.
  // Returns false, changing nothing, when no symbol came since the last
  // flush, reset or apply.
  bool flush();
  bool flush_armed() const { return symbols() != stream_start_; }
  uint64_t flushes() const { return flushes_; }

  // Index preload of the wrap tests, after reset and before the first symbol.
  // Positions in this model still count from 0. Returns false, changing
  // nothing, once a symbol has been pushed.
  bool preload_index(uint32_t index);

  // Symbol index of a stream position, modulo 2^32 as ftd_in_symbols, the
  // descriptor start and SYMBOLS carry it
  uint32_t symbol_index(uint64_t position) const { return static_cast<uint32_t>(index_base_ + position); }

  // Stream so far
  uint64_t symbols() const { return static_cast<uint64_t>(symbol_.size()); }
  int8_t symbol_at(uint64_t index) const { return symbol_[index]; }
  int slot_at(uint64_t index) const { return slot_[index]; }
  uint64_t time_at(uint64_t index) const { return time_[index]; }

  // Ingress: gain in force and quantized LLR (ftd_in_llr_data) per index
  uint16_t gain_at(uint64_t index) const;
  int llr_at(uint64_t index) const;

  // Correlation and energy of offset j (needs symbol j + F - 1)
  int32_t correlation(uint64_t offset) const;
  uint32_t energy(uint64_t offset) const;

  // Decisions so far, in order
  const std::vector<MarkerEvent>& markers() const { return markers_; }
  const std::vector<AcqAttempt>& attempts() const { return attempts_; }
  const std::vector<SyncFrame>& frames() const { return frames_; }

  // Decisions whose outcome the specification leaves to the design, so that
  // the model cannot follow it: a frame led within 8 symbols of j_a that
  // would otherwise be accepted, a trailing marker that the window of the
  // slot's length before the apply and the one after it decide apart, a
  // search interval whose old or new end lies within 8 offsets of the first
  // offset correlated after an apply that moved it (also when that interval
  // ended, or its attempt was decided, just before), an offset that the first
  // search interval of either B_max would keep, and an attempt cut short by
  // such an apply whose outcome changes when its end moves by up to 8 offsets
  uint64_t open_outcomes() const { return open_outcomes_; }
  uint64_t last_open_lead() const { return last_open_lead_; }
  const std::string& last_open_outcome() const { return last_open_outcome_; }

  // Status and statistics as the registers show them
  int state() const { return state_; }
  bool polarity() const { return polarity_; }
  uint32_t next_seq() const { return next_seq_; }
  uint64_t locks() const { return locks_; }
  uint64_t losses() const { return losses_; }
  uint64_t misses() const { return misses_; }
  uint64_t slips() const { return slips_; }   // accepted frames with slip != 0
  uint64_t refused() const { return refused_; }  // STAT_REFUSED
  uint16_t last_snr() const { return last_snr_; }
  const SyncParams& params() const { return params_; }

  // Index of the symbol that completes the next tracking decision. While
  // acquiring, or before the slot of the next frame is sampled, it is the
  // earliest index at which a frame could close.
  uint64_t next_decision() const;

  // Averaged marker statistics
  const MarkerAverage& average() const { return average_; }

  // Arithmetic of the arithmetic chapter (single marker)
  static int quantize(int symbol, int gain);
  static uint16_t gain_from_stats(int32_t corr, uint32_t energy, int marker_len,
                                  int gain_scale);
  static uint16_t snr_from_stats(int32_t corr, uint32_t energy, int marker_len);

  // Candidate order: larger magnitude first, then the smaller offset
  static bool stronger(int64_t magnitude_a, uint64_t offset_a,
                       int64_t magnitude_b, uint64_t offset_b);

 private:
  struct Candidate {
    uint64_t origin = 0;
    int32_t key = 0;         // |c| at the original offset, which orders the store
    int32_t acc = 0;
    int32_t last_corr = 0;
    uint32_t energy = 0;
    uint64_t last = 0;       // offset of the last marker summed
    uint64_t next = 0;       // offset of the next confirmation, once sampled
    bool sampled = false;
    bool dropped = false;    // sampled a slot that is not valid
    bool moved = false;      // complete, and m moved on past the last confirmation
    int summed = 1;
  };
  struct GainStep {
    uint64_t from = 0;
    uint16_t gain = 0;
  };
  // One-slot apply whose in-flight frames may still be decided
  struct SlotApply {
    int slot = 0;
    uint64_t first = 0;      // j_a
    int before = 0;          // B of the slot before the apply, 0 when it was not valid
    int after = 0;           // B after it, 0 when the slot is not valid
  };
  struct WindowPeak {
    bool located = false;
    uint64_t offset = 0;
    int32_t corr = 0;
  };

  void move_attempt_end();
  void set_interval_end(uint64_t last);
  bool first_interval_keeps(uint64_t offset) const;
  void check_cut_end(uint64_t end);
  void process_offset(uint64_t offset);
  void acquire_offset(uint64_t offset);
  void end_interval(uint64_t offset);
  void sample_chains(uint64_t offset);
  void candidate_complete(const Candidate& kept);
  void candidate_removed(const Candidate& kept);
  void lead_decided(uint64_t decided_at);
  void take_lead_slot(int slot);
  void track_decide(uint64_t received = UINT64_MAX);
  WindowPeak window_peak(uint64_t predicted, uint64_t received) const;
  std::vector<uint64_t> trail_positions() const;
  uint64_t decision_offset() const;
  void note_open(uint64_t lead, const std::string& what);
  void start_acquisition(uint64_t j0);
  void close_frame(const MarkerEvent& trail);
  void fill_llrs(SyncFrame& frame) const;

  SyncOptions options_;
  SyncParams params_;
  bool active_ = false;
  bool accept_[kSlots] = {false, false};
  int state_ = kSyncIdle;
  bool polarity_ = false;

  uint32_t index_base_ = 0;    // symbol index of position 0
  std::vector<int8_t> symbol_;
  std::vector<uint8_t> slot_;
  std::vector<uint64_t> time_;
  std::vector<int64_t> energy_prefix_;   // sum of y^2 over indices below i
  std::vector<GainStep> gain_steps_;     // ascending from

  // Acquisition
  uint64_t acq_j0_ = 0;
  int acq_first_ = 0;          // B_max at the start of the attempt
  uint64_t acq_first_end_ = 0; // past the first search interval
  int acq_interval_ = 0;       // search interval in progress, 0 to n_conf - 1
  uint64_t acq_interval_start_ = 0;
  uint64_t acq_interval_end_ = 0;  // its last offset, with the B_max in force
  uint64_t acq_end_ = 0;       // E while B_max does not change
  bool interval_ended_ = false;  // a search interval has ended since the last apply or flush
  uint64_t ended_at_ = 0;      // last offset of the search interval that ended last
  bool acq_cut_ = false;       // an interval ended at once, so E is known to within 8 offsets
  uint64_t moved_from_ = 0;    // offsets from here to moved_to_ lie between
  uint64_t moved_to_ = 0;      // the first intervals of the old and new B_max
  int32_t cut_winner_ = 0;     // |acc| of the winner of a cut first interval
  uint64_t cut_winner_origin_ = 0;
  uint64_t cut_from_ = 0;      // offsets after its end that the design may still rank
  uint64_t cut_to_ = 0;
  int followed_ = -1;          // candidate whose next window is followed
  bool force_predicted_ = false;
  std::vector<Candidate> candidates_;
  bool best_valid_ = false;    // a candidate has completed in this attempt
  bool best_lost_ = false;     // the strongest of them was dropped or pushed out
  Candidate best_;             // the strongest complete candidate, as it completed

  // Tracking
  uint64_t predicted_ = 0;     // P
  bool lead_pending_ = false;  // slot of the frame after the lead not sampled yet
  uint64_t lead_decided_ = 0;
  int lead_slot_ = 0;
  bool trail_open_ = false;    // the pending trailing marker depends on the length taken
  int miss_count_ = 0;
  MarkerEvent last_marker_;
  bool first_after_acq_ = false;
  uint16_t last_snr_ = 0;
  MarkerAverage average_;

  std::vector<MarkerEvent> markers_;
  std::vector<AcqAttempt> attempts_;
  std::vector<SyncFrame> frames_;
  uint32_t next_seq_ = 0;
  uint64_t locks_ = 0;
  uint64_t losses_ = 0;
  uint64_t misses_ = 0;
  uint64_t slips_ = 0;
  uint64_t refused_ = 0;
  std::vector<SlotApply> slot_applies_;
  uint64_t open_outcomes_ = 0;
  uint64_t last_open_lead_ = 0;
  std::string last_open_outcome_;

  // Stream end
  uint64_t stream_start_ = 0;  // symbols at the last flush, reset or apply
  bool ending_ = false;
  uint64_t flushes_ = 0;
};

}  // namespace ftd
