// Wrong-acquisition rate in single-marker mode

#include "sync_rate.h"

#include <verilated.h>

#include <chrono>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <string>
#include <vector>

#include "Vtb_front_top.h"
#include "ftd_channel.h"
#include "ftd_code.h"
#include "ftd_sync_model.h"
#include "front_bench.h"

namespace {

constexpr int kLanes = FTD_LANES;
constexpr int kTrackHalf = 16;
constexpr int kFlushCycles = 400;
constexpr int kResetCycles = 2;
constexpr double kAmplitude = 20.0;
constexpr int kSaturation = 127;
constexpr double kBoundTarget = 1e-2;
constexpr int kShownDisagreements = 10;

// Descriptor as it leaves the synchronizer
struct Descriptor {
  uint32_t start = 0;
  uint32_t seq = 0;
  uint64_t time = 0;
  uint32_t snr = 0;
  int slip = 0;
  uint32_t flags = 0;
};

// Outcome of one trial
enum Outcome { kRight = 0, kWrong = 1, kNoLock = 2 };

struct Tally {
  long trials = 0;
  long wrong = 0;
  long none = 0;

  double rate() const { return trials > 0 ? static_cast<double>(wrong) / trials : 0.0; }
  double standard_error() const {
    double p = rate();
    return trials > 0 ? std::sqrt(p * (1.0 - p) / trials) : 0.0;
  }
};

// Union bound on false synchronization from one marker, with
// sigma^2 = 1 / (2 R Eb/N0) for unit-amplitude symbols
double union_bound(double ebn0_db, int marker_len, int frame_len, double rate) {
  double ebn0 = std::pow(10.0, ebn0_db / 10.0);
  double variance = 1.0 / (2.0 * rate * ebn0);
  double argument = std::sqrt(marker_len / (2.0 * (1.0 + 2.0 * variance)));
  return 0.5 * (frame_len - 1) * std::erfc(argument);
}

// Solve union_bound = target by bisection; the bound falls as Eb/N0 rises
double bound_ebn0(double target, int marker_len, int frame_len, double rate) {
  double low = -10.0;
  double high = 10.0;
  for (int step = 0; step < 100; ++step) {
    double middle = 0.5 * (low + high);
    if (union_bound(middle, marker_len, frame_len, rate) > target) low = middle;
    else high = middle;
  }
  return 0.5 * (low + high);
}

struct RateOptions {
  std::string cases = "dv/tests/cases";
  long trials = 12000;
  uint64_t seed = 1;
  bool ebn0_given = false;
  double ebn0 = 0.0;
  bool check_bound = true;
};

class RateRun {
 public:
  RateRun(const RateOptions& options, const ftd::Profile& profile, double ebn0)
      : profile_(profile),
        params_(ftd::sync_params(profile)),
        bench_(options.seed, front::Bench::Close::kRunFinal),
        rng_(options.seed),
        channel_(options.seed * 7919 + 11),
        sigma_(ftd::ebn0_to_sigma(ebn0, profile.rate())) {
    front::set_profile(bench_.top(), profile_);
    bench_.top().ftd_csr_gain_avg = profile_.gain_avg;

    // The latest wrong winner is at B - 1, and its tracking window ends
    // 16 offsets past the next marker position
    int frame_len = profile_.frame_len();
    length_ = 2 * frame_len + kTrackHalf + profile_.marker_len;
    length_ += (kLanes - length_ % kLanes) % kLanes;
  }

