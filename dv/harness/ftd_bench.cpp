// Top-level bench

#include "ftd_bench.h"

#include <algorithm>
#include <cstdio>
#include <functional>
#include <map>
#include <type_traits>
#include <utility>

#include "Vftd_dut.h"
#include "ftd_coverage.h"
#include "verilated.h"
#include "verilated_syms.h"

namespace ftd {

namespace {

constexpr int kMaxLanes = 2;
constexpr uint64_t kQuiesceSettle = 64;
constexpr uint64_t kTimeStep = 3;
constexpr uint32_t kIrqAll = (1u << reg::kIrqBits) - 1;

// FLUSHING rises in the second cycle after the CTRL.FLUSH write is taken and
// stays 1 for a fixed number of cycles per build
constexpr uint64_t kFlushWriteDelay = 2;
constexpr uint64_t kFlushCyclesLarge = 87;
constexpr uint64_t kFlushCyclesSmall = 143;
constexpr int kSynchronizerStages = 2;

// Frames one drop record covers at most
constexpr int kDropRecordMax = 65535;

// SYMBOLS is probed once per this many symbols
constexpr uint64_t kSymbolProbeSpacing = 4096;

// A read taken in cycle r returns the values of cycle r + 1, so a probe is
// posted two cycles before the cycle it must see
constexpr uint64_t kProbeLead = 2;

// s_axis_tuser is driven only where the build has it, so the bench still
// compiles against a top without code slots
template <typename Top, typename = void>
struct HasTuser : std::false_type {};
template <typename Top>
struct HasTuser<Top, std::void_t<decltype(std::declval<Top&>().s_axis_tuser)>> : std::true_type {};

template <typename Top>
void drive_tuser(Top& top, int value) {
  if constexpr (HasTuser<Top>::value) top.s_axis_tuser = value & 1;
}

// SELECT for a frame is written in the second half of the frame before it
// and must be taken before the frame's earliest sample point
constexpr uint64_t kSelectMargin = 16;

// PI_INJECT value that inverts one data bit, a data and a check bit, or one
// check bit of the next word stored, for inject kinds 1 to 3
uint32_t pi_inject_value(int kind) {
  const uint32_t data_bit = 14 * 3 + 5;
  const uint32_t check_bit = 115;
  if (kind == 1) return data_bit | (1u << 16);
  if (kind == 2) return data_bit | (check_bit << 8) | (3u << 16);
  if (kind == 3) return check_bit | (1u << 16);
  return 0;
}

const char* reason_name(int reason) {
  static const char* names[] = {"limit", "S2", "CRC", "combined", "budget", "table", "dropped"};
  return reason >= 0 && reason <= 6 ? names[reason] : "unknown";
}

}  // namespace

Bench::Bench(const BenchOptions& options, const StreamOptions& stream, int argc, char** argv)
    : options_(options),
      model_(build_config(options.build)),
      transmitter_(stream, options.seed),
      rng_(options.seed ^ 0x62656e6368ull),
      build_(build_config(options.build)) {
  context_ = std::make_unique<VerilatedContext>();
  if (options.rand_reset) context_->randReset(2);
  context_->randSeed(static_cast<int>(options.seed % 1000000007ull) + 1);
  context_->commandArgs(argc, argv);
  context_->fatalOnError(false);
  context_->errorLimit(1 << 30);
  top_ = std::make_unique<Vftd_dut>(context_.get(), "top");
  time_base_ = 0x5a00000000000000ull | ((options.seed & 0xffffull) << 32);

  // Start with rst_n high and every input idle
  top_->clk = 0;
  top_->rst_n = 1;
  top_->s_axis_tvalid = 0;
  top_->s_axis_tdata = 0;
  top_->time_in = time_base_;
  drive_tuser(*top_, 0);
  top_->m_axis_tready = 0;
  top_->s_axil_awvalid = 0;
  top_->s_axil_awaddr = 0;
  top_->s_axil_awprot = 0;
  top_->s_axil_wvalid = 0;
  top_->s_axil_wdata = 0;
  top_->s_axil_wstrb = 0;
  top_->s_axil_bready = 0;
  top_->s_axil_arvalid = 0;
  top_->s_axil_araddr = 0;
  top_->s_axil_arprot = 0;
  top_->s_axil_rready = 0;
  top_->eval();
  power_up();
  restart_lag(false);
}

Bench::~Bench() {
  if (top_) {
    top_->final();
    ftd::write_coverage(context_.get());
  }
}

// Clock

void Bench::step() {
  top_->clk = 0;
  top_->eval();
  Sample now = sample();
  check_outputs(now);
  if (cycle_hook_ && active_) cycle_hook_(cycle_);

  context_->timeInc(1);
  top_->clk = 1;
  top_->eval();

  // Count failed assertions from the bound checkers
  int failed = static_cast<int>(context_->errorCount());
  if (failed > assertion_count_) {
    error("assertion failed in the design (message above)");
    assertion_count_ = failed;
  }

  bool taken = active_;
  if (rst_n_) ++edges_since_release_;
  if (taken && edges_since_release_ == 3) first_active_cycle_ = cycle_;
  if (taken) process(now);
  active_ = rst_n_ && edges_since_release_ >= 2;
  if (options_.probe && active_ && !read_.busy && !holding_polls_) post_probe();
  if (options_.poll != 0 && active_ && !read_.busy && !holding_polls_ && cycle_ % options_.poll == 0) post_poll();
  if (select_active_ && active_ && !write_.busy) service_select(false);
  ++cycle_;
  drive();
  top_->clk = 0;
  top_->eval();
  context_->timeInc(1);

  if (cycle_ % 1000000 == 0) {
    char text[160];
    std::snprintf(text, sizeof(text), "%llu symbols, %u frames accepted, %u covered by records",
                  static_cast<unsigned long long>(model_.sync().symbols()), model_.sync().next_seq(), expected_seq_);
    note(text);
  }
  if (cycle_ - progress_cycle_ > options_.watchdog && !aborted_) {
    error("watchdog: no progress for " + std::to_string(options_.watchdog) + " cycles");
    aborted_ = true;
  }
  if (cycle_ > options_.max_cycles && !aborted_) {
    error("cycle limit reached");
    aborted_ = true;
  }
}

void Bench::run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles && !aborted_; ++i) step();
}

bool Bench::run_until(const std::function<bool()>& done, uint64_t limit, const std::string& what) {
  uint64_t start = cycle_;
  while (!done()) {
    if (aborted_) return false;
    if (cycle_ - start > limit) {
      error("timed out after " + std::to_string(limit) + " cycles waiting for " + what);
      return false;
    }
    step();
  }
  return true;
}

// Reset

// Clock the block with rst_n high before the first reset, with the checkers
// off because nothing is defined yet. The reset synchronizer then holds 1 and
// its output falls with rst_n, so every flop sees a reset edge even where its
// random initial state was already low.
void Bench::power_up() {
  context_->assertOn(false);
  for (int edge = 0; edge < kSynchronizerStages; ++edge) {
    top_->clk = 1;
    top_->eval();
    context_->timeInc(1);
    top_->clk = 0;
    top_->eval();
    context_->timeInc(1);
  }
  context_->assertOn(true);
  assertion_count_ = static_cast<int>(context_->errorCount());
}

void Bench::assert_reset() {
  rst_n_ = false;
  top_->rst_n = 0;
  top_->eval();
  active_ = false;
  ++resets_;
  edges_since_release_ = 0;

  // Everything in flight is discarded, the partial record included
  if (!record_words_.empty()) {
    ++discarded_records_;
    note("reset discards a record after " + std::to_string(record_words_.size()) + " words");
  }
  record_words_.clear();
  record_offered_ = false;
  previous_stalled_ = false;
  previous_b_held_ = false;
  previous_r_held_ = false;
  write_ = WriteState();
  read_ = ReadState();
  ready_gap_ = 0;
  split_run_open_ = false;
  poll_epoch_ = cycle_;
  poll_floor_.clear();
  model_.reset();
  open_outcomes_seen_ = 0;
  expected_seq_ = 0;
  index_base_set_ = false;
  stats_ = BenchCounts();
  irq_base_ = counts_;
  locks_at_clear_ = 0;
  losses_at_clear_ = 0;
  quiesced_rose_ = false;
  for (uint64_t& base : sync_base_) base = 0;
  last_quiesced_ = true;
  quiesced_changed_ = cycle_;
  last_slot_quiesced_[0] = last_slot_quiesced_[1] = false;
  slot_quiesced_changed_ = cycle_;
  progress_cycle_ = cycle_;
  idle_cycles_ = 0;
  idle_flushed_ = false;
  flush_idle_seen_ = 0;
  flush_scheduled_ = false;
  flush_begun_ = false;
  flush_count_ = 0;
  flushes_at_clear_ = 0;
  index_skips_.clear();
  previous_tready_ = false;
  slot_ctrl_ = 0;
  select_active_ = false;
  last_record_slot_ = -1;
  restart_lag(false);
}

void Bench::release_reset() {
  rst_n_ = true;
  top_->rst_n = 1;
  edges_since_release_ = 0;
}

