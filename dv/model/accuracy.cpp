// Fixed-point accuracy against floating-point log-MAP

#include <algorithm>
#include <atomic>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <mutex>
#include <string>
#include <thread>
#include <vector>

#include "ftd_channel.h"
#include "ftd_code.h"
#include "ftd_engine_model.h"
#include "ftd_float_model.h"

using namespace ftd;

namespace {

enum Decoder { kFloat = 0, kLarge = 1, kSmall = 2, kDecoders = 3 };
const char* const kDecoderNames[kDecoders] = {"float", "large", "small"};
const double kGapLimit[kDecoders] = {0.0, 0.2, 0.35};
const double kTargetFer = 1e-2;

struct Settings {
  std::string cases = "dv/tests/cases";
  int frames = 200;
  int stream = 250;  // consecutive frames behind one acquisition
  int iterations = 10;
  int threads = 0;
  uint64_t seed = 11;
  double amplitude = 20.0;
  int saturation = 127;
  int kappa = 0;        // profile value when 0
  int gain_scale = 0;   // profile value when 0
  int gain_avg = -1;    // profile value when negative
  bool ideal_gain = false;
  std::vector<int> corr;  // profile table when empty
};

struct Curve {
  std::string file;
  std::vector<double> ebn0;
};

struct Point {
  double ebn0 = 0.0;
  long frame_errors[kDecoders] = {0, 0, 0};
  long bit_errors[kDecoders] = {0, 0, 0};
  int frames = 0;
};

std::vector<double> grid(double first, double last, double step) {
  std::vector<double> values;
  for (double value = first; value <= last + 1e-9; value += step) values.push_back(value);
  return values;
}

// Decode one frame of a stream with all three decoders
void run_frame(const Profile& profile, const std::vector<uint16_t>& pi,
               const EngineParams params[kDecoders], const Settings& settings, double sigma,
               uint64_t frame_seed, MarkerAverage& average, long frame_errors[kDecoders],
               long bit_errors[kDecoders]) {
  Rng rng(frame_seed);
  AwgnChannel channel(splitmix64(frame_seed));
  std::vector<uint8_t> bits = random_block(profile, rng);
  std::vector<uint8_t> codeword = encode_codeword(profile, pi, bits);
  ReceivedFrame frame = receive_frame(profile, codeword, channel, sigma, settings.amplitude,
                                      settings.saturation, average, profile.gain_avg);

  // Replace the marker gain by one from the true noise variance
  if (settings.ideal_gain) {
    double gain = profile.gain_scale * 256.0 / (settings.amplitude * sigma * sigma);
    int rounded = static_cast<int>(std::min(65535.0, std::floor(gain + 0.5)));
    size_t first = profile.marker.size();
    for (size_t i = 0; i < frame.llr.size(); ++i) {
      frame.llr[i] = quantize(frame.symbols[first + i], rounded);
    }
  }

  for (int decoder = 0; decoder < kDecoders; ++decoder) {
    std::vector<uint8_t> decided;
    if (decoder == kFloat) {
      FloatOptions options;
      options.iterations = settings.iterations;
      decided = float_decode(params[kFloat], frame.exact_llr, options).bits;
    } else {
      EngineOptions options;
      options.bound = settings.iterations;
      decided = decode_frame(params[decoder], frame.llr, options).bits;
    }
    long errors = 0;
    for (int k = 0; k < profile.n; ++k) errors += decided[k] != bits[k];
    bit_errors[decoder] += errors;
    frame_errors[decoder] += errors != 0;
  }
}

void print_point(const Point& point) {
  std::printf("[accuracy] %8.2f", point.ebn0);
  for (int d = 0; d < kDecoders; ++d) {
    char cell[64];
    std::snprintf(cell, sizeof cell, "%.2e (%ld/%d)",
                  static_cast<double>(point.frame_errors[d]) / point.frames,
                  point.frame_errors[d], point.frames);
    std::printf(" %22s", cell);
  }
  std::printf("\n");
  std::fflush(stdout);
}

// Eb/N0 where the curve crosses the target, log-linear between points
bool crossing(const std::vector<Point>& points, int decoder, double& value) {
  for (size_t i = 0; i + 1 < points.size(); ++i) {
    double high = static_cast<double>(points[i].frame_errors[decoder]) / points[i].frames;
    double low = static_cast<double>(points[i + 1].frame_errors[decoder]) / points[i + 1].frames;
    if (high >= kTargetFer && low < kTargetFer) {
      if (low <= 0.0) {
        // Bound the zero-error point by one error to keep the logarithm finite
        low = std::min(kTargetFer / 2, 1.0 / points[i + 1].frames);
      }
      double fraction = (std::log(high) - std::log(kTargetFer)) / (std::log(high) - std::log(low));
      value = points[i].ebn0 + fraction * (points[i + 1].ebn0 - points[i].ebn0);
      return true;
    }
  }
  return false;
}

bool run_curve(const Curve& curve, const Settings& settings) {
  Profile profile;
  std::string error;
  if (!read_profile(settings.cases + "/" + curve.file, profile, error)) {
    std::printf("[accuracy] FAIL: %s\n", error.c_str());
    return false;
  }
  profile.stop_mode = kStopFixed;
  if (settings.kappa) profile.kappa = settings.kappa;
  if (settings.gain_scale) profile.gain_scale = settings.gain_scale;
  if (settings.gain_avg >= 0) profile.gain_avg = settings.gain_avg;
  for (size_t i = 0; i < settings.corr.size() && i < 8; ++i) {
    profile.corr[i] = static_cast<uint8_t>(settings.corr[i]);
  }
  std::vector<uint16_t> pi = make_perm(profile);
  EngineParams params[kDecoders] = {engine_params(profile, true, pi),
                                    engine_params(profile, true, pi),
                                    engine_params(profile, false, pi)};
  std::printf("[accuracy] %s: N = %d, rate %.4f, %d iterations, %d frames per point "
              "in streams of %d\n",
              profile.name.c_str(), profile.n, profile.rate(), settings.iterations,
              settings.frames, settings.stream);
  std::printf("[accuracy] kappa %d, V %d, gain scale %d, %s gain over %d markers, "
              "amplitude %.1f, table",
              profile.kappa, profile.acq_len, profile.gain_scale,
              settings.ideal_gain ? "ideal" : "marker", 1 << profile.gain_avg,
              settings.amplitude);
  for (int i = 0; i < 8; ++i) std::printf(" %d", profile.corr[i]);
  std::printf("\n");
  std::printf("[accuracy] %8s %22s %22s %22s\n", "Eb/N0", "float FER", "large FER", "small FER");

  // Split every point into streams and share them among the threads
  std::vector<Point> points(curve.ebn0.size());
  std::vector<int> streams_left(points.size());
  int streams = (settings.frames + settings.stream - 1) / settings.stream;
  for (size_t index = 0; index < points.size(); ++index) {
    points[index].ebn0 = curve.ebn0[index];
    points[index].frames = settings.frames;
    streams_left[index] = streams;
  }
  std::atomic<int> next{0};
  std::mutex lock;
  std::vector<std::thread> workers;
  for (int t = 0; t < settings.threads; ++t) {
    workers.emplace_back([&]() {
      for (int unit = next++; unit < static_cast<int>(points.size()) * streams; unit = next++) {
        size_t index = static_cast<size_t>(unit / streams);
        int first = (unit % streams) * settings.stream;
        int last = std::min(settings.frames, first + settings.stream);
        double sigma = ebn0_to_sigma(points[index].ebn0, profile.rate());
        long frame_errors[kDecoders] = {0, 0, 0};
        long bit_errors[kDecoders] = {0, 0, 0};

        // Each stream starts from a restart of the estimator, as after an acquisition
        MarkerAverage average;
        for (int frame = first; frame < last; ++frame) {
          uint64_t frame_seed = settings.seed * 0x100000001b3ull + (index << 32) + frame +
                                (static_cast<uint64_t>(profile.n) << 48);
          run_frame(profile, pi, params, settings, sigma, frame_seed, average, frame_errors,
                    bit_errors);
        }

        std::lock_guard<std::mutex> guard(lock);
        Point& point = points[index];
        for (int d = 0; d < kDecoders; ++d) {
          point.frame_errors[d] += frame_errors[d];
          point.bit_errors[d] += bit_errors[d];
        }
        if (--streams_left[index] == 0) print_point(point);
      }
    });
  }
  for (auto& worker : workers) worker.join();

  // Report the gap at the target FER
  bool ok = true;
  double at[kDecoders];
  bool found[kDecoders];
  for (int d = 0; d < kDecoders; ++d) found[d] = crossing(points, d, at[d]);
  for (int d = 0; d < kDecoders; ++d) {
    if (!found[d]) {
      std::printf("[accuracy] %s %s: FER 1e-2 not bracketed by the grid\n",
                  profile.name.c_str(), kDecoderNames[d]);
      ok = false;
      continue;
    }
    if (d == kFloat) {
      std::printf("[accuracy] %s float: FER 1e-2 at %.3f dB\n", profile.name.c_str(), at[d]);
      continue;
    }
    if (!found[kFloat]) continue;
    double gap = at[d] - at[kFloat];
    bool met = gap <= kGapLimit[d];
    ok &= met;
    std::printf("[accuracy] %s %s: FER 1e-2 at %.3f dB, gap %.3f dB (limit %.2f dB) %s\n",
                profile.name.c_str(), kDecoderNames[d], at[d], gap, kGapLimit[d],
                met ? "met" : "MISSED");
  }
  if (settings.frames < 2000) {
    std::printf("[accuracy] %s: %d frames per point, fewer than the 2,000 the target needs\n",
                profile.name.c_str(), settings.frames);
  }
  return ok;
}

bool parse_grid(const char* text, std::vector<double>& values) {
  if (std::strcmp(text, "none") == 0) {
    values.clear();
    return true;
  }
  double first;
  double last;
  double step;
  if (std::sscanf(text, "%lf:%lf:%lf", &first, &last, &step) != 3 || step <= 0) return false;
  values = grid(first, last, step);
  return !values.empty();
}

}  // namespace

