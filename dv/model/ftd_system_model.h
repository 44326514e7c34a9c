// Subsystem transaction-level model

#pragma once

#include <cstdint>
#include <map>
#include <string>
#include <vector>

#include "ftd_code.h"
#include "ftd_engine_model.h"
#include "ftd_sync_model.h"

namespace ftd {

// Build parameters of the two wrappers and the two radix-4 configurations
struct BuildConfig {
  std::string name;
  int engines = 4;
  int lanes = 2;
  bool logmap = true;
  int radix = 2;
};
BuildConfig build_config(const std::string& name);  // "large", "small", "large-r4" or "small-r4"
bool known_build(const std::string& name);

// Register map
namespace reg {
constexpr uint32_t kId = 0x000;
constexpr uint32_t kBuild = 0x004;
constexpr uint32_t kCtrl = 0x008;
constexpr uint32_t kStatus = 0x00C;
constexpr uint32_t kIrqStatus = 0x010;
constexpr uint32_t kIrqEnable = 0x014;
constexpr uint32_t kRingFill = 0x018;
constexpr uint32_t kNextSeq = 0x01C;
constexpr uint32_t kOutSeq = 0x020;
constexpr uint32_t kSymbols = 0x024;
constexpr uint32_t kFlushIdle = 0x028;
constexpr uint32_t kSlotCtrl = 0x02C;
constexpr uint32_t kSlotStatus = 0x030;
constexpr uint32_t kProfN = 0x040;
constexpr uint32_t kProfPolyA = 0x044;
constexpr uint32_t kProfPolyB = 0x048;
constexpr uint32_t kProfPunct = 0x04C;
constexpr uint32_t kProfPunctCfg = 0x050;
constexpr uint32_t kProfMarkerLen = 0x054;
constexpr uint32_t kProfMarker0 = 0x058;
constexpr uint32_t kProfDerandTaps = 0x070;
constexpr uint32_t kProfDerandSeed = 0x074;
constexpr uint32_t kProfDerandCfg = 0x078;
constexpr uint32_t kProfDec = 0x07C;
constexpr uint32_t kProfTheta = 0x080;
constexpr uint32_t kProfCrcCfg = 0x084;
constexpr uint32_t kProfCrcPoly = 0x088;
constexpr uint32_t kProfCrcInit = 0x08C;
constexpr uint32_t kProfCorr0 = 0x090;
constexpr uint32_t kProfCorr1 = 0x094;
constexpr uint32_t kProfSync = 0x098;
constexpr uint32_t kProfAcqThresh = 0x09C;
constexpr uint32_t kProfTrackThresh = 0x0A0;
constexpr uint32_t kProfGain = 0x0A4;
constexpr uint32_t kProfGainDefault = 0x0A8;
constexpr uint32_t kProfBudget0 = 0x0AC;
constexpr uint32_t kProfSlot = 0x0BC;
// Slot 1's code registers sit at slot 0's offset plus this stride
constexpr uint32_t kSlotStride = 0x200;
constexpr uint32_t kPiAddr = 0x100;
constexpr uint32_t kPiData = 0x104;
constexpr uint32_t kPiCommit = 0x108;
constexpr uint32_t kPiInject = 0x10C;
constexpr uint32_t kStatFrames = 0x140;
constexpr uint32_t kStatDropped = 0x144;
constexpr uint32_t kStatCrcFail = 0x148;
constexpr uint32_t kStatEccCorr = 0x14C;
constexpr uint32_t kStatEccUncorr = 0x150;
constexpr uint32_t kStatLocks = 0x154;
constexpr uint32_t kStatLosses = 0x158;
constexpr uint32_t kStatMisses = 0x15C;
constexpr uint32_t kStatSlips = 0x160;
constexpr uint32_t kStatIterations = 0x164;
constexpr uint32_t kStatRefused = 0x168;

constexpr uint32_t kIdValue = 0x46544443;
constexpr uint32_t kCtrlQuiesce = 1u << 0;
constexpr uint32_t kCtrlApply = 1u << 1;
constexpr uint32_t kCtrlStatsClear = 1u << 2;
constexpr uint32_t kCtrlFlush = 1u << 3;
constexpr uint32_t kCtrlApplySlot = 1u << 4;
constexpr uint32_t kFlushIdleMask = 0x00ffffff;

constexpr uint32_t kStatusQuiesced = 1u << 0;
constexpr uint32_t kStatusProfileValid = 1u << 1;
constexpr uint32_t kStatusTableLoaded = 1u << 2;
constexpr int kStatusApplyErrShift = 4;
constexpr int kStatusSyncShift = 8;
constexpr uint32_t kStatusPolarity = 1u << 10;
constexpr uint32_t kStatusFlushing = 1u << 11;
constexpr int kStatusBusyShift = 16;

constexpr uint32_t kSlotCtrlSource = 1u << 0;
constexpr uint32_t kSlotCtrlSelect = 1u << 1;
constexpr int kSlotCtrlQuiesceShift = 8;
constexpr uint32_t kSlotCtrlMask = 0x00000303;

constexpr int kSlotStatusQuiescedShift = 0;
constexpr int kSlotStatusValidShift = 4;
constexpr int kSlotStatusTableLoadedShift = 8;
constexpr int kSlotStatusReadyShift = 12;

constexpr uint32_t kProfSlotBaseMask = 0x000007ff;
constexpr uint32_t kProfSlotEnable = 1u << 16;

constexpr uint32_t kPiAddrIndexMask = 0x00003fff;
constexpr uint32_t kPiAddrSlot = 1u << 16;

constexpr int kApplyErrRegion = 13;

enum IrqBit {
  kIrqFrame = 0,
  kIrqDrop = 1,
  kIrqEccCorr = 2,
  kIrqEccUncorr = 3,
  kIrqLock = 4,
  kIrqLoss = 5,
  kIrqQuiesced = 6,
  kIrqCrcFail = 7,
  kIrqFlushed = 8,
  kIrqBits = 9
};

constexpr int kRespOkay = 0;
constexpr int kRespSlverr = 2;
}  // namespace reg

// Permutation RAM words, eight entries each
constexpr int kPiWords = 1115;

// Register values that write a profile, in address order. With slot 1 the
// code registers move by kSlotStride and the shared registers are left out.
std::vector<std::pair<uint32_t, uint32_t>> profile_registers(const Profile& profile);
std::vector<std::pair<uint32_t, uint32_t>> profile_registers(const Profile& profile, int slot);

// Whether a register offset of slot 0 is one of the per-slot code registers
bool slot_register(uint32_t address);

// Profile as the active registers describe it (labels derived later), on a
// map at slot 0's offsets
Profile profile_from_registers(const std::map<uint32_t, uint32_t>& shadow);

// Table region of a slot in permutation RAM words
struct Region {
  int base = 0;
  int n = 0;
  int words = 0;
  bool same(const Region& other) const { return base == other.base && n == other.n; }
  bool overlaps(const Region& other) const;
  bool contains(int word) const { return word >= base && word < base + words; }
};
Region slot_region(uint32_t prof_slot, uint32_t prof_n);

// Apply checks of the interface chapter on one slot's shadow values at slot
// 0's offsets (0 = pass). quiesced is STATUS.QUIESCED for an apply under
// CTRL.QUIESCE and QUIESCED s otherwise. Checks of the shared registers run
// only when shared is set (an apply under CTRL.QUIESCE). other is the active
// region of the other slot when that slot is valid, null otherwise.
int apply_check(const std::map<uint32_t, uint32_t>& shadow, bool quiesced, bool table_loaded,
                bool shared = true, const Region* other = nullptr);

// STATUS.QUIESCED and the per-slot QUIESCED0 and QUIESCED1 at an access. A
// bool gives the global value for both slots and leaves QUIESCED0 and
// QUIESCED1 of SLOT_STATUS unpredicted, which is exact while slot 1 is
// never used.
struct Quiesced {
  bool all = false;
  bool slot[2] = {false, false};
  bool per_slot = false;
  Quiesced(bool global = false) : all(global), slot{global, global} {}
  Quiesced(bool global, bool slot0, bool slot1) : all(global), slot{slot0, slot1}, per_slot(true) {}
};

// Expected outcome of one register access
struct AccessResult {
  int resp = reg::kRespOkay;
  uint32_t data = 0;        // read data
  uint32_t mask = 0;        // bits of data the model predicts exactly
  bool flush = false;       // write carried CTRL.FLUSH
  bool apply = false;       // write carried CTRL.APPLY
  bool applied = false;     // and the profile was taken
  int apply_error = 0;
  int apply_slot = 0;       // CTRL.APPLY_SLOT of the write
  bool apply_shared = false;   // the apply took the shared registers (made under CTRL.QUIESCE)
  bool apply_disabled = false; // the apply made its slot invalid
};

// Register file with the shadows of both slots, control bits, table loading
// and apply. Counters, ring fill and engine state are timing dependent and are
// compared by the harness, not predicted here.
class RegisterModel {
 public:
  explicit RegisterModel(const BuildConfig& build);
  void reset();