// Reach the registers through Verilator's public scopes rather than the
// generated class, so that the netlist build, which has none of them, still
// compiles and fails here at run time.
bool Bench::preload_index(uint32_t index) {
  struct Target {
    const char* scope;
    const char* name;
  };
  const Target targets[] = {{"u_in", "ftd_in_symbols"}, {"u_sync.u_prep", "count"}, {"u_plumb_sva", "written"}};
  const std::string top = top_scope();

  // Check the block is out of reset with no beat taken
  if (!active_ || model_.sync().symbols() != 0) {
    error("symbol index preload needs the block out of reset with no beat taken");
    return false;
  }

  // Write every index register
  for (const Target& target : targets) {
    const std::string scope_name = top + target.scope;
    const VerilatedScope* scope = context_->scopeFind(scope_name.c_str());
    VerilatedVar* var = scope != nullptr ? scope->varFind(target.name) : nullptr;
    if (var == nullptr || var->vltype() != VLVT_UINT32 || !var->isPublicRW()) {
      error("cannot preload " + scope_name + "." + target.name + ": not a public 32-bit variable in this build");
      return false;
    }
    *static_cast<uint32_t*>(var->datap()) = index;
  }
  top_->eval();
  if (!model_.preload_index(index)) {
    error("the model took a symbol before the preload");
    return false;
  }

  char text[96];
  std::snprintf(text, sizeof(text), "symbol index preloaded to 0x%08x", index);
  note(text);
  return true;
}

// The radix-4 configurations are ftd_top itself, with no wrapper around it
std::string Bench::top_scope() const {
  if (build_.radix == 4) return "top.ftd_top.";
  return "top.ftd_" + build_.name + ".u_top.";
}

std::vector<Bench::PublicBit> Bench::public_bits(const std::string& name) const {
  std::vector<PublicBit> found;
  const VerilatedScopeNameMap* scopes = context_->scopeNameMap();
  if (scopes == nullptr) return found;
  for (const auto& entry : *scopes) {
    VerilatedVar* var = entry.second->varFind(name.c_str());
    if (var == nullptr || var->vltype() != VLVT_UINT8 || var->udims() != 0 || var->entBits() != 1) continue;
    found.push_back({entry.first, static_cast<const uint8_t*>(var->datap())});
  }
  std::sort(found.begin(), found.end(), [](const PublicBit& a, const PublicBit& b) { return a.scope < b.scope; });
  return found;
}

// Sampling and checks

Bench::Sample Bench::sample() const {
  Sample now;
  now.rst_n = top_->rst_n;
  now.beat = top_->s_axis_tvalid;
  now.tdata = top_->s_axis_tdata;
  now.time = top_->time_in;
  now.tvalid = top_->m_axis_tvalid;
  now.tready = top_->m_axis_tready;
  now.odata = top_->m_axis_tdata;
  now.olast = top_->m_axis_tlast;
  now.awvalid = top_->s_axil_awvalid;
  now.awready = top_->s_axil_awready;
  now.wvalid = top_->s_axil_wvalid;
  now.wready = top_->s_axil_wready;
  now.bvalid = top_->s_axil_bvalid;
  now.bready = top_->s_axil_bready;
  now.bresp = top_->s_axil_bresp;
  now.arvalid = top_->s_axil_arvalid;
  now.arready = top_->s_axil_arready;
  now.rvalid = top_->s_axil_rvalid;
  now.rready = top_->s_axil_rready;
  now.rresp = top_->s_axil_rresp;
  now.rdata = top_->s_axil_rdata;
  now.irq = top_->irq;
  now.tuser = beat_tuser_;
  return now;
}

void Bench::check_outputs(const Sample& now) {
  if (!active_) {
    if (now.awready || now.wready || now.arready || now.bvalid || now.rvalid || now.tvalid || now.irq) {
      char text[200];
      std::snprintf(text, sizeof(text),
                    "output high in reset: awready %d wready %d arready %d bvalid %d rvalid %d "
                    "m_axis_tvalid %d irq %d",
                    now.awready, now.wready, now.arready, now.bvalid, now.rvalid, now.tvalid, now.irq);
      error(text);
    }
    return;
  }

  // Egress words hold while stalled
  if (previous_stalled_) {
    if (!now.tvalid || now.odata != previous_data_ || now.olast != previous_last_)
      error("egress word changed while stalled");
  }

  // Responses hold until they are accepted
  if (previous_b_held_ && (!now.bvalid || now.bresp != previous_bresp_)) error("write response changed before bready");
  if (previous_r_held_ && (!now.rvalid || now.rresp != previous_rresp_ || now.rdata != previous_rdata_))
    error("read response changed before rready");

  // irq follows the enabled status bits
  if (model_.registers().read(reg::kIrqEnable, true).data == 0 && now.irq)
    error("irq high with IRQ_ENABLE 0");
}

void Bench::process(const Sample& now) {
  // Ingress beat
  begin_flush();
  if (now.beat && !discard_beat()) {
    int8_t symbols[kMaxLanes];
    for (int lane = 0; lane < build_.lanes; ++lane)
      symbols[lane] = static_cast<int8_t>((now.tdata >> (8 * lane)) & 0xff);
    if (!index_base_set_) {
      index_base_ = beat_stream_pos_;
      index_base_set_ = true;
    }
    const SyncModel& sync = model_.sync();
    uint32_t accepted = sync.next_seq();
    uint64_t locks = sync.locks();
    uint64_t losses = sync.losses();
    uint64_t received = sync.symbols();
    model_.push_beat(symbols, build_.lanes, now.time, now.tuser);
    check_open_outcomes();
    if (sync.next_seq() != accepted) progress_cycle_ = cycle_;
    track_sync(cycle_ + kLagSyncDecision);
    counter_lag_[reg::kSymbols].add(cycle_ + kLagPortEvent, sync.symbols());
    if (sync.symbols() / kSymbolProbeSpacing != received / kSymbolProbeSpacing)
      schedule_probe({reg::kSymbols}, cycle_ + kLagPortEvent);

    // Report synchronizer events as the model sees them
    if (sync.losses() != losses) note("model: lock lost at symbol " + std::to_string(sync.symbols()));
    if (sync.locks() != locks) {
      const MarkerEvent& marker = sync.markers().back();
      note("model: lock at marker " + std::to_string(marker.offset) + " after " +
           std::to_string(sync.attempts().size()) + " acquisition attempts, acc " + std::to_string(marker.acc));
    }
  }

  // Write address and data, taken once both are present
  if (write_.busy && !write_.taken) {
    if (now.awvalid && now.awready) write_.address_done = true;
    if (now.wvalid && now.wready) write_.data_done = true;
    if (write_.address_done && write_.data_done) {
      write_.taken = true;
      write_taken_cycle_ = cycle_;
      if (write_.select && transmitter_.position() > write_.select_deadline)
        error("SLOT_CTRL.SELECT for frame " + std::to_string(write_.select_frame) + " taken at stream position " +
              std::to_string(transmitter_.position()) + ", past " + std::to_string(write_.select_deadline));
      write_.expect = model_.write(write_.address, write_.data, write_.strobes, quiesced_state());
      if (write_.address == reg::kCtrl) model_.update_accept();
      if (write_.address == reg::kCtrl && write_.strobes == 0xf && (write_.data & reg::kCtrlStatsClear)) {
        poll_epoch_ = cycle_;
        poll_floor_.clear();
        restart_lag(true);
        clear_statistics();
      }
      if (write_.address == reg::kIrqStatus && write_.expect.resp == reg::kRespOkay)
        for (int bit = 0; bit < reg::kIrqBits; ++bit)
          if ((write_.data >> bit) & 1) irq_lag_[bit].clear(cycle_);
      if (write_.expect.flush) trigger_flush("CTRL.FLUSH", cycle_ + kFlushWriteDelay);
      progress_cycle_ = cycle_;
    }
  }

  // Read address, after the write of the same cycle
  if (read_.busy && !read_.taken && now.arvalid && now.arready) {
    read_.taken = true;
    read_.taken_cycle = cycle_;
    if (!read_.poll) read_taken_cycle_ = cycle_;
    read_.expect = model_.read(read_.address, quiesced_state());
    read_.quiesce_stable = cycle_ - quiesced_changed_ > kQuiesceSettle && !flush_near();
  }

  // Write response
  if (now.bvalid) {
    if (!write_.busy || !write_.taken) {
      error("write response without a taken write");
    } else {
      if (!write_.response_seen) {
        write_.response_seen = true;
        if (write_.expect.applied) {
          // Decisions still in flight when the apply was taken may be discarded
          for (uint32_t address : {reg::kNextSeq, reg::kStatLocks, reg::kStatLosses, reg::kStatMisses,
                                   reg::kStatSlips, reg::kStatRefused})
            counter_lag_[address].forgive_pending(write_taken_cycle_);
          status_lag_.forgive_pending(write_taken_cycle_);
          irq_lag_[reg::kIrqLock].forgive_pending(write_taken_cycle_);
          irq_lag_[reg::kIrqLoss].forgive_pending(write_taken_cycle_);
          // An apply of one slot alone changes no synchronizer state itself, but
          // it may end an acquisition attempt at once, which then shows with the
          // lag of any decision
          model_.apply_taken();
          track_sync(cycle_ + (write_.expect.apply_shared ? kLagPortEvent : kLagSyncDecision));
        }
      }
      if (now.bready) {
        last_write_resp_ = now.bresp;
        if (now.bresp != write_.expect.resp) {
          char text[160];
          std::snprintf(text, sizeof(text), "write of 0x%08x to %s: response %d, expected %d", write_.data,
                        register_name(write_.address).c_str(), now.bresp, write_.expect.resp);
          error(text);
        }
        write_.busy = false;
      }
    }
  }

  // Read response
  if (now.rvalid) {
    if (!read_.busy || !read_.taken) {
      error("read response without a taken read");
    } else if (now.rready) {
      compare_read(now.rdata, now.rresp);
      read_.busy = false;
    }
  }

  // Fail on a gap inside a record while the sink is ready
  if (!record_words_.empty() && now.tready && !previous_tready_) ++counts_.ready_resumes;
  previous_tready_ = now.tready;
  if (!record_words_.empty() && now.tready && !now.tvalid) {
    if (ready_gap_ == 0)
      error("gap inside a record with m_axis_tready high, after word " + std::to_string(record_words_.size()));
    ++ready_gap_;
    ++counts_.ready_gaps;
    counts_.ready_gap_max = std::max(counts_.ready_gap_max, ready_gap_);
  } else {
    ready_gap_ = 0;
  }

  // Note when each record is first offered
  if (now.tvalid && !record_offered_) {
    record_offered_ = true;
    record_offered_cycle_ = cycle_;
  }

  // Egress word
  if (now.tvalid && now.tready) {
    if (record_words_.empty()) record_start_cycle_ = cycle_;
    record_words_.push_back(now.odata);
    if (now.olast) handle_record();
  }
  previous_stalled_ = now.tvalid && !now.tready;
  previous_data_ = now.odata;
  previous_last_ = now.olast;
  previous_b_held_ = now.bvalid && !now.bready;
  previous_bresp_ = now.bresp;
  previous_r_held_ = now.rvalid && !now.rready;
  previous_rresp_ = now.rresp;
  previous_rdata_ = now.rdata;

  // Track the quiesced state for the interrupt and status checks
  const Quiesced state = quiesced_state();
  if (state.slot[0] != last_slot_quiesced_[0] || state.slot[1] != last_slot_quiesced_[1]) {
    last_slot_quiesced_[0] = state.slot[0];
    last_slot_quiesced_[1] = state.slot[1];
    slot_quiesced_changed_ = cycle_;
  }
  bool quiesced = quiesced_now();
  if (quiesced != last_quiesced_) {
    last_quiesced_ = quiesced;
    quiesced_changed_ = cycle_;
    if (quiesced) quiesced_rose_ = true;
  }

  watch_stream_end(now);
}

