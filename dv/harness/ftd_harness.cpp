// Top-level Verilator harness

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>
#include <vector>

#include "ftd_bench.h"
#include "ftd_corners.h"
#include "ftd_directed.h"
#include "ftd_halves.h"
#include "ftd_handover.h"
#include "ftd_held.h"
#include "ftd_slots.h"

using namespace ftd;

namespace {

constexpr uint32_t kIrqAll = (1u << reg::kIrqBits) - 1;
constexpr uint32_t kDefaultFlushIdle = 1000;

// A read taken in cycle r returns the values of cycle r + 1
constexpr uint64_t kReadSeesNext = 1;

// Offsets searched on either side of a predicted marker
constexpr uint64_t kTrackHalfWindow = 16;

enum StreamEnd { kEndDrain = 0, kEndAfterMarker, kEndBeforeMarker, kEndInCodeword, kEndResume, kEndAfterDecision };
enum FlushTrigger { kFlushByControl = 0, kFlushByIdle };
enum RefusedClear { kRefusedNone = 0, kRefusedRunning, kRefusedWithQuiesce, kRefusedProfile };

struct Options {
  BenchOptions bench;
  StreamOptions stream;
  std::string profile_path;
  int n = 1784;
  std::string rate = "1/3";
  int frames = 10;
  int iterations = -1;
  int stop_mode = -1;
  int marker_len = -1;
  int conf_count = -1;
  int miss_limit = -1;
  int track_thresh = -1;
  int acq_thresh = -1;
  std::vector<std::string> settings;
  std::string change_path;
  int change_n = 0;
  std::string change_rate;
  int change_frames = -1;
  int reset_at = -1;
  bool reset_mid_record = false;
  uint64_t reset_held = 0;
  int resets = 0;
  bool early_access = false;
  bool axi_rules = false;
  bool perf = false;
  double perf_limit = 0.0;
  size_t perf_rounds = 1;
  bool halves = false;
  bool expect_clean = false;
  int min_drops = 0;
  double duty = -1.0;
  int inject_word = -1;
  int inject_kind = 0;
  CornerOptions corners;
  HeldOptions held;
  int stream_end = kEndDrain;
  int flush_trigger = kFlushByControl;
  uint32_t flush_idle = 0;
  bool quiesce_first = false;
  int refused_clear = kRefusedNone;
  HandoverOptions handover;

