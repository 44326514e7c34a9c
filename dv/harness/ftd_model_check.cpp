// System model self-check

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>

#include "ftd_channel.h"
#include "ftd_stream.h"
#include "ftd_system_model.h"

using namespace ftd;

namespace {

int failures = 0;

void fail(const std::string& text) {
  ++failures;
  std::printf("ERROR %s\n", text.c_str());
}

// Configure the model through its registers as the harness does
void configure(SystemModel& model, const Profile& profile, const std::vector<uint16_t>& pi) {
  model.write(reg::kPiAddr, 0, 0xf, true);
  for (int k = 0; k < profile.n; ++k) model.write(reg::kPiData, pi[k], 0xf, true);
  model.write(reg::kPiCommit, 0, 0xf, true);
  for (const auto& entry : profile_registers(profile)) model.write(entry.first, entry.second, 0xf, true);
  AccessResult result = model.write(reg::kCtrl, reg::kCtrlQuiesce | reg::kCtrlApply, 0xf, true);
  if (!result.applied) fail("apply refused with error " + std::to_string(result.apply_error));
  model.apply_taken();
  model.write(reg::kCtrl, 0, 0xf, true);
  model.update_accept();
}

// Compare the quantizer and marker statistics with the channel's own
void check_arithmetic(Rng& rng) {
  for (int trial = 0; trial < 200000; ++trial) {
    int y = static_cast<int>(rng.below(256)) - 128;
    int gain = static_cast<int>(rng.below(65536));
    if (SyncModel::quantize(y, gain) != quantize(y, gain))
      fail("quantizer differs at y " + std::to_string(y) + " gain " + std::to_string(gain));
    if (SyncModel::quantize(-y, gain) != -SyncModel::quantize(y, gain) && y != -128)
      fail("quantizer not symmetric at y " + std::to_string(y));
  }
  for (int trial = 0; trial < 20000; ++trial) {
    int f = 16 + static_cast<int>(rng.below(177));
    std::vector<uint8_t> marker(f);
    std::vector<int> symbols(f);
    int amplitude = static_cast<int>(rng.below(128));
    for (int i = 0; i < f; ++i) {
      marker[i] = static_cast<uint8_t>(rng.bit());
      int value = (marker[i] ? -amplitude : amplitude) + static_cast<int>(rng.below(33)) - 16;
      symbols[i] = std::max(-128, std::min(127, value));
    }
    MarkerStats stats = marker_stats(symbols, 0, marker);
    int scale = static_cast<int>(rng.below(256));
    uint16_t gain = SyncModel::gain_from_stats(static_cast<int32_t>(stats.correlation),
                                               static_cast<uint32_t>(stats.energy), f, scale);
    uint16_t snr = SyncModel::snr_from_stats(static_cast<int32_t>(stats.correlation),
                                             static_cast<uint32_t>(stats.energy), f);
    if (gain != marker_gain(stats, f, scale)) fail("gain differs");
    if (snr != marker_snr(stats, f)) fail("SNR estimate differs");
  }
  std::printf("arithmetic: quantizer, gain and SNR estimate checked\n");
}

// Build a rate 1/3 profile with a 64-symbol random marker and a random table
Profile rate_third_profile(const char* name, int n, uint64_t marker_seed) {
  Profile profile;
  profile.name = name;
  profile.n = n;
  profile.punct_period = 1;
  profile.punct_mask[0] = 0x13;
  profile.tail_mask = 0x23;
  profile.marker_len = 64;
  profile.marker = random_marker(64, marker_seed);
  profile.perm = "random";
  return profile;
}

// Run a stream through the model and match frames with what was sent
void check_stream(const std::string& path, const BuildConfig& build, int frames, double ebn0, uint64_t seed,
                  bool inverted) {
  Profile profile;
  std::string error;
  if (!read_profile(path, profile, error)) {
    fail(error);
    return;
  }
  std::vector<uint16_t> pi = make_perm(profile);
  StreamOptions options;
  options.ebn0_db = ebn0;
  options.inverted = inverted;
  Transmitter transmitter(options, seed);
  transmitter.set_profile(profile, pi);
  SystemModel model(build);
  configure(model, profile, pi);

  // Feed beats until enough frames are accepted
  uint64_t time = 0x0123456700000000ull + seed;
  while (model.sync().next_seq() < static_cast<uint32_t>(frames)) {
    int8_t beat[2];
    for (int lane = 0; lane < build.lanes; ++lane) beat[lane] = transmitter.next();
    model.push_beat(beat, build.lanes, time);
    time += 3;
    if (model.sync().symbols() > 50ull * profile.frame_len() * (frames + 4)) {
      fail(profile.name + ": frames not accepted");
      return;
    }
  }

  int clean = 0;
  for (uint32_t seq = 0; seq < static_cast<uint32_t>(frames); ++seq) {
    const SyncFrame* frame = model.frame(seq);
    const SentFrame* sent = transmitter.frame_at_marker(frame->lead);
    if (sent == nullptr) {
      fail(profile.name + ": frame " + std::to_string(seq) + " leads at no sent marker (" +
           std::to_string(frame->lead) + ")");
      continue;
    }
    if (frame->start != sent->codeword_pos || frame->slip != 0 || frame->inverted != inverted)
      fail(profile.name + ": frame " + std::to_string(seq) + " misplaced");
    uint8_t want_flags = (inverted ? kFlagInverted : 0) | (seq == 0 ? kFlagFirstAfterAcq : 0);
    if ((frame->flags & ~kFlagRightJustified) != want_flags) fail(profile.name + ": flags of frame " + std::to_string(seq));
    if (frame->time != model.sync().time_at(frame->lead + profile.marker_len - 1))
      fail(profile.name + ": frame time");
    Record record = model.expected_frame(seq, profile.iter_max, 0);
    if (record.payload == pack_decisions(sent->info)) ++clean;
  }
  std::printf("%s %s: %d frames, %d decoded as sent, %llu symbols, gain of last frame %u\n", profile.name.c_str(),
              build.name.c_str(), frames, clean, static_cast<unsigned long long>(model.sync().symbols()),
              model.sync().gain_at(model.frame(frames - 1)->start));
  if (clean != frames) fail(profile.name + ": frames decoded wrongly at high Eb/N0");
}

// Stream faults: slips, a polarity flip, erased markers and a loss of lock
void check_faults(const BuildConfig& build) {
  Profile profile = rate_third_profile("faults", 512, 5);
  profile.track_thresh = 600;
  profile.miss_limit = 2;
  std::vector<uint16_t> pi = make_perm(profile);

  StreamOptions options;
  options.ebn0_db = 4.0;
  options.slips = {{2, 1}, {3, -1}, {4, 3}, {5, -3}};
  options.flip_frame = 7;
  options.erased = {9, 12, 13};
  Transmitter transmitter(options, 77);
  transmitter.set_profile(profile, pi);
  SystemModel model(build);
  configure(model, profile, pi);
  uint64_t time = 0;
  while (transmitter.frames_started() < 20) {
    int8_t beat[2];
    for (int lane = 0; lane < build.lanes; ++lane) beat[lane] = transmitter.next();
    model.push_beat(beat, build.lanes, time++);
  }

  // Walk the frames and compare with what was sent
  const SyncModel& sync = model.sync();
  int checked = 0;
  for (const SyncFrame& frame : sync.frames()) {
    const SentFrame* lead = transmitter.frame_at_marker(frame.lead);
    const SentFrame* trail = transmitter.frame_at_marker(frame.trail);
    if (lead == nullptr || trail == nullptr || trail->number != lead->number + 1) {
      fail("faults: frame between " + std::to_string(frame.lead) + " and " + std::to_string(frame.trail) +
           " is not between sent markers");
      continue;
    }
    int want_slip = 0;
    for (const auto& slip : options.slips)
      if (slip.first == lead->number) want_slip = slip.second;
    if (frame.slip != want_slip)
      fail("faults: frame " + std::to_string(lead->number) + " slip " + std::to_string(frame.slip));
    auto erased = [&](int number) {
      return std::find(options.erased.begin(), options.erased.end(), number) != options.erased.end();
    };
    bool lead_erased = erased(lead->number);
    bool trail_erased = erased(trail->number);
    if (((frame.flags & kFlagLeadPredicted) != 0) != lead_erased ||
        ((frame.flags & kFlagTrailPredicted) != 0) != trail_erased)
      fail("faults: predicted flags of frame " + std::to_string(lead->number));
    if (lead->number > 7 && !frame.inverted) fail("faults: frame after the flip not inverted");
    if (lead->number < 7 && frame.inverted)
      fail("faults: frame " + std::to_string(lead->number) + " before the flip inverted, flags " +
           std::to_string(frame.flags) + " slip " + std::to_string(frame.slip));
    if (frame.accepted && want_slip == 0 && lead->number != 7) {
      Record record = model.expected_frame(frame.seq, profile.iter_max, 0);
      if (record.payload != pack_decisions(lead->info))
        fail("faults: frame " + std::to_string(lead->number) + " not decoded as sent");
    }
    ++checked;
  }

  // Two erased markers in a row lose lock, then acquisition finds the stream again
  if (sync.losses() != 1 || sync.locks() != 2) fail("faults: expected one loss and two locks");
  if (sync.misses() != 3) fail("faults: expected three misses, saw " + std::to_string(sync.misses()));
  std::printf("faults %s: %d frames checked, %llu locks, %llu losses, %llu misses, %llu slips\n", build.name.c_str(),
              checked, static_cast<unsigned long long>(sync.locks()), static_cast<unsigned long long>(sync.losses()),
              static_cast<unsigned long long>(sync.misses()), static_cast<unsigned long long>(sync.slips()));
}

// Stream ends: after a trailing marker, before one, and inside a codeword
void check_flush() {
  Profile profile = rate_third_profile("flush", 512, 9);
  profile.miss_limit = 1;
  std::vector<uint16_t> pi = make_perm(profile);
  const uint64_t f = static_cast<uint64_t>(profile.marker_len);
  const uint64_t c = static_cast<uint64_t>(profile.cw_len());
  const uint64_t b = static_cast<uint64_t>(profile.frame_len());

  StreamOptions options;
  options.ebn0_db = 4.0;
  Transmitter transmitter(options, 91);
  transmitter.set_profile(profile, pi);
  SystemModel model(build_config("small"));
  configure(model, profile, pi);
  const SyncModel& sync = model.sync();
  uint64_t time = 0;
  auto feed_until = [&](uint64_t position) {
    while (transmitter.position() < position) {
      int8_t symbol = transmitter.next();
      model.push_beat(&symbol, 1, time++);
    }
  };
  auto lock_and_accept = [&](uint32_t target) {
    while (sync.next_seq() < target || sync.state() != kSyncLocked) {
      int8_t symbol = transmitter.next();
      model.push_beat(&symbol, 1, time++);
      if (sync.symbols() > 40 * b + 10000) {
        fail("flush: no lock");
        return false;
      }
    }
    return true;
  };
  auto pending_lead = [&]() { return sync.markers().back().offset; };
  auto check_sent = [&](uint32_t seq, const char* what) {
    const SyncFrame* frame = model.frame(seq);
    const SentFrame* sent = frame == nullptr ? nullptr : transmitter.frame_at_marker(frame->lead);
    if (sent == nullptr) {
      fail(std::string("flush: ") + what + ": frame " + std::to_string(seq) + " missing or misplaced");
      return;
    }
    Record record = model.expected_frame(seq, profile.iter_max, 0);
    if (record.payload != pack_decisions(sent->info))
      fail(std::string("flush: ") + what + ": frame " + std::to_string(seq) + " not decoded as sent");
  };

  // Nothing received yet: the trigger does nothing
  if (model.flush()) fail("flush: started with no symbol received since the apply");

  // Stop right after a trailing marker: the frame is accepted
  if (!lock_and_accept(2)) return;
  uint64_t trail = pending_lead() + b;
  feed_until(trail + f);
  if (!model.flush()) fail("flush: not started after the stream");
  if (sync.next_seq() != 3) fail("flush: frame closed by the last marker not accepted");
  if (sync.frames().back().trail != trail || (sync.frames().back().flags & kFlagTrailPredicted))
    fail("flush: last marker not located at " + std::to_string(trail));
  check_sent(2, "after the last marker");
  if (sync.state() != kSyncAcquiring) fail("flush: not acquiring after the flush");
  if (sync.losses() != 0) fail("flush: counted as a loss of lock");
  if (model.flush()) fail("flush: a second trigger with no new symbol started a flush");

  // A new stream acquires again and continues the sequence
  transmitter.flush();
  if (!lock_and_accept(5)) return;
  if (!(model.frame(3)->flags & kFlagFirstAfterAcq)) fail("flush: first frame of the new stream lacks flag 4");
  check_sent(3, "new stream");
  check_sent(4, "new stream");

  // Stop just before a marker: predicted, and the codeword is whole
  trail = pending_lead() + b;
  feed_until(trail);
  model.flush();
  if (sync.next_seq() != 6 || !(model.frame(5)->flags & kFlagTrailPredicted))
    fail("flush: frame ended before its trailing marker not accepted with a predicted marker");
  else
    check_sent(5, "before the last marker");

  // Stop inside a codeword: the frame is discarded
  transmitter.flush();
  if (!lock_and_accept(8)) return;
  uint64_t seen = sync.frames().size();
  feed_until(pending_lead() + f + c / 2);
  model.flush();
  if (sync.next_seq() != 8) fail("flush: frame cut in its codeword accepted");
  if (sync.frames().size() != seen + 1 || !sync.frames().back().cut)
    fail("flush: frame cut in its codeword not decided as cut");

  // Markers predicted by a flush are misses, but the miss limit of 1 loses no lock
  if (sync.misses() != 2 || sync.losses() != 0)
    fail("flush: expected two misses and no loss, saw " + std::to_string(sync.misses()) + " and " +
         std::to_string(sync.losses()));
  std::printf("flush: %llu flushes, %u frames accepted, %llu locks, %llu losses, %llu misses\n",
              static_cast<unsigned long long>(sync.flushes()), sync.next_seq(),
              static_cast<unsigned long long>(sync.locks()), static_cast<unsigned long long>(sync.losses()),
              static_cast<unsigned long long>(sync.misses()));
}

// Table errors: the counters and interrupt bits keep their reads across an apply
void check_table_errors(const BuildConfig& build) {
  Profile profile = rate_third_profile("table", 256, 9);
  std::vector<uint16_t> pi = make_perm(profile);
  const int bad_word = 3;
  const int entries_per_word = 8;

  StreamOptions options;
  options.ebn0_db = 4.0;
  Transmitter transmitter(options, 91);
  transmitter.set_profile(profile, pi);
  SystemModel model(build);
  uint64_t time = 0;

  auto state = [&](const char* step, bool stat_uncorrectable, bool irq_uncorrectable) {
    const TableReads& stat = model.stat_table_reads(kTableUncorrectable);
    const TableReads& irq = model.irq_table_reads(kTableUncorrectable);
    if (stat.certain != stat_uncorrectable || stat.possible != stat_uncorrectable)
      fail(std::string("table: STAT_ECC_UNCORR reads after ") + step + ": certain " + std::to_string(stat.certain) +
           ", possible " + std::to_string(stat.possible) + ", expected " + std::to_string(stat_uncorrectable));
    if (irq.certain != irq_uncorrectable || irq.possible != irq_uncorrectable)
      fail(std::string("table: ECC_UNCORR bit reads after ") + step + ": certain " + std::to_string(irq.certain) +
           ", possible " + std::to_string(irq.possible) + ", expected " + std::to_string(irq_uncorrectable));
    if (model.stat_table_reads(kTableCorrected).possible || model.irq_table_reads(kTableCorrected).possible)
      fail(std::string("table: corrected word read after ") + step);
  };
  auto load = [&](bool inject) {
    model.write(reg::kPiAddr, 0, 0xf, true);
    for (int k = 0; k < profile.n; ++k) {
      if (inject && k == bad_word * entries_per_word)
        model.write(reg::kPiInject, (14 * 3 + 5) | (115u << 8) | (3u << 16), 0xf, true);
      model.write(reg::kPiData, pi[k], 0xf, true);
      if (inject && k == bad_word * entries_per_word + entries_per_word - 1) {
        model.write(reg::kPiAddr, bad_word * entries_per_word + 2, 0xf, true);
        AccessResult read = model.read(reg::kPiData, true);
        if (read.data != (1u << 31)) fail("table: injected word reads back as " + std::to_string(read.data));
        model.write(reg::kPiAddr, k + 1, 0xf, true);
      }
    }
    model.write(reg::kPiCommit, 0, 0xf, true);
    for (const auto& entry : profile_registers(profile)) model.write(entry.first, entry.second, 0xf, true);
    AccessResult result = model.write(reg::kCtrl, reg::kCtrlQuiesce | reg::kCtrlApply, 0xf, true);
    if (!result.applied) fail("table: apply refused with error " + std::to_string(result.apply_error));
    model.apply_taken();
    model.write(reg::kCtrl, 0, 0xf, true);
    model.update_accept();
  };
  auto run_to = [&](uint32_t frames) {
    while (model.sync().next_seq() < frames && model.sync().symbols() < 200ull * profile.frame_len()) {
      int8_t beat[2];
      for (int lane = 0; lane < build.lanes; ++lane) beat[lane] = transmitter.next();
      model.push_beat(beat, build.lanes, time++);
    }
    if (model.sync().next_seq() < frames) fail("table: frames not accepted");
  };
  auto quiesce = [&] {
    model.write(reg::kCtrl, reg::kCtrlQuiesce, 0xf, true);
    model.update_accept();
  };

  // Load a table with an uncorrectable word, which the load reads back
  load(true);
  if (!model.table_uncorrectable() || model.table_corrected()) fail("table: injected word not uncorrectable");
  state("the read back", true, true);

  // Clear the interrupt bits, then decode two frames under the bad table
  model.write(reg::kIrqStatus, (1u << reg::kIrqBits) - 1, 0xf, true);
  state("the interrupt clear", true, false);
  run_to(2);
  for (uint32_t seq = 0; seq < 2; ++seq) {
    if (model.expected_frame(seq, profile.iter_max, 0).reason != kReasonTable)
      fail("table: frame " + std::to_string(seq) + " under the bad table not stopped by the table");
    model.frame_released(seq);
  }
  state("the frames under the bad table", true, true);

  // Reload a clean table and apply: the frames decode, the reads stay
  quiesce();
  load(false);
  if (model.table_uncorrectable() || model.table_corrected()) fail("table: clean table reported with errors");
  state("the apply of a clean table", true, true);
  run_to(4);
  for (uint32_t seq = 2; seq < 4; ++seq) {
    if (model.expected_frame(seq, profile.iter_max, 0).reason == kReasonTable)
      fail("table: frame " + std::to_string(seq) + " under the clean table stopped by the table");
    model.frame_released(seq);
  }
  state("the frames under the clean table", true, true);

  // Clear the counters, then the other interrupt bits, then the ECC_UNCORR bit
  model.write(reg::kCtrl, reg::kCtrlStatsClear, 0xf, true);
  state("STATS_CLEAR", false, true);
  model.write(reg::kIrqStatus, ~(1u << reg::kIrqEccUncorr) & ((1u << reg::kIrqBits) - 1), 0xf, true);
  state("a clear of the other bits", false, true);
  model.write(reg::kIrqStatus, 1u << reg::kIrqEccUncorr, 0xf, true);
  state("the ECC_UNCORR clear", false, false);

  // A frame accepted before a clear may have read the table before it
  quiesce();
  load(true);
  run_to(5);
  model.write(reg::kCtrl, reg::kCtrlStatsClear, 0xf, true);
  model.frame_released(4);
  const TableReads& early = model.stat_table_reads(kTableUncorrectable);
  if (early.certain || !early.possible) fail("table: frame accepted before STATS_CLEAR counted as certain");
  run_to(6);
  model.frame_released(5);
  state("a frame accepted after STATS_CLEAR", true, true);

  // Reset clears everything
  model.reset();
  state("reset", false, false);
  std::printf("table %s: table reads checked across an apply, STATS_CLEAR, IRQ_STATUS clears and reset\n",
              build.name.c_str());
}

// Two slots sharing one table on one link, the frame slots drawn from a plan.
// In stream mode the slot goes with every beat, in register mode SELECT is
// written as each frame starts and the beats carry the other slot.
void check_slots(const BuildConfig& build, bool stream, int conf, bool random, bool slot1_applied,
                 bool late_marker = false) {
  Profile slots[2];
  for (int slot = 0; slot < 2; ++slot) {
    Profile& profile = slots[slot];
    profile.name = slot == 0 ? "r13" : "r12";
    profile.n = 256;
    profile.punct_period = slot == 0 ? 1 : 2;
    profile.punct_mask[0] = slot == 0 ? 0x13 : 0x03;
    profile.punct_mask[1] = slot == 0 ? 0 : 0x11;
    profile.tail_mask = slot == 0 ? 0x23 : 0x21;
    profile.marker_len = 64;
    profile.marker = random_marker(64, 9);
    profile.conf_count = conf;
    if (late_marker) {
      profile.track_thresh = 600;
      profile.miss_limit = 2;
    }
    profile.perm = "random";
    profile.perm_seed = 3;
  }
  const std::vector<uint16_t> pi = make_perm(slots[0]);
  StreamOptions options;
  options.ebn0_db = 4.0;
  if (random)
    options.random_slots = true;
  else
    options.slot_plan = slot1_applied ? std::vector<int>{0, 1} : std::vector<int>{0, 0, 1};
  if (late_marker) {
    options.slips = {{3, 2}};
    options.attenuated = {{4, 10}};
  }
  Transmitter transmitter(options, 40 + static_cast<uint64_t>(conf));
  transmitter.set_slot_profile(0, slots[0], pi);
  transmitter.set_slot_profile(1, slots[1], pi);

  // Write both profiles on one region, load the table once and apply both slots
  SystemModel model(build);
  const Quiesced quiet(true, true, true);
  for (const auto& entry : profile_registers(slots[0])) model.write(entry.first, entry.second, 0xf, quiet);
  for (const auto& entry : profile_registers(slots[1], 1)) model.write(entry.first, entry.second, 0xf, quiet);
  model.write(reg::kProfSlot, reg::kProfSlotEnable, 0xf, quiet);
  model.write(reg::kProfSlot + reg::kSlotStride, reg::kProfSlotEnable, 0xf, quiet);
  model.write(reg::kPiAddr, 0, 0xf, quiet);
  for (uint16_t entry : pi) model.write(reg::kPiData, entry, 0xf, quiet);
  model.write(reg::kPiCommit, 0, 0xf, quiet);
  for (int slot = 0; slot < (slot1_applied ? 2 : 1); ++slot) {
    const uint32_t control = reg::kCtrlQuiesce | reg::kCtrlApply | (slot ? reg::kCtrlApplySlot : 0);
    AccessResult result = model.write(reg::kCtrl, control, 0xf, quiet);
    if (!result.applied) fail("slots: apply of slot " + std::to_string(slot) + " refused with error " +
                              std::to_string(result.apply_error));
    model.apply_taken();
  }
  uint32_t slot_ctrl = stream ? reg::kSlotCtrlSource : 0;
  model.write(reg::kSlotCtrl, slot_ctrl, 0xf, quiet);
  model.write(reg::kCtrl, 0, 0xf, Quiesced(false, false, false));
  model.update_accept();

  // Send frames, following the plan with SELECT in register mode
  const int frames = 12;
  uint64_t time = 0;
  while (transmitter.frames_started() < frames + 2) {
    const SentFrame* current = transmitter.frame_at(transmitter.position());
    const int slot = current == nullptr ? transmitter.slot_of_frame(0) : current->slot;
    if (!stream && ((slot_ctrl & reg::kSlotCtrlSelect) != 0) != (slot == 1)) {
      slot_ctrl ^= reg::kSlotCtrlSelect;
      model.write(reg::kSlotCtrl, slot_ctrl, 0xf, Quiesced(false, false, false));
    }
    int8_t beat[2];
    for (int lane = 0; lane < build.lanes; ++lane) beat[lane] = transmitter.next();
    const int tuser = stream ? transmitter.last_slot() : transmitter.last_slot() ^ 1;
    model.push_beat(beat, build.lanes, time++, tuser);
  }

  // Check each accepted frame's slot and decoding, and that none was skipped after the lock
  const std::string name = std::string("slots ") + build.name + (stream ? " stream" : " register") + " conf " +
                           std::to_string(conf) + (random ? " random" : "") + (slot1_applied ? "" : " slot 1 unapplied") +
                           (late_marker ? " late attenuated marker" : "");
  int counted[2] = {0, 0};
  int previous = -1;
  int predicted_switches = 0;
  int last_slot = -1;
  for (uint32_t seq = 0; seq < model.sync().next_seq(); ++seq) {
    const SyncFrame* frame = model.frame(seq);
    const SentFrame* sent = transmitter.frame_at(frame->lead + 64 + 16);
    const bool predicted = (frame->flags & kFlagLeadPredicted) != 0;
    if (sent == nullptr || (sent->marker_pos != frame->lead && !predicted)) {
      fail(name + ": frame " + std::to_string(seq) + " leads at no sent marker");
      continue;
    }
    if (predicted && last_slot >= 0 && sent->slot != last_slot) ++predicted_switches;
    last_slot = sent->slot;
    if (frame->slot != sent->slot)
      fail(name + ": frame " + std::to_string(seq) + " in slot " + std::to_string(frame->slot) + ", sent in slot " +
           std::to_string(sent->slot));
    if (slot1_applied && previous >= 0 && sent->number != previous + 1)
      fail(name + ": sent frame " + std::to_string(previous + 1) + " not accepted");
    if (!slot1_applied && sent->slot == 1) fail(name + ": a frame of the unapplied slot 1 accepted");
    previous = sent->number;
    ++counted[frame->slot & 1];
    Record record = model.expected_frame(seq, slots[frame->slot].iter_max, 0);
    if (record.slot != frame->slot) fail(name + ": record of frame " + std::to_string(seq) + " has the wrong slot");
    if (!sent->damaged && !predicted && frame->slip == 0 && record.payload != pack_decisions(sent->info))
      fail(name + ": frame " + std::to_string(seq) + " not decoded as sent");
  }
  if (late_marker && predicted_switches == 0) fail(name + ": no slot switch at a predicted leading marker");
  if (counted[0] == 0 || (slot1_applied && counted[1] == 0)) fail(name + ": frames of both slots expected");
  if (slot1_applied && model.sync().refused() != 0) fail(name + ": frames refused");
  if (!slot1_applied && model.sync().refused() == 0) fail(name + ": no frame of the unapplied slot 1 refused");
  std::printf("%s: %d frames in slot 0, %d in slot 1, %llu refused, %llu locks, %d switches at a predicted marker\n",
              name.c_str(), counted[0], counted[1], static_cast<unsigned long long>(model.sync().refused()),
              static_cast<unsigned long long>(model.sync().locks()), predicted_switches);
}

}  // namespace