  // Run one trial and count its outcome
  void trial(long number) {
    Vtb_front_top& top = bench_.top();
    int marker_len = profile_.marker_len;
    int frame_len = profile_.frame_len();

    // Build the stream: markers every B symbols from a random offset in the
    // search interval, fresh random bits elsewhere
    uint64_t truth = rng_.below(static_cast<uint32_t>(frame_len));
    std::vector<int8_t> symbols(length_);
    for (int i = 0; i < length_; ++i) {
      int phase = static_cast<int>((i + frame_len - truth % frame_len) % frame_len);
      int bit = phase < marker_len ? profile_.marker[phase] & 1 : rng_.bit();
      double y = (bit ? -1.0 : 1.0) + sigma_ * channel_.gaussian();
      symbols[i] = static_cast<int8_t>(ftd::to_symbol(y, kAmplitude, kSaturation));
    }

    // Reset both, then apply with no beat so that acquisition starts at 0
    top.rst_n = 0;
    top.s_axis_tvalid = 0;
    top.ftd_csr_apply = 0;
    top.ftd_csr_accept = 0;
    top.eval();
    for (int i = 0; i < kResetCycles; ++i) bench_.tick();
    top.rst_n = 1;
    model_.reset();
    top.ftd_csr_apply = 1;
    top.ftd_csr_accept = 1;
    bench_.tick();
    top.ftd_csr_apply = 0;
    model_.apply(params_);
    model_.set_accept(true);

    // Stream the trial, then flush
    std::vector<Descriptor> descriptors;
    long locks = 0;
    bool assertion = false;
    uint64_t time_base = static_cast<uint64_t>(number) << 24;
    int sent = 0;
    auto step = [&](bool beat) {
      uint64_t time = time_base + bench_.cycle();
      uint32_t data = 0;
      if (beat) {
        for (int lane = 0; lane < kLanes; ++lane) {
          data |= static_cast<uint32_t>(static_cast<uint8_t>(symbols[sent + lane])) << (8 * lane);
        }
        model_.push_beat(&symbols[sent], kLanes, time);
        sent += kLanes;
      }
      top.s_axis_tvalid = beat;
      top.s_axis_tdata = data;
      top.time_in = time;
      bench_.tick();
      locks += top.ftd_sync_lock;
      if (top.ftd_sync_desc_valid) {
        Descriptor seen;
        seen.start = top.ftd_sync_desc_start;
        seen.seq = top.ftd_sync_desc_seq;
        seen.time = top.ftd_sync_desc_time;
        seen.snr = top.ftd_sync_desc_snr;
        seen.slip = static_cast<int8_t>(top.ftd_sync_desc_slip);
        seen.flags = top.ftd_sync_desc_flags;
        descriptors.push_back(seen);
      }
      if (bench_.assertion_failed()) assertion = true;
    };
    while (sent < length_) step(true);
    for (int cycle = 0; cycle < kFlushCycles; ++cycle) step(false);

    // Lock position from the first descriptor: the leading marker sits F
    // symbols before a left-justified start, and F + slip before a right one
    Outcome rtl = kNoLock;
    uint64_t rtl_position = 0;
    if (locks > 0 && !descriptors.empty()) {
      const Descriptor& first = descriptors.front();
      int64_t lead = static_cast<int64_t>(first.start) - marker_len;
      if (first.flags & ftd::kFlagRightJustified) lead -= first.slip;
      rtl_position = static_cast<uint64_t>(lead);
      rtl = rtl_position == truth ? kRight : kWrong;
    }
    Outcome model = kNoLock;
    uint64_t model_position = 0;
    if (!model_.attempts().empty() && model_.attempts().front().locked) {
      model_position = model_.attempts().front().winner;
      model = model_position == truth ? kRight : kWrong;
    }
    count(rtl_tally_, rtl);
    count(model_tally_, model);

    // Trial by trial agreement: outcome, position, locks and every descriptor
    std::string why;
    if (assertion) why = "assertion failed";
    else if (rtl != model) why = "outcome differs";
    else if (rtl != kNoLock && rtl_position != model_position) why = "lock position differs";
    else if (static_cast<uint64_t>(locks) != model_.locks()) why = "lock count differs";
    else why = compare(descriptors);
    if (!why.empty()) {
      ++disagreements_;
      if (disagreements_ <= kShownDisagreements) {
        std::printf("  trial %ld: %s (true offset %llu, RTL %llu with %ld locks and %zu "
                    "descriptors, model %llu with %llu locks and %zu frames)\n",
                    number, why.c_str(), static_cast<unsigned long long>(truth),
                    static_cast<unsigned long long>(rtl_position), locks, descriptors.size(),
                    static_cast<unsigned long long>(model_position),
                    static_cast<unsigned long long>(model_.locks()), model_.frames().size());
      }
    }
  }

  const Tally& rtl_tally() const { return rtl_tally_; }
  const Tally& model_tally() const { return model_tally_; }
  long disagreements() const { return disagreements_; }
  int length() const { return length_; }

 private:
  static void count(Tally& tally, Outcome outcome) {
    ++tally.trials;
    if (outcome == kWrong) ++tally.wrong;
    if (outcome == kNoLock) ++tally.none;
  }

  std::string compare(const std::vector<Descriptor>& descriptors) const {
    std::vector<const ftd::SyncFrame*> frames;
    for (const auto& frame : model_.frames()) {
      if (frame.accepted) frames.push_back(&frame);
    }
    if (frames.size() != descriptors.size()) return "descriptor count differs";
    for (size_t i = 0; i < frames.size(); ++i) {
      const ftd::SyncFrame& want = *frames[i];
      const Descriptor& got = descriptors[i];
      bool same = got.start == static_cast<uint32_t>(want.start) && got.seq == want.seq &&
                  got.time == want.time && got.snr == want.snr && got.slip == want.slip &&
                  got.flags == want.flags;
      if (!same) {
        char text[256];
        std::snprintf(text, sizeof(text),
                      "descriptor %zu: start %u slip %d flags %02x time %llx, model start %llu "
                      "slip %d flags %02x time %llx",
                      i, got.start, got.slip, got.flags, static_cast<unsigned long long>(got.time),
                      static_cast<unsigned long long>(want.start), want.slip, want.flags,
                      static_cast<unsigned long long>(want.time));
        return text;
      }
    }
    return "";
  }