  // Code slots
  SlotOptions slots;
  DirectedOptions directed;
  std::string slot1_path;
  int slot1_n = 0;
  std::string slot1_rate;
  std::vector<std::string> slot1_settings;
  std::string reload_rate;
  int reload_n = 0;
  bool slot_perf = false;
  double slot_perf_limit = 1.0;
  Profile slot0_profile;
  Profile slot1_profile;
  std::vector<uint16_t> slot0_pi;
  std::vector<uint16_t> slot1_pi;
};

void usage() {
  std::printf(
      "usage: ftd_harness --build large|small|large-r4|small-r4 [options]\n"
      "  code      --profile FILE | --n N --rate 1/2|1/3|1/4|1/6, --iters I, --stop fixed|s2|crc|combined,\n"
      "            --marker-len F, --conf C, --miss-limit M, --acq-thresh A, --track-thresh T,\n"
      "            --set KEY=VALUE (any profile-file line)\n"
      "  channel   --ebn0 DB | --noiseless, --amplitude A, --seed S, --invert, --flip K,\n"
      "            --slip K:D (D symbols inserted, negative deletes), --erase K,\n"
      "            --inject W:1|2|3 (table word W with a data bit, data and check bit, or check bit inverted)\n"
      "  traffic   --frames K, --ingress auto|line|gaps, --duty D, --egress ready|random|bursty|stall|long,\n"
      "            --stall-max C (longest stall of --egress long), --poll C (counter reads every C cycles)\n"
      "  scenarios --reset-at K [--reset-mid-record] [--reset-held C (egress held C cycles before it)],\n"
      "            --resets R (R resets at random points of the traffic),\n"
      "            --early-access, --axi-rules,\n"
      "            --change-profile FILE | --change-n N --change-rate R [--change-frames K], --perf,\n"
      "            --perf-limit CYCLES_PER_BIT, --perf-rounds R (fewest whole rounds of the engines measured,\n"
      "            1 unless set), --halves (cycles of every half and frame, and the engine stalls;\n"
      "            on in radix-4 --perf runs),\n"
      "            --end marker|before|codeword|resume|decision (stop the input after or before the last\n"
      "            trailing marker, inside the codeword after it or on the beat that decides it, or flush\n"
      "            with the input running on),\n"
      "            --flush control|idle, --flush-idle CYCLES, --quiesce-first (set QUIESCE before the flush),\n"
      "            --index-wrap K (preload the symbol index so that it wraps inside sent frame K's codeword),\n"
      "            --refused-clear running|quiesce|profile (after the drain, CTRL with APPLY and STATS_CLEAR,\n"
      "            the apply refused because QUIESCE is 0, because QUIESCE is set by the same write, or for\n"
      "            an invalid N)\n"
      "%s"

      "  slots     --slots alternate|random|LIST (slot of each frame, LIST such as 0,0,1 repeated),\n"
      "            --slot-mode register|stream, --slot1-profile FILE | --slot1-n N --slot1-rate R,\n"
      "            --slot1-set KEY=VALUE (a code line of slot 1 alone), --slot-base S:W (region of slot S at\n"
      "            word W), --slot1-unapplied, --inject-slot S,\n"
      "            --slot-case %s, --reload-n N --reload-rate R (reload case),\n"
      "            --attenuate K:P (marker of sent frame K at P %% of its amplitude),\n"
      "            --slot-perf (each slot alone, then alternating), --slot-perf-limit PERCENT\n"
      "  checks    --allow-drops, --min-drops K, --expect-clean, --watchdog C, --max-cycles C, --max-errors E,\n"
      "            --held-behind K (K shorter frame records held right behind a longer one),\n"
      "            --verbose, --no-rand-reset\n"
      "%s"
      "  corners   --check NAME, NAME one of %s or %s or helddrops, --drop-run K (droprun: the held run is\n"
      "            exactly K frames)\n",
      handover_usage(), slot_case_names(), directed_usage(), corner_check_names(), slot_check_names());
}

bool rate_masks(const std::string& rate, Profile& profile) {
  // Puncture patterns of the four rates
  if (rate == "1/2") {
    profile.punct_period = 2;
    profile.punct_mask[0] = 0x03;
    profile.punct_mask[1] = 0x11;
    profile.tail_mask = 0x21;
  } else if (rate == "1/3") {
    profile.punct_period = 1;
    profile.punct_mask[0] = 0x13;
    profile.tail_mask = 0x23;
  } else if (rate == "1/4") {
    profile.punct_period = 1;
    profile.punct_mask[0] = 0x1d;
    profile.tail_mask = 0x2d;
  } else if (rate == "1/6") {
    profile.punct_period = 1;
    profile.punct_mask[0] = 0x5f;
    profile.tail_mask = 0xaf;
  } else {
    return false;
  }
  for (int p = profile.punct_period; p < 4; ++p) profile.punct_mask[p] = 0;
  return true;
}

bool make_profile(const Options& options, const std::string& path, int n, const std::string& rate, uint64_t salt,
                  Profile& profile) {
  std::string error;
  if (!path.empty()) {
    if (!read_profile(path, profile, error)) {
      std::printf("ERROR %s\n", error.c_str());
      return false;
    }
  } else {
    profile = Profile();
    profile.name = "n" + std::to_string(n) + "_r" + rate;
    profile.n = n;
    if (!rate_masks(rate, profile)) {
      std::printf("ERROR unknown rate %s\n", rate.c_str());
      return false;
    }
    profile.marker_len = 64;
    profile.kappa = 32;
    profile.acq_len = 80;
    profile.stop_mode = kStopFixed;
    profile.iter_max = 8;
    profile.perm = (n % 1784 == 0 && !perm_ccsds(n).empty()) ? "ccsds" : "random";
    profile.perm_seed = options.bench.seed + salt;
  }

  // Command-line overrides
  if (options.marker_len > 0) profile.marker_len = options.marker_len;
  if (path.empty() || options.marker_len > 0)
    profile.marker = random_marker(profile.marker_len, options.bench.seed * 31 + salt);
  if (options.iterations > 0) profile.iter_max = options.iterations;
  if (options.stop_mode >= 0) profile.stop_mode = options.stop_mode;
  if (options.conf_count > 0) profile.conf_count = options.conf_count;
  if (options.miss_limit > 0) profile.miss_limit = options.miss_limit;
  if (options.track_thresh >= 0) profile.track_thresh = options.track_thresh;
  if (options.acq_thresh >= 0) profile.acq_thresh = options.acq_thresh;
  for (const std::string& setting : options.settings) {
    if (!parse_profile_line(setting, profile, error)) {
      std::printf("ERROR --set %s: %s\n", setting.c_str(), error.c_str());
      return false;
    }
  }
  std::string problem = check_profile(profile);
  if (!problem.empty()) {
    std::printf("ERROR profile %s: %s\n", profile.name.c_str(), problem.c_str());
    return false;
  }
  return true;
}

bool parse(int argc, char** argv, Options& options) {
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    if (!arg.empty() && arg[0] == '+') {
      options.bench.plusargs.push_back(arg);
      continue;
    }
    auto value = [&]() -> std::string {
      if (i + 1 >= argc) {
        std::printf("ERROR %s needs a value\n", arg.c_str());
        std::exit(2);
      }
      return argv[++i];
    };
    if (arg == "--build") options.bench.build = value();
    else if (arg == "--profile") options.profile_path = value();
    else if (arg == "--n") options.n = std::atoi(value().c_str());
    else if (arg == "--rate") options.rate = value();
    else if (arg == "--iters") options.iterations = std::atoi(value().c_str());
    else if (arg == "--stop") {
      std::string mode = value();
      const char* modes[] = {"fixed", "s2", "crc", "combined"};
      for (int m = 0; m < 4; ++m)
        if (mode == modes[m]) options.stop_mode = m;
      if (options.stop_mode < 0) return false;
    } else if (arg == "--marker-len") options.marker_len = std::atoi(value().c_str());
    else if (arg == "--conf") options.conf_count = std::atoi(value().c_str());
    else if (arg == "--miss-limit") options.miss_limit = std::atoi(value().c_str());
    else if (arg == "--acq-thresh") options.acq_thresh = std::atoi(value().c_str());
    else if (arg == "--track-thresh") options.track_thresh = std::atoi(value().c_str());
    else if (arg == "--set") options.settings.push_back(value());
    else if (arg == "--ebn0") options.stream.ebn0_db = std::atof(value().c_str());
    else if (arg == "--noiseless") options.stream.noiseless = true;
    else if (arg == "--amplitude") options.stream.amplitude = std::atof(value().c_str());
    else if (arg == "--seed") options.bench.seed = std::strtoull(value().c_str(), nullptr, 0);
    else if (arg == "--invert") options.stream.inverted = true;
    else if (arg == "--flip") options.stream.flip_frame = std::atoi(value().c_str());
    else if (arg == "--slip") {
      std::string text = value();
      size_t colon = text.find(':');
      if (colon == std::string::npos) return false;
      options.stream.slips.push_back({std::atoi(text.substr(0, colon).c_str()), std::atoi(text.substr(colon + 1).c_str())});
    } else if (arg == "--erase") options.stream.erased.push_back(std::atoi(value().c_str()));
    else if (arg == "--inject") {
      std::string text = value();
      size_t colon = text.find(':');
      if (colon == std::string::npos) return false;
      options.inject_word = std::atoi(text.substr(0, colon).c_str());
      options.inject_kind = std::atoi(text.substr(colon + 1).c_str());
      if (options.inject_kind < 1 || options.inject_kind > 3) return false;
      options.slots.table_error = options.inject_kind == 2;
    } else if (arg == "--frames") options.frames = std::atoi(value().c_str());
    else if (arg == "--ingress") {
      std::string mode = value();
      if (mode == "auto") options.bench.ingress = kIngressAuto;
      else if (mode == "line") options.bench.ingress = kIngressLine;
      else if (mode == "gaps") options.bench.ingress = kIngressGaps;
      else return false;
    } else if (arg == "--duty") options.duty = std::atof(value().c_str());
    else if (arg == "--egress") {
      std::string mode = value();
      if (mode == "ready") options.bench.egress = kEgressReady;
      else if (mode == "random") options.bench.egress = kEgressRandom;
      else if (mode == "bursty") options.bench.egress = kEgressBursty;
      else if (mode == "stall") options.bench.egress = kEgressStall;
      else if (mode == "long") options.bench.egress = kEgressLong;
      else return false;
    } else if (arg == "--stall-max") {
      options.bench.stall_max = static_cast<uint32_t>(std::strtoul(value().c_str(), nullptr, 0));
      if (options.bench.stall_max == 0) return false;
    } else if (arg == "--poll") {
      options.bench.poll = std::strtoull(value().c_str(), nullptr, 0);
    } else if (arg == "--reset-at") options.reset_at = std::atoi(value().c_str());
    else if (arg == "--reset-mid-record") options.reset_mid_record = true;
    else if (arg == "--reset-held") {
      options.reset_held = std::strtoull(value().c_str(), nullptr, 0);
      if (options.reset_held == 0) return false;
    }
    else if (arg == "--resets") options.resets = std::atoi(value().c_str());
    else if (arg == "--early-access") options.early_access = true;
    else if (arg == "--axi-rules") options.axi_rules = true;
    else if (arg == "--change-profile") options.change_path = value();
    else if (arg == "--change-n") options.change_n = std::atoi(value().c_str());
    else if (arg == "--change-rate") options.change_rate = value();
    else if (arg == "--change-frames") options.change_frames = std::atoi(value().c_str());
    else if (arg == "--end") {
      std::string mode = value();
      if (mode == "marker") options.stream_end = kEndAfterMarker;
      else if (mode == "before") options.stream_end = kEndBeforeMarker;
      else if (mode == "codeword") options.stream_end = kEndInCodeword;
      else if (mode == "resume") options.stream_end = kEndResume;
      else if (mode == "decision") options.stream_end = kEndAfterDecision;
      else return false;
    } else if (arg == "--flush") {
      std::string mode = value();
      if (mode == "control") options.flush_trigger = kFlushByControl;
      else if (mode == "idle") options.flush_trigger = kFlushByIdle;
      else return false;
    } else if (arg == "--handover") {
      if (!parse_handover_case(value(), options.handover)) return false;
      // Send frames of slot 0 alone, with slot 1 valid beside it
      options.slots.both_slots = false;
    } else if (arg == "--quiesce-first") options.quiesce_first = true;
    else if (arg == "--flush-idle") options.flush_idle = static_cast<uint32_t>(std::strtoul(value().c_str(), nullptr, 0));
    else if (arg == "--index-wrap") options.corners.wrap_frame = std::atoi(value().c_str());
    else if (arg == "--drop-run") {
      options.corners.drop_run_frames = std::strtoll(value().c_str(), nullptr, 0);
      if (options.corners.drop_run_frames < 1) return false;
    } else if (arg == "--refused-clear") {
      std::string mode = value();
      if (mode == "running") options.refused_clear = kRefusedRunning;
      else if (mode == "quiesce") options.refused_clear = kRefusedWithQuiesce;
      else if (mode == "profile") options.refused_clear = kRefusedProfile;
      else return false;
    }
    else if (arg == "--perf") options.perf = true;
    else if (arg == "--perf-limit") options.perf_limit = std::atof(value().c_str());
    else if (arg == "--perf-rounds") options.perf_rounds = std::strtoul(value().c_str(), nullptr, 0);
    else if (arg == "--halves") options.halves = true;
    else if (arg == "--allow-drops") options.bench.allow_drops = true;
    else if (arg == "--min-drops") options.min_drops = std::atoi(value().c_str());
    else if (arg == "--held-behind") options.held.behind_min = std::atoi(value().c_str());
    else if (arg == "--expect-clean") options.expect_clean = true;
    else if (arg == "--watchdog") options.bench.watchdog = std::strtoull(value().c_str(), nullptr, 0);
    else if (arg == "--max-cycles") options.bench.max_cycles = std::strtoull(value().c_str(), nullptr, 0);
    else if (arg == "--max-errors") options.bench.max_errors = std::atoi(value().c_str());
    else if (arg == "--verbose") options.bench.verbose = true;
    else if (arg == "--no-rand-reset") options.bench.rand_reset = false;
    else if (arg == "--check") {
      std::string name = value();
      if (name == "helddrops") options.held.drops = true;
      else if (!parse_slot_check(name, options.slots) && !parse_corner_check(name, options.corners)) return false;
    } else if (arg == "--slots") {
      std::string plan = value();
      options.slots.enabled = true;
      if (plan == "alternate") options.stream.slot_plan = {0, 1};
      else if (plan == "random") options.stream.random_slots = true;
      else {
        options.stream.slot_plan.clear();
        for (char c : plan) {
          if (c == '0' || c == '1') options.stream.slot_plan.push_back(c - '0');
          else if (c != ',') return false;
        }
        if (options.stream.slot_plan.empty()) return false;
      }
    } else if (arg == "--slot-mode") {
      std::string mode = value();
      if (mode == "register") options.slots.source = kSlotRegister;
      else if (mode == "stream") options.slots.source = kSlotStream;
      else return false;
    } else if (arg == "--slot1-profile") options.slot1_path = value();
    else if (arg == "--slot1-n") options.slot1_n = std::atoi(value().c_str());
    else if (arg == "--slot1-rate") options.slot1_rate = value();
    else if (arg == "--slot1-set") options.slot1_settings.push_back(value());
    else if (arg == "--slot-base") {
      std::string text = value();
      size_t colon = text.find(':');
      if (colon == std::string::npos) return false;
      int slot = std::atoi(text.substr(0, colon).c_str());
      if (slot < 0 || slot > 1) return false;
      options.slots.base[slot] = std::atoi(text.substr(colon + 1).c_str());
    } else if (arg == "--slot1-unapplied") options.slots.slot1_applied = false;
    else if (arg == "--inject-slot") options.slots.inject_slot = std::atoi(value().c_str()) & 1;
    else if (arg == "--slot-case") {
      if (!parse_slot_case(value(), options.slots)) return false;
    } else if (arg == "--reload-n") options.reload_n = std::atoi(value().c_str());
    else if (arg == "--reload-rate") options.reload_rate = value();
    else if (arg == "--attenuate") {
      std::string text = value();
      size_t colon = text.find(':');
      if (colon == std::string::npos) return false;
      options.stream.attenuated.push_back({std::atoi(text.substr(0, colon).c_str()),
                                           std::atoi(text.substr(colon + 1).c_str())});
    } else if (arg == "--slot-perf") options.slot_perf = true;
    else if (arg == "--slot-perf-limit") options.slot_perf_limit = std::atof(value().c_str());
    else if (parse_directed_option(arg, value, options.directed, options.stream, options.slots)) continue;
    else if (arg == "--help" || arg == "-h") {
      usage();
      std::exit(0);
    } else {
      std::printf("ERROR unknown option %s\n", arg.c_str());
      return false;
    }
  }
  return true;
}

