// Shared parts of the recursion testbenches

#pragma once

#include <cstdint>
#include <vector>

#include "ftd_channel.h"
#include "ftd_code.h"
#include "verilated.h"

namespace ftd {

// Puncture patterns of the four rates: output j of a step is
// sys, p1a, p2a, p3a, p1b, p2b, p3b at bit j
struct Rate {
  const char* name;
  int period;
  uint8_t mask[4];
  uint8_t tail_mask;
};

inline constexpr Rate kRates[] = {
    {"1/2", 2, {0x03, 0x11, 0, 0}, 0x23},
    {"1/3", 1, {0x13, 0, 0, 0}, 0x33},
    {"1/4", 1, {0x1d, 0, 0, 0}, 0x3d},
    {"1/6", 1, {0x5f, 0, 0, 0}, 0xbf},
};
inline constexpr int kRateThird = 1;

// Pack a value into a field of a wide signal
inline void put_field(uint32_t* words, int lsb, int width, int value) {
  for (int bit = 0; bit < width; ++bit) {
    int index = lsb + bit;
    uint32_t mask = 1u << (index % 32);
    if ((value >> bit) & 1) {
      words[index / 32] |= mask;
    } else {
      words[index / 32] &= ~mask;
    }
  }
}

inline int get_field(const uint32_t* words, int lsb, int width) {
  int value = 0;
  for (int bit = 0; bit < width; ++bit) {
    int index = lsb + bit;
    value |= static_cast<int>((words[index / 32] >> (index % 32)) & 1u) << bit;
  }
  return value;
}

// Profile of one rate with a random permutation
// The other polynomials change the second constituent only.
inline Profile rate_profile(int n, int rate, int kappa, uint64_t perm_seed, bool other_poly) {
  Profile profile;
  profile.n = n;
  profile.punct_period = kRates[rate].period;
  for (int p = 0; p < 4; ++p) profile.punct_mask[p] = kRates[rate].mask[p];
  profile.tail_mask = kRates[rate].tail_mask;
  profile.kappa = kappa;
  profile.perm = "random";
  profile.perm_seed = perm_seed;
  if (other_poly) {
    profile.poly[1].g[0] = 0x13;
    profile.poly[1].g[1] = 0x1d;
    profile.poly[1].g[2] = 0x17;
    profile.poly[1].g[3] = 0x0b;
  }
  return profile;
}

struct Block {
  std::vector<uint8_t> bits;
  std::vector<int> llrs;
};

// Encode random bits and send them over AWGN, or at the rails when saturated
inline Block send_block(const Profile& profile, const std::vector<uint16_t>& pi, Rng& rng,
                        bool saturated, double ebn0, uint64_t channel_seed) {
  Block block;
  block.bits = random_block(profile, rng);
  std::vector<uint8_t> codeword = encode_codeword(profile, pi, block.bits);
  if (profile.derand_en) randomize_bits(profile, codeword);
  block.llrs.resize(codeword.size());
  if (saturated) {
    for (size_t i = 0; i < codeword.size(); ++i) block.llrs[i] = codeword[i] ? -31 : 31;
  } else {
    AwgnChannel channel(channel_seed);
    double sigma = ebn0_to_sigma(ebn0, profile.rate());
    std::vector<int> symbols = to_symbols(channel.transmit(codeword, sigma), 32.0, 127);
    for (size_t i = 0; i < symbols.size(); ++i) block.llrs[i] = quantize(symbols[i], 1536);
  }
  return block;
}

// Take one rising and one falling edge of the model's clock
template <typename Model>
void clock_cycle(Model& top, VerilatedContext& context) {
  top.clk = 1;
  top.eval();
  context.timeInc(1);
  top.clk = 0;
  top.eval();
  context.timeInc(1);
}

}  // namespace ftd