// Drive the slot on s_axis_tuser in stream mode. In register mode the port
// carries the other slot, because the block must ignore it there.
void Bench::drive_slot(int slot) {
  const bool stream = (slot_ctrl_ & reg::kSlotCtrlSource) != 0;
  beat_tuser_ = stream ? slot : slot ^ 1;
  drive_tuser(*top_, beat_tuser_);
}

bool Bench::has_slot_port() const { return HasTuser<Vftd_dut>::value; }

void Bench::drive() {
  // Ingress beat for the next edge
  stop_ingress();
  bool beat = false;
  if (ingress_enabled_) {
    switch (options_.ingress) {
      case kIngressLine:
        beat = true;
        break;
      case kIngressGaps: {
        // Alternate bursts and gaps of random length around the duty
        if (burst_left_ == 0) {
          burst_on_ = !burst_on_;
          double mean_on = 24.0;
          double mean = burst_on_ ? mean_on : mean_on * (1.0 - options_.duty) / std::max(options_.duty, 0.01);
          burst_left_ = 1 + static_cast<int>(rng_.below(static_cast<uint32_t>(2 * mean) + 1));
        }
        --burst_left_;
        beat = burst_on_;
        break;
      }
      default:
        duty_credit_ += options_.duty;
        if (duty_credit_ >= 1.0) {
          duty_credit_ -= 1.0;
          beat = true;
        }
        break;
    }
  }
  top_->s_axis_tvalid = beat;
  if (beat) {
    uint32_t data = 0;
    beat_stream_pos_ = transmitter_.position();
    for (int lane = 0; lane < build_.lanes; ++lane)
      data |= static_cast<uint32_t>(static_cast<uint8_t>(transmitter_.next())) << (8 * lane);
    top_->s_axis_tdata = data;
    symbols_presented_ += build_.lanes;
    beat_slot_ = transmitter_.last_slot();
    drive_slot(beat_slot_);
  }
  top_->time_in = time_base_ + cycle_ * kTimeStep;

  // Egress ready
  bool ready = true;
  switch (options_.egress) {
    case kEgressRandom:
      ready = rng_.bit();
      break;
    case kEgressBursty:
      if (stall_left_ == 0) {
        stalled_ = !stalled_;
        stall_left_ = 1 + static_cast<int>(rng_.below(stalled_ ? 400 : 120));
      }
      --stall_left_;
      ready = !stalled_;
      break;
    case kEgressStall:
      ready = false;
      break;
    case kEgressLong:
      // Stalls of up to stall_max cycles between short ready windows
      if (stall_left_ == 0) {
        stalled_ = !stalled_;
        stall_left_ = 1 + static_cast<int>(rng_.below(stalled_ ? options_.stall_max : 3000));
      }
      --stall_left_;
      ready = !stalled_;
      break;
    default:
      break;
  }
  top_->m_axis_tready = ready;

  // Write channels
  bool awvalid = false;
  bool wvalid = false;
  if (write_.busy && !write_.taken) {
    switch (write_.order) {
      case kOrderAddressFirst:
        awvalid = !write_.address_done;
        wvalid = write_.address_done && !write_.data_done;
        break;
      case kOrderDataFirst:
        wvalid = !write_.data_done;
        awvalid = write_.data_done && !write_.address_done;
        break;
      default:
        awvalid = !write_.address_done;
        wvalid = !write_.data_done;
        break;
    }
  }
  top_->s_axil_awvalid = awvalid;
  top_->s_axil_awaddr = write_.address;
  top_->s_axil_wvalid = wvalid;
  top_->s_axil_wdata = write_.data;
  top_->s_axil_wstrb = write_.strobes;
  top_->s_axil_bready = options_.random_response_ready ? (rng_.below(4) != 0) : 1;

  // Read channels
  top_->s_axil_arvalid = read_.busy && !read_.taken;
  top_->s_axil_araddr = read_.address;
  top_->s_axil_rready = options_.random_response_ready ? (rng_.below(4) != 0) : 1;
}

// Stream end

void Bench::stop_ingress() {
  if (!ingress_enabled_ || transmitter_.position() < stop_at_) return;
  ingress_enabled_ = false;
  stop_at_ = UINT64_MAX;
  note("input stopped at stream position " + std::to_string(transmitter_.position()) + " (symbol " +
       std::to_string(model_.sync().symbols()) + " received)");
}

// A trigger is taken only with no flush running and a beat since the last
// flush, reset or apply. It is judged here, although the model decides the
// frames only when FLUSHING rises, because an apply may come in between.
void Bench::trigger_flush(const std::string& trigger, uint64_t start) {
  if (flush_scheduled_) {
    note(trigger + " ignored, a flush is running");
    return;
  }
  if (!model_.sync().flush_armed()) {
    note(trigger + " ignored, no beat since the last flush, reset or apply");
    return;
  }
  flush_scheduled_ = true;
  flush_begun_ = false;
  flush_trigger_ = trigger;
  flush_start_ = start;
  flush_end_ = start + (build_.lanes == 1 ? kFlushCyclesSmall : kFlushCyclesLarge);
}

void Bench::begin_flush() {
  if (flush_scheduled_ && cycle_ >= flush_end_) flush_scheduled_ = false;
  if (!flush_scheduled_ || flush_begun_ || cycle_ < flush_start_) return;
  flush_begun_ = true;
  ++flush_count_;
  progress_cycle_ = cycle_;

  // Decide the last frame as the model sees it
  const SyncModel& sync = model_.sync();
  uint32_t accepted = sync.next_seq();
  size_t decided = sync.frames().size();
  model_.flush();
  check_open_outcomes();
  track_sync(flush_end_);
  std::string outcome = "no frame pending";
  if (sync.frames().size() > decided) {
    const SyncFrame& frame = sync.frames().back();
    if (frame.cut)
      outcome = "frame cut in its codeword, discarded";
    else if (sync.next_seq() != accepted)
      outcome = "frame " + std::to_string(accepted) + " accepted, trailing marker " +
                ((frame.flags & kFlagTrailPredicted) ? "predicted" : "located") + " at " + std::to_string(frame.trail);
    else
      outcome = "frame closed while acceptance is off";
  }
  note("model: " + flush_trigger_ + " flush after symbol " + std::to_string(sync.symbols()) + ": " + outcome);
}

// The model cannot follow a decision that the specification leaves to the
// design, so a case must keep its applies out of those bands
void Bench::check_open_outcomes() {
  const SyncModel& sync = model_.sync();
  if (sync.open_outcomes() == open_outcomes_seen_) return;
  open_outcomes_seen_ = sync.open_outcomes();
  error("the frame led at stream position " + std::to_string(stream_position(sync.last_open_lead())) +
        " has an order-free outcome that the model cannot follow: " + sync.last_open_outcome());
}

uint64_t Bench::stream_position(uint64_t index) const {
  uint64_t skipped = 0;
  for (const auto& skip : index_skips_)
    if (skip.first <= index) skipped = skip.second;
  return index_base_ + index + skipped;
}