  AccessResult write(uint32_t address, uint32_t data, uint8_t strobes, const Quiesced& quiesced);
  AccessResult read(uint32_t address, const Quiesced& quiesced) const;

  bool mapped(uint32_t address) const;

  // CTRL.QUIESCE, and the request that holds slot s (CTRL.QUIESCE or QUIESCE_s)
  bool quiesce() const { return (ctrl_ & reg::kCtrlQuiesce) != 0; }
  bool quiesce(int slot) const;
  uint32_t slot_ctrl() const { return slot_ctrl_; }
  bool stream_slots() const { return (slot_ctrl_ & reg::kSlotCtrlSource) != 0; }
  int selected_slot() const { return (slot_ctrl_ & reg::kSlotCtrlSelect) != 0 ? 1 : 0; }

  // Per-slot state of SLOT_STATUS, of which STATUS shows slot 0
  bool profile_valid(int slot = 0) const { return valid_[slot]; }
  bool ready(int slot) const { return ready_[slot]; }
  bool table_loaded(int slot = 0) const { return table_loaded_[slot]; }
  bool accept(int slot = 0) const { return ready_[slot] && !quiesce(slot); }

  int apply_error() const { return apply_error_; }
  uint32_t flush_idle() const { return flush_idle_; }
  uint32_t shadow(uint32_t address) const;
  const std::map<uint32_t, uint32_t>& shadows() const { return shadow_; }