// Ingress duty that keeps the input below what the engines decode
double paced_duty(const Profile& profile, const BuildConfig& build) {
  double halves = 2.0 * profile.iter_max;
  double engine_cycles = profile.cw_len() / 8.0 + halves * (profile.n + 200.0 + profile.acq_len) + 1000.0;
  double decode_rate = build.engines / engine_cycles;
  double line_rate = static_cast<double>(build.lanes) / profile.frame_len();
  return std::min(1.0, 0.5 * decode_rate / line_rate);
}

// Present a read of ID and a write of PROF_N in reset and check both are taken in the first cycle after it
void early_access(Bench& bench) {
  const uint32_t value = 0x1234;
  bench.post_read(reg::kId);
  bench.post_write(reg::kProfN, value, 0xf, kOrderTogether);
  bench.run(3);
  bench.release_reset();
  bench.wait_axi(100);
  if (bench.read_taken_cycle() != bench.first_active_cycle())
    bench.error("read presented in reset taken in cycle " + std::to_string(bench.read_taken_cycle()) +
                ", not the first cycle after reset (" + std::to_string(bench.first_active_cycle()) + ")");
  if (bench.write_taken_cycle() != bench.first_active_cycle())
    bench.error("write presented in reset taken in cycle " + std::to_string(bench.write_taken_cycle()) +
                ", not the first cycle after reset (" + std::to_string(bench.first_active_cycle()) + ")");
  if (bench.last_read_data() != reg::kIdValue) bench.error("ID read in the first cycle after reset is wrong");
  if (bench.read(reg::kProfN) != value) bench.error("PROF_N written in the first cycle after reset did not keep its value");
  bench.note("access in the first cycle after reset checked");
}

void reset_block(Bench& bench, bool early, Rng& rng) {
  bench.assert_reset();
  bench.run(4 + rng.below(12));
  if (early) {
    early_access(bench);
  } else {
    bench.release_reset();
    bench.run(3);
  }
}

// Reset values of every register the model predicts, and the counters
void check_reset_values(Bench& bench) {
  const uint32_t slot_registers[] = {reg::kSlotCtrl, reg::kSlotStatus, reg::kProfSlot, reg::kStatRefused};
  if (!bench.has_slot_port()) bench.note("this build has no code slots, so their registers are not read");
  for (uint32_t address = 0; address < 0x170; address += 4) {
    if (address == reg::kSymbols || address == reg::kPiData) continue;
    if (!bench.model().registers().mapped(address)) continue;
    if (!bench.has_slot_port() && std::find(std::begin(slot_registers), std::end(slot_registers), address) !=
                                      std::end(slot_registers))
      continue;
    bench.read(address);
  }
  if (bench.has_slot_port()) {
    for (const auto& entry : profile_registers(Profile(), 1)) bench.read(entry.first);
    bench.read(reg::kProfSlot + reg::kSlotStride);
  }
  uint32_t zero_after_reset[] = {reg::kIrqStatus, reg::kRingFill, reg::kNextSeq, reg::kOutSeq};
  for (uint32_t address : zero_after_reset)
    if (bench.read(address) != 0) bench.error("register 0x" + std::to_string(address) + " not 0 after reset");
  for (uint32_t address = reg::kStatFrames; address <= reg::kStatIterations; address += 4)
    if (bench.read(address) != 0) bench.error("counter not 0 after reset");
  uint32_t status = bench.read(reg::kStatus);
  if (status != reg::kStatusQuiesced) bench.error("STATUS after reset is not 0x00000001");
  bench.note("reset values checked");
}

// Copy the link settings, which the two slots share, from slot 0's profile
void share_link(const Profile& link, Profile& profile) {
  profile.marker_len = link.marker_len;
  profile.marker = link.marker;
  std::copy(std::begin(link.corr), std::end(link.corr), std::begin(profile.corr));
  profile.conf_count = link.conf_count;
  profile.miss_limit = link.miss_limit;
  profile.acq_thresh = link.acq_thresh;
  profile.track_thresh = link.track_thresh;
  profile.gain_scale = link.gain_scale;
  profile.gain_fixed = link.gain_fixed;
  profile.gain_default = link.gain_default;
  profile.gain_avg = link.gain_avg;
  std::copy(std::begin(link.budget), std::end(link.budget), std::begin(profile.budget));
}

bool configure(Bench& bench, const Profile& profile, const std::vector<uint16_t>& pi, const Options& options) {
  bench.write(reg::kIrqEnable, kIrqAll);
  if (options.flush_trigger == kFlushByIdle && options.stream_end != kEndDrain)
    bench.write(reg::kFlushIdle, options.flush_idle != 0 ? options.flush_idle : kDefaultFlushIdle);
  if (options.slots.enabled)
    return configure_slots(bench, options.slots, profile, pi, options.slot1_profile, options.slot1_pi,
                           options.inject_word, options.inject_kind);

  // Write the profile ahead of the table, because a change of N clears the table's flag
  bench.write_profile(profile);
  bench.load_table(pi, options.inject_word, options.inject_kind);
  if (!bench.apply()) {
    bench.error("apply of profile " + profile.name + " refused");
    return false;
  }
  bench.clear_interrupts();
  bench.set_ingress(true);
  bench.set_quiesce(false);
  bench.note("profile " + profile.name + " active: N " + std::to_string(profile.n) + ", C " +
             std::to_string(profile.cw_len()) + ", B " + std::to_string(profile.frame_len()));
  return true;
}

void run_frames(Bench& bench, uint32_t target) {
  uint64_t limit = 400ull * bench.model().sync().params().frame_len * (target + 4) + 2000000;
  bench.run_until([&] { return bench.model().sync().next_seq() >= target; }, limit,
                  std::to_string(target) + " accepted frames");
}

void drain(Bench& bench) {
  bench.quiesce_between_frames();
  bench.note("quiesce set with " + std::to_string(bench.outstanding()) + " frames in flight");
  uint64_t limit = 2000000ull + 400000ull * (bench.outstanding() + 1);
  bench.wait_quiesced(limit);
}

// Poll STATUS and IRQ_STATUS through the flush and compare each read with the
// cycles the bench expects. FLUSHED alone drives irq.
void check_flush(Bench& bench) {
  struct Poll {
    uint64_t cycle;
    bool status;
    bool set;
  };
  std::vector<Poll> polls;
  const uint64_t before = bench.flushes();
  const uint64_t wait = bench.model().registers().flush_idle() + 100000ull;
  const uint64_t limit = bench.cycle() + wait;
  while (!bench.aborted()) {
    bool flushing = (bench.read(reg::kStatus) & reg::kStatusFlushing) != 0;
    polls.push_back({bench.read_taken_cycle() + kReadSeesNext, true, flushing});
    bool flushed = (bench.read(reg::kIrqStatus) >> reg::kIrqFlushed) & 1;
    polls.push_back({bench.read_taken_cycle() + kReadSeesNext, false, flushed});
    if (bench.flushes() > before && !bench.flush_expected() && bench.cycle() > bench.flush_end_cycle() + 8) break;
    if (bench.cycle() > limit) {
      bench.error("no flush expected within " + std::to_string(wait) + " cycles");
      return;
    }
  }
  uint64_t start = bench.flush_start_cycle();
  uint64_t end = bench.flush_end_cycle();

  // Compare FLUSHING with [start, end) and FLUSHED with end on
  int high = 0;
  for (const Poll& poll : polls) {
    bool want = poll.status ? (poll.cycle >= start && poll.cycle < end) : poll.cycle >= end;
    if (poll.set != want)
      bench.error(std::string(poll.status ? "STATUS.FLUSHING" : "IRQ_STATUS.FLUSHED") + " read " +
                  std::to_string(poll.set) + " at cycle " + std::to_string(poll.cycle) + ", expected " +
                  std::to_string(want) + " (flush from " + std::to_string(start) + " to " + std::to_string(end) + ")");
    if (poll.status && poll.set) ++high;
  }

  // Check irq against FLUSHED, one cycle late at most
  uint64_t rise = bench.irq_rise_cycle();
  if (rise < end || rise > end + 1)
    bench.error("irq rose at cycle " + std::to_string(rise) + ", expected " + std::to_string(end) +
                " when FLUSHED is set");
  bench.note("flush from cycle " + std::to_string(start) + " to " + std::to_string(end) + ", FLUSHING read 1 " +
             std::to_string(high) + " times");
}