// QUIESCED falls and rises with FLUSHING, so it is not compared near a flush
bool Bench::flush_near() const {
  return flush_scheduled_ || (flush_count_ > 0 && cycle_ - flush_end_ <= kQuiesceSettle);
}

bool Bench::flushing_now() const { return flush_begun_ && flush_scheduled_ && cycle_ < flush_end_; }

// Beats taken while FLUSHING is 1 get no index, so the symbols they carried
// are skipped when an index is mapped onto the transmitted stream
bool Bench::discard_beat() {
  if (!flushing_now()) return false;
  uint64_t next = model_.sync().symbols();
  uint64_t skipped = index_skips_.empty() ? 0 : index_skips_.back().second;
  if (index_skips_.empty() || index_skips_.back().first != next) index_skips_.push_back({next, skipped});
  index_skips_.back().second += static_cast<uint64_t>(build_.lanes);
  note("beat discarded during the flush");
  return true;
}

void Bench::watch_stream_end(const Sample& now) {
  // Count idle cycles for FLUSH_IDLE, one flush per idle period. A FLUSH_IDLE
  // write is compared from the cycle after it is taken.
  if (now.beat) {
    last_beat_cycle_ = cycle_;
    idle_cycles_ = 0;
    idle_flushed_ = false;
  } else {
    ++idle_cycles_;
  }
  if (flush_idle_seen_ != 0 && !idle_flushed_ && idle_cycles_ >= flush_idle_seen_) {
    idle_flushed_ = true;
    trigger_flush("FLUSH_IDLE", cycle_ + 1);
  }
  flush_idle_seen_ = model_.registers().flush_idle();

  if (now.irq && !previous_irq_) irq_rise_cycle_ = cycle_;
  previous_irq_ = now.irq;
}

void Bench::clear_flushed() {
  write(reg::kIrqStatus, 1u << reg::kIrqFlushed);
  flushes_at_clear_ = flush_count_ - (flush_scheduled_ && flush_begun_ ? 1 : 0);
}

// Records

void Bench::handle_record() {
  std::vector<uint32_t> words;
  words.swap(record_words_);
  record_offered_ = false;
  progress_cycle_ = cycle_;
  Record record;
  std::string problem;
  if (!parse_record(words, record, problem)) {
    error("unreadable record: " + problem);
    return;
  }
  const BenchCounts before = counts_;
  const uint32_t covered = expected_seq_;
  const int slot = static_cast<int>((words[kHeaderWords - 1] >> slotreg::kRecordSlotBit) & 1);
  if (record.type == kRecordFrame)
    check_frame_record(record, slot);
  else
    check_drop_record(record, slot);
  if (expected_seq_ != covered)
    counter_lag_[reg::kOutSeq].add_bounded(cycle_ + kLagPortEvent, cycle_ + 1, expected_seq_);
  track_record(before);
}

// Compare the SLOT bit with the slot sent at the frame's sample point, which
// the bench finds from the stream alone
void Bench::check_record_slot(uint32_t seq, const SyncFrame& frame, int slot) {
  ++counts_.slot_records[slot];
  if (last_record_slot_ >= 0 && slot != last_record_slot_) ++counts_.slot_switches;
  last_record_slot_ = slot;
  if (!index_base_set_) return;
  const int sent = slot_of_lead(frame.lead);
  if (sent >= 0 && sent != slot)
    error("frame " + std::to_string(seq) + ": SLOT " + std::to_string(slot) + ", but its symbols were sent in slot " +
          std::to_string(sent));
}

int Bench::slot_of_lead(uint64_t lead) const {
  const uint64_t sample = stream_position(lead) + static_cast<uint64_t>(model_.sync().params().marker_len) + 16;
  const SentFrame* sent = transmitter_.frame_at(sample);
  return sent == nullptr ? -1 : sent->slot;
}

bool Bench::next_frame_span(uint64_t lead, uint64_t& marker_pos, uint64_t& codeword_len) {
  const uint64_t sample = stream_position(lead) + static_cast<uint64_t>(model_.sync().params().marker_len) + 16;
  const SentFrame* current = transmitter_.frame_at(sample);
  if (current == nullptr) return false;
  const int number = current->number;
  const SentFrame next = transmitter_.sent_frame(number + 1);
  const SentFrame& after = transmitter_.sent_frame(number + 2);
  marker_pos = next.marker_pos;
  codeword_len = after.marker_pos - next.codeword_pos;
  return true;
}

uint32_t Bench::outstanding_in_slot(int slot) const {
  uint32_t count = 0;
  for (uint32_t seq = expected_seq_; seq != model_.sync().next_seq(); ++seq) {
    const SyncFrame* frame = model_.frame(seq);
    if (frame != nullptr && slot_of_lead(frame->lead) == slot) ++count;
  }
  return count;
}

void Bench::check_frame_record(const Record& seen, int slot) {
  uint32_t seq = expected_seq_;
  if (seen.seq != seq) error("frame record has sequence " + std::to_string(seen.seq) + ", expected " + std::to_string(seq));
  const SyncFrame* frame = model_.frame(seq);
  if (frame == nullptr) {
    error("frame record for sequence " + std::to_string(seq) + ", which the model has not accepted");
    ++expected_seq_;
    return;
  }

  // Take a capped bound and a budget stop from the record when the table allows them
  const Profile& profile = model_.active_profile(frame->slot);
  int bound = profile.iter_max;
  int budget_stop = 0;
  bool budget = false;
  for (const BudgetEntry& entry : profile.budget) budget = budget || entry.cap != 0;
  if (budget) {
    std::vector<int> legal = model_.legal_bounds(frame->slot);
    if (std::find(legal.begin(), legal.end(), seen.bound) != legal.end())
      bound = seen.bound;
    else
      error("frame " + std::to_string(seq) + ": bound " + std::to_string(seen.bound) + " is not one the budget table gives");
    if (seen.reason == kReasonBudget) {
      if (model_.budget_stop_legal(seen.iterations, frame->slot))
        budget_stop = seen.iterations;
      else
        error("frame " + std::to_string(seq) + ": budget stop at iteration " + std::to_string(seen.iterations) +
              " that no entry allows");
    }
  }

  Record expected = model_.expected_frame(seq, bound, budget_stop);
  model_.frame_released(seq);
  check_record_slot(seq, *frame, slot);
  std::vector<std::string> differences = compare_records(expected, seen);
  if (differences.empty()) {
    ++counts_.matched;
  } else {
    std::string text = "frame " + std::to_string(seq) + " differs from the model:";
    for (const std::string& line : differences) text += "\n    " + line;
    text += "\n    expected " + expected.header_text() + "\n    seen     " + seen.header_text();
    error(text);
  }

  // Compare with the block as sent when the frame is undamaged. Count the
  // first frame after an acquisition apart, because it is quantized with the
  // gain in force before the acquisition (the default gain after an apply),
  // not with a marker estimate.
  const SentFrame* sent = index_base_set_ ? transmitter_.frame_at_marker(stream_position(frame->lead)) : nullptr;
  bool as_sent = false;
  if (sent != nullptr && !sent->damaged && frame->slip == 0 && seen.reason != kReasonTable) {
    as_sent = pack_decisions(sent->info) == seen.payload;
    if (frame->flags & kFlagFirstAfterAcq) {
      ++counts_.first_known;
      if (as_sent) ++counts_.first_as_sent;
    } else {
      ++counts_.sent_known;
      if (as_sent) ++counts_.decoded_as_sent;
    }
  }

  ++counts_.frame_records;
  ++stats_.frame_records;
  counts_.iterations += seen.iterations;
  stats_.iterations += seen.iterations;
  if (seen.crc == kCrcFail) {
    ++counts_.crc_fail;
    ++stats_.crc_fail;
  }
  if (counts_.first_release == 0) {
    counts_.first_release = record_start_cycle_;
  } else {
    counts_.released_bits += static_cast<uint64_t>(seen.count);
  }
  counts_.last_release = record_start_cycle_;
  counts_.release_cycles.push_back(record_start_cycle_);
  counts_.release_bits.push_back(static_cast<uint64_t>(seen.count));
  counts_.release_slots.push_back(slot);
  ++expected_seq_;
  if (record_hook_) record_hook_(seen, frame, sent);

  if (options_.verbose || counts_.frame_records <= 20 || counts_.frame_records % 10 == 0) {
    std::printf("[%10llu] frame %u: iterations %d/%d, %s, crc %d, errors %d, flags 0x%02x, slip %d%s%s\n",
                static_cast<unsigned long long>(cycle_), seq, seen.iterations, seen.bound, reason_name(seen.reason),
                seen.crc, seen.errors, seen.flags, seen.slip, differences.empty() ? ", matches the model" : ", MISMATCH",
                as_sent ? ", as sent" : "");
    std::fflush(stdout);
  }
}

