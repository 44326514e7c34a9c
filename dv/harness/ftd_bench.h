// Top-level bench

#pragma once

#include <cstdint>
#include <functional>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "ftd_register_lag.h"
#include "ftd_stream.h"
#include "ftd_system_model.h"

class VerilatedContext;
class Vftd_dut;

namespace ftd {

// Code slot fields, on the model's register map
namespace slotreg {
constexpr int kRecordSlotBit = 2;   // header word 5
constexpr uint32_t quiesce(int slot) { return 1u << (reg::kSlotCtrlQuiesceShift + slot); }
constexpr uint32_t quiesced(int slot) { return 1u << (reg::kSlotStatusQuiescedShift + slot); }
constexpr uint32_t valid(int slot) { return 1u << (reg::kSlotStatusValidShift + slot); }
constexpr uint32_t table_loaded(int slot) { return 1u << (reg::kSlotStatusTableLoadedShift + slot); }
constexpr uint32_t ready(int slot) { return 1u << (reg::kSlotStatusReadyShift + slot); }
constexpr uint32_t slot_address(int slot, uint32_t address) { return slot ? address + reg::kSlotStride : address; }
constexpr int region_words(int n) { return (n + 7) / 8; }
}  // namespace slotreg

enum SlotSource { kSlotRegister = 0, kSlotStream = 1 };

enum IngressPattern { kIngressAuto = 0, kIngressLine, kIngressGaps };
enum EgressPattern { kEgressReady = 0, kEgressRandom, kEgressBursty, kEgressStall, kEgressLong };
enum WriteOrder { kOrderTogether = 0, kOrderAddressFirst, kOrderDataFirst, kOrderRandom };

struct BenchOptions {
  std::string build = "large";
  uint64_t seed = 1;
  int ingress = kIngressAuto;
  double duty = 1.0;               // ingress beats per cycle for gaps and auto
  int egress = kEgressReady;
  uint32_t stall_max = 300000;     // longest stall of the long pattern
  uint64_t poll = 0;               // cycles between counter polls, 0 for none
  bool probe = true;               // register reads at the lag bound after events
  int write_order = kOrderRandom;
  bool random_response_ready = true;
  bool allow_drops = false;
  uint64_t watchdog = 2000000;     // cycles without progress
  uint64_t max_cycles = 400000000;
  int max_errors = 20;
  bool verbose = false;
  bool rand_reset = true;
  int slot_source = kSlotRegister;
  std::vector<std::string> plusargs;
};

// Totals of one run
struct BenchCounts {
  uint64_t frame_records = 0;
  uint64_t drop_records = 0;
  uint64_t dropped_frames = 0;
  uint64_t crc_fail = 0;
  uint64_t iterations = 0;
  uint64_t matched = 0;           // frame records equal to the model
  uint64_t decoded_as_sent = 0;   // and equal to the transmitted block
  uint64_t sent_known = 0;        // frame records whose transmitted block is known
  uint64_t first_known = 0;       // such records of first frames after acquisition, counted apart
  uint64_t first_as_sent = 0;     // and of them decoded as sent
  uint64_t first_release = 0;     // cycle of the first frame record header
  uint64_t last_release = 0;
  uint64_t released_bits = 0;     // N of every frame record after the first
  std::vector<uint64_t> release_cycles;  // header cycle of every frame record
  std::vector<uint64_t> release_bits;    // and its N
  std::vector<int> release_slots;        // and its SLOT bit
  uint64_t ready_gap_max = 0;     // longest gap inside a record with the sink ready
  uint64_t ready_gaps = 0;        // cycles of such gaps
  uint64_t ready_resumes = 0;     // cycles inside a record in which the sink became ready
  uint64_t polls = 0;             // counter reads checked in traffic
  uint64_t probes = 0;            // of them, reads timed from an event
  uint64_t probes_at_bound = 0;   // and taken exactly at the lag bound
  uint64_t slot_records[2] = {0, 0};   // frame records by the SLOT bit
  uint64_t slot_switches = 0;     // frame records whose slot differs from the record before
  uint64_t select_writes = 0;     // SLOT_CTRL.SELECT writes made for the slot plan
};

class Bench {
 public:
  Bench(const BenchOptions& options, const StreamOptions& stream, int argc, char** argv);
  ~Bench();