int main(int argc, char** argv) {
  std::string cases = argc > 1 ? argv[1] : "dv/tests/cases";
  Rng rng(7);
  check_arithmetic(rng);
  const char* names[] = {"profile_r12_n1784.txt", "profile_r13_n1000.txt", "profile_r14_n1784.txt",
                         "profile_r16_n1784.txt"};
  int index = 0;
  for (const char* name : names) {
    for (const char* build : {"large", "small"}) {
      check_stream(cases + "/" + name, build_config(build), 4, 4.0, 100 + index, index % 3 == 1);
      ++index;
    }
  }
  check_faults(build_config("large"));
  check_faults(build_config("small"));
  check_flush();
  check_table_errors(build_config("large"));
  check_table_errors(build_config("small"));
  for (const char* build : {"large", "small"}) {
    for (int conf = 1; conf <= 4; ++conf) {
      check_slots(build_config(build), false, conf, false, true);
      check_slots(build_config(build), true, conf, false, true);
    }
    check_slots(build_config(build), false, 1, true, true);
    check_slots(build_config(build), true, 2, true, true);
    check_slots(build_config(build), true, 1, false, false);
    check_slots(build_config(build), false, 1, false, true, true);
  }
  std::printf("%s model-check: %d failures\n", failures ? "FAIL" : "PASS", failures);
  return failures ? 1 : 0;
}