void Bench::check_drop_record(const Record& seen, int slot) {
  uint32_t seq = expected_seq_;
  if (slot != 0) error("drop record at sequence " + std::to_string(seq) + " carries SLOT 1");
  Record expected;
  expected.type = kRecordDrop;
  expected.reason = kReasonDropped;
  expected.count = seen.count;
  expected.seq = seq;
  const SyncFrame* first = model_.frame(seq);
  if (first != nullptr) expected.time = first->time;

  // A run split over several records carries the time of its first frame in
  // every record. A new run that happens to start there carries its own.
  if (split_run_open_ && seq == split_run_end_ && seen.time == split_run_time_) expected.time = split_run_time_;
  if (seen.count == kDropRecordMax) {
    if (!(split_run_open_ && seq == split_run_end_)) split_run_time_ = expected.time;
    split_run_open_ = true;
    split_run_end_ = seq + static_cast<uint32_t>(seen.count);
  } else {
    split_run_open_ = false;
  }
  std::vector<std::string> differences = compare_records(expected, seen);
  if (!differences.empty()) {
    std::string text = "drop record at sequence " + std::to_string(seq) + " malformed:";
    for (const std::string& line : differences) text += "\n    " + line;
    error(text);
  }
  if (seen.count < 1) error("drop record covering no frame");
  if (!options_.allow_drops)
    error("drop record for sequence " + std::to_string(seq) + " (" + std::to_string(seen.count) +
          " frames) where no drop may occur");

  // Every covered frame must have been accepted and dropped by a rule
  for (int i = 0; i < seen.count; ++i) {
    uint32_t covered = seq + static_cast<uint32_t>(i);
    if (model_.frame(covered) == nullptr) {
      error("drop record covers sequence " + std::to_string(covered) + ", which the model has not accepted");
      break;
    }
    if (!model_.drop_allowed(covered, model_.sync().symbols(), model_.sync().next_seq()))
      error("frame " + std::to_string(covered) + " dropped although neither the ring guard nor a full queue forced it");
  }
  ++counts_.drop_records;
  counts_.dropped_frames += static_cast<uint64_t>(std::max(seen.count, 0));
  stats_.dropped_frames += static_cast<uint64_t>(std::max(seen.count, 0));
  ++stats_.drop_records;
  expected_seq_ += static_cast<uint32_t>(std::max(seen.count, 1));
  std::printf("[%10llu] drop record: frames %u to %u\n", static_cast<unsigned long long>(cycle_), seq,
              seq + static_cast<uint32_t>(std::max(seen.count, 1)) - 1);
  std::fflush(stdout);
  if (record_hook_) record_hook_(seen, model_.frame(seq), nullptr);
}

// Register access

void Bench::post_write(uint32_t address, uint32_t data, uint8_t strobes, int order) {
  finish_probe();
  if (select_active_ && active_) service_select(true);
  write_ = WriteState();
  write_.busy = true;
  write_.address = address;
  write_.data = data;
  write_.strobes = strobes;
  write_.order = order == kOrderRandom ? static_cast<int>(rng_.below(3)) : order;
  write_.posted = cycle_;
}

void Bench::post_read(uint32_t address) {
  finish_probe();
  read_ = ReadState();
  read_.busy = true;
  read_.address = address;
  read_.posted = cycle_;
}

bool Bench::wait_axi(uint64_t limit) {
  return run_until([this] { return !write_.busy && !read_.busy; }, limit, "a register access");
}

int Bench::write(uint32_t address, uint32_t data, uint8_t strobes) {
  post_write(address, data, strobes, options_.write_order);
  if (!wait_axi()) return -1;
  return last_write_resp_;
}

uint32_t Bench::read(uint32_t address, int* resp) {
  finish_probe();
  if (read_.busy) run_until([this] { return !read_.busy; }, 2000, "a register read");
  post_read(address);
  wait_axi();
  if (resp != nullptr) *resp = last_read_resp_;
  return last_read_data_;
}

void Bench::compare_read(uint32_t data, int resp) {
  if (read_.poll) {
    if (resp != read_.expect.resp) error("counter poll of " + register_name(read_.address) + " answered SLVERR");
    check_poll(data);
    return;
  }
  last_read_data_ = data;
  last_read_resp_ = resp;
  if (read_.taken_cycle > poll_epoch_) check_lag(read_.address, data);
  uint32_t mask = read_.expect.mask;
  if (read_.address == reg::kStatus && !read_.quiesce_stable) mask &= ~reg::kStatusQuiesced;
  char text[200];
  if (resp != read_.expect.resp) {
    std::snprintf(text, sizeof(text), "read of %s: response %d, expected %d", register_name(read_.address).c_str(),
                  resp, read_.expect.resp);
    error(text);
  }
  if ((data ^ read_.expect.data) & mask) {
    std::snprintf(text, sizeof(text), "read of %s taken in cycle %llu: 0x%08x, expected 0x%08x under mask 0x%08x",
                  register_name(read_.address).c_str(), static_cast<unsigned long long>(read_taken_cycle_), data,
                  read_.expect.data, mask);
    error(text);
  }
}

// Counter polls in traffic

// Read the counters in turn between the blocking accesses of the test
void Bench::post_poll() {
  static const uint32_t addresses[] = {reg::kStatFrames, reg::kStatDropped, reg::kStatCrcFail, reg::kStatIterations,
                                       reg::kStatLocks,  reg::kNextSeq,     reg::kOutSeq,      reg::kSymbols,
                                       reg::kRingFill,   reg::kIrqStatus};
  post_read(addresses[poll_index_++ % (sizeof(addresses) / sizeof(addresses[0]))]);
  read_.poll = true;
}

// A counter must never fall between clears and never run ahead of the
// events seen at the ports. It must also include every event older than its
// lag bound.
void Bench::check_poll(uint32_t data) {
  ++counts_.polls;
  const uint32_t address = read_.address;
  if (read_.probe) {
    ++counts_.probes;
    if (read_.taken_cycle + 1 == read_.probe_due) {
      ++counts_.probes_at_bound;
      ++exact_probes_[address];
    }
  }
  if (read_.taken_cycle <= poll_epoch_) return;
  check_lag(address, data);
  const SyncModel& sync = model_.sync();
  uint64_t value = data;
  uint64_t ceiling = UINT32_MAX;
  switch (address) {
    case reg::kStatFrames:
      ceiling = stats_.frame_records;
      break;
    case reg::kStatDropped:
      ceiling = stats_.dropped_frames;
      break;
    case reg::kStatCrcFail:
      ceiling = stats_.crc_fail;
      break;
    case reg::kStatIterations:
      ceiling = stats_.iterations;
      break;
    case reg::kStatLocks:
      ceiling = sync.locks() - sync_base_[0];
      break;
    case reg::kStatLosses:
      ceiling = sync.losses() - sync_base_[1];
      break;
    case reg::kStatMisses:
      ceiling = sync.misses() - sync_base_[2];
      break;
    case reg::kStatSlips:
      ceiling = sync.slips() - sync_base_[3];
      break;
    case reg::kStatRefused:
      ceiling = sync.refused() - sync_base_[4];
      break;
    case reg::kNextSeq:
      ceiling = sync.next_seq();
      break;
    case reg::kOutSeq:
      // Bounded by the records taken, in check_lag
      break;
    case reg::kSymbols:
      // Compare stream positions, so that a preloaded index may wrap
      value = static_cast<uint32_t>(data - sync.symbol_index(0));
      ceiling = sync.symbols();
      break;
    case reg::kRingFill:
      ceiling = 16383;
      break;
    case reg::kIrqStatus:
      // Check only that no unknown bit is set, because the test clears bits
      if (data >> reg::kIrqBits) error("IRQ_STATUS sets a bit past its event bits");
      return;
    default:
      return;
  }
  bool monotonic = address != reg::kRingFill;
  uint64_t floor = monotonic && poll_floor_.count(address) ? poll_floor_[address] : 0;
  if (value < floor || value > ceiling) {
    char text[200];
    std::snprintf(text, sizeof(text), "poll of %s taken in cycle %llu: %llu, outside %llu to %llu",
                  register_name(address).c_str(), static_cast<unsigned long long>(read_.taken_cycle),
                  static_cast<unsigned long long>(value), static_cast<unsigned long long>(floor),
                  static_cast<unsigned long long>(ceiling));
    error(text);
  }
  if (monotonic) poll_floor_[address] = static_cast<uint32_t>(value);
}

// Register lag

// Check a read against the events that must show in the cycle it returns
void Bench::check_lag(uint32_t address, uint32_t data) {
  const uint64_t seen = read_.taken_cycle + 1;
  char text[240];
  if (address == reg::kStatus) {
    int state = static_cast<int>((data >> reg::kStatusSyncShift) & 3);
    bool polarity = (data & reg::kStatusPolarity) != 0;
    if (!status_lag_.allowed(seen, state, polarity)) {
      std::snprintf(text, sizeof(text),
                    "STATUS read in cycle %llu: sync state %d, polarity %d, not a state of the synchronizer "
                    "decisions due by then (bound %llu cycles after the decision beat)",
                    static_cast<unsigned long long>(read_.taken_cycle), state, polarity,
                    static_cast<unsigned long long>(kLagSyncDecision));
      error(text);
    }
    return;
  }
  if (address == reg::kIrqStatus) {
    for (int bit : {reg::kIrqFrame, reg::kIrqDrop, reg::kIrqCrcFail, reg::kIrqLock, reg::kIrqLoss}) {
      if (!irq_lag_[bit].must_be_set(seen) || ((data >> bit) & 1)) continue;
      std::snprintf(text, sizeof(text), "IRQ_STATUS read in cycle %llu: bit %d clear after its event was due",
                    static_cast<unsigned long long>(read_.taken_cycle), bit);
      error(text);
    }
    return;
  }
  auto lag = counter_lag_.find(address);
  if (lag == counter_lag_.end()) return;
  uint64_t value = data;
  if (address == reg::kSymbols) value = static_cast<uint32_t>(data - model_.sync().symbol_index(0));
  uint64_t floor = lag->second.floor(seen);
  if (value < floor) {
    std::snprintf(text, sizeof(text), "%s read in cycle %llu: %llu, but %llu is due by cycle %llu (lag bound)",
                  register_name(address).c_str(), static_cast<unsigned long long>(read_.taken_cycle),
                  static_cast<unsigned long long>(value), static_cast<unsigned long long>(floor),
                  static_cast<unsigned long long>(seen));
    error(text);
  }
  uint64_t ceiling = lag->second.ceiling(seen);
  if (lag->second.bounded() && value > ceiling) {
    std::snprintf(text, sizeof(text), "%s read in cycle %llu: %llu, but at most %llu may show by cycle %llu",
                  register_name(address).c_str(), static_cast<unsigned long long>(read_.taken_cycle),
                  static_cast<unsigned long long>(value), static_cast<unsigned long long>(ceiling),
                  static_cast<unsigned long long>(seen));
    error(text);
  }
}