  // Clock
  void step();
  void run(uint64_t cycles);
  bool run_until(const std::function<bool()>& done, uint64_t limit, const std::string& what);
  uint64_t cycle() const { return cycle_; }

  // Reset: pulse rst_n low for cycles, model reset at the falling edge
  void assert_reset();
  void release_reset();
  bool active() const { return active_; }
  uint64_t resets() const { return resets_; }
  uint64_t first_active_cycle() const { return first_active_cycle_; }

  // Symbol index preload, after reset and before the first beat. It writes
  // the index registers of ftd_in and ftd_sync and the plumbing checker's
  // count, and the model's index. False when a register is not found.
  bool preload_index(uint32_t index);
  // Symbols still to be sent ahead of a frame's first codeword symbol
  uint64_t symbols_before_codeword(int frame) { return transmitter_.codeword_position(frame) - transmitter_.position(); }

  // Register access, blocking. Returns the response and checks it against the model.
  int write(uint32_t address, uint32_t data, uint8_t strobes = 0xf);
  uint32_t read(uint32_t address, int* resp = nullptr);
  // Post without waiting, then wait for both
  void post_write(uint32_t address, uint32_t data, uint8_t strobes = 0xf, int order = kOrderTogether);
  void post_read(uint32_t address);
  bool wait_axi(uint64_t limit = 2000);
  uint32_t last_read_data() const { return last_read_data_; }
  int last_read_resp() const { return last_read_resp_; }
  int last_write_resp() const { return last_write_resp_; }
  uint64_t write_taken_cycle() const { return write_taken_cycle_; }
  uint64_t read_taken_cycle() const { return read_taken_cycle_; }

  // Configuration
  // Load a table. With inject_kind 1 to 3 the word inject_word is stored with
  // one data bit, a data and a check bit, or one check bit inverted.
  void load_table(const std::vector<uint16_t>& pi, int inject_word = -1, int inject_kind = 0);
  void write_profile(const Profile& profile);
  bool apply();
  void set_quiesce(bool quiesce);
  bool wait_quiesced(uint64_t limit);
  void quiesce_between_frames();

  // Code slots. The profile of slot 1 writes its code registers only, unless
  // link is set. The register-mode slot of each frame is written to
  // SLOT_CTRL.SELECT by the bench while the frame before it is sent.
  void write_slot_profile(int slot, const Profile& profile, uint32_t base, bool enable, bool link);
  void write_slot_enable(int slot, uint32_t base, bool enable);
  void load_slot_table(int slot, const std::vector<uint16_t>& pi, int inject_word = -1, int inject_kind = 0);
  int apply_slot(int slot, bool quiesce);
  void set_slot_source(int source);
  void set_slot_quiesce(int slot, bool quiesce);
  // Set or clear the quiesce requests of the slots in mask with one SLOT_CTRL write, posted without waiting
  void post_slot_quiesce(int mask, bool quiesce);
  uint32_t slot_ctrl() const { return slot_ctrl_; }
  void set_transmit_slot(int slot, const Profile& profile, const std::vector<uint16_t>& pi);
  void set_slot_plan(const std::vector<int>& plan, bool random) { transmitter_.set_slot_plan(plan, random); }
  // Symbols inserted (> 0) or deleted late in the codeword of a frame not yet generated
  void add_slip(int frame, int symbols) { transmitter_.add_slip(frame, symbols); }
  bool has_slot_port() const;
  int sent_slot(int frame) { return transmitter_.slot_of_frame(frame); }
  int frames_sent() const { return transmitter_.frames_started(); }
  uint64_t transmit_position() const { return transmitter_.position(); }
  uint64_t sent_marker_position(int frame) { return transmitter_.sent_frame(frame).marker_pos; }
  // Slot as sent at the sample point of a frame that leads at a model position
  int slot_of_lead(uint64_t lead) const;
  // Sent frame whose marker or codeword holds a stream position, or null, and the N it was encoded with
  const SentFrame* sent_frame_at(uint64_t position) const { return transmitter_.frame_at(position); }
  int sent_n(const SentFrame& frame) const { return transmitter_.profile(frame.profile).n; }
  uint32_t outstanding_in_slot(int slot) const;
  // Stream position of the marker after the frame that leads at a model
  // position, and the codeword length of the frame that marker leads
  bool next_frame_span(uint64_t lead, uint64_t& marker_pos, uint64_t& codeword_len);
  // Ingress and egress
  void set_ingress(bool enable) { ingress_enabled_ = enable; }
  void set_duty(double duty) { options_.duty = duty; }
  void set_egress(int pattern) { options_.egress = pattern; }
  void set_transmit_profile(const Profile& profile, const std::vector<uint16_t>& pi, bool at_once = false);
  void set_ingress_pattern(int pattern) { options_.ingress = pattern; }