// Stop the input inside the last frames, flush, and reach QUIESCED with the input stopped
void end_stream(Bench& bench, const Options& options, uint32_t target, Rng& rng) {
  const SyncModel& sync = bench.model().sync();
  const SyncParams& params = sync.params();
  const uint64_t marker = static_cast<uint64_t>(params.marker_len);
  const uint64_t period = static_cast<uint64_t>(params.frame_len);
  if (target < 2) {
    bench.error("a stream end needs at least two frames");
    return;
  }

  // Run until only the last frame is pending
  uint64_t limit = 400ull * period * (target + 4) + 2000000;
  bench.run_until([&] { return sync.next_seq() + 1 >= target && sync.state() == kSyncLocked; }, limit,
                  std::to_string(target - 1) + " accepted frames and lock");
  if (bench.aborted()) return;

  // Put FLUSHED alone on irq
  bench.write(reg::kIrqEnable, 1u << reg::kIrqFlushed);
  bench.clear_flushed();

  // Stop after or before the last trailing marker, or halfway into the codeword after it
  uint64_t lead = sync.markers().back().offset;
  uint64_t stop = bench.stream_position(lead) + period;
  uint64_t codeword = static_cast<uint64_t>(params.cw_len);

  // Take the trailing marker from the stream as sent, because the two slots differ in B
  if (options.slots.enabled && !bench.next_frame_span(lead, stop, codeword))
    bench.error("no sent frame at the last marker the model decided");
  const char* where = "before the trailing marker of";
  if (options.stream_end == kEndAfterMarker) {
    stop += marker;
    where = "after the trailing marker of";
  } else if (options.stream_end == kEndInCodeword) {
    stop += marker + codeword / 2;
    where = "in the codeword after";
  } else if (options.stream_end == kEndAfterDecision) {
    stop += kTrackHalfWindow + marker;
    where = "on the beat that decides the trailing marker of";
  }
  bench.note(std::string("stopping the input ") + where + " frame " + std::to_string(target - 1));
  bench.stop_ingress_at(stop);
  bench.run_until([&] { return !bench.ingress_enabled(); }, 400ull * period + 100000, "the input to stop");
  if (bench.aborted()) return;

  // Leave the read channel to the probe at the lag bound of that decision
  if (options.stream_end == kEndAfterDecision) {
    if (sync.next_seq() != target) bench.error("the input stopped before the model decided the last frame");
    const uint64_t probes = bench.counts().probes_at_bound;
    bench.run(2 * kLagSyncDecision);
    if (bench.counts().probes_at_bound == probes)
      bench.error("no register was read at the lag bound of the decision with the input stopped");
  }

  // Trigger the flush, or let FLUSH_IDLE expire while STATUS is polled
  uint32_t quiesce = options.quiesce_first ? reg::kCtrlQuiesce : 0;
  if (options.quiesce_first) bench.set_quiesce(true);
  if (options.flush_trigger == kFlushByControl) {
    bench.run(8 + rng.below(200));
    bench.post_write(reg::kCtrl, quiesce | reg::kCtrlFlush, 0xf, kOrderRandom);
  }
  check_flush(bench);
  if (bench.aborted()) return;
  if (options.slots.in_flight && !both_slots_in_flight(bench, "at the end of the flush"))
    bench.error("the stream ended without frames of both slots in flight");

  // Check that the synchronizer acquires and every decision is made
  uint32_t status = bench.read(reg::kStatus);
  int state = static_cast<int>((status >> reg::kStatusSyncShift) & 3);
  if (state != sync.state())
    bench.error("STATUS.SYNC_STATE " + std::to_string(state) + " after the flush, expected " + std::to_string(sync.state()));
  uint32_t next = bench.read(reg::kNextSeq);
  if (next != sync.next_seq())
    bench.error("NEXT_SEQ " + std::to_string(next) + " after the flush, expected " + std::to_string(sync.next_seq()));

  // Check that a second trigger with nothing received does nothing
  bench.clear_flushed();
  uint64_t quiet = bench.cycle();
  bench.write(reg::kCtrl, quiesce | reg::kCtrlFlush);
  bench.run(2ull * std::max<uint32_t>(bench.model().registers().flush_idle(), 500));
  if (bench.irq_rise_cycle() > quiet) bench.error("a flush ran with no symbol received since the last one");
  if (bench.read(reg::kStatus) & reg::kStatusFlushing) bench.error("STATUS.FLUSHING 1 with no symbol received");
  bench.write(reg::kIrqEnable, kIrqAll);

  // Drain with the input stopped and check that nothing more leaves
  bench.set_quiesce(true);
  bench.note("quiesce set with " + std::to_string(bench.outstanding()) + " frames in flight and the input stopped");
  bench.wait_quiesced(2000000ull + 400000ull * (bench.outstanding() + 1));
  uint64_t records = bench.counts().frame_records + bench.counts().drop_records;
  bench.run(4000);
  if (bench.counts().frame_records + bench.counts().drop_records != records)
    bench.error("a record left after QUIESCED with the input stopped");
}

// Flush by CTRL.FLUSH with the input running on, so that beats meet the flush
// and are discarded, then acquire again on the same stream and drain
void flush_in_traffic(Bench& bench, const Options& options, uint32_t target, Rng& rng) {
  const SyncModel& sync = bench.model().sync();
  uint64_t period = static_cast<uint64_t>(sync.params().frame_len);
  if (options.flush_trigger != kFlushByControl) {
    bench.error("a flush in traffic needs --flush control");
    return;
  }
  run_frames(bench, target);
  if (bench.aborted()) return;

  // Flush at a random point of the next frame
  bench.write(reg::kIrqEnable, 1u << reg::kIrqFlushed);
  bench.clear_flushed();
  bench.run(rng.below(static_cast<uint32_t>(period)));
  bench.note("flush with the input running");
  bench.post_write(reg::kCtrl, reg::kCtrlFlush, 0xf, kOrderRandom);
  check_flush(bench);
  bench.write(reg::kIrqEnable, kIrqAll);

  // Acquire again on the same stream
  run_frames(bench, sync.next_seq() + static_cast<uint32_t>(options.frames));
  drain(bench);
}

// Points of the traffic where a reset can fall
enum ResetPoint {
  kResetIngress = 0,
  kResetDecoding,
  kResetStall,
  kResetWrite,
  kResetFlush,
  kResetConfigure,
  kResetPoints
};
const char* const kResetPointNames[kResetPoints] = {"ingress", "decoding", "egress stall", "register write", "flush",
                                                    "configuration"};

// Reset the block in one of three ways, then check the registers
void reset_and_check(Bench& bench, CornerMonitor& corners, Rng& rng) {
  const uint32_t style = rng.below(4);
  if (style == 0)
    reset_with_first_transfers(bench, rng);
  else
    reset_block(bench, style == 1, rng);
  corners.restart();
  check_reset_values(bench);
}

// Write the table, the profile and the apply, and reset at a random one of those writes
void configure_with_reset(Bench& bench, const Profile& profile, const std::vector<uint16_t>& pi, Rng& rng) {
  std::vector<std::pair<uint32_t, uint32_t>> writes = {{reg::kIrqEnable, kIrqAll}, {reg::kPiAddr, 0}};
  for (uint16_t entry : pi) writes.push_back({reg::kPiData, entry});
  writes.push_back({reg::kPiCommit, 0});
  const size_t profile_first = writes.size();
  for (const auto& entry : profile_registers(profile)) writes.push_back(entry);
  writes.push_back({reg::kCtrl, reg::kCtrlQuiesce | reg::kCtrlApply});

  // Pick the table, the profile or the apply, then a write inside it
  size_t cut = writes.size() - 1;
  const uint32_t part = rng.below(3);
  if (part == 0) cut = rng.below(static_cast<uint32_t>(profile_first));
  if (part == 1) cut = profile_first + rng.below(static_cast<uint32_t>(writes.size() - 1 - profile_first));
  for (size_t k = 0; k < cut && !bench.aborted(); ++k) bench.write(writes[k].first, writes[k].second);

  // Post the chosen write and reset before, at or after it is taken
  bench.post_write(writes[cut].first, writes[cut].second, 0xf, kOrderRandom);
  bench.run(rng.below(6));
  bench.note("reset at configuration write " + std::to_string(cut) + " of " + std::to_string(writes.size()) +
             " (" + (part == 0 ? "table" : part == 1 ? "profile" : "apply") + ")");
}