  // Shadow and active values of one slot's code and of the shared registers,
  // at slot 0's offsets
  std::map<uint32_t, uint32_t> shadow_profile(int slot) const;
  std::map<uint32_t, uint32_t> active_profile(int slot) const;
  const std::map<uint32_t, uint32_t>& active_shadows() const { return active_shadow_; }

  // Table regions of a slot from its shadow and its active registers
  Region shadow_region(int slot) const;
  Region active_region(int slot) const;

  // Table as loaded, with entries by absolute index (8 x word + position), and
  // per word the number of inverted bits
  const std::vector<uint16_t>& table() const { return table_; }
  int word_errors(int word) const;
  bool word_stored(int word) const { return word_errors_.count(word) != 0; }
  uint32_t pi_addr() const { return pi_addr_; }
  int pi_word() const;   // RAM word that PI_ADDR names
  int pi_slot() const { return (pi_addr_ & reg::kPiAddrSlot) != 0 ? 1 : 0; }

  // Entries 0 to N - 1 of a slot's region, as taken at its last apply
  std::vector<uint16_t> active_table(int slot = 0) const { return active_table_[slot]; }

 private:
  void store_word();
  // Word in the active region of a live slot, or past the RAM when past_end
  bool live_word(int word, const Quiesced& quiesced, bool past_end) const;
  void set_table_loaded(int slot, bool loaded);
  void clear_ready_at(int word);
  void apply(int slot, bool global, const Quiesced& quiesced, AccessResult& result);

  BuildConfig build_;
  std::map<uint32_t, uint32_t> shadow_;
  std::map<uint32_t, uint32_t> active_shadow_;
  uint32_t ctrl_ = 0;
  uint32_t slot_ctrl_ = 0;
  uint32_t irq_enable_ = 0;
  uint32_t flush_idle_ = 0;
  int apply_error_ = 0;
  bool valid_[2] = {false, false};
  bool ready_[2] = {false, false};
  bool table_loaded_[2] = {false, false};
  uint32_t pi_addr_ = 0;
  uint32_t pi_inject_ = 0;
  std::vector<uint16_t> table_;
  std::map<int, int> word_errors_;
  std::vector<uint16_t> active_table_[2];
  int pending_word_ = -1;   // part-filled word not yet stored
  int staged_word_ = 0;     // word of the last entry a PI_DATA write took
  bool committed_[2] = {false, false};   // a commit named the slot since its last apply
};

// One record of the egress stream
struct Record {
  int type = 0;             // 1 frame, 2 drop
  int reason = 0;
  int flags = 0;
  int count = 0;            // N, or frames covered by a drop record
  uint32_t seq = 0;
  uint64_t time = 0;
  int iterations = 0;
  int bound = 0;
  int errors = 0;
  uint16_t snr = 0;
  int slip = 0;
  int slot = 0;             // word 5 bit 2, 0 in a drop record
  int reserved = 0;         // word 5 bits 7:3
  int crc = 0;
  std::vector<uint32_t> payload;

