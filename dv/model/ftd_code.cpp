// Turbo code and profile

#include "ftd_code.h"

#include <algorithm>
#include <cctype>
#include <cstdlib>
#include <fstream>
#include <sstream>

namespace ftd {

namespace {

int parity(uint32_t value) { return __builtin_parity(value); }

uint64_t rotate_left(uint64_t value, int count) {
  return (value << count) | (value >> (64 - count));
}

std::string trim(const std::string& text) {
  size_t first = text.find_first_not_of(" \t\r\n");
  if (first == std::string::npos) return "";
  size_t last = text.find_last_not_of(" \t\r\n");
  return text.substr(first, last - first + 1);
}

std::vector<std::string> split_words(const std::string& text) {
  std::vector<std::string> words;
  std::istringstream stream(text);
  std::string word;
  while (stream >> word) words.push_back(word);
  return words;
}

bool parse_number(const std::string& text, uint64_t& value) {
  if (text.empty()) return false;
  char* end = nullptr;
  value = std::strtoull(text.c_str(), &end, 0);
  return end != nullptr && *end == '\0';
}

bool parse_int(const std::string& text, int& value) {
  uint64_t number = 0;
  bool negative = !text.empty() && text[0] == '-';
  if (!parse_number(negative ? text.substr(1) : text, number)) return false;
  value = negative ? -static_cast<int>(number) : static_cast<int>(number);
  return true;
}

bool parse_bool(const std::string& text, bool& value) {
  if (text == "1" || text == "on" || text == "true" || text == "yes") {
    value = true;
    return true;
  }
  if (text == "0" || text == "off" || text == "false" || text == "no") {
    value = false;
    return true;
  }
  return false;
}

bool parse_polys(const std::string& text, Polys& polys) {
  std::vector<std::string> words = split_words(text);
  if (words.size() != 4) return false;
  for (int i = 0; i < 4; ++i) {
    uint64_t value = 0;
    if (!parse_number(words[i], value) || value > 31) return false;
    polys.g[i] = static_cast<uint8_t>(value);
  }
  return true;
}

// Hex text with marker bit i at bit i of the number
bool parse_marker_hex(const std::string& text, std::vector<uint8_t>& bits) {
  std::string digits = text;
  if (digits.size() > 2 && digits[0] == '0' && (digits[1] == 'x' || digits[1] == 'X'))
    digits = digits.substr(2);
  bits.clear();
  for (auto it = digits.rbegin(); it != digits.rend(); ++it) {
    if (*it == '_') continue;
    if (!std::isxdigit(static_cast<unsigned char>(*it))) return false;
    int nibble = std::isdigit(static_cast<unsigned char>(*it))
                     ? *it - '0'
                     : std::tolower(static_cast<unsigned char>(*it)) - 'a' + 10;
    for (int b = 0; b < 4; ++b) bits.push_back(static_cast<uint8_t>((nibble >> b) & 1));
  }
  return true;
}

struct ProfileExtras {
  uint64_t marker_seed = 0;
  bool marker_given = false;
};

bool apply_key(const std::string& key, const std::string& value, Profile& profile,
               ProfileExtras& extras, std::string& error) {
  uint64_t number = 0;
  bool ok = true;
  std::vector<std::string> words = split_words(value);

  if (key == "name") {
    profile.name = value;
  } else if (key == "n") {
    ok = parse_int(value, profile.n);
  } else if (key == "poly_a") {
    ok = parse_polys(value, profile.poly[0]);
  } else if (key == "poly_b") {
    ok = parse_polys(value, profile.poly[1]);
  } else if (key == "punct") {
    ok = !words.empty() && words.size() <= 4;
    for (size_t i = 0; ok && i < words.size(); ++i) {
      ok = parse_number(words[i], number) && number < 128;
      profile.punct_mask[i] = static_cast<uint8_t>(number);
    }
    profile.punct_period = static_cast<int>(words.size());
  } else if (key == "tail_mask") {
    ok = parse_number(value, number) && number < 256;
    profile.tail_mask = static_cast<uint8_t>(number);
  } else if (key == "marker_len") {
    ok = parse_int(value, profile.marker_len);
  } else if (key == "marker") {
    ok = parse_marker_hex(value, profile.marker);
    extras.marker_given = true;
  } else if (key == "marker_seed") {
    ok = parse_number(value, extras.marker_seed);
  } else if (key == "derand_en") {
    ok = parse_bool(value, profile.derand_en);
  } else if (key == "derand_len") {
    ok = parse_int(value, profile.derand_len);
  } else if (key == "derand_taps") {
    ok = parse_number(value, number);
    profile.derand_taps = static_cast<uint32_t>(number);
  } else if (key == "derand_seed") {
    ok = parse_number(value, number);
    profile.derand_seed = static_cast<uint32_t>(number);
  } else if (key == "kappa") {
    ok = parse_int(value, profile.kappa);
  } else if (key == "acq_len") {
    ok = parse_int(value, profile.acq_len);
  } else if (key == "stop_mode") {
    if (value == "fixed") profile.stop_mode = 0;
    else if (value == "s2") profile.stop_mode = 1;
    else if (value == "crc") profile.stop_mode = 2;
    else if (value == "combined") profile.stop_mode = 3;
    else ok = parse_int(value, profile.stop_mode);
  } else if (key == "iter_max") {
    ok = parse_int(value, profile.iter_max);
  } else if (key == "theta") {
    ok = parse_int(value, profile.theta);
  } else if (key == "corr") {
    ok = words.size() == 8;
    for (size_t i = 0; ok && i < words.size(); ++i) {
      ok = parse_number(words[i], number) && number < 256;
      profile.corr[i] = static_cast<uint8_t>(number);
    }
  } else if (key == "crc") {
    if (value == "off") {
      profile.crc_en = false;
    } else if (value == "16" || value == "32") {
      profile.crc_en = true;
      profile.crc_wide = value == "32";
    } else {
      ok = false;
    }
  } else if (key == "crc_poly") {
    ok = parse_number(value, number);
    profile.crc_poly = static_cast<uint32_t>(number);
  } else if (key == "crc_init") {
    ok = parse_number(value, number);
    profile.crc_init = static_cast<uint32_t>(number);
  } else if (key == "conf_count") {
    ok = parse_int(value, profile.conf_count);
  } else if (key == "miss_limit") {
    ok = parse_int(value, profile.miss_limit);
  } else if (key == "acq_thresh") {
    ok = parse_int(value, profile.acq_thresh);
  } else if (key == "track_thresh") {
    ok = parse_int(value, profile.track_thresh);
  } else if (key == "gain_scale") {
    ok = parse_int(value, profile.gain_scale);
  } else if (key == "gain_fixed") {
    ok = parse_bool(value, profile.gain_fixed);
  } else if (key == "gain_default") {
    ok = parse_int(value, profile.gain_default);
  } else if (key == "gain_avg") {
    ok = parse_int(value, profile.gain_avg);
  } else if (key == "budget") {
    ok = words.size() <= 4;
    for (size_t i = 0; ok && i < words.size(); ++i) {
      size_t colon = words[i].find(':');
      ok = colon != std::string::npos &&
           parse_int(words[i].substr(0, colon), profile.budget[i].cap) &&
           parse_int(words[i].substr(colon + 1), profile.budget[i].fill);
    }
  } else if (key == "perm") {
    ok = value == "random" || value == "ccsds" || value == "stride";
    profile.perm = value;
  } else if (key == "perm_seed") {
    ok = parse_number(value, profile.perm_seed);
  } else {
    error = "unknown key '" + key + "'";
    return false;
  }
  if (!ok) error = "bad value for '" + key + "': '" + value + "'";
  return ok;
}

void finish_profile(Profile& profile, const ProfileExtras& extras) {
  if (!extras.marker_given) {
    profile.marker = random_marker(profile.marker_len,
                                   extras.marker_seed ? extras.marker_seed : 1);
  }
  profile.marker.resize(profile.marker_len, 0);
}

bool split_line(const std::string& line, std::string& key, std::string& value) {
  std::string text = line.substr(0, line.find('#'));
  text = trim(text);
  if (text.empty()) return false;
  size_t equals = text.find('=');
  if (equals == std::string::npos) {
    key = text;
    value.clear();
    return true;
  }
  key = trim(text.substr(0, equals));
  value = trim(text.substr(equals + 1));
  return true;
}

}  // namespace

// Generator

uint64_t splitmix64(uint64_t& state) {
  uint64_t z = (state += 0x9e3779b97f4a7c15ull);
  z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ull;
  z = (z ^ (z >> 27)) * 0x94d049bb133111ebull;
  return z ^ (z >> 31);
}

Rng::Rng(uint64_t seed) {
  uint64_t state = seed;
  for (auto& word : state_) word = splitmix64(state);
}

uint64_t Rng::next() {
  uint64_t result = rotate_left(state_[1] * 5, 7) * 9;
  uint64_t shifted = state_[1] << 17;
  state_[2] ^= state_[0];
  state_[3] ^= state_[1];
  state_[1] ^= state_[2];
  state_[0] ^= state_[3];
  state_[2] ^= shifted;
  state_[3] = rotate_left(state_[3], 45);
  return result;
}

uint32_t Rng::below(uint32_t bound) {
  // Reject the top partial range to keep the draw unbiased
  uint64_t limit = (0x100000000ull / bound) * bound;
  uint64_t value;
  do {
    value = next() >> 32;
  } while (value >= limit);
  return static_cast<uint32_t>(value % bound);
}

double Rng::uniform() {
  return (static_cast<double>(next() >> 11) + 0.5) * (1.0 / 9007199254740992.0);
}

// Profile geometry

int Profile::reg_len() const {
  int total = 0;
  for (int k = 0; k < punct_period; ++k) {
    int count = __builtin_popcount(punct_mask[k]);
    total += count * ((n - k + punct_period - 1) / punct_period);
  }
  return total;
}

int Profile::tail_len() const { return 4 * __builtin_popcount(tail_mask); }
int Profile::cw_len() const { return reg_len() + tail_len(); }
int Profile::frame_len() const { return marker_len + cw_len(); }
double Profile::rate() const { return static_cast<double>(n) / cw_len(); }

// Profile files

bool parse_profile_line(const std::string& line, Profile& profile,
                        std::string& error) {
  std::string key;
  std::string value;
  if (!split_line(line, key, value)) return true;
  ProfileExtras extras;
  extras.marker_given = true;
  return apply_key(key, value, profile, extras, error);
}

bool read_profile(const std::string& path, Profile& profile, std::string& error) {
  std::ifstream file(path);
  if (!file) {
    error = "cannot open " + path;
    return false;
  }
  ProfileExtras extras;
  std::string line;
  int number = 0;
  while (std::getline(file, line)) {
    ++number;
    std::string key;
    std::string value;
    if (!split_line(line, key, value)) continue;
    if (!apply_key(key, value, profile, extras, error)) {
      error = path + ":" + std::to_string(number) + ": " + error;
      return false;
    }
  }
  finish_profile(profile, extras);
  std::string problem = check_profile(profile);
  if (!problem.empty()) {
    error = path + ": " + problem;
    return false;
  }
  return true;
}

int apply_error(const Profile& profile) {
  if (profile.n < 256 || profile.n > 8920) return 3;
  for (int c = 0; c < 2; ++c) {
    if (!(profile.poly[c].g[0] & 1)) return 4;
  }
  if (profile.punct_period < 1 || profile.punct_period > 4) return 5;
  int period_symbols = 0;
  for (int k = 0; k < profile.punct_period; ++k) {
    period_symbols += __builtin_popcount(profile.punct_mask[k] & 0x7f);
  }
  if (period_symbols > 6 * profile.punct_period || period_symbols == 0) return 5;
  if (profile.marker_len < 16 || profile.marker_len > 192) return 6;
  if (profile.kappa < 1 || profile.kappa > 63 || profile.acq_len < 0 ||
      profile.acq_len > 128 || profile.iter_max < 1 || profile.iter_max > 32)
    return 7;
  for (int i = 0; i < 8; ++i) {
    if (profile.corr[i] > 15) return 8;
  }
  if (profile.conf_count < 1 || profile.conf_count > 4 || profile.miss_limit < 1) return 9;
  if (profile.derand_en && (profile.derand_len < 1 || profile.derand_len > 24)) return 10;
  if (!profile.crc_wide &&
      (profile.crc_poly > 0xffff || profile.crc_init > 0xffff))
    return 11;
  return 0;
}

std::string check_profile(const Profile& profile) {
  int code = apply_error(profile);
  if (code != 0) return "apply would refuse the profile, error " + std::to_string(code);
  if (profile.theta < 0 || profile.theta > 4095) return "theta out of range";
  if (profile.crc_en && profile.crc_width() >= profile.n) return "CRC wider than the block";
  if (static_cast<int>(profile.marker.size()) != profile.marker_len) return "marker length";
  if (profile.perm == "ccsds" && perm_ccsds(profile.n).empty()) return "no algorithmic permutation for this N";
  if (profile.perm == "stride" && profile.n % 8 != 0) return "stride permutation needs N a multiple of 8";
  for (const BudgetEntry& entry : profile.budget) {
    if (entry.cap < 0 || entry.cap > 63 || entry.fill < 0 || entry.fill > 16383)
      return "budget entry out of range";
  }
  return "";
}

// Budget table

int budget_cap(const Profile& profile, int fill) {
  int cap = 0;
  for (const BudgetEntry& entry : profile.budget) {
    if (entry.cap != 0 && entry.fill <= fill && (cap == 0 || entry.cap < cap)) cap = entry.cap;
  }
  return cap == 0 ? profile.iter_max : cap;
}

bool budget_pending(const Profile& profile, int fill, int iteration, int bound) {
  int cap = budget_cap(profile, fill);
  return cap < bound && cap <= iteration;
}

int frame_bound(const Profile& profile, int fill) {
  return std::min(profile.iter_max, budget_cap(profile, fill));
}

// Encoder

RscOutput rsc_step(const Polys& polys, int state, int u) {
  RscOutput out;
  out.a = u ^ parity((polys.g[0] >> 1) & state);
  for (int k = 0; k < 3; ++k) {
    out.p[k] = ((polys.g[k + 1] & 1) & out.a) ^ parity((polys.g[k + 1] >> 1) & state);
  }
  out.next = (2 * state + out.a) & 15;
  return out;
}

int rsc_tail_input(const Polys& polys, int state) {
  return parity((polys.g[0] >> 1) & state);
}

void derive_labels(const Polys& polys, uint8_t labels[32]) {
  for (int s = 0; s < 16; ++s) {
    for (int a = 0; a < 2; ++a) {
      int u = a ^ rsc_tail_input(polys, s);
      RscOutput out = rsc_step(polys, s, u);
      labels[2 * s + a] =
          static_cast<uint8_t>((u << 3) | (out.p[0] << 2) | (out.p[1] << 1) | out.p[2]);
    }
  }
}

EncodedBlock encode_block(const Profile& profile, const std::vector<uint16_t>& pi,
                          const std::vector<uint8_t>& bits) {
  EncodedBlock block;
  int n = profile.n;
  for (auto& stream : block.regular) stream.assign(n, 0);

  // Run both constituents over the information bits
  int state_a = 0;
  int state_b = 0;
  for (int k = 0; k < n; ++k) {
    int u_a = bits[k];
    int u_b = bits[pi[k]];
    RscOutput out_a = rsc_step(profile.poly[0], state_a, u_a);
    RscOutput out_b = rsc_step(profile.poly[1], state_b, u_b);
    block.regular[0][k] = static_cast<uint8_t>(u_a);
    for (int j = 0; j < 3; ++j) {
      block.regular[1 + j][k] = static_cast<uint8_t>(out_a.p[j]);
      block.regular[4 + j][k] = static_cast<uint8_t>(out_b.p[j]);
    }
    state_a = out_a.next;
    state_b = out_b.next;
  }

  // Terminate both in the same four steps
  for (int t = 0; t < 4; ++t) {
    int u_a = rsc_tail_input(profile.poly[0], state_a);
    int u_b = rsc_tail_input(profile.poly[1], state_b);
    RscOutput out_a = rsc_step(profile.poly[0], state_a, u_a);
    RscOutput out_b = rsc_step(profile.poly[1], state_b, u_b);
    block.tail[t][0] = static_cast<uint8_t>(u_a);
    block.tail[t][4] = static_cast<uint8_t>(u_b);
    for (int j = 0; j < 3; ++j) {
      block.tail[t][1 + j] = static_cast<uint8_t>(out_a.p[j]);
      block.tail[t][5 + j] = static_cast<uint8_t>(out_b.p[j]);
    }
    state_a = out_a.next;
    state_b = out_b.next;
  }
  block.end_state[0] = state_a;
  block.end_state[1] = state_b;
  return block;
}

std::vector<uint8_t> puncture(const Profile& profile, const EncodedBlock& block) {
  std::vector<uint8_t> codeword;
  codeword.reserve(profile.cw_len());
  for (int k = 0; k < profile.n; ++k) {
    uint8_t mask = profile.punct_mask[k % profile.punct_period];
    for (int j = 0; j < 7; ++j) {
      if (mask & (1 << j)) codeword.push_back(block.regular[j][k]);
    }
  }
  for (int t = 0; t < 4; ++t) {
    for (int j = 0; j < 8; ++j) {
      if (profile.tail_mask & (1 << j)) codeword.push_back(block.tail[t][j]);
    }
  }
  return codeword;
}

std::vector<uint8_t> encode_codeword(const Profile& profile,
                                     const std::vector<uint16_t>& pi,
                                     const std::vector<uint8_t>& bits) {
  return puncture(profile, encode_block(profile, pi, bits));
}

// Derandomizer

std::vector<uint8_t> derand_sequence(int length, uint32_t taps, uint32_t seed,
                                     int count) {
  uint32_t mask = length >= 32 ? 0xffffffffu : ((1u << length) - 1);
  uint32_t reg = seed & mask;
  std::vector<uint8_t> sequence(count);
  for (int i = 0; i < count; ++i) {
    sequence[i] = static_cast<uint8_t>(reg & 1);
    uint32_t feedback = static_cast<uint32_t>(parity(reg & taps));
    reg = (reg >> 1) | (feedback << (length - 1));
  }
  return sequence;
}

void randomize_bits(const Profile& profile, std::vector<uint8_t>& codeword) {
  if (!profile.derand_en) return;
  std::vector<uint8_t> sequence =
      derand_sequence(profile.derand_len, profile.derand_taps, profile.derand_seed,
                      static_cast<int>(codeword.size()));
  for (size_t i = 0; i < codeword.size(); ++i) codeword[i] ^= sequence[i];
}

// CRC

uint32_t crc_bits(uint32_t poly, uint32_t init, int width,
                  const std::vector<uint8_t>& bits, size_t count) {
  uint32_t mask = width == 32 ? 0xffffffffu : ((1u << width) - 1);
  uint32_t reg = init & mask;
  for (size_t i = 0; i < count; ++i) {
    uint32_t feedback = ((reg >> (width - 1)) & 1) ^ (bits[i] & 1);
    reg = (reg << 1) & mask;
    if (feedback) reg ^= poly & mask;
  }
  return reg;
}

uint32_t crc_bytes_table(uint32_t poly, uint32_t init, int width,
                         const std::vector<uint8_t>& bytes) {
  uint32_t mask = width == 32 ? 0xffffffffu : ((1u << width) - 1);
  uint32_t top = 1u << (width - 1);

  // Build the byte table
  uint32_t table[256];
  for (uint32_t index = 0; index < 256; ++index) {
    uint32_t value = (index << (width - 8)) & mask;
    for (int b = 0; b < 8; ++b) value = (value & top) ? ((value << 1) ^ poly) & mask : (value << 1) & mask;
    table[index] = value;
  }

  uint32_t reg = init & mask;
  for (uint8_t byte : bytes) {
    uint32_t index = ((reg >> (width - 8)) ^ byte) & 0xff;
    reg = ((reg << 8) & mask) ^ table[index];
  }
  return reg;
}

void crc_append(const Profile& profile, std::vector<uint8_t>& bits) {
  int width = profile.crc_width();
  size_t body = bits.size() - width;
  uint32_t reg = crc_bits(profile.crc_poly, profile.crc_init, width, bits, body);
  for (int i = 0; i < width; ++i) {
    bits[body + i] = static_cast<uint8_t>((reg >> (width - 1 - i)) & 1);
  }
}

// Permutations

std::vector<uint16_t> perm_random(int n, uint64_t seed) {
  std::vector<uint16_t> pi(n);
  for (int i = 0; i < n; ++i) pi[i] = static_cast<uint16_t>(i);
  Rng rng(seed);
  for (int i = n - 1; i > 0; --i) {
    int j = static_cast<int>(rng.below(static_cast<uint32_t>(i + 1)));
    std::swap(pi[i], pi[j]);
  }
  return pi;
}

std::vector<uint16_t> perm_ccsds(int n) {
  static const int kPrimes[8] = {31, 37, 43, 47, 53, 59, 61, 67};
  const int k1 = 8;
  if (n % (k1 * 223) != 0) return {};
  int depth = n / (k1 * 223);
  if (depth != 1 && depth != 2 && depth != 4 && depth != 5) return {};
  int k2 = n / k1;

  // Apply the one-based formula, store zero-based
  std::vector<uint16_t> pi(n);
  for (int s = 1; s <= n; ++s) {
    int m = (s - 1) % 2;
    int i = (s - 1) / (2 * k2);
    int j = (s - 1) / 2 - i * k2;
    int t = (19 * i + 1) % (k1 / 2);
    int q = t % 8 + 1;
    int c = (kPrimes[q - 1] * j + 21 * m) % k2;
    int value = 2 * (t + c * (k1 / 2) + 1) - m;
    pi[s - 1] = static_cast<uint16_t>(value - 1);
  }
  return pi;
}

// Step k goes to 8(k mod M) + floor(k / M) with M = N / 8, so runs of M
// consecutive steps share their low three address bits
std::vector<uint16_t> perm_stride(int n) {
  if (n <= 0 || n % 8 != 0) return {};
  const int m = n / 8;
  std::vector<uint16_t> pi(n);
  for (int k = 0; k < n; ++k) pi[k] = static_cast<uint16_t>(8 * (k % m) + k / m);
  return pi;
}

std::vector<uint16_t> make_perm(const Profile& profile) {
  if (profile.perm == "ccsds") return perm_ccsds(profile.n);
  if (profile.perm == "stride") return perm_stride(profile.n);
  return perm_random(profile.n, profile.perm_seed);
}

bool is_permutation(const std::vector<uint16_t>& pi, int n) {
  if (static_cast<int>(pi.size()) != n) return false;
  std::vector<uint8_t> seen(n, 0);
  for (uint16_t value : pi) {
    if (value >= n || seen[value]) return false;
    seen[value] = 1;
  }
  return true;
}

// Frames

std::vector<uint8_t> random_marker(int length, uint64_t seed) {
  Rng rng(seed ^ 0x6d61726b6572ull);
  std::vector<uint8_t> marker(length);
  for (auto& bit : marker) bit = static_cast<uint8_t>(rng.bit());
  return marker;
}

std::vector<uint8_t> frame_bits(const Profile& profile,
                                const std::vector<uint8_t>& codeword) {
  std::vector<uint8_t> frame(profile.marker.begin(), profile.marker.end());
  std::vector<uint8_t> sent = codeword;
  randomize_bits(profile, sent);
  frame.insert(frame.end(), sent.begin(), sent.end());
  return frame;
}

std::vector<uint8_t> random_block(const Profile& profile, Rng& rng) {
  std::vector<uint8_t> bits(profile.n);
  for (auto& bit : bits) bit = static_cast<uint8_t>(rng.bit());
  if (profile.crc_en) crc_append(profile, bits);
  return bits;
}

}  // namespace ftd
