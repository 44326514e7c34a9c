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

constexpr uint32_t kIdValue = 0x46544443;
constexpr uint32_t kCtrlQuiesce = 1u << 0;
constexpr uint32_t kCtrlApply = 1u << 1;
constexpr uint32_t kCtrlStatsClear = 1u << 2;
constexpr uint32_t kCtrlFlush = 1u << 3;
constexpr uint32_t kFlushIdleMask = 0x00ffffff;

constexpr uint32_t kStatusQuiesced = 1u << 0;
constexpr uint32_t kStatusProfileValid = 1u << 1;
constexpr uint32_t kStatusTableLoaded = 1u << 2;
constexpr int kStatusApplyErrShift = 4;
constexpr int kStatusSyncShift = 8;
constexpr uint32_t kStatusPolarity = 1u << 10;
constexpr uint32_t kStatusFlushing = 1u << 11;
constexpr int kStatusBusyShift = 16;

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

// Register values that write a profile, in address order
std::vector<std::pair<uint32_t, uint32_t>> profile_registers(const Profile& profile);

// Profile as the active registers describe it (labels derived later)
Profile profile_from_registers(const std::map<uint32_t, uint32_t>& shadow);

// Apply checks of the interface chapter on shadow values (0 = pass)
int apply_check(const std::map<uint32_t, uint32_t>& shadow, bool quiesced, bool table_loaded);

// Expected outcome of one register access
struct AccessResult {
  int resp = reg::kRespOkay;
  uint32_t data = 0;        // read data
  uint32_t mask = 0;        // bits of data the model predicts exactly
  bool flush = false;       // write carried CTRL.FLUSH
  bool apply = false;       // write carried CTRL.APPLY
  bool applied = false;     // and the profile was taken
  int apply_error = 0;
};

// Register file: shadows, control bits, table loading and apply. Counters,
// ring fill and engine state are timing dependent and are compared by the
// harness, not predicted here.
class RegisterModel {
 public:
  explicit RegisterModel(const BuildConfig& build);
  void reset();

  // quiesced: STATUS.QUIESCED at the access (QUIESCE set and nothing in flight)
  AccessResult write(uint32_t address, uint32_t data, uint8_t strobes, bool quiesced);
  AccessResult read(uint32_t address, bool quiesced) const;

  bool mapped(uint32_t address) const;
  bool quiesce() const { return (ctrl_ & reg::kCtrlQuiesce) != 0; }
  bool profile_valid() const { return profile_valid_; }
  bool table_loaded() const { return table_loaded_; }
  bool accept() const { return profile_valid_ && applied_table_ && !quiesce(); }
  int apply_error() const { return apply_error_; }
  uint32_t flush_idle() const { return flush_idle_; }
  uint32_t shadow(uint32_t address) const;
  const std::map<uint32_t, uint32_t>& shadows() const { return shadow_; }

  // Table as loaded: entries by index, and per word the number of inverted bits
  const std::vector<uint16_t>& table() const { return table_; }
  int word_errors(int word) const;
  bool word_stored(int word) const { return word_errors_.count(word) != 0; }
  uint32_t pi_addr() const { return pi_addr_; }
  std::vector<uint16_t> active_table() const { return active_table_; }
  const std::map<uint32_t, uint32_t>& active_shadows() const { return active_shadow_; }

 private:
  void store_word();

  BuildConfig build_;
  std::map<uint32_t, uint32_t> shadow_;
  std::map<uint32_t, uint32_t> active_shadow_;
  uint32_t ctrl_ = 0;
  uint32_t irq_enable_ = 0;
  uint32_t flush_idle_ = 0;
  int apply_error_ = 0;
  bool profile_valid_ = false;
  bool table_loaded_ = false;
  bool applied_table_ = false;   // no table change since the last apply
  uint32_t pi_addr_ = 0;
  uint32_t pi_inject_ = 0;
  std::vector<uint16_t> table_;
  std::vector<uint8_t> written_;
  std::map<int, int> word_errors_;
  std::vector<uint16_t> active_table_;
  int pending_word_ = -1;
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
  int reserved = 0;         // word 5 bits 7:2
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
// taken from the record and checked against the budget table.
class SystemModel {
 public:
  explicit SystemModel(const BuildConfig& build, const SyncOptions& options = SyncOptions());

  void reset();
  AccessResult write(uint32_t address, uint32_t data, uint8_t strobes, bool quiesced);
  // Call when a read is taken, because a PI_DATA read is counted as a table read
  AccessResult read(uint32_t address, bool quiesced);

  // Call after the beat of the write-response cycle of a taken apply
  void apply_taken();
  // Call when a CTRL write that changes QUIESCE is taken
  void update_accept() { sync_.set_accept(registers_.accept()); }

  void push_beat(const int8_t* symbols, int count, uint64_t time);

  // Symbol index preload after reset, before the first beat
  bool preload_index(uint32_t index) { return sync_.preload_index(index); }

  // End of stream; false when the trigger does nothing
  bool flush();

  const SyncModel& sync() const { return sync_; }
  const RegisterModel& registers() const { return registers_; }
  const BuildConfig& build() const { return build_; }
  const Profile& active_profile() const { return profile_; }
  const EngineParams& engine() const { return engine_; }

  // Accepted frame with sequence number seq (null when not accepted yet)
  const SyncFrame* frame(uint32_t seq) const;

  // Expected frame record of seq decoded with the given bound. A budget stop
  // at iteration budget_stop (0 = none) is allowed only when the table gives it.
  Record expected_frame(uint32_t seq, int bound, int budget_stop, EngineResult* result = nullptr) const;

  // Bounds the budget table can give (iteration maximum included)
  std::vector<int> legal_bounds() const;
  // Whether an iteration count can carry a budget stop under the table
  bool budget_stop_legal(int iteration) const;

  // Drop rules: may frame seq have been dropped by now?
  bool drop_allowed(uint32_t seq, uint64_t symbols_now, uint32_t next_seq_now) const;

  // Call when the frame record of seq leaves, as its engine has read the table
  void frame_released(uint32_t seq);

  // Active table with a corrected or uncorrectable word covering entries below N
  bool table_uncorrectable() const { return table_uncorrectable_; }
  bool table_corrected() const { return table_corrected_; }

  // Table reads since reset or STATS_CLEAR (STAT_ECC_*), and since reset or the
  // write-1-to-clear of the IRQ_STATUS bit. An apply clears neither.
  const TableReads& stat_table_reads(TableErrorKind kind) const { return stat_reads_[kind]; }
  const TableReads& irq_table_reads(TableErrorKind kind) const { return irq_reads_[kind]; }

 private:
  BuildConfig build_;
  SyncOptions options_;
  RegisterModel registers_;
  SyncModel sync_;
  Profile profile_;
  EngineParams engine_;
  bool table_uncorrectable_ = false;
  bool table_corrected_ = false;
  TableReads stat_reads_[kTableErrorKinds];
  TableReads irq_reads_[kTableErrorKinds];
  // Frames accepted before the last clear, which may have read the table before it
  size_t stat_clear_seq_ = 0;
  size_t irq_clear_seq_[kTableErrorKinds] = {0, 0};
  std::vector<size_t> by_seq_;   // index into the sync model's frames
  size_t frames_seen_ = 0;

  void collect_frames();
  void note_table_read(TableErrorKind kind, size_t seq, bool certain);
};

constexpr int kRingSymbols = 109520;
constexpr int kRingGuardLimit = 109008;
constexpr int kQueueDepth = 32;

}  // namespace ftd