// Resets at the points of the traffic in random order. After each one the
// registers must hold their reset values, and the block is configured again
// and must release a frame record that matches the model before the next reset.
void random_resets(Bench& bench, CornerMonitor& corners, const Profile& profile, const std::vector<uint16_t>& pi,
                   const Options& options, Rng& rng) {
  const BuildConfig build = build_config(options.bench.build);
  const uint64_t period = static_cast<uint64_t>(profile.frame_len());
  const int egress = options.bench.egress;
  uint64_t done[kResetPoints] = {};
  int both_in_flight = 0;
  int order[kResetPoints];
  for (int point = 0; point < kResetPoints; ++point) order[point] = point;

  for (int reset = 0; reset < options.resets && !bench.aborted(); ++reset) {
    // Run until a frame record of this configuration has left
    const uint64_t records = bench.counts().frame_records;
    bench.run_until([&] { return bench.counts().frame_records > records; },
                    400ull * period + 4000000ull, "a frame record after the restart");
    if (bench.aborted()) break;

    // Take the points in a fresh random order every six resets
    if (reset % kResetPoints == 0) {
      for (int k = kResetPoints - 1; k > 0; --k)
        std::swap(order[k], order[rng.below(static_cast<uint32_t>(k + 1))]);
    }

    // Run to the point, mostly with a frame in flight
    const int point = order[reset % kResetPoints];
    if (point != kResetConfigure && rng.below(4) != 0)
      bench.run_until([&] { return bench.outstanding() > 0; }, 400ull * period + 4000000ull, "a frame in flight");
    switch (point) {
      case kResetIngress:
        bench.run(rng.below(static_cast<uint32_t>(period / build.lanes)));
        break;
      case kResetDecoding: {
        uint64_t limit = bench.cycle() + 400ull * period + 4000000ull;
        while (!bench.aborted() && ((bench.read(reg::kStatus) >> reg::kStatusBusyShift) & 0xf) == 0) {
          if (bench.cycle() > limit) {
            bench.error("no engine busy before the reset");
            break;
          }
          bench.run(rng.below(64));
        }
        bench.run(rng.below(4000));
        break;
      }
      case kResetStall:
        if (rng.below(2)) {
          bench.set_egress(kEgressRandom);
          bench.run_until([&] { return bench.partial_words() > 0; }, 400ull * period + 4000000ull,
                          "a record leaving the egress");
        }
        bench.set_egress(kEgressStall);
        bench.run(rng.below(static_cast<uint32_t>(8 * period)));
        break;
      case kResetWrite: {
        const uint32_t targets[] = {reg::kIrqStatus, reg::kIrqEnable, reg::kCtrl, reg::kFlushIdle, reg::kProfN,
                                    reg::kProfDec, reg::kPiData};
        const uint32_t address = targets[rng.below(sizeof(targets) / sizeof(targets[0]))];
        uint32_t data = static_cast<uint32_t>(rng.next());
        if (address == reg::kCtrl) data &= reg::kCtrlQuiesce | reg::kCtrlStatsClear;
        if (address == reg::kFlushIdle) data &= 0xffff;
        bench.run(rng.below(static_cast<uint32_t>(period / build.lanes)));
        bench.post_write(address, data, 0xf, kOrderRandom);
        bench.run(rng.below(6));
        break;
      }
      case kResetFlush:
        bench.run(rng.below(static_cast<uint32_t>(period / build.lanes)));
        bench.post_write(reg::kCtrl, reg::kCtrlFlush, 0xf, kOrderRandom);
        bench.run(rng.below(build.lanes == 1 ? 160 : 100));
        break;
      default:
        break;
    }
    ++done[point];
    if (options.slots.in_flight && both_slots_in_flight(bench, "before the reset")) ++both_in_flight;
    bench.note("reset " + std::to_string(reset + 1) + " of " + std::to_string(options.resets) + " during " +
               kResetPointNames[point] + ", " + std::to_string(bench.outstanding()) + " frames in flight, " +
               std::to_string(bench.partial_words()) + " words of a record sent");
    reset_and_check(bench, corners, rng);
    bench.set_egress(egress);

    // Cut the next configuration short with another reset
    if (point == kResetConfigure) {
      configure_with_reset(bench, profile, pi, rng);
      reset_and_check(bench, corners, rng);
    }
    configure(bench, profile, pi, options);
  }

  // Check that the last restart releases a frame record as well
  const uint64_t records = bench.counts().frame_records;
  bench.run_until([&] { return bench.counts().frame_records > records; }, 400ull * period + 4000000ull,
                  "a frame record after the last restart");

  std::string text = "resets:";
  for (int point = 0; point < kResetPoints; ++point)
    text += std::string(" ") + kResetPointNames[point] + " " + std::to_string(done[point]) + ",";
  text.back() = ' ';
  bench.note(text + "in " + std::to_string(options.resets) + " resets");
  if (options.slots.in_flight && both_in_flight == 0)
    bench.error("no reset fell with frames of both slots in flight");
}

void expect_resp(Bench& bench, int resp, int want, const std::string& what) {
  if (resp != want)
    bench.error(what + ": response " + std::to_string(resp) + ", expected " + std::to_string(want));
}

void expect_apply_error(Bench& bench, int want, const std::string& what,
                        uint32_t control = reg::kCtrlQuiesce | reg::kCtrlApply) {
  int resp = bench.write(reg::kCtrl, control);
  expect_resp(bench, resp, reg::kRespSlverr, what);
  uint32_t status = bench.read(reg::kStatus);
  int code = static_cast<int>((status >> reg::kStatusApplyErrShift) & 0xf);
  if (code != want) bench.error(what + ": APPLY_ERR " + std::to_string(code) + ", expected " + std::to_string(want));
}

