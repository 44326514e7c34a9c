// Test streams for the front end

#pragma once

#include <algorithm>
#include <cstdint>
#include <utility>
#include <vector>

#include "ftd_channel.h"
#include "ftd_code.h"

namespace front {

// Stream faults and the way the stream is offered
struct StreamSpec {
  double ebn0 = 3.0;
  double amplitude = 20.0;
  int saturation = 127;
  int frames = 10;
  int prefix = -1;                          // noise symbols ahead of the first marker, -1 random
  bool inverted = false;
  std::vector<std::pair<int, int>> slips;   // frame, symbols inserted (> 0) or deleted (< 0)
  int flip_frame = -1;                      // polarity flips halfway through this codeword
  std::vector<int> erased;                  // frames whose marker is replaced by noise
  bool full_scale = false;                  // +-127 in markers, 127 or -128 elsewhere

  // A crafted stream is silent except for marker copies of the given signed
  // amplitude, so correlations are exact and ties can be set up
  int crafted_length = 0;
  std::vector<std::pair<uint64_t, int>> copies;
};

// Built stream with the start of every marker
struct Stream {
  std::vector<int8_t> symbols;
  std::vector<uint64_t> markers;
};

inline Stream build_stream(const ftd::Profile& profile, const StreamSpec& spec, ftd::Rng& rng,
                    ftd::AwgnChannel& channel) {
  Stream out;
  if (spec.crafted_length > 0) {
    std::vector<int> silent(spec.crafted_length, 0);
    for (const auto& copy : spec.copies) {
      out.markers.push_back(copy.first);
      for (int i = 0; i < profile.marker_len; ++i) {
        if (copy.first + i >= silent.size()) break;
        silent[copy.first + i] += profile.marker[i] ? -copy.second : copy.second;
      }
    }
    for (int value : silent) out.symbols.push_back(static_cast<int8_t>(value));
    return out;
  }
  std::vector<uint16_t> pi = ftd::make_perm(profile);
  double sigma = ftd::ebn0_to_sigma(spec.ebn0, profile.rate());
  std::vector<int> symbols;

  // Noise ahead of the first marker, shorter than one search interval
  int prefix = spec.prefix >= 0 ? spec.prefix
                                : static_cast<int>(rng.below(profile.cw_len() / 2 + 1));
  for (int i = 0; i < prefix; ++i) {
    symbols.push_back(ftd::to_symbol(sigma * channel.gaussian() + (rng.bit() ? 1.0 : -1.0),
                                     spec.amplitude, spec.saturation));
  }

  size_t flip_at = SIZE_MAX;
  for (int frame = 0; frame < spec.frames; ++frame) {
    std::vector<uint8_t> info = ftd::random_block(profile, rng);
    std::vector<uint8_t> codeword = ftd::encode_codeword(profile, pi, info);
    std::vector<uint8_t> bits = ftd::frame_bits(profile, codeword);
    std::vector<int> sent = ftd::to_symbols(channel.transmit(bits, sigma), spec.amplitude,
                                            spec.saturation);
    if (spec.full_scale) {
      for (size_t i = 0; i < sent.size(); ++i) {
        bool marker = static_cast<int>(i) < profile.marker_len;
        sent[i] = sent[i] >= 0 ? 127 : (marker ? -127 : -128);
      }
    }

    // Replace an erased marker by noise of the same power
    if (std::find(spec.erased.begin(), spec.erased.end(), frame) != spec.erased.end()) {
      for (int i = 0; i < profile.marker_len; ++i) {
        sent[i] = ftd::to_symbol(sigma * channel.gaussian() + (rng.bit() ? 1.0 : -1.0),
                                 spec.amplitude, spec.saturation);
      }
    }

    // Insert or delete symbols late in the codeword
    for (const auto& slip : spec.slips) {
      if (slip.first != frame) continue;
      size_t position = profile.marker_len + (3 * static_cast<size_t>(profile.cw_len())) / 4;
      ftd::slip_symbols(sent, position, slip.second, rng, static_cast<int>(spec.amplitude));
    }
    if (frame == spec.flip_frame) {
      flip_at = symbols.size() + profile.marker_len + profile.cw_len() / 2;
    }
    out.markers.push_back(symbols.size());
    symbols.insert(symbols.end(), sent.begin(), sent.end());
  }

  // Trailing marker closes the last frame
  std::vector<int> tail =
      ftd::to_symbols(channel.transmit(profile.marker, sigma), spec.amplitude, spec.saturation);
  out.markers.push_back(symbols.size());
  symbols.insert(symbols.end(), tail.begin(), tail.end());
  for (int i = 0; i < 64; ++i) symbols.push_back(static_cast<int>(rng.below(41)) - 20);

  if (flip_at != SIZE_MAX) ftd::flip_polarity(symbols, flip_at);
  if (spec.inverted) ftd::flip_polarity(symbols, 0);
  out.symbols.reserve(symbols.size());
  for (int value : symbols) out.symbols.push_back(static_cast<int8_t>(value));
  return out;
}

}  // namespace front
