// Turbo code and profile

#pragma once

#include <cstdint>
#include <string>
#include <vector>

namespace ftd {

// Seeded generator: xoshiro256** seeded through splitmix64
class Rng {
 public:
  explicit Rng(uint64_t seed = 1);
  uint64_t next();
  uint32_t below(uint32_t bound);  // uniform in [0, bound)
  double uniform();                // uniform in (0, 1)
  int bit() { return static_cast<int>(next() >> 63); }

 private:
  uint64_t state_[4];
};

uint64_t splitmix64(uint64_t& state);

// Feedback polynomial g[0] and forward polynomials g[1..3], bit i = D^i
struct Polys {
  uint8_t g[4] = {0x19, 0x1b, 0x15, 0x1f};
};

struct BudgetEntry {
  int cap = 0;
  int fill = 0;
};

// Profile fields with their register reset values where the registers have them
struct Profile {
  std::string name;

  // Code
  int n = 0;
  Polys poly[2];
  int punct_period = 1;
  uint8_t punct_mask[4] = {0, 0, 0, 0};
  uint8_t tail_mask = 0;

  // Marker
  int marker_len = 0;
  std::vector<uint8_t> marker;  // m_0 first

  // Derandomizer
  bool derand_en = false;
  int derand_len = 0;
  uint32_t derand_taps = 0;
  uint32_t derand_seed = 0;

  // Decoding
  int kappa = 32;
  int acq_len = 80;
  int stop_mode = 0;
  int iter_max = 8;
  int theta = 0;
  uint8_t corr[8] = {5, 3, 2, 1, 1, 1, 0, 0};

  // CRC
  bool crc_en = false;
  bool crc_wide = false;
  uint32_t crc_poly = 0;
  uint32_t crc_init = 0;

  // Synchronization
  int conf_count = 1;
  int miss_limit = 3;
  int acq_thresh = 0;
  int track_thresh = 0;

  // Gain
  int gain_scale = 128;
  bool gain_fixed = false;
  int gain_default = 4096;
  int gain_avg = 4;  // A, averaging over 2^A markers

  // Budget table, an entry with cap 0 is off
  BudgetEntry budget[4];

  // Permutation source: random, ccsds or stride
  std::string perm = "random";
  uint64_t perm_seed = 1;

  int crc_width() const { return crc_wide ? 32 : 16; }
  int reg_len() const;    // symbols in the regular part
  int tail_len() const;   // symbols in the tail
  int cw_len() const;     // C
  int frame_len() const;  // B = F + C
  double rate() const;    // N / C
};

// Profile file: one "key = value" per line, '#' starts a comment
bool read_profile(const std::string& path, Profile& profile, std::string& error);
bool parse_profile_line(const std::string& line, Profile& profile,
                        std::string& error);

// Apply checks in their order; returns the apply error code, 0 when accepted
int apply_error(const Profile& profile);
std::string check_profile(const Profile& profile);

// Budget table: cap for a ring fill in words (iteration maximum when no entry
// applies), and whether a budget stop is pending at iteration i of a frame
// with the given bound (a cap equal to the bound is the limit)
int budget_cap(const Profile& profile, int fill);
bool budget_pending(const Profile& profile, int fill, int iteration, int bound);
int frame_bound(const Profile& profile, int fill);

// Encoder state step as the spec defines it
struct RscOutput {
  int a = 0;
  int p[3] = {0, 0, 0};
  int next = 0;
};
RscOutput rsc_step(const Polys& polys, int state, int u);
int rsc_tail_input(const Polys& polys, int state);

// Branch labels, index 2s+a, {u, p1, p2, p3} with u at bit 3
void derive_labels(const Polys& polys, uint8_t labels[32]);

// Encoded block before puncturing
struct EncodedBlock {
  std::vector<uint8_t> regular[7];  // sys, p1a, p2a, p3a, p1b, p2b, p3b per step
  uint8_t tail[4][8] = {};          // sys_a, p1a, p2a, p3a, sys_b, p1b, p2b, p3b
  int end_state[2] = {0, 0};
};
EncodedBlock encode_block(const Profile& profile, const std::vector<uint16_t>& pi,
                          const std::vector<uint8_t>& bits);

// Codeword bits in transmission order, before randomization
std::vector<uint8_t> puncture(const Profile& profile, const EncodedBlock& block);
std::vector<uint8_t> encode_codeword(const Profile& profile,
                                     const std::vector<uint16_t>& pi,
                                     const std::vector<uint8_t>& bits);

// Derandomizer sequence over the first count codeword symbols
std::vector<uint8_t> derand_sequence(int length, uint32_t taps, uint32_t seed,
                                     int count);
void randomize_bits(const Profile& profile, std::vector<uint8_t>& codeword);

// CRC register, MSB first: returns R after the bits
uint32_t crc_bits(uint32_t poly, uint32_t init, int width,
                  const std::vector<uint8_t>& bits, size_t count);
// Table-driven CRC over bytes, MSB first, same register convention
uint32_t crc_bytes_table(uint32_t poly, uint32_t init, int width,
                         const std::vector<uint8_t>& bytes);
// Overwrite the last w bits with the CRC of the others
void crc_append(const Profile& profile, std::vector<uint8_t>& bits);

// Permutations
std::vector<uint16_t> perm_random(int n, uint64_t seed);
std::vector<uint16_t> perm_ccsds(int n);  // empty when n is not 1784 * {1, 2, 4, 5}
std::vector<uint16_t> perm_stride(int n);  // empty when n is not a multiple of 8
std::vector<uint16_t> make_perm(const Profile& profile);
bool is_permutation(const std::vector<uint16_t>& pi, int n);

// Frame on the wire: marker then codeword, after randomization, as bits
std::vector<uint8_t> frame_bits(const Profile& profile,
                                const std::vector<uint8_t>& codeword);
std::vector<uint8_t> random_marker(int length, uint64_t seed);

// Random information block, CRC appended when the profile enables it
std::vector<uint8_t> random_block(const Profile& profile, Rng& rng);

}  // namespace ftd