  // Observer of every record after the bench has checked it. The model frame
  // and the sent frame are null where they are not known.
  using RecordHook = std::function<void(const Record&, const SyncFrame*, const SentFrame*)>;
  void set_record_hook(const RecordHook& hook) { record_hook_ = hook; }
  const RecordHook& record_hook() const { return record_hook_; }

  // Observer called once per cycle while the block is out of reset, with the
  // values the flops take at the coming edge
  using CycleHook = std::function<void(uint64_t cycle)>;
  void set_cycle_hook(const CycleHook& hook) { cycle_hook_ = hook; }

  // Public 1-bit variables of the design with this name, each with its scope,
  // sorted by scope name
  struct PublicBit {
    std::string scope;
    const uint8_t* value;
  };
  std::vector<PublicBit> public_bits(const std::string& name) const;
  // Scope of ftd_top, with a trailing dot
  std::string top_scope() const;

  // Stream end: stop the input at a stream position, and the flush as the bench expects it
  void stop_ingress_at(uint64_t position) { stop_at_ = position; }
  bool ingress_enabled() const { return ingress_enabled_; }
  uint64_t stream_position(uint64_t index) const;
  uint64_t last_beat_cycle() const { return last_beat_cycle_; }
  bool flush_expected() const { return flush_scheduled_; }
  bool flushing_now() const;
  uint64_t flush_start_cycle() const { return flush_start_; }   // first cycle with FLUSHING 1
  uint64_t flush_end_cycle() const { return flush_end_; }       // first cycle with FLUSHING 0 again
  uint64_t flushes() const { return flush_count_; }
  uint64_t irq_rise_cycle() const { return irq_rise_cycle_; }

  // Register lag: the beat cycle of the model's last synchronizer decision,
  // and the probes of a register taken exactly at its bound
  uint64_t last_decision_cycle() const { return last_decision_cycle_; }
  uint64_t probes_at_bound(uint32_t address) const;
  void clear_flushed();

  // Checks
  void error(const std::string& text);
  void abort(const std::string& text);   // an error that ends the run
  void note(const std::string& text);
  int errors() const { return errors_; }
  bool aborted() const { return aborted_; }
  uint32_t outstanding() const;
  bool quiesced_now() const;
  Quiesced quiesced_state() const;
  void clear_interrupts();
  void final_checks(bool clear_stats);
  void check_statistics(const std::string& when);

  SystemModel& model() { return model_; }
  const BenchCounts& counts() const { return counts_; }
  const BenchOptions& options() const { return options_; }
  uint32_t expected_seq() const { return expected_seq_; }
  size_t partial_words() const { return record_words_.size(); }
  // First cycle in which the last record taken, or the one now offered, had m_axis_tvalid high
  uint64_t record_offered_cycle() const { return record_offered_cycle_; }
  uint64_t discarded_records() const { return discarded_records_; }
  uint64_t symbols_presented() const { return symbols_presented_; }