int main(int argc, char** argv) {
  Settings settings;
  Curve half_rate{"profile_r12_n1784.txt", grid(1.1, 1.5, 0.2)};
  Curve sixth_rate{"profile_r16_n1784.txt", grid(-0.2, 0.4, 0.3)};

  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    bool has_value = i + 1 < argc;
    if (arg == "--cases" && has_value) {
      settings.cases = argv[++i];
    } else if (arg == "--frames" && has_value) {
      settings.frames = std::atoi(argv[++i]);
    } else if (arg == "--stream" && has_value) {
      settings.stream = std::atoi(argv[++i]);
    } else if (arg == "--gain-avg" && has_value) {
      settings.gain_avg = std::atoi(argv[++i]);
    } else if (arg == "--iterations" && has_value) {
      settings.iterations = std::atoi(argv[++i]);
    } else if (arg == "--threads" && has_value) {
      settings.threads = std::atoi(argv[++i]);
    } else if (arg == "--seed" && has_value) {
      settings.seed = std::strtoull(argv[++i], nullptr, 0);
    } else if (arg == "--amplitude" && has_value) {
      settings.amplitude = std::atof(argv[++i]);
    } else if (arg == "--kappa" && has_value) {
      settings.kappa = std::atoi(argv[++i]);
    } else if (arg == "--gain-scale" && has_value) {
      settings.gain_scale = std::atoi(argv[++i]);
    } else if (arg == "--corr" && has_value) {
      settings.corr.clear();
      for (char* item = std::strtok(argv[++i], ","); item; item = std::strtok(nullptr, ",")) {
        settings.corr.push_back(std::atoi(item));
      }
      if (settings.corr.size() != 8) return 2;
    } else if (arg == "--ideal-gain") {
      settings.ideal_gain = true;
    } else if (arg == "--r12" && has_value) {
      if (!parse_grid(argv[++i], half_rate.ebn0)) return 2;
    } else if (arg == "--r16" && has_value) {
      if (!parse_grid(argv[++i], sixth_rate.ebn0)) return 2;
    } else {
      std::fprintf(stderr,
                   "usage: accuracy [--cases DIR] [--frames N] [--stream N] [--iterations N]\n"
                   "                [--threads N] [--seed S] [--amplitude A]\n"
                   "                [--r12 FIRST:LAST:STEP] [--r16 FIRST:LAST:STEP] [--kappa K]\n"
                   "                [--gain-scale K] [--gain-avg A] [--ideal-gain]\n"
                   "                [--corr C0,C1,...,C7]\n");
      return 2;
    }
  }
  if (settings.threads <= 0) settings.threads = std::max(1u, std::thread::hardware_concurrency());
  if (settings.frames <= 0 || settings.stream <= 0) return 2;

  bool ok = true;
  if (!half_rate.ebn0.empty()) ok &= run_curve(half_rate, settings);
  if (!sixth_rate.ebn0.empty()) ok &= run_curve(sixth_rate, settings);
  std::printf("[accuracy] SUMMARY: %s\n", ok ? "PASS" : "FAIL");
  return ok ? 0 : 1;
}
