// AWGN channel and ingress quantizer

#pragma once

#include <cstdint>
#include <vector>

#include "ftd_code.h"

namespace ftd {

// Noise standard deviation for unit-amplitude BPSK at Eb/N0 and code rate
double ebn0_to_sigma(double ebn0_db, double rate);

class AwgnChannel {
 public:
  explicit AwgnChannel(uint64_t seed) : rng_(seed) {}

  // Standard normal draw (Box-Muller on the own generator)
  double gaussian();

  // Received values of bits sent as +1 for 0 and -1 for 1
  std::vector<double> transmit(const std::vector<uint8_t>& bits, double sigma);

  Rng& rng() { return rng_; }

 private:
  Rng rng_;
  bool have_spare_ = false;
  double spare_ = 0.0;
};

// Signed 8-bit symbols: round(amplitude * y), saturated to +-saturation
int to_symbol(double y, double amplitude, int saturation);
std::vector<int> to_symbols(const std::vector<double>& y, double amplitude, int saturation);

// Stream faults: slip > 0 inserts slip random symbols before position,
// slip < 0 deletes -slip symbols from position on
void slip_symbols(std::vector<int>& symbols, size_t position, int slip, Rng& rng,
                  int amplitude);
void flip_polarity(std::vector<int>& symbols, size_t from);

// Marker statistics and the ingress scaling
struct MarkerStats {
  int64_t correlation = 0;
  int64_t energy = 0;
};
MarkerStats marker_stats(const std::vector<int>& symbols, size_t offset,
                         const std::vector<uint8_t>& marker);
int marker_gain(const MarkerStats& stats, int marker_len, int gain_scale);
int marker_snr(const MarkerStats& stats, int marker_len);
int quantize(int symbol, int gain);

// Gain and SNR estimate averaged over the located markers since a restart
class MarkerAverage {
 public:
  void restart();

  // Sum one located marker, averaging over 2^exponent markers
  void add(const MarkerStats& stats, int marker_len, int exponent);
  void add(int64_t magnitude, int64_t spread, int exponent);

  uint16_t gain(int marker_len, int gain_scale) const;
  uint16_t snr() const;

  int64_t sum_magnitude() const { return sum_magnitude_; }
  int64_t sum_spread() const { return sum_spread_; }
  int count() const { return count_; }

 private:
  int64_t sum_magnitude_ = 0;  // SC
  int64_t sum_spread_ = 0;     // SD
  int count_ = 0;              // n
};

// One frame through the channel: marker and codeword sent at amplitude,
// gain from the frame's own marker (or the default when the profile fixes
// it), codeword quantized to the engine input, and the exact LLRs
// 2y / sigma^2 of the codeword symbols for the floating-point decoder
struct ReceivedFrame {
  std::vector<int> symbols;       // marker then codeword, signed 8-bit
  int gain = 0;
  int snr = 0;
  std::vector<int> llr;           // C quantized LLRs, polarity normal
  std::vector<double> exact_llr;  // C exact LLRs
};
ReceivedFrame receive_frame(const Profile& profile, const std::vector<uint8_t>& codeword,
                            AwgnChannel& channel, double sigma, double amplitude,
                            int saturation);

// Same, for one frame of a stream: its leading marker is summed into average
// (over 2^exponent markers), and the gain and SNR come from the sums
ReceivedFrame receive_frame(const Profile& profile, const std::vector<uint8_t>& codeword,
                            AwgnChannel& channel, double sigma, double amplitude,
                            int saturation, MarkerAverage& average, int exponent);

}  // namespace ftd