// Register access rules of the interface chapter
void axi_rules(Bench& bench, const Profile& profile, const std::vector<uint16_t>& pi) {
  bench.note("register access rules");
  check_reset_values(bench);

  // Addresses outside the map
  // Link registers have no copy in slot 1's range (0x254, 0x298)
  const uint32_t unmapped[] = {0x034, 0x03c, 0x0c0, 0x0fc, 0x110, 0x13c, 0x16c, 0x254, 0x298, 0x800, 0xffc};
  for (uint32_t address : unmapped) {
    int resp = 0;
    uint32_t data = bench.read(address, &resp);
    expect_resp(bench, resp, reg::kRespSlverr, "read of unmapped 0x" + std::to_string(address));
    if (data != 0) bench.error("read of an unmapped address returned nonzero data");
    expect_resp(bench, bench.write(address, 0xffffffff), reg::kRespSlverr, "write of unmapped address");
  }

  // Partial strobes are refused and change nothing
  const uint8_t strobes[] = {0x0, 0x1, 0x3, 0x7, 0xe, 0x8};
  for (uint8_t strobe : strobes)
    expect_resp(bench, bench.write(reg::kProfN, 0x0555, strobe), reg::kRespSlverr, "write with partial strobes");
  bench.read(reg::kProfN);

  // Every shadow reads back its fields
  for (const auto& entry : profile_registers(profile)) {
    bench.write(entry.first, 0xffffffff);
    bench.read(entry.first);
    bench.write(entry.first, 0);
    bench.read(entry.first);
  }

  // Apply without a table
  bench.write_profile(profile);
  expect_apply_error(bench, 2, "apply without a table");

  // Each profile check, in order
  bench.load_table(pi);
  std::vector<std::pair<uint32_t, uint32_t>> good = profile_registers(profile);
  auto good_value = [&](uint32_t address) {
    for (const auto& entry : good)
      if (entry.first == address) return entry.second;
    return 0u;
  };
  struct BadField {
    uint32_t address;
    uint32_t value;
    int code;
    const char* what;
  };
  uint32_t dec = good_value(reg::kProfDec);
  uint32_t punct_cfg = good_value(reg::kProfPunctCfg);
  const BadField bad[] = {
      {reg::kProfN, 255, 3, "N 255"},
      {reg::kProfN, 8921, 3, "N 8921"},
      {reg::kProfPolyA, good_value(reg::kProfPolyA) & ~1u, 4, "feedback polynomial A without bit 0"},
      {reg::kProfPolyB, good_value(reg::kProfPolyB) & ~1u, 4, "feedback polynomial B without bit 0"},
      {reg::kProfPunct, 0, 5, "all masks zero"},
      {reg::kProfPunct, 0x7f7f7f7f, 5, "seven symbols per step"},
      {reg::kProfMarkerLen, 15, 6, "marker of 15"},
      {reg::kProfMarkerLen, 193, 6, "marker of 193"},
      {reg::kProfDec, dec & ~0x3fu, 7, "kappa 0"},
      {reg::kProfDec, (dec & ~0xff00u) | (129u << 8), 7, "V 129"},
      {reg::kProfDec, dec & ~0x3f000000u, 7, "iteration maximum 0"},
      {reg::kProfDec, (dec & ~0x3f000000u) | (33u << 24), 7, "iteration maximum 33"},
      {reg::kProfCorr0, good_value(reg::kProfCorr0) | (16u << 8), 8, "correction entry 1 of 16"},
      {reg::kProfCorr1, good_value(reg::kProfCorr1) | (0x80u << 24), 8, "correction entry 7 of 128"},
      {reg::kProfSync, 0x300, 9, "confirmation count 0"},
      {reg::kProfSync, 0x305, 9, "confirmation count 5"},
      {reg::kProfSync, 0x001, 9, "miss limit 0"},
      {reg::kProfDerandCfg, 0x0001, 10, "derandomizer length 0"},
      {reg::kProfDerandCfg, 0x1901, 10, "derandomizer length 25"},
  };
  for (const BadField& field : bad) {
    bench.write(field.address, field.value);
    expect_apply_error(bench, field.code, std::string("apply with ") + field.what);
    bench.write(field.address, good_value(field.address));
  }
  (void)punct_cfg;

  // CRC-16 with a wide polynomial or initial value, with the CRC enabled
  bench.write(reg::kProfCrcCfg, 1);
  bench.write(reg::kProfCrcPoly, 0x18005);
  expect_apply_error(bench, 11, "apply with a 17-bit CRC-16 polynomial");
  bench.write(reg::kProfCrcPoly, 0x8005);
  bench.write(reg::kProfCrcInit, 0x10000);
  expect_apply_error(bench, 11, "apply with a 17-bit CRC-16 initial value");
  bench.write(reg::kProfCrcCfg, good_value(reg::kProfCrcCfg));
  bench.write(reg::kProfCrcPoly, good_value(reg::kProfCrcPoly));
  bench.write(reg::kProfCrcInit, good_value(reg::kProfCrcInit));

  // The first failing check is reported
  bench.write(reg::kProfN, 100);
  bench.write(reg::kProfCorr0, 0xffffffff);
  expect_apply_error(bench, 3, "apply with N and the correction table both wrong");
  bench.write(reg::kProfN, good_value(reg::kProfN));
  bench.write(reg::kProfCorr0, good_value(reg::kProfCorr0));
  if (bench.read(reg::kStatus) & reg::kStatusProfileValid) bench.error("PROFILE_VALID set by a refused apply");

  // Check that FLUSH_IDLE holds 24 bits
  bench.write(reg::kFlushIdle, 0xffffffff);
  bench.read(reg::kFlushIdle);
  bench.write(reg::kFlushIdle, 0);

  // A good apply with PI_ADDR inside the table, then the requests refused while not quiesced. The
  // commit stores the last word again and sets TABLE_LOADED, which the PI_ADDR write cleared.
  bench.write(reg::kIrqEnable, kIrqAll);
  bench.write(reg::kPiAddr, 8);
  bench.write(reg::kPiCommit, 0);
  if (!bench.apply()) bench.error("apply of the good profile refused");
  bench.clear_interrupts();
  bench.set_ingress(true);
  bench.set_quiesce(false);
  expect_apply_error(bench, 1, "apply while not quiesced", reg::kCtrlApply);
  expect_resp(bench, bench.write(reg::kPiAddr, 0), reg::kRespSlverr, "PI_ADDR write while not quiesced");
  expect_resp(bench, bench.write(reg::kPiData, 5), reg::kRespSlverr, "PI_DATA write while not quiesced");
  expect_resp(bench, bench.write(reg::kPiCommit, 0), reg::kRespSlverr, "PI_COMMIT write while not quiesced");
  int resp = 0;
  uint32_t data = bench.read(reg::kPiData, &resp);
  expect_resp(bench, resp, reg::kRespSlverr, "PI_DATA read while not quiesced");
  if (data != 0) bench.error("PI_DATA read while not quiesced returned nonzero data");
  uint32_t status = bench.read(reg::kStatus);
  if (!(status & reg::kStatusTableLoaded)) bench.error("a refused table write cleared TABLE_LOADED");
  if (!(status & reg::kStatusProfileValid)) bench.error("a refused apply cleared PROFILE_VALID");

  // A profile write is only shadowed until the next apply
  uint32_t other = (dec & ~0x3f000000u) | (static_cast<uint32_t>(profile.iter_max + 1) << 24);
  expect_resp(bench, bench.write(reg::kProfDec, other), reg::kRespOkay, "profile write while not quiesced");
  if (bench.read(reg::kProfDec) != other) bench.error("PROF_DEC does not read back the shadow value");

  // A write and a read of one register in the same cycle
  bench.post_write(reg::kProfTheta, 0x5a5, 0xf, kOrderTogether);
  bench.post_read(reg::kProfTheta);
  bench.wait_axi();
  if (bench.read_taken_cycle() == bench.write_taken_cycle() && bench.last_read_data() != 0x5a5)
    bench.error("read taken with a write to the same register did not return the new value");
  if (bench.read_taken_cycle() != bench.write_taken_cycle())
    bench.note("the write and the read were not taken in the same cycle");
  bench.write(reg::kProfTheta, good_value(reg::kProfTheta));
  bench.note("register access rules checked");
}

// Write CTRL with APPLY and STATS_CLEAR so that the apply is refused, then
// compare the counters with the model, which takes the clear. The input is
// stopped and the block drained first, so that no counted event is within its
// lag of the clear.
void refused_clear(Bench& bench, int mode) {
  bench.set_ingress(false);
  bench.run(4 * kLagSyncDecision);
  bench.clear_interrupts();
  bench.check_statistics("before the refused apply");
  if (bench.read(reg::kStatFrames) == 0 || bench.read(reg::kStatLocks) == 0)
    bench.error("STAT_FRAMES or STAT_LOCKS is 0 before the clear, so the clear cannot be seen");

  // Refuse the apply for QUIESCE 0, for QUIESCE set by the same write, or for N
  uint32_t control = reg::kCtrlApply | reg::kCtrlStatsClear;
  const uint32_t n = bench.read(reg::kProfN);
  int code = 1;
  std::string what = "APPLY with STATS_CLEAR while QUIESCE is 0";
  // A change of N after an apply clears the table's flag, so the table is committed again
  if (mode == kRefusedProfile) {
    bench.write(reg::kProfN, 255);
    bench.write(reg::kPiCommit, 0);
    control |= reg::kCtrlQuiesce;
    code = 3;
    what = "APPLY with STATS_CLEAR while quiesced, N 255";
  } else {
    bench.set_quiesce(false);
    bench.run(64);
    if (mode == kRefusedWithQuiesce) {
      control |= reg::kCtrlQuiesce;
      what = "APPLY with STATS_CLEAR and QUIESCE while QUIESCE is 0";
    }
  }
  bench.note("refused apply: " + what);
  expect_apply_error(bench, code, what, control);
  bench.check_statistics("after STATS_CLEAR with a refused apply");

  // Check that only the apply was refused
  const uint32_t status = bench.read(reg::kStatus);
  if (!(status & reg::kStatusProfileValid)) bench.error("PROFILE_VALID cleared by a refused apply");
  const bool quiesce = (bench.read(reg::kCtrl) & reg::kCtrlQuiesce) != 0;
  if (quiesce != (mode != kRefusedRunning))
    bench.error("CTRL.QUIESCE reads " + std::to_string(quiesce) + " after the refused apply");

  // Restore the profile and quiesce again
  if (mode == kRefusedProfile) {
    bench.write(reg::kProfN, n);
    bench.write(reg::kPiCommit, 0);
  }
  bench.set_quiesce(true);
  bench.wait_quiesced(100000);
}

// Hold the egress until NEXT_SEQ shows the last frame accepted, so that its
// drop joins the held run before a decision bank is freed
void await_acceptance(Bench& bench) {
  const uint64_t limit = bench.cycle() + 4 * kLagSyncDecision;
  while (!bench.aborted() && bench.read(reg::kNextSeq) != bench.model().sync().next_seq()) {
    if (bench.cycle() > limit) {
      bench.error("NEXT_SEQ did not reach the frames accepted within " + std::to_string(4 * kLagSyncDecision) +
                  " cycles");
      return;
    }
  }
  bench.note("NEXT_SEQ shows " + std::to_string(bench.model().sync().next_seq()) + " frames accepted");
}

}  // namespace