  std::vector<uint32_t> words() const;
  std::string header_text() const;
};
constexpr int kRecordFrame = 1;
constexpr int kRecordDrop = 2;
constexpr int kReasonTable = 5;
constexpr int kReasonDropped = 6;
constexpr int kHeaderWords = 6;

// Parse the words of one record (the last carried tlast); false with a reason
bool parse_record(const std::vector<uint32_t>& words, Record& record, std::string& error);

// Field-by-field comparison; returns one line per difference
std::vector<std::string> compare_records(const Record& expected, const Record& seen);

// Permutation word reads of one kind since the last clear of a counter or an
// interrupt bit. Counts depend on timing, so only zero and nonzero are known.
struct TableReads {
  bool certain = false;    // a read was counted
  bool possible = false;   // a read may have been counted
};
enum TableErrorKind { kTableCorrected = 0, kTableUncorrectable = 1, kTableErrorKinds = 2 };

// Subsystem model: symbols and register accesses in, records out. Frame
// records are exact. Drops, grouping and budget caps depend on timing, so
// drops are checked against the rules that allow them and capped bounds are
// taken from the record and checked against the budget table. Every
// accepted frame carries its slot and is decoded with that slot's active
// profile and table.
class SystemModel {
 public:
  explicit SystemModel(const BuildConfig& build, const SyncOptions& options = SyncOptions());

  void reset();
  AccessResult write(uint32_t address, uint32_t data, uint8_t strobes, const Quiesced& quiesced);
  // Call when a read is taken, because a PI_DATA read is counted as a table read
  AccessResult read(uint32_t address, const Quiesced& quiesced);

  // Call after the beat of the write-response cycle of a taken apply. A
  // shared apply restarts the synchronizer, an apply of one slot does not.
  void apply_taken();
  // Acceptance follows every write, and this call is kept for the bench
  void update_accept();

  // tuser is s_axis_tuser of the beat. In register mode SLOT_CTRL.SELECT
  // as the model holds it is taken instead
  void push_beat(const int8_t* symbols, int count, uint64_t time, int tuser = 0);

  // Symbol index preload after reset, before the first beat
  bool preload_index(uint32_t index) { return sync_.preload_index(index); }

  // End of stream; false when the trigger does nothing
  bool flush();

  const SyncModel& sync() const { return sync_; }
  const RegisterModel& registers() const { return registers_; }
  const BuildConfig& build() const { return build_; }
  const Profile& active_profile(int slot = 0) const { return profile_[slot]; }
  const EngineParams& engine(int slot = 0) const { return engine_[slot]; }

  // Accepted frame with sequence number seq (null when not accepted yet)
  const SyncFrame* frame(uint32_t seq) const;

  // Whether an accepted frame of the slot has a sequence number at or past
  // first_open (the first not yet released), for QUIESCED0 and QUIESCED1
  bool slot_in_flight(int slot, uint32_t first_open) const;

  // Expected frame record of seq decoded with the given bound. A budget stop
  // at iteration budget_stop (0 = none) is allowed only when the table gives it.
  Record expected_frame(uint32_t seq, int bound, int budget_stop, EngineResult* result = nullptr) const;

  // Bounds the budget table can give a frame of the slot (its iteration
  // maximum included), and whether an iteration count can carry a budget stop
  std::vector<int> legal_bounds(int slot = 0) const;
  bool budget_stop_legal(int iteration, int slot = 0) const;

  // Drop rules: may frame seq have been dropped by now?
  bool drop_allowed(uint32_t seq, uint64_t symbols_now, uint32_t next_seq_now) const;

  // Call when the frame record of seq leaves, as its engine has read the table
  void frame_released(uint32_t seq);

  // Active table of the slot with a corrected or uncorrectable word covering entries below N
  bool table_uncorrectable(int slot = 0) const { return table_uncorrectable_[slot]; }
  bool table_corrected(int slot = 0) const { return table_corrected_[slot]; }

  // Table reads since reset or STATS_CLEAR (STAT_ECC_*), and since reset or the
  // write-1-to-clear of the IRQ_STATUS bit. An apply clears neither.
  const TableReads& stat_table_reads(TableErrorKind kind) const { return stat_reads_[kind]; }
  const TableReads& irq_table_reads(TableErrorKind kind) const { return irq_reads_[kind]; }

 private:
  BuildConfig build_;
  SyncOptions options_;
  RegisterModel registers_;
  SyncModel sync_;
  Profile profile_[kSlots];
  EngineParams engine_[kSlots];
  bool table_uncorrectable_[kSlots] = {false, false};
  bool table_corrected_[kSlots] = {false, false};
  AccessResult last_apply_;
  TableReads stat_reads_[kTableErrorKinds];
  TableReads irq_reads_[kTableErrorKinds];
  // Frames accepted before the last clear, which may have read the table before it
  size_t stat_clear_seq_ = 0;
  size_t irq_clear_seq_[kTableErrorKinds] = {0, 0};
  std::vector<size_t> by_seq_;   // index into the sync model's frames
  size_t frames_seen_ = 0;

  void collect_frames();
  void take_slot(int slot);
  void note_table_read(TableErrorKind kind, size_t seq, bool certain);
};

constexpr int kRingSymbols = 109520;
constexpr int kRingGuardLimit = 109008;
constexpr int kQueueDepth = 32;

}  // namespace ftd