 private:
  struct WriteState {
    bool busy = false;
    uint32_t address = 0;
    uint32_t data = 0;
    uint8_t strobes = 0xf;
    int order = kOrderTogether;
    bool address_done = false;
    bool data_done = false;
    bool taken = false;
    bool response_seen = false;
    AccessResult expect;
    uint64_t posted = 0;
    bool select = false;          // posted by the bench for the slot plan
    int select_frame = 0;
    uint64_t select_deadline = 0; // stream position the beats must not pass before it is taken
  };
  struct ReadState {
    bool busy = false;
    uint32_t address = 0;
    bool taken = false;
    AccessResult expect;
    uint64_t posted = 0;
    bool quiesce_stable = true;
    bool poll = false;
    bool probe = false;
    uint64_t probe_due = 0;
    uint64_t taken_cycle = 0;
  };
  struct SyncSeen {
    uint64_t locks = 0;
    uint64_t losses = 0;
    uint64_t misses = 0;
    uint64_t slips = 0;
    uint64_t refused = 0;
    uint32_t next_seq = 0;
    int state = 0;
    bool polarity = false;
  };
  struct Probe {
    uint32_t address;
    uint64_t due;
  };
  struct Sample {
    bool rst_n = false;
    bool beat = false;
    uint32_t tdata = 0;
    uint64_t time = 0;
    bool tvalid = false;
    bool tready = false;
    uint32_t odata = 0;
    bool olast = false;
    bool awvalid = false, awready = false, wvalid = false, wready = false;
    bool bvalid = false, bready = false;
    int bresp = 0;
    bool arvalid = false, arready = false, rvalid = false, rready = false;
    int rresp = 0;
    uint32_t rdata = 0;
    bool irq = false;
    int tuser = 0;
  };

  Sample sample() const;
  void check_outputs(const Sample& now);
  void process(const Sample& now);
  void drive();
  void stop_ingress();
  void trigger_flush(const std::string& trigger, uint64_t start);
  void begin_flush();
  bool discard_beat();
  void check_open_outcomes();
  bool flush_near() const;
  void watch_stream_end(const Sample& now);
  void power_up();
  void handle_record();
  void check_frame_record(const Record& record, int slot);
  void check_drop_record(const Record& record, int slot);
  void check_record_slot(uint32_t seq, const SyncFrame& frame, int slot);
  void compare_read(uint32_t data, int resp);
  void post_poll();
  void check_poll(uint32_t data);
  void check_lag(uint32_t address, uint32_t data);
  void restart_lag(bool stats_only);
  void clear_statistics();
  void track_sync(uint64_t due);
  void track_record(const BenchCounts& before);
  void schedule_probe(const std::vector<uint32_t>& candidates, uint64_t due);
  void service_select(bool blocking);
  void drive_slot(int slot);
  void post_probe();
  void finish_probe();
  std::string register_name(uint32_t address) const;

  BenchOptions options_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vftd_dut> top_;
  SystemModel model_;
  Transmitter transmitter_;
  Rng rng_;
  BuildConfig build_;

  uint64_t cycle_ = 0;
  bool rst_n_ = false;
  int edges_since_release_ = 0;
  bool active_ = false;
  uint64_t resets_ = 0;
  uint64_t first_active_cycle_ = 0;
  int assertion_count_ = 0;

  // Ingress
  bool ingress_enabled_ = false;
  double duty_credit_ = 0.0;
  int burst_left_ = 0;
  bool burst_on_ = true;
  uint64_t time_base_ = 0;
  uint64_t symbols_presented_ = 0;
  uint64_t index_base_ = 0;       // stream position of symbol index 0
  bool index_base_set_ = false;
  uint64_t beat_stream_pos_ = 0;  // stream position of the beat driven
  int beat_slot_ = 0;             // slot of the symbols of that beat as sent
  int beat_tuser_ = 0;            // s_axis_tuser driven with it