int main(int argc, char** argv) {
  Options options;
  if (!parse(argc, argv, options)) {
    usage();
    std::printf("FAIL ftd_harness: bad command line\n");
    return 2;
  }
  if (!known_build(options.bench.build)) {
    std::printf("FAIL ftd_harness: unknown build %s\n", options.bench.build.c_str());
    return 2;
  }
#if defined(FTD_BUILD_NAME)
  if (options.bench.build != FTD_BUILD_NAME) {
    std::printf("FAIL ftd_harness: this binary is the %s build, not %s\n", FTD_BUILD_NAME, options.bench.build.c_str());
    return 2;
  }
#endif
  BuildConfig build = build_config(options.bench.build);
  if (options.reset_held > 0 && (options.reset_at < 0 || options.reset_mid_record)) {
    std::printf("FAIL ftd_harness: --reset-held needs --reset-at and takes no --reset-mid-record\n");
    return 2;
  }
  if (options.corners.first_beat && options.reset_at < 0) {
    std::printf("FAIL ftd_harness: --check resetbeat needs --reset-at\n");
    return 2;
  }
  if (options.resets > 0 && (options.reset_at >= 0 || options.axi_rules || options.stream_end != kEndDrain ||
                             options.bench.egress == kEgressStall)) {
    std::printf("FAIL ftd_harness: --resets takes no --reset-at, --axi-rules, --end or --egress stall\n");
    return 2;
  }
  if (options.corners.wrap_frame >= 0 && (options.reset_at >= 0 || options.axi_rules)) {
    std::printf("FAIL ftd_harness: --index-wrap preloads after the first reset only, so it takes no --reset-at "
                "or --axi-rules\n");
    return 2;
  }

  // Throughput runs use the stated operating point
  if (options.perf) {
    options.n = 8920;
    options.rate = "1/3";
    options.profile_path.clear();
    options.iterations = 8;
    options.stop_mode = kStopFixed;
    options.bench.ingress = kIngressLine;
    options.bench.egress = kEgressReady;
    options.bench.allow_drops = true;
    if (build.radix == 4) options.halves = true;
  }
  if (options.halves && (options.reset_at >= 0 || options.resets > 0)) {
    std::printf("FAIL ftd_harness: --halves follows the halves from the first reset on, so it takes no --reset-at or "
                "--resets\n");
    return 2;
  }

  Profile profile;
  if (!make_profile(options, options.profile_path, options.n, options.rate, 0, profile)) {
    std::printf("FAIL ftd_harness: bad profile\n");
    return 2;
  }
  std::vector<uint16_t> pi = make_perm(profile);
  if (!is_permutation(pi, profile.n)) {
    std::printf("FAIL ftd_harness: the %s table of N %d is not a permutation\n", profile.perm.c_str(), profile.n);
    return 2;
  }

  // Give slot 1 its own code on slot 0's link, and slot 0's table where the two share a region
  if (options.slots.enabled || options.slot_perf) {
    options.slots.enabled = true;
    Profile second;
    const std::string rate = options.slot1_rate.empty() ? options.rate : options.slot1_rate;
    const int n = options.slot1_n > 0 ? options.slot1_n : profile.n;
    if (!make_profile(options, options.slot1_path, n, rate, 1, second)) {
      std::printf("FAIL ftd_harness: bad slot 1 profile\n");
      return 2;
    }
    share_link(profile, second);
    std::string error;
    for (const std::string& setting : options.slot1_settings)
      if (!parse_profile_line(setting, second, error)) {
        std::printf("FAIL ftd_harness: --slot1-set %s: %s\n", setting.c_str(), error.c_str());
        return 2;
      }
    error = check_profile(second);
    if (!error.empty()) {
      std::printf("FAIL ftd_harness: slot 1 profile %s: %s\n", second.name.c_str(), error.c_str());
      return 2;
    }
    uint32_t base[2];
    slot_bases(options.slots, profile, second, base);
    options.slot1_profile = second;
    options.slot1_pi = (base[0] == base[1] && second.n == profile.n) ? pi : make_perm(second);
    std::printf("ftd_harness: slot 1 profile %s (N %d, C %d, B %d), %s slot mode\n", second.name.c_str(), second.n,
                second.cw_len(), second.frame_len(), options.slots.source == kSlotStream ? "stream" : "register");
  }

  // Pace the ingress unless the test asks for line rate or gaps
  options.bench.duty = options.duty > 0 ? options.duty : paced_duty(profile, build);
  if (options.bench.ingress == kIngressLine) options.bench.duty = 1.0;
  if (options.bench.egress == kEgressStall || options.bench.egress == kEgressLong || options.min_drops > 0 ||
      options.resets > 0)
    options.bench.allow_drops = true;

  std::printf("ftd_harness: build %s, profile %s (N %d, C %d, B %d, V %d, %d iterations, %s table), %d frames, "
              "seed %llu, duty %.3f\n",
              build.name.c_str(), profile.name.c_str(), profile.n, profile.cw_len(), profile.frame_len(),
              profile.acq_len, profile.iter_max, profile.perm.c_str(), options.frames,
              static_cast<unsigned long long>(options.bench.seed), options.bench.duty);
  std::fflush(stdout);

  handover_stream(options.handover, profile, options.bench.seed, options.stream);
  Bench bench(options.bench, options.stream, argc, argv);
  bench.set_transmit_profile(profile, pi);
  Rng rng(options.bench.seed ^ 0x7363656eull);
  CornerMonitor corners(bench, options.corners, options.stream, profile);
  if (options.slots.enabled) bench.set_transmit_slot(1, options.slot1_profile, options.slot1_pi);
  SlotMonitor slots(bench, options.slots);
  HeldMonitor held(bench, options.held);

  // Bring the block up
  reset_block(bench, options.early_access, rng);
  HalfMonitor halves(bench);
  if (options.halves && halves.attach()) bench.set_cycle_hook([&](uint64_t cycle) { halves.sample(cycle); });
  if (options.slots.copy_overlap) {
    if (options.halves)
      bench.abort("copyoverlap and --halves both follow the halves, so only one of them can run");
    else if (slots.attach_halves())
      bench.set_cycle_hook([&](uint64_t cycle) { slots.sample(cycle); });
  }
  if (options.axi_rules) axi_rules(bench, profile, pi);
  else {
    check_reset_values(bench);
    if (options.corners.wrap_frame >= 0) corners.preload_wrap();
    if (options.slot_perf) {
      SlotPerfOptions perf;
      perf.frames = options.frames;
      perf.limit_percent = options.slot_perf_limit;
      perf.restart = [&corners, &halves] {
        corners.restart();
        halves.restart();
      };
      slot_perf(bench, options.slots, profile, pi, options.slot1_profile, options.slot1_pi, perf);
      options.frames = 0;
    } else if (options.slots.scenario == kSlotRegions) {
      Profile full;
      std::vector<uint16_t> full_pi;
      slot_regions(bench, profile, options.bench.seed, full, full_pi);
      bench.set_slot_plan({0}, false);
      bench.set_transmit_profile(full, full_pi, true);
      bench.set_slot_source(options.slots.source);
      bench.clear_interrupts();
      bench.set_ingress(true);
      bench.set_quiesce(false);
    } else {
      configure(bench, profile, pi, options);
    }
  }

  // Acquisition to tracking handover, which runs on its own stream
  HandoverMonitor handover(bench, options.handover, profile);
  handover.run();

  // Traffic, with a stall of the egress when drops are wanted
  uint32_t target = static_cast<uint32_t>(options.frames);
  if (options.bench.egress == kEgressStall) {
    bench.note("egress stalled until the ring overflows");
    bench.run_until([&] { return bench.model().sync().next_seq() >= target || bench.aborted(); },
                    400ull * profile.frame_len() * (target + 4), "frames accepted under a stalled egress");
    if (options.corners.drop_run) await_acceptance(bench);
    corners.release_egress(bench.model().sync().next_seq());
    bench.set_egress(kEgressReady);
  }

  // Reset in mid-traffic, then reconfigure and run on
  if (options.reset_at >= 0 && !bench.aborted()) {
    bench.run_until([&] { return bench.counts().frame_records >= static_cast<uint64_t>(options.reset_at) &&
                                 bench.outstanding() > 0; },
                    400ull * profile.frame_len() * (options.reset_at + 4), "frames in flight before the reset");
    if (options.reset_mid_record)
      bench.run_until([&] { return bench.partial_words() > 0; }, 4000000, "a record leaving the egress");

    // Hold the egress so that the engines finish their frames and keep them
    if (options.reset_held > 0) {
      bench.set_egress(kEgressStall);
      bench.run(options.reset_held);
      bench.note("egress held for " + std::to_string(options.reset_held) + " cycles before the reset");
    }
    if (options.slots.in_flight && !both_slots_in_flight(bench, "before the reset"))
      bench.error("the reset fell without frames of both slots in flight");
    bench.note("reset with " + std::to_string(bench.outstanding()) + " frames in flight and " +
               std::to_string(bench.partial_words()) + " words of a record sent");
    if (options.corners.first_beat)
      reset_with_first_transfers(bench, rng);
    else
      reset_block(bench, true, rng);
    corners.restart();
    slots.restart();
    bench.set_egress(options.bench.egress);
    check_reset_values(bench);
    configure(bench, profile, pi, options);
  }

  // Resets at random points of the traffic
  if (options.resets > 0 && !bench.aborted()) random_resets(bench, corners, profile, pi, options, rng);

  // Code slot cases, then the drain below
  if (options.slots.scenario == kSlotReload && !bench.aborted()) {
    Profile reloaded;
    const int n = options.reload_n > 0 ? options.reload_n : options.slot1_profile.n;
    const std::string rate = options.reload_rate.empty() ? options.rate : options.reload_rate;
    if (!make_profile(options, "", n, rate, 2, reloaded)) {
      bench.error("bad reload profile");
    } else {
      share_link(profile, reloaded);
      reload_slot(bench, options.slots, profile, reloaded, make_perm(reloaded), target);
    }
  } else if (options.slots.scenario == kSlotRefused && !bench.aborted()) {
    refused_slots(bench, target, false);
  } else if (options.slots.scenario == kSlotUnapplied && !bench.aborted()) {
    refused_slots(bench, target, true);
  } else if (options.slots.scenario == kSlotQuiesced && !bench.aborted()) {
    run_frames(bench, target);
    quiesced_frames(bench, target, true);
  } else if (options.slots.scenario == kSlotLiveAccess && !bench.aborted()) {
    live_table_access(bench, options.slots, profile, options.slot1_profile, options.slot1_pi);
  } else if (options.slots.scenario == kSlotDisabled && !bench.aborted()) {
    disabled_slot(bench, options.slots, profile, options.slot1_profile, target);
  } else if (options.slots.scenario == kSlotSetup && !bench.aborted()) {
    setup_interlock(bench, options.slots, profile, pi, options.slot1_profile, options.slot1_pi, target);
  }

  if (options.directed.scenario != kDirectedNone && !bench.aborted())
    run_directed_case(bench, options.directed, options.slots, profile, options.slot1_profile, target);

  // Watch the ring fill, and the polarity on both sides of a flip
  if (options.corners.held_max) corners.watch_ring(target);
  if (options.corners.flip) {
    run_frames(bench, 1);
    corners.check_polarity(options.stream.inverted, "before the flip");
  }
  if (options.stream_end == kEndResume) {
    flush_in_traffic(bench, options, target, rng);
  } else if (options.stream_end != kEndDrain) {
    end_stream(bench, options, target, rng);
  } else {
    run_frames(bench, target);
    if (options.corners.flip) corners.check_polarity(!options.stream.inverted, "after the flip");
    drain(bench);
  }

  if (options.directed.scenario != kDirectedNone && !bench.aborted()) finish_directed_case(bench, options.directed);
  if (options.refused_clear != kRefusedNone && !bench.aborted()) refused_clear(bench, options.refused_clear);

  // Profile change through quiesce and apply
  if ((!options.change_path.empty() || options.change_n > 0) && !bench.aborted()) {
    Profile second;
    std::string rate = options.change_rate.empty() ? options.rate : options.change_rate;
    if (!make_profile(options, options.change_path, options.change_n, rate, 1, second)) {
      bench.error("bad second profile");
    } else {
      std::vector<uint16_t> second_pi = make_perm(second);
      bench.set_transmit_profile(second, second_pi, true);
      bench.write_profile(second);
      bench.load_table(second_pi);
      if (!bench.apply()) bench.error("apply of the second profile refused");
      bench.set_duty(options.duty > 0 ? options.duty : paced_duty(second, build));
      bench.set_ingress(true);
      bench.set_quiesce(false);
      bench.note("profile changed to " + second.name);
      int more = options.change_frames > 0 ? options.change_frames : options.frames;
      uint32_t second_target = bench.model().sync().next_seq() + static_cast<uint32_t>(more);
      if (options.stream_end == kEndResume) {
        flush_in_traffic(bench, options, second_target, rng);
      } else if (options.stream_end != kEndDrain) {
        end_stream(bench, options, second_target, rng);
      } else {
        run_frames(bench, second_target);
        drain(bench);
      }
    }
  }

  // Stop the input and check the registers
  bench.set_ingress(false);
  if (!bench.aborted()) bench.final_checks(true);
  corners.finish();
  if (options.slots.enabled && !bench.aborted()) slots.finish();
  if (!bench.aborted()) held.finish();

  // Scenario expectations
  const BenchCounts& counts = bench.counts();
  if (counts.dropped_frames < static_cast<uint64_t>(options.min_drops))
    bench.error("expected at least " + std::to_string(options.min_drops) + " dropped frames, saw " +
                std::to_string(counts.dropped_frames));
  if (options.expect_clean && counts.decoded_as_sent != counts.sent_known)
    bench.error(std::to_string(counts.sent_known - counts.decoded_as_sent) +
                " undamaged frames not decoded as sent");
  if (options.expect_clean && counts.sent_known == 0)
    bench.error("clean decoding expected, but no undamaged frame quantized with a marker estimate left");
  if (options.reset_mid_record && bench.discarded_records() == 0) bench.error("the reset did not cut a record");

  // Measure over whole rounds of the engines after the first round, because
  // the engines start together and their first releases come in a cluster.
  // A round is one release per engine, so in the small build it is one frame
  // period.
  const std::vector<uint64_t>& releases = counts.release_cycles;
  const size_t engines = static_cast<size_t>(build.engines);
  const size_t rounds = releases.size() > engines ? (releases.size() - 1 - engines) / engines : 0;
  if (options.perf && rounds > 0 && rounds >= options.perf_rounds) {
    const size_t first = engines;
    const size_t last = engines + rounds * engines;
    const double bits_per_round = static_cast<double>(engines) * profile.n;
    double cycles_per_bit = static_cast<double>(releases[last] - releases[first]) / (rounds * bits_per_round);
    std::printf("PERF build %s: N %d, rate 1/3, 8 iterations, V %d, %.3f cycles per decoded bit between frame "
                "records %zu and %zu of %llu, %zu whole rounds of the engines (%llu frames dropped)\n",
                build.name.c_str(), profile.n, profile.acq_len, cycles_per_bit, first, last,
                static_cast<unsigned long long>(counts.frame_records), rounds,
                static_cast<unsigned long long>(counts.dropped_frames));

    // Give the slowest and fastest round, to show that the window is in steady state
    double slowest = 0.0;
    double fastest = 0.0;
    for (size_t round = 0; round < rounds; ++round) {
      const size_t from = first + round * engines;
      const double round_cycles_per_bit =
          static_cast<double>(releases[from + engines] - releases[from]) / bits_per_round;
      if (round == 0 || round_cycles_per_bit > slowest) slowest = round_cycles_per_bit;
      if (round == 0 || round_cycles_per_bit < fastest) fastest = round_cycles_per_bit;
    }
    std::printf("PERF build %s: rounds from %.3f to %.3f cycles per decoded bit\n", build.name.c_str(), fastest,
                slowest);
    if (options.perf_limit > 0.0 && cycles_per_bit > options.perf_limit)
      bench.error("throughput target missed: " + std::to_string(cycles_per_bit) + " cycles per bit, limit " +
                  std::to_string(options.perf_limit));
  } else if (options.perf) {
    bench.error("too few frame records for " + std::to_string(std::max<size_t>(options.perf_rounds, 1)) +
                " whole rounds of the engines after the first (" + std::to_string(rounds) + " in " +
                std::to_string(releases.size()) + " records), no throughput measured");
  }
  if (options.halves) halves.report(profile);

  std::printf("egress: longest gap inside a record with the sink ready %llu cycles (%llu in all); %llu register "
              "reads checked in traffic, %llu of them probes after an event, %llu taken at the lag bound\n",
              static_cast<unsigned long long>(counts.ready_gap_max), static_cast<unsigned long long>(counts.ready_gaps),
              static_cast<unsigned long long>(counts.polls), static_cast<unsigned long long>(counts.probes),
              static_cast<unsigned long long>(counts.probes_at_bound));

  bool pass = bench.errors() == 0 && counts.frame_records + counts.dropped_frames > 0;
  if (counts.frame_records + counts.dropped_frames == 0 && bench.errors() == 0)
    std::printf("ERROR no record was released\n");
  if (counts.first_known > 0)
    std::printf("first frames after acquisition, not held to clean decoding: %llu of %llu decoded as sent\n",
                static_cast<unsigned long long>(counts.first_as_sent),
                static_cast<unsigned long long>(counts.first_known));
  std::printf("%s ftd_harness build %s seed %llu: %llu frame records (%llu match the model, %llu of %llu decoded as "
              "sent), %llu drop records (%llu frames), %d errors, %llu cycles\n",
              pass ? "PASS" : "FAIL", build.name.c_str(), static_cast<unsigned long long>(options.bench.seed),
              static_cast<unsigned long long>(counts.frame_records), static_cast<unsigned long long>(counts.matched),
              static_cast<unsigned long long>(counts.decoded_as_sent), static_cast<unsigned long long>(counts.sent_known),
              static_cast<unsigned long long>(counts.drop_records), static_cast<unsigned long long>(counts.dropped_frames),
              bench.errors(), static_cast<unsigned long long>(bench.cycle()));
  return pass ? 0 : 1;
}