// Restart the lag trackers at a reset, or the statistics at STATS_CLEAR
void Bench::restart_lag(bool stats_only) {
  const SyncModel& sync = model_.sync();
  counter_lag_[reg::kStatFrames].restart(counts_.frame_records);
  counter_lag_[reg::kStatDropped].restart(counts_.dropped_frames);
  counter_lag_[reg::kStatCrcFail].restart(counts_.crc_fail);
  counter_lag_[reg::kStatIterations].restart(counts_.iterations);
  counter_lag_[reg::kStatLocks].restart(sync.locks());
  counter_lag_[reg::kStatLosses].restart(sync.losses());
  counter_lag_[reg::kStatMisses].restart(sync.misses());
  counter_lag_[reg::kStatSlips].restart(sync.slips());
  counter_lag_[reg::kStatRefused].restart(sync.refused());
  if (stats_only) return;

  counter_lag_[reg::kNextSeq].restart(0);
  counter_lag_[reg::kOutSeq].restart(0);
  counter_lag_[reg::kOutSeq].set_bounded();
  counter_lag_[reg::kSymbols].restart(0);
  status_lag_.restart(sync.state(), sync.polarity());
  for (IrqLag& bit : irq_lag_) bit.restart();
  sync_seen_ = SyncSeen{sync.locks(), sync.losses(), sync.misses(), sync.slips(), sync.refused(),
                        sync.next_seq(), sync.state(), sync.polarity()};
  probe_queue_.clear();
}

// Record the synchronizer's changes since the last call, due by the given cycle
void Bench::track_sync(uint64_t due) {
  const SyncModel& sync = model_.sync();
  const SyncSeen now{sync.locks(), sync.losses(), sync.misses(), sync.slips(), sync.refused(),
                     sync.next_seq(), sync.state(), sync.polarity()};
  std::vector<uint32_t> changed;

  // Add the status and interrupt bits first, so that they win a tie for the probe
  if (now.state != sync_seen_.state || (now.state == kSyncLocked && now.polarity != sync_seen_.polarity)) {
    status_lag_.add(due, now.state, now.polarity);
    changed.push_back(reg::kStatus);
  }
  if (now.locks != sync_seen_.locks) irq_lag_[reg::kIrqLock].add(cycle_, due);
  if (now.losses != sync_seen_.losses) irq_lag_[reg::kIrqLoss].add(cycle_, due);
  if (now.locks != sync_seen_.locks || now.losses != sync_seen_.losses) changed.push_back(reg::kIrqStatus);

  // Add the counters
  auto count = [&](uint32_t address, uint64_t before, uint64_t after) {
    if (after == before) return;
    counter_lag_[address].add(due, after);
    changed.push_back(address);
  };
  count(reg::kNextSeq, sync_seen_.next_seq, now.next_seq);
  count(reg::kStatLocks, sync_seen_.locks, now.locks);
  count(reg::kStatLosses, sync_seen_.losses, now.losses);
  count(reg::kStatMisses, sync_seen_.misses, now.misses);
  count(reg::kStatSlips, sync_seen_.slips, now.slips);
  if (has_slot_port()) count(reg::kStatRefused, sync_seen_.refused, now.refused);

  if (!changed.empty()) {
    last_decision_cycle_ = cycle_;
    schedule_probe(changed, due);
  }
  sync_seen_ = now;
}

// Record the counters a record changes, due a port lag after its last word
void Bench::track_record(const BenchCounts& before) {
  const uint64_t due = cycle_ + kLagPortEvent;
  std::vector<uint32_t> changed;
  if (counts_.frame_records != before.frame_records) {
    counter_lag_[reg::kStatFrames].add(due, counts_.frame_records);
    counter_lag_[reg::kStatIterations].add(due, counts_.iterations);
    irq_lag_[reg::kIrqFrame].add(cycle_, due);
    changed = {reg::kStatFrames, reg::kStatIterations, reg::kOutSeq, reg::kIrqStatus};
  }
  if (counts_.crc_fail != before.crc_fail) {
    counter_lag_[reg::kStatCrcFail].add(due, counts_.crc_fail);
    irq_lag_[reg::kIrqCrcFail].add(cycle_, due);
    changed.insert(changed.begin(), reg::kStatCrcFail);
  }
  if (counts_.drop_records != before.drop_records) {
    counter_lag_[reg::kStatDropped].add(due, counts_.dropped_frames);
    irq_lag_[reg::kIrqDrop].add(cycle_, due);
    changed = {reg::kStatDropped, reg::kOutSeq, reg::kIrqStatus};
  }
  schedule_probe(changed, due);
}

// Queue one read at the bound, of the candidate probed there least so far
void Bench::schedule_probe(const std::vector<uint32_t>& candidates, uint64_t due) {
  if (!options_.probe || candidates.empty() || due < cycle_ + kProbeLead) return;
  uint32_t address = candidates.front();
  for (uint32_t candidate : candidates)
    if (probes_at_bound(candidate) < probes_at_bound(address)) address = candidate;
  const uint64_t post = due - kProbeLead;
  if (probe_queue_.count(post) == 0) probe_queue_.insert({post, Probe{address, due}});
}

// Post the probe of this cycle, dropping those the test's own accesses delayed
void Bench::post_probe() {
  while (!probe_queue_.empty() && probe_queue_.begin()->first < cycle_) probe_queue_.erase(probe_queue_.begin());
  if (probe_queue_.empty() || probe_queue_.begin()->first != cycle_) return;
  const Probe probe = probe_queue_.begin()->second;
  probe_queue_.erase(probe_queue_.begin());
  post_read(probe.address);
  read_.poll = true;
  read_.probe = true;
  read_.probe_due = probe.due;
}

// Let a poll or probe in flight finish before the test's own access
void Bench::finish_probe() {
  if (!active_ || !read_.busy || !read_.poll) return;
  holding_polls_ = true;
  run_until([this] { return !read_.busy; }, 2000, "a register probe");
  holding_polls_ = false;
}

uint64_t Bench::probes_at_bound(uint32_t address) const {
  auto it = exact_probes_.find(address);
  return it == exact_probes_.end() ? 0 : it->second;
}

std::string Bench::register_name(uint32_t address) const {
  static const std::map<uint32_t, const char*> names = {
      {reg::kId, "ID"}, {reg::kBuild, "BUILD"}, {reg::kCtrl, "CTRL"}, {reg::kStatus, "STATUS"},
      {reg::kIrqStatus, "IRQ_STATUS"}, {reg::kIrqEnable, "IRQ_ENABLE"}, {reg::kRingFill, "RING_FILL"},
      {reg::kNextSeq, "NEXT_SEQ"}, {reg::kOutSeq, "OUT_SEQ"}, {reg::kSymbols, "SYMBOLS"}, {reg::kFlushIdle, "FLUSH_IDLE"},
      {reg::kProfN, "PROF_N"}, {reg::kProfDec, "PROF_DEC"}, {reg::kProfCorr0, "PROF_CORR0"},
      {reg::kProfCorr1, "PROF_CORR1"}, {reg::kPiAddr, "PI_ADDR"}, {reg::kPiData, "PI_DATA"},
      {reg::kPiCommit, "PI_COMMIT"}, {reg::kPiInject, "PI_INJECT"}, {reg::kStatFrames, "STAT_FRAMES"},
      {reg::kStatDropped, "STAT_DROPPED"}, {reg::kStatCrcFail, "STAT_CRC_FAIL"},
      {reg::kStatEccCorr, "STAT_ECC_CORR"}, {reg::kStatEccUncorr, "STAT_ECC_UNCORR"},
      {reg::kStatLocks, "STAT_LOCKS"}, {reg::kStatLosses, "STAT_LOSSES"}, {reg::kStatMisses, "STAT_MISSES"},
      {reg::kStatSlips, "STAT_SLIPS"}, {reg::kStatIterations, "STAT_ITERATIONS"},
      {reg::kStatRefused, "STAT_REFUSED"}, {reg::kSlotCtrl, "SLOT_CTRL"}, {reg::kSlotStatus, "SLOT_STATUS"},
      {reg::kProfSlot, "PROF_SLOT"}, {reg::kProfSlot + reg::kSlotStride, "PROF_SLOT of slot 1"}};
  auto it = names.find(address);
  char text[32];
  if (it != names.end()) {
    std::snprintf(text, sizeof(text), "%s (0x%03x)", it->second, address);
  } else {
    std::snprintf(text, sizeof(text), "0x%03x", address);
  }
  return text;
}