  // Code slots
  uint32_t slot_ctrl_ = 0;        // SLOT_CTRL as last written
  int select_frame_ = 0;          // next sent frame whose SELECT the bench must write
  bool select_active_ = false;
  int last_record_slot_ = -1;

  // Egress
  int stall_left_ = 0;
  bool stalled_ = false;
  bool previous_stalled_ = false;
  uint32_t previous_data_ = 0;
  bool previous_last_ = false;
  bool previous_b_held_ = false;
  int previous_bresp_ = 0;
  bool previous_r_held_ = false;
  int previous_rresp_ = 0;
  uint32_t previous_rdata_ = 0;
  std::vector<uint32_t> record_words_;
  uint64_t record_start_cycle_ = 0;
  uint64_t record_offered_cycle_ = 0;
  bool record_offered_ = false;
  uint32_t expected_seq_ = 0;
  uint64_t discarded_records_ = 0;
  uint64_t ready_gap_ = 0;
  uint32_t split_run_end_ = 0;    // sequence after a drop record of the most frames one may hold
  uint64_t split_run_time_ = 0;
  bool split_run_open_ = false;

  // Counter polls
  size_t poll_index_ = 0;
  uint64_t poll_epoch_ = 0;       // cycle of the last reset or STATS_CLEAR
  std::map<uint32_t, uint32_t> poll_floor_;

  // Register lag
  std::map<uint32_t, CounterLag> counter_lag_;
  StatusLag status_lag_;
  IrqLag irq_lag_[reg::kIrqBits];
  SyncSeen sync_seen_;
  uint64_t last_decision_cycle_ = 0;
  std::multimap<uint64_t, Probe> probe_queue_;   // by the cycle to post
  std::map<uint32_t, uint64_t> exact_probes_;
  bool previous_tready_ = false;
  bool holding_polls_ = false;    // the test waits to start its own access

  // Register access
  WriteState write_;
  ReadState read_;
  uint32_t last_read_data_ = 0;
  int last_read_resp_ = 0;
  int last_write_resp_ = 0;
  uint64_t write_taken_cycle_ = 0;
  uint64_t read_taken_cycle_ = 0;
  bool last_quiesced_ = true;
  uint64_t quiesced_changed_ = 0;
  bool last_slot_quiesced_[2] = {true, true};
  uint64_t slot_quiesced_changed_ = 0;

  // Results
  int errors_ = 0;
  bool aborted_ = false;
  uint64_t progress_cycle_ = 0;
  uint64_t open_outcomes_seen_ = 0;
  BenchCounts counts_;
  BenchCounts stats_;             // since reset or STATS_CLEAR
  BenchCounts irq_base_;          // counts_ when IRQ_STATUS was last cleared
  uint64_t locks_at_clear_ = 0;
  uint64_t losses_at_clear_ = 0;
  bool quiesced_rose_ = false;
  uint64_t sync_base_[5] = {};    // locks, losses, misses, slips, refused at STATS_CLEAR
  RecordHook record_hook_;
  CycleHook cycle_hook_;

  // Stream end
  uint64_t stop_at_ = UINT64_MAX;
  uint64_t last_beat_cycle_ = 0;
  uint64_t idle_cycles_ = 0;
  bool idle_flushed_ = false;
  uint32_t flush_idle_seen_ = 0;  // FLUSH_IDLE as the idle count compares it
  bool flush_scheduled_ = false;
  bool flush_begun_ = false;
  std::string flush_trigger_;
  uint64_t flush_start_ = 0;
  std::vector<std::pair<uint64_t, uint64_t>> index_skips_;  // first index, symbols discarded before it
  uint64_t flush_end_ = 0;
  uint64_t flush_count_ = 0;
  uint64_t flushes_at_clear_ = 0;
  bool previous_irq_ = false;
  uint64_t irq_rise_cycle_ = 0;
  bool powered_ = false;

};

}  // namespace ftd
