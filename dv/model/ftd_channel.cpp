// AWGN channel and ingress quantizer

#include "ftd_channel.h"

#include <algorithm>
#include <cmath>
#include <cstdlib>

namespace ftd {

double ebn0_to_sigma(double ebn0_db, double rate) {
  double ebn0 = std::pow(10.0, ebn0_db / 10.0);
  return std::sqrt(1.0 / (2.0 * rate * ebn0));
}

double AwgnChannel::gaussian() {
  if (have_spare_) {
    have_spare_ = false;
    return spare_;
  }
  double radius = std::sqrt(-2.0 * std::log(rng_.uniform()));
  double angle = 2.0 * M_PI * rng_.uniform();
  spare_ = radius * std::sin(angle);
  have_spare_ = true;
  return radius * std::cos(angle);
}

std::vector<double> AwgnChannel::transmit(const std::vector<uint8_t>& bits, double sigma) {
  std::vector<double> y(bits.size());
  for (size_t i = 0; i < bits.size(); ++i) {
    y[i] = (bits[i] ? -1.0 : 1.0) + sigma * gaussian();
  }
  return y;
}

int to_symbol(double y, double amplitude, int saturation) {
  long value = std::lround(amplitude * y);
  return static_cast<int>(std::max<long>(-saturation, std::min<long>(saturation, value)));
}

std::vector<int> to_symbols(const std::vector<double>& y, double amplitude, int saturation) {
  std::vector<int> symbols(y.size());
  for (size_t i = 0; i < y.size(); ++i) symbols[i] = to_symbol(y[i], amplitude, saturation);
  return symbols;
}

void slip_symbols(std::vector<int>& symbols, size_t position, int slip, Rng& rng,
                  int amplitude) {
  position = std::min(position, symbols.size());
  if (slip > 0) {
    std::vector<int> extra(slip);
    for (int& value : extra) value = rng.bit() ? -amplitude : amplitude;
    symbols.insert(symbols.begin() + position, extra.begin(), extra.end());
  } else if (slip < 0) {
    size_t count = std::min(static_cast<size_t>(-slip), symbols.size() - position);
    symbols.erase(symbols.begin() + position, symbols.begin() + position + count);
  }
}

void flip_polarity(std::vector<int>& symbols, size_t from) {
  for (size_t i = from; i < symbols.size(); ++i) symbols[i] = -symbols[i];
}

MarkerStats marker_stats(const std::vector<int>& symbols, size_t offset,
                         const std::vector<uint8_t>& marker) {
  MarkerStats stats;
  for (size_t i = 0; i < marker.size(); ++i) {
    int y = symbols[offset + i];
    stats.correlation += marker[i] ? -y : y;
    stats.energy += static_cast<int64_t>(y) * y;
  }
  return stats;
}

int marker_gain(const MarkerStats& stats, int marker_len, int gain_scale) {
  int64_t magnitude = std::llabs(stats.correlation);
  int64_t spread = std::max<int64_t>(0, marker_len * stats.energy - magnitude * magnitude);
  if (spread == 0) return 65535;
  int64_t gain = gain_scale * magnitude * marker_len * 256 / spread;
  return static_cast<int>(std::min<int64_t>(65535, gain));
}

int marker_snr(const MarkerStats& stats, int marker_len) {
  int64_t magnitude = std::llabs(stats.correlation);
  int64_t spread = std::max<int64_t>(0, marker_len * stats.energy - magnitude * magnitude);
  if (spread == 0) return 65535;
  return static_cast<int>(std::min<int64_t>(65535, 256 * magnitude * magnitude / spread));
}

void MarkerAverage::restart() {
  sum_magnitude_ = 0;
  sum_spread_ = 0;
  count_ = 0;
}

void MarkerAverage::add(const MarkerStats& stats, int marker_len, int exponent) {
  int64_t magnitude = std::llabs(stats.correlation);
  add(magnitude, marker_len * stats.energy - magnitude * magnitude, exponent);
}

void MarkerAverage::add(int64_t magnitude, int64_t spread, int exponent) {
  // Count up to the length, then let the sums decay by 1/L per marker
  if (count_ < (1 << exponent)) {
    sum_magnitude_ += magnitude;
    sum_spread_ += spread;
    ++count_;
  } else {
    sum_magnitude_ += magnitude - (sum_magnitude_ >> exponent);
    sum_spread_ += spread - (sum_spread_ >> exponent);
  }
}

uint16_t MarkerAverage::gain(int marker_len, int gain_scale) const {
  if (sum_spread_ <= 0) return 65535;
  __int128 numerator = static_cast<__int128>(gain_scale) * sum_magnitude_ * marker_len * 256;
  __int128 gain = numerator / sum_spread_;
  return static_cast<uint16_t>(gain > 65535 ? 65535 : gain);
}

uint16_t MarkerAverage::snr() const {
  if (sum_spread_ <= 0) return 65535;
  __int128 numerator = static_cast<__int128>(sum_magnitude_) * sum_magnitude_ * 256;
  __int128 snr = numerator / (static_cast<__int128>(count_) * sum_spread_);
  return static_cast<uint16_t>(snr > 65535 ? 65535 : snr);
}

int quantize(int symbol, int gain) {
  int64_t product = static_cast<int64_t>(symbol) * gain;
  int64_t level = (std::llabs(product) + 2048) >> 12;
  int magnitude = static_cast<int>(std::min<int64_t>(level, 31));
  return symbol < 0 ? -magnitude : magnitude;
}

ReceivedFrame receive_frame(const Profile& profile, const std::vector<uint8_t>& codeword,
                            AwgnChannel& channel, double sigma, double amplitude,
                            int saturation) {
  MarkerAverage average;
  return receive_frame(profile, codeword, channel, sigma, amplitude, saturation, average, 0);
}

ReceivedFrame receive_frame(const Profile& profile, const std::vector<uint8_t>& codeword,
                            AwgnChannel& channel, double sigma, double amplitude,
                            int saturation, MarkerAverage& average, int exponent) {
  ReceivedFrame frame;
  std::vector<uint8_t> bits = frame_bits(profile, codeword);
  std::vector<double> y = channel.transmit(bits, sigma);
  frame.symbols = to_symbols(y, amplitude, saturation);

  // Sum the leading marker, then take the gain and SNR from the sums
  MarkerStats stats = marker_stats(frame.symbols, 0, profile.marker);
  average.add(stats, profile.marker_len, exponent);
  frame.gain = profile.gain_fixed ? profile.gain_default
                                  : average.gain(profile.marker_len, profile.gain_scale);
  frame.snr = average.snr();

  size_t first = profile.marker.size();
  size_t count = bits.size() - first;
  frame.llr.resize(count);
  frame.exact_llr.resize(count);
  double scale = 2.0 / (sigma * sigma);
  for (size_t i = 0; i < count; ++i) {
    frame.llr[i] = quantize(frame.symbols[first + i], frame.gain);
    frame.exact_llr[i] = scale * y[first + i];
  }
  return frame;
}

}  // namespace ftd