// Configuration

void Bench::load_table(const std::vector<uint16_t>& pi, int inject_word, int inject_kind) {
  std::printf("[%10llu] loading %zu permutation entries\n", static_cast<unsigned long long>(cycle_), pi.size());
  std::fflush(stdout);
  write(reg::kPiAddr, 0);
  for (size_t k = 0; k < pi.size(); ++k) {
    // Arm the injection before the first entry of the chosen word
    if (inject_kind > 0 && k == static_cast<size_t>(inject_word) * 8) {
      write(reg::kPiInject, pi_inject_value(inject_kind));
      read(reg::kPiInject);
    }
    write(reg::kPiData, pi[k]);
    if (aborted_) return;

    // Read the word back once it is stored, then carry on where the load was
    if (inject_kind > 0 && k == static_cast<size_t>(inject_word) * 8 + 7) {
      write(reg::kPiAddr, static_cast<uint32_t>(inject_word) * 8 + 3);
      uint32_t data = read(reg::kPiData);
      note("permutation word " + std::to_string(inject_word) + " reads back with flags " +
           std::to_string(data >> 30));
      write(reg::kPiAddr, static_cast<uint32_t>(k + 1));
    }
  }
  write(reg::kPiCommit, 0);
}

void Bench::write_profile(const Profile& profile) {
  for (const auto& entry : profile_registers(profile)) write(entry.first, entry.second);
}

bool Bench::apply() {
  int resp = write(reg::kCtrl, reg::kCtrlQuiesce | reg::kCtrlApply);
  std::printf("[%10llu] apply %s, APPLY_ERR %d\n", static_cast<unsigned long long>(cycle_),
              resp == reg::kRespOkay ? "taken" : "refused", model_.registers().apply_error());
  std::fflush(stdout);
  return resp == reg::kRespOkay;
}

void Bench::set_quiesce(bool quiesce) { write(reg::kCtrl, quiesce ? reg::kCtrlQuiesce : 0); }

// Code slots


void Bench::write_slot_profile(int slot, const Profile& profile, uint32_t base, bool enable, bool link) {
  for (const auto& entry : profile_registers(profile)) {
    const bool code = slot_register(entry.first);
    if (!code && !link) continue;
    write(code ? slotreg::slot_address(slot, entry.first) : entry.first, entry.second);
  }
  write_slot_enable(slot, base, enable);
}

void Bench::write_slot_enable(int slot, uint32_t base, bool enable) {
  write(slotreg::slot_address(slot, reg::kProfSlot),
        (base & reg::kProfSlotBaseMask) | (enable ? reg::kProfSlotEnable : 0));
}

// Load through PI_ADDR with the slot named, so entry i lands in word BASE + i / 8
void Bench::load_slot_table(int slot, const std::vector<uint16_t>& pi, int inject_word, int inject_kind) {
  if (slot == 0 && inject_kind == 0) {
    load_table(pi);
    return;
  }
  std::printf("[%10llu] loading %zu permutation entries into slot %d\n", static_cast<unsigned long long>(cycle_),
              pi.size(), slot);
  std::fflush(stdout);
  const uint32_t name = slot ? reg::kPiAddrSlot : 0;
  write(reg::kPiAddr, name);
  for (size_t k = 0; k < pi.size() && !aborted_; ++k) {
    if (inject_kind > 0 && k == static_cast<size_t>(inject_word) * 8) {
      write(reg::kPiInject, pi_inject_value(inject_kind));
    }
    write(reg::kPiData, pi[k]);
  }
  write(reg::kPiCommit, 0);
}

int Bench::apply_slot(int slot, bool quiesce) {
  const uint32_t control = (quiesce ? reg::kCtrlQuiesce : 0) | reg::kCtrlApply | (slot ? reg::kCtrlApplySlot : 0);
  const int resp = write(reg::kCtrl, control);
  const uint32_t status = read(reg::kStatus);
  const int code = static_cast<int>((status >> reg::kStatusApplyErrShift) & 0xf);
  std::printf("[%10llu] apply of slot %d %s, APPLY_ERR %d\n", static_cast<unsigned long long>(cycle_), slot,
              resp == reg::kRespOkay ? "taken" : "refused", code);
  std::fflush(stdout);
  return resp == reg::kRespOkay ? 0 : code;
}

void Bench::set_slot_source(int source) {
  slot_ctrl_ = (slot_ctrl_ & ~reg::kSlotCtrlSource) | (source == kSlotStream ? reg::kSlotCtrlSource : 0);
  options_.slot_source = source;
  if (source == kSlotStream && !has_slot_port()) error("stream slot mode needs s_axis_tuser, which this build lacks");

  // Take SELECT from the frame being sent, then follow the plan
  const SentFrame* current = transmitter_.frame_at(transmitter_.position());
  const int frame = current == nullptr ? 0 : current->number;
  const int slot = transmitter_.slot_of_frame(frame);
  slot_ctrl_ = (slot_ctrl_ & ~reg::kSlotCtrlSelect) | (slot ? reg::kSlotCtrlSelect : 0);
  select_active_ = false;
  write(reg::kSlotCtrl, slot_ctrl_);
  select_frame_ = frame + 1;
  select_active_ = source == kSlotRegister;
  note(std::string("slot source ") + (source == kSlotStream ? "stream" : "register") + ", frame " +
       std::to_string(frame) + " in slot " + std::to_string(slot));
}

void Bench::set_slot_quiesce(int slot, bool quiesce) {
  slot_ctrl_ = (slot_ctrl_ & ~slotreg::quiesce(slot)) | (quiesce ? slotreg::quiesce(slot) : 0);
  write(reg::kSlotCtrl, slot_ctrl_);
}

void Bench::post_slot_quiesce(int mask, bool quiesce) {
  for (int slot = 0; slot < 2; ++slot)
    if ((mask >> slot) & 1)
      slot_ctrl_ = (slot_ctrl_ & ~slotreg::quiesce(slot)) | (quiesce ? slotreg::quiesce(slot) : 0);
  post_write(reg::kSlotCtrl, slot_ctrl_, 0xf, kOrderTogether);
}

void Bench::set_transmit_slot(int slot, const Profile& profile, const std::vector<uint16_t>& pi) {
  transmitter_.set_slot_profile(slot, profile, pi);
}

// Write SELECT for the next frame of another slot once the frame before it is
// half sent. A write the test posts waits for this one.
void Bench::service_select(bool blocking) {
  if (write_.busy && write_.select) {
    if (!blocking) return;
    run_until([this] { return !write_.busy; }, 2000, "a SLOT_CTRL.SELECT write");
  }
  if (write_.busy || (slot_ctrl_ & reg::kSlotCtrlSource)) return;
  const uint64_t position = transmitter_.position();
  for (;;) {
    const SentFrame next = transmitter_.sent_frame(select_frame_);
    uint64_t open = 0;
    if (select_frame_ > 0) {
      const SentFrame& previous = transmitter_.sent_frame(select_frame_ - 1);
      open = (previous.codeword_pos + next.marker_pos) / 2;
    }
    if (position < open) return;
    const int have = (slot_ctrl_ & reg::kSlotCtrlSelect) ? 1 : 0;
    if (next.slot == have) {
      ++select_frame_;
      continue;
    }
    slot_ctrl_ ^= reg::kSlotCtrlSelect;
    write_ = WriteState();
    write_.busy = true;
    write_.address = reg::kSlotCtrl;
    write_.data = slot_ctrl_;
    write_.order = kOrderTogether;
    write_.posted = cycle_;
    write_.select = true;
    write_.select_frame = next.number;
    write_.select_deadline = next.codeword_pos - kSelectMargin;
    ++counts_.select_writes;
    ++select_frame_;
    if (blocking) run_until([this] { return !write_.busy; }, 2000, "a SLOT_CTRL.SELECT write");
    return;
  }
}


bool Bench::wait_quiesced(uint64_t limit) {
  uint64_t start = cycle_;
  while (!aborted_) {
    uint32_t status = read(reg::kStatus);
    if ((status & reg::kStatusQuiesced) && outstanding() == 0) return true;
    if (cycle_ - start > limit) {
      error("STATUS.QUIESCED not reached within " + std::to_string(limit) + " cycles (" +
            std::to_string(outstanding()) + " frames outstanding)");
      return false;
    }
    run(256);
  }
  return false;
}

void Bench::quiesce_between_frames() {
  // Set QUIESCE far from any frame decision so that the accepted set is certain
  const SyncParams& params = model_.sync().params();
  uint64_t margin = std::min<uint64_t>(1500, static_cast<uint64_t>(params.frame_len) / 4);
  run_until(
      [&] {
        const SyncModel& sync = model_.sync();
        uint64_t now = sync.symbols();
        uint64_t last = sync.markers().empty() ? 0 : sync.markers().back().decided_at;
        uint64_t next = sync.next_decision();
        return now >= last + margin && (next == UINT64_MAX || now + margin <= next);
      },
      64ull * params.frame_len + 100000, "a point between frame decisions");
  set_quiesce(true);
}