  ftd::Profile profile_;
  ftd::SyncParams params_;
  // Runs the final blocks on close and writes no coverage, because the rate
  // runs name no coverage file
  front::Bench bench_;
  ftd::SyncModel model_;
  ftd::Rng rng_;
  ftd::AwgnChannel channel_;
  double sigma_;
  int length_ = 0;
  Tally rtl_tally_;
  Tally model_tally_;
  long disagreements_ = 0;
};

}  // namespace

int run_sync_rate(int argc, char** argv) {
  RateOptions options;
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    if (arg == "--cases" && i + 1 < argc) options.cases = argv[++i];
    else if (arg == "--trials" && i + 1 < argc) options.trials = std::atol(argv[++i]);
    else if (arg == "--seed" && i + 1 < argc) options.seed = std::strtoull(argv[++i], nullptr, 10);
    else if (arg == "--ebn0" && i + 1 < argc) {
      options.ebn0_given = true;
      options.ebn0 = std::atof(argv[++i]);
    } else if (arg == "--agreement-only") options.check_bound = false;
  }

  // Single-marker mode on the rate-1/3 profile, every window located
  ftd::Profile profile;
  std::string error;
  if (!ftd::read_profile(options.cases + "/profile_r13_n1784.txt", profile, error)) {
    std::printf("cannot read profile_r13_n1784.txt: %s\nFAIL\n", error.c_str());
    return 1;
  }
  profile.conf_count = 1;
  profile.acq_thresh = 0;
  profile.track_thresh = 0;
  std::string why = ftd::check_profile(profile);
  if (!why.empty() || profile.marker_len != 96 || profile.frame_len() != 5460) {
    std::printf("profile unusable (F %d, B %d) %s\nFAIL\n", profile.marker_len,
                profile.frame_len(), why.c_str());
    return 1;
  }

  // Operating point where the bound equals the target, unless one is given
  double rate = profile.rate();
  double target_ebn0 = bound_ebn0(kBoundTarget, profile.marker_len, profile.frame_len(), rate);
  double ebn0 = options.ebn0_given ? options.ebn0 : target_ebn0;
  double bound = union_bound(ebn0, profile.marker_len, profile.frame_len(), rate);
  double esn0 = ebn0 + 10.0 * std::log10(rate);
  std::printf("sync-rate LANES=%d: N %d, F %d, B %d, R = N/C = %.4f, %ld trials, seed %llu\n",
              kLanes, profile.n, profile.marker_len, profile.frame_len(), rate, options.trials,
              static_cast<unsigned long long>(options.seed));
  std::printf("  bound 1e-2 at Eb/N0 %.3f dB; running at Eb/N0 %.3f dB (Es/N0 %.3f dB), "
              "bound %.4e\n",
              target_ebn0, ebn0, esn0, bound);

  RateRun run(options, profile, ebn0);
  std::printf("  %d symbols per trial\n", run.length());
  auto started = std::chrono::steady_clock::now();
  long report_every = options.trials >= 10000 ? 1000 : 100;
  for (long number = 0; number < options.trials; ++number) {
    run.trial(number);
    if ((number + 1) % report_every == 0) {
      double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - started)
                           .count();
      std::printf("  %ld trials, RTL wrong %ld, model wrong %ld, disagreements %ld, %.0f s\n",
                  number + 1, run.rtl_tally().wrong, run.model_tally().wrong, run.disagreements(),
                  seconds);
      std::fflush(stdout);
    }
  }
  double seconds =
      std::chrono::duration<double>(std::chrono::steady_clock::now() - started).count();

  // Results and verdict
  const Tally& rtl = run.rtl_tally();
  const Tally& model = run.model_tally();
  double limit = bound + 2.0 * rtl.standard_error();
  std::printf("  RTL:   wrong %ld of %ld (%.4e, standard error %.2e), no lock %ld\n", rtl.wrong,
              rtl.trials, rtl.rate(), rtl.standard_error(), rtl.none);
  std::printf("  model: wrong %ld of %ld (%.4e, standard error %.2e), no lock %ld\n", model.wrong,
              model.trials, model.rate(), model.standard_error(), model.none);
  std::printf("  disagreements %ld, run time %.0f s\n", run.disagreements(), seconds);
  bool pass = run.disagreements() == 0 && rtl.trials > 0;
  if (options.check_bound) {
    bool enough = rtl.standard_error() <= bound / 10.0;
    bool within = rtl.rate() <= limit;
    std::printf("  limit bound + 2 SE = %.4e: %s; standard error %s a tenth of the bound\n",
                limit, within ? "met" : "exceeded", enough ? "within" : "above");
    pass = pass && enough && within;
  }
  std::printf("%s\n", pass ? "PASS" : "FAIL");
  return pass ? 0 : 1;
}