void Bench::set_transmit_profile(const Profile& profile, const std::vector<uint16_t>& pi, bool at_once) {
  if (at_once) transmitter_.flush();
  transmitter_.set_profile(profile, pi);
}

// Results

void Bench::error(const std::string& text) {
  ++errors_;
  std::printf("ERROR [%llu] %s\n", static_cast<unsigned long long>(cycle_), text.c_str());
  std::fflush(stdout);
  if (errors_ >= options_.max_errors && !aborted_) {
    std::printf("ERROR [%llu] stopping after %d errors\n", static_cast<unsigned long long>(cycle_), errors_);
    aborted_ = true;
  }
}

void Bench::abort(const std::string& text) {
  error(text);
  aborted_ = true;
}

void Bench::note(const std::string& text) {
  std::printf("[%10llu] %s\n", static_cast<unsigned long long>(cycle_), text.c_str());
  std::fflush(stdout);
}

uint32_t Bench::outstanding() const { return model_.sync().next_seq() - expected_seq_; }

bool Bench::quiesced_now() const {
  return model_.registers().quiesce() && outstanding() == 0 && !flushing_now();
}

// QUIESCED0 and QUIESCED1 are predicted only where they are exact: away from
// a flush and their own changes, and in runs that cannot drop, because a
// dropped frame leaves its slot before its drop record is seen
Quiesced Bench::quiesced_state() const {
  bool slot[2];
  for (int s = 0; s < 2; ++s)
    slot[s] = model_.registers().quiesce(s) && !flushing_now() && !model_.slot_in_flight(s, expected_seq_);
  if (options_.allow_drops || flush_near() || cycle_ - slot_quiesced_changed_ <= kQuiesceSettle) {
    Quiesced state(quiesced_now());
    state.slot[0] = slot[0];
    state.slot[1] = slot[1];
    return state;
  }
  return Quiesced(quiesced_now(), slot[0], slot[1]);
}

void Bench::clear_interrupts() {
  write(reg::kIrqStatus, kIrqAll);
  flushes_at_clear_ = flush_count_ - (flush_scheduled_ && flush_begun_ ? 1 : 0);
  irq_base_ = counts_;
  locks_at_clear_ = model_.sync().locks();
  losses_at_clear_ = model_.sync().losses();
  quiesced_rose_ = false;
}

void Bench::final_checks(bool clear_stats) {
  note("final register checks");
  run(400);
  const SyncModel& sync = model_.sync();
  auto expect = [&](uint32_t address, uint64_t want, const char* what) {
    uint32_t seen = read(address);
    if (seen != static_cast<uint32_t>(want)) {
      char text[160];
      std::snprintf(text, sizeof(text), "%s: read %u, expected %u (%s)", register_name(address).c_str(), seen,
                    static_cast<uint32_t>(want), what);
      error(text);
    }
  };

  // Status fields the model knows once the input has stopped
  uint32_t status = read(reg::kStatus);
  int sync_state = static_cast<int>((status >> reg::kStatusSyncShift) & 3);
  if (sync_state != sync.state())
    error("STATUS.SYNC_STATE " + std::to_string(sync_state) + ", expected " + std::to_string(sync.state()));
  if (sync.state() == kSyncLocked && ((status & reg::kStatusPolarity) != 0) != sync.polarity())
    error("STATUS.POLARITY differs from the polarity of the last marker");
  if ((status >> reg::kStatusBusyShift) & 0xf) error("STATUS.ENGINE_BUSY set after the drain");

  expect(reg::kRingFill, 0, "nothing waits");
  expect(reg::kNextSeq, sync.next_seq(), "frames accepted");
  expect(reg::kOutSeq, expected_seq_, "records released");
  expect(reg::kSymbols, sync.symbol_index(sync.symbols()), "symbol index after the last beat");
  check_statistics("at the end");

  // Compare the table error counts with the reads since reset or STATS_CLEAR
  const uint32_t ecc_counters[kTableErrorKinds] = {reg::kStatEccCorr, reg::kStatEccUncorr};
  const char* ecc_words[kTableErrorKinds] = {"corrected", "uncorrectable"};
  const char* ecc_wanted[3] = {"0", "any", "nonzero"};
  std::string ecc_text = "table errors counted:";
  for (int kind = 0; kind < kTableErrorKinds; ++kind) {
    const TableReads& reads = model_.stat_table_reads(static_cast<TableErrorKind>(kind));
    uint32_t count = read(ecc_counters[kind]);
    ecc_text += " " + register_name(ecc_counters[kind]) + " " + std::to_string(count) + " (" +
                ecc_wanted[reads.certain ? 2 : reads.possible ? 1 : 0] + " expected)";
    if (!reads.possible && count != 0)
      error(register_name(ecc_counters[kind]) + " is " + std::to_string(count) + " although no " + ecc_words[kind] +
            " word was read since reset or STATS_CLEAR");
    if (reads.certain && count == 0)
      error(register_name(ecc_counters[kind]) + " is 0 although a " + ecc_words[kind] + " word was read");
  }
  note(ecc_text);

  // Interrupt status since the last clear
  uint32_t want = 0;
  if (counts_.frame_records > irq_base_.frame_records) want |= 1u << reg::kIrqFrame;
  if (counts_.drop_records > irq_base_.drop_records) want |= 1u << reg::kIrqDrop;
  if (sync.locks() > locks_at_clear_) want |= 1u << reg::kIrqLock;
  if (sync.losses() > losses_at_clear_) want |= 1u << reg::kIrqLoss;
  if (quiesced_rose_) want |= 1u << reg::kIrqQuiesced;
  if (counts_.crc_fail > irq_base_.crc_fail) want |= 1u << reg::kIrqCrcFail;
  if (flush_count_ > flushes_at_clear_) want |= 1u << reg::kIrqFlushed;

  // Leave an ECC bit unchecked only when its table read may or may not have happened
  const int ecc_bits[kTableErrorKinds] = {reg::kIrqEccCorr, reg::kIrqEccUncorr};
  uint32_t either = 0;
  for (int kind = 0; kind < kTableErrorKinds; ++kind) {
    const TableReads& reads = model_.irq_table_reads(static_cast<TableErrorKind>(kind));
    if (reads.certain)
      want |= 1u << ecc_bits[kind];
    else if (reads.possible)
      either |= 1u << ecc_bits[kind];
  }
  uint32_t irq_status = read(reg::kIrqStatus);
  if ((irq_status & ~either) != want) {
    char text[160];
    std::snprintf(text, sizeof(text), "IRQ_STATUS 0x%02x, expected 0x%02x (bits 0x%02x either way)", irq_status, want,
                  either);
    error(text);
  }
  uint32_t enable = read(reg::kIrqEnable);
  top_->eval();
  if (static_cast<bool>(top_->irq) != ((irq_status & enable) != 0)) error("irq differs from IRQ_STATUS and IRQ_ENABLE");

  // Write 1 to clear every bit
  write(reg::kIrqStatus, kIrqAll);
  flushes_at_clear_ = flush_count_;
  run(4);
  expect(reg::kIrqStatus, 0, "cleared");
  if (top_->irq) error("irq high after IRQ_STATUS was cleared");

  if (clear_stats) {
    write(reg::kCtrl, reg::kCtrlQuiesce | reg::kCtrlStatsClear);
    for (uint32_t address = reg::kStatFrames; address <= reg::kStatIterations; address += 4)
      expect(address, 0, "after STATS_CLEAR");
  }
}

// Count the statistics from zero at a taken STATS_CLEAR. The counts are exact
// only when no counted event is within its lag of the clear.
void Bench::clear_statistics() {
  const SyncModel& sync = model_.sync();
  stats_ = BenchCounts();
  sync_base_[0] = sync.locks();
  sync_base_[1] = sync.losses();
  sync_base_[2] = sync.misses();
  sync_base_[3] = sync.slips();
  sync_base_[4] = sync.refused();
}

// Compare the statistics counters with the records and the synchronizer
// decisions since reset or the last STATS_CLEAR
void Bench::check_statistics(const std::string& when) {
  const SyncModel& sync = model_.sync();
  const std::pair<uint32_t, uint64_t> counters[] = {
      {reg::kStatFrames, stats_.frame_records},      {reg::kStatDropped, stats_.dropped_frames},
      {reg::kStatCrcFail, stats_.crc_fail},          {reg::kStatIterations, stats_.iterations},
      {reg::kStatLocks, sync.locks() - sync_base_[0]}, {reg::kStatLosses, sync.losses() - sync_base_[1]},
      {reg::kStatMisses, sync.misses() - sync_base_[2]}, {reg::kStatSlips, sync.slips() - sync_base_[3]},
      {reg::kStatRefused, sync.refused() - sync_base_[4]}};
  std::string text = "statistics " + when + ":";
  for (const auto& counter : counters) {
    if (counter.first == reg::kStatRefused && !has_slot_port()) continue;
    uint32_t seen = read(counter.first);
    text += " " + register_name(counter.first) + " " + std::to_string(seen);
    if (seen != static_cast<uint32_t>(counter.second))
      error(register_name(counter.first) + " " + when + ": read " + std::to_string(seen) + ", expected " +
            std::to_string(static_cast<uint32_t>(counter.second)));
  }
  note(text);
}

}  // namespace ftd
