// Engine model self-test

#include <algorithm>
#include <chrono>
#include <climits>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <string>
#include <vector>

#include "ftd_channel.h"
#include "ftd_code.h"
#include "ftd_engine_model.h"
#include "ftd_float_model.h"
#include "ftd_sync_model.h"
#include "ftd_system_model.h"

using namespace ftd;

namespace {

std::string cases_dir = "dv/tests/cases";
int failures = 0;
int checks = 0;
int group_failures = 0;

void check(bool condition, const char* format, ...) {
  ++checks;
  if (condition) return;
  ++failures;
  ++group_failures;
  if (group_failures > 20) return;
  std::va_list args;
  va_start(args, format);
  std::fprintf(stdout, "  FAIL: ");
  std::vfprintf(stdout, format, args);
  std::fprintf(stdout, "\n");
  va_end(args);
}

void begin(const char* name) {
  group_failures = 0;
  std::printf("[model] %s\n", name);
  std::fflush(stdout);
}

void end(const char* name) {
  std::printf("[model] %s: %s\n", name, group_failures == 0 ? "ok" : "FAILED");
  std::fflush(stdout);
}

Profile load(const std::string& file) {
  Profile profile;
  std::string error;
  if (!read_profile(cases_dir + "/" + file, profile, error)) {
    std::printf("  FAIL: %s\n", error.c_str());
    ++failures;
    ++group_failures;
    std::printf("[model] SUMMARY: FAIL (profile %s not readable)\n", file.c_str());
    std::exit(1);
  }
  return profile;
}

// Independent pieces written from the arithmetic chapter

int bit_of(int value, int index) { return (value >> index) & 1; }

// Shift register with explicit delay cells d[1..4]
struct DirectEncoder {
  int d[5] = {0, 0, 0, 0, 0};
  int g[4][5];

  explicit DirectEncoder(const Polys& polys) {
    for (int k = 0; k < 4; ++k) {
      for (int i = 0; i < 5; ++i) g[k][i] = bit_of(polys.g[k], i);
    }
  }
  void set_state(int state) {
    for (int i = 1; i <= 4; ++i) d[i] = bit_of(state, i - 1);
  }
  int state() const { return d[1] | d[2] << 1 | d[3] << 2 | d[4] << 3; }
  int feedback() const {
    int value = 0;
    for (int i = 1; i <= 4; ++i) value ^= g[0][i] & d[i];
    return value;
  }
  // Returns {a, p1, p2, p3} and shifts
  void step(int u, int out[4]) {
    int a = u ^ feedback();
    out[0] = a;
    for (int k = 1; k <= 3; ++k) {
      int value = g[k][0] & a;
      for (int i = 1; i <= 4; ++i) value ^= g[k][i] & d[i];
      out[k] = value;
    }
    for (int i = 4; i > 1; --i) d[i] = d[i - 1];
    d[1] = a;
  }
};

int ref_maxstar(int x0, int x1, const EngineParams& params, bool modulo) {
  int d = x0 - x1;
  if (modulo) {
    d = ((d % 4096) + 4096) % 4096;
    if (d >= 2048) d -= 4096;
  }
  int pick = d < 0 ? x1 : x0;
  int magnitude = d < 0 ? ~d : d;
  int correction = params.logmap && magnitude < 32 ? params.corr[magnitude / 4] : 0;
  int result = pick + correction;
  return modulo ? ((result % 4096) + 4096) % 4096 : result;
}

int ref_gamma(const EngineParams& params, int constituent, int s, int a, int a_sum,
              const int r[3]) {
  uint8_t label = params.labels[constituent][2 * s + a];
  int sign_u = bit_of(label, 3) ? -1 : 1;
  int sign_p1 = bit_of(label, 2) ? -1 : 1;
  int sign_p2 = bit_of(label, 1) ? -1 : 1;
  int sign_p3 = bit_of(label, 0) ? -1 : 1;
  return sign_u * a_sum + sign_p1 * r[0] + sign_p2 * r[1] + sign_p3 * r[2];
}

int relative(int value, int base) {
  int d = ((value - base) % 4096 + 4096) % 4096;
  return d >= 2048 ? d - 4096 : d;
}

MetricVector ref_beta_step(const EngineParams& params, int constituent, const StepInput& in,
                           const MetricVector& beta) {
  int a_sum = in.apri + (constituent == 0 ? in.rs : 0);
  MetricVector prev;
  for (int s = 0; s < 16; ++s) {
    int j = s % 8;
    int x0 = beta[2 * j] + ref_gamma(params, constituent, s, 0, a_sum, in.r);
    int x1 = beta[2 * j + 1] + ref_gamma(params, constituent, s, 1, a_sum, in.r);
    prev[s] = static_cast<uint16_t>(ref_maxstar(x0, x1, params, true));
  }
  return prev;
}

SeedVector ref_seed(const MetricVector& beta) {
  int b[16];
  int best = -100000;
  for (int s = 0; s < 16; ++s) {
    b[s] = relative(beta[s], beta[0]);
    best = std::max(best, b[s]);
  }
  SeedVector seed;
  for (int s = 0; s < 16; ++s) {
    int level = (best - b[s]) / 16;
    seed[s] = static_cast<uint8_t>(level > 15 ? 15 : level);
  }
  return seed;
}

StepOutput ref_llr(const EngineParams& params, int constituent, const MetricVector& alpha,
                   const MetricVector& beta, const StepInput& in) {
  int a_sum = in.apri + (constituent == 0 ? in.rs : 0);
  std::vector<int> level[2];
  for (int s = 0; s < 16; ++s) {
    for (int a = 0; a < 2; ++a) {
      int u = bit_of(params.labels[constituent][2 * s + a], 3);
      int next = (2 * s + a) % 16;
      level[u].push_back(relative(alpha[s], alpha[0]) +
                         ref_gamma(params, constituent, s, a, a_sum, in.r) +
                         relative(beta[next], beta[0]));
    }
  }
  StepOutput out;
  for (int u = 0; u < 2; ++u) {
    while (level[u].size() > 1) {
      std::vector<int> upper;
      for (size_t i = 0; i + 1 < level[u].size(); i += 2) {
        upper.push_back(ref_maxstar(level[u][i], level[u][i + 1], params, false));
      }
      level[u] = upper;
    }
    out.lambda[u] = level[u][0];
  }
  out.delta = out.lambda[0] - out.lambda[1];
  out.llr = out.delta >= 0 ? out.delta / 2 : -((-out.delta) / 2);
  out.hard = out.delta > 0 ? 0 : 1;
  auto clip = [&](int value) {
    return value > params.kappa ? params.kappa : value < -params.kappa ? -params.kappa : value;
  };
  auto three_quarters = [](int value) {
    int magnitude = (3 * (value < 0 ? -value : value) + 2) / 4;
    return value < 0 ? -magnitude : magnitude;
  };
  if (params.logmap) {
    out.extrinsic = clip(out.llr - in.apri);
  } else if (constituent == 0) {
    out.extrinsic = clip(in.rs + three_quarters(out.llr - in.apri - in.rs));
  } else {
    out.extrinsic = clip(three_quarters(out.llr - in.apri));
  }
  return out;
}

// CRC register by polynomial division: (init * x^N + M(x) * x^w) mod G(x)
uint32_t ref_crc_division(uint32_t poly, uint32_t init, int width,
                          const std::vector<uint8_t>& bits) {
  size_t n = bits.size();
  std::vector<uint8_t> dividend(n + width, 0);
  for (size_t i = 0; i < n; ++i) dividend[i] = bits[i];
  for (int i = 0; i < width; ++i) dividend[i] ^= bit_of(init, width - 1 - i);
  std::vector<uint8_t> divisor(width + 1);
  divisor[0] = 1;
  for (int i = 0; i < width; ++i) divisor[1 + i] = bit_of(poly, width - 1 - i);
  for (size_t i = 0; i < n; ++i) {
    if (!dividend[i]) continue;
    for (int j = 0; j <= width; ++j) dividend[i + j] ^= divisor[j];
  }
  uint32_t reg = 0;
  for (int i = 0; i < width; ++i) reg = (reg << 1) | dividend[n + i];
  return reg;
}

std::vector<int> noiseless_llr(const Profile& profile, const std::vector<uint8_t>& codeword,
                               int magnitude) {
  std::vector<uint8_t> sent = codeword;
  randomize_bits(profile, sent);
  std::vector<int> llr(sent.size());
  for (size_t i = 0; i < sent.size(); ++i) llr[i] = sent[i] ? -magnitude : magnitude;
  return llr;
}

std::vector<double> to_double(const std::vector<int>& llr, double scale) {
  std::vector<double> values(llr.size());
  for (size_t i = 0; i < llr.size(); ++i) values[i] = scale * llr[i];
  return values;
}

int count_errors(const std::vector<uint8_t>& a, const std::vector<uint8_t>& b) {
  if (a.size() != b.size()) return INT_MAX;
  int errors = 0;
  for (size_t i = 0; i < a.size(); ++i) errors += a[i] != b[i];
  return errors;
}

const char* build_name(bool logmap) { return logmap ? "large" : "small"; }

// Tests

void test_labels() {
  begin("labels and encoder");
  std::vector<Polys> sets;
  for (const char* file : {"profile_r13_n1784.txt", "profile_r13_n1000.txt"}) {
    Profile profile = load(file);
    sets.push_back(profile.poly[0]);
    sets.push_back(profile.poly[1]);
  }
  Rng rng(77);
  for (int i = 0; i < 30; ++i) {
    Polys polys;
    polys.g[0] = static_cast<uint8_t>(rng.below(32) | 1);
    for (int k = 1; k < 4; ++k) polys.g[k] = static_cast<uint8_t>(rng.below(32));
    sets.push_back(polys);
  }

  // Every branch against the shift register
  for (const Polys& polys : sets) {
    uint8_t labels[32];
    derive_labels(polys, labels);
    DirectEncoder encoder(polys);
    for (int s = 0; s < 16; ++s) {
      for (int u = 0; u < 2; ++u) {
        encoder.set_state(s);
        int out[4];
        encoder.step(u, out);
        int a = out[0];
        int expected = u << 3 | out[1] << 2 | out[2] << 1 | out[3];
        check(labels[2 * s + a] == expected, "label (%d,%d) of polys %02x: %x, expected %x", s,
              a, polys.g[0], labels[2 * s + a], expected);
        check(encoder.state() == ((2 * s + a) & 15), "next state of (%d,%d)", s, a);
      }
    }
  }

  // Whole blocks against the shift register, termination included
  Profile profile = load("profile_r13_n1000.txt");
  std::vector<uint16_t> pi = make_perm(profile);
  for (int trial = 0; trial < 3; ++trial) {
    std::vector<uint8_t> bits = random_block(profile, rng);
    EncodedBlock block = encode_block(profile, pi, bits);
    DirectEncoder first(profile.poly[0]);
    DirectEncoder second(profile.poly[1]);
    bool same = true;
    for (int k = 0; k < profile.n; ++k) {
      int out_a[4];
      int out_b[4];
      first.step(bits[k], out_a);
      second.step(bits[pi[k]], out_b);
      same &= block.regular[0][k] == bits[k];
      for (int j = 0; j < 3; ++j) {
        same &= block.regular[1 + j][k] == out_a[1 + j];
        same &= block.regular[4 + j][k] == out_b[1 + j];
      }
    }
    for (int t = 0; t < 4; ++t) {
      int u_a = first.feedback();
      int u_b = second.feedback();
      int out_a[4];
      int out_b[4];
      first.step(u_a, out_a);
      second.step(u_b, out_b);
      check(out_a[0] == 0 && out_b[0] == 0, "tail register input not 0");
      same &= block.tail[t][0] == u_a && block.tail[t][4] == u_b;
      for (int j = 0; j < 3; ++j) {
        same &= block.tail[t][1 + j] == out_a[1 + j];
        same &= block.tail[t][5 + j] == out_b[1 + j];
      }
    }
    check(same, "encoded block differs from the shift register");
    check(first.state() == 0 && second.state() == 0, "encoders not terminated in state 0");
    check(block.end_state[0] == 0 && block.end_state[1] == 0, "end state not 0");
    std::vector<uint8_t> codeword = puncture(profile, block);
    check(static_cast<int>(codeword.size()) == profile.cw_len(), "codeword length %zu != C %d",
          codeword.size(), profile.cw_len());
  }

  // Codeword lengths of the rate profiles
  struct Length {
    const char* file;
    int expected;
  };
  for (Length length : {Length{"profile_r12_n1784.txt", 2 * 1788},
                        Length{"profile_r13_n1784.txt", 3 * 1788},
                        Length{"profile_r14_n1784.txt", 4 * 1788},
                        Length{"profile_r16_n1784.txt", 6 * 1788}}) {
    Profile rate = load(length.file);
    check(rate.cw_len() == length.expected, "%s: C = %d, expected %d", length.file,
          rate.cw_len(), length.expected);
  }
  Profile r13 = load("profile_r13_n1784.txt");
  check(r13.frame_len() == 5460, "r13_n1784: B = %d, expected 5460", r13.frame_len());
  end("labels and encoder");
}

void test_derandomizer() {
  begin("derandomizer");

  // Published pseudo-randomizer output, x^8 + x^7 + x^5 + x^3 + 1 from all ones
  const uint8_t expected[8] = {0xff, 0x48, 0x0e, 0xc0, 0x9a, 0x0d, 0x70, 0xbc};
  std::vector<uint8_t> sequence = derand_sequence(8, 0xa9, 0xff, 600);
  for (int byte = 0; byte < 8; ++byte) {
    int value = 0;
    for (int b = 0; b < 8; ++b) value = value << 1 | sequence[8 * byte + b];
    check(value == expected[byte], "byte %d: %02x, expected %02x", byte, value, expected[byte]);
  }
  for (int i = 0; i + 255 < 600; ++i) {
    if (sequence[i] != sequence[i + 255]) {
      check(false, "sequence period is not 255 at %d", i);
      break;
    }
  }
  bool shorter = false;
  for (int period = 1; period < 255 && !shorter; ++period) {
    bool repeats = true;
    for (int i = 0; i + period < 600 && repeats; ++i) repeats = sequence[i] == sequence[i + period];
    shorter = repeats;
  }
  check(!shorter, "sequence repeats before 255");

  // Length 24 register, seed masked to L bits
  std::vector<uint8_t> long_seq = derand_sequence(24, 0x000087, 0xfffffff, 48);
  std::vector<uint8_t> masked = derand_sequence(24, 0x000087, 0xffffff, 48);
  check(long_seq == masked, "seed not masked to L bits");

  // Randomized codeword through the engine split returns the codeword
  Profile profile = load("profile_r13_n1000.txt");
  EngineParams params = engine_params(profile, true, make_perm(profile));
  Rng rng(5);
  std::vector<uint8_t> bits = random_block(profile, rng);
  std::vector<uint8_t> codeword = encode_codeword(profile, params.pi, bits);
  std::vector<int> llr = noiseless_llr(profile, codeword, 9);
  FrameInput input = split_frame(params, llr);
  int wrong = 0;
  for (size_t i = 0; i < codeword.size(); ++i) {
    wrong += (input.derandomized[i] < 0 ? 1 : 0) != codeword[i];
  }
  check(wrong == 0, "%d symbols wrong after derandomizing", wrong);
  int flipped = 0;
  for (size_t i = 0; i < codeword.size(); ++i) flipped += (llr[i] < 0) != codeword[i];
  check(flipped > static_cast<int>(codeword.size()) / 3, "randomizer flipped only %d", flipped);

  // Applying the sequence twice is the identity
  std::vector<uint8_t> twice = codeword;
  randomize_bits(profile, twice);
  randomize_bits(profile, twice);
  check(twice == codeword, "randomizing twice is not the identity");
  end("derandomizer");
}

void test_depuncturing() {
  begin("depuncturing and tail split");
  Rng rng(41);
  for (const char* file :
       {"profile_r12_n1784.txt", "profile_r13_n1784.txt", "profile_r14_n1784.txt",
        "profile_r16_n1784.txt", "profile_r13_n1000.txt"}) {
    Profile profile = load(file);
    std::vector<uint16_t> pi = make_perm(profile);
    EngineParams params = engine_params(profile, true, pi);
    std::vector<uint8_t> bits = random_block(profile, rng);
    EncodedBlock block = encode_block(profile, pi, bits);
    std::vector<int> llr = noiseless_llr(profile, puncture(profile, block), 7);
    FrameInput input = split_frame(params, llr);

    // Sign of every value against the encoder output, zero where punctured
    auto expect = [](bool sent, int bit) { return sent ? (bit ? -7 : 7) : 0; };
    int wrong = 0;
    for (int k = 0; k < profile.n; ++k) {
      int mask = profile.punct_mask[k % profile.punct_period];
      const StepInput& first = input.steps[0][k];
      const StepInput& second = input.steps[1][k];
      wrong += first.rs != expect(bit_of(mask, 0), block.regular[0][k]);
      wrong += second.rs != 0;
      for (int j = 0; j < 3; ++j) {
        wrong += first.r[j] != expect(bit_of(mask, 1 + j), block.regular[1 + j][k]);
        wrong += second.r[j] != expect(bit_of(mask, 4 + j), block.regular[4 + j][k]);
      }
      int tx = bit_of(mask, 0) << 3 | bit_of(mask, 1) << 2 | bit_of(mask, 2) << 1 | bit_of(mask, 3);
      wrong += first.tx != tx || second.tx != 0;
      wrong += first.addr != k || second.addr != pi[k];
    }
    for (int t = 0; t < 4; ++t) {
      for (int j = 0; j < 8; ++j) {
        wrong += input.tail[j / 4][t][j % 4] != expect(bit_of(profile.tail_mask, j), block.tail[t][j]);
      }
    }
    std::array<int, 32> fields = tail_fields(input);
    for (int c = 0; c < 2; ++c) {
      for (int t = 0; t < 4; ++t) {
        for (int v = 0; v < 4; ++v) wrong += fields[(4 * c + t) * 4 + v] != input.tail[c][t][v];
      }
    }
    check(wrong == 0, "%s: %d values wrong", file, wrong);
  }
  end("depuncturing and tail split");
}

void test_crc() {
  begin("CRC");
  std::vector<uint8_t> message = {'1', '2', '3', '4', '5', '6', '7', '8', '9'};
  std::vector<uint8_t> message_bits;
  for (uint8_t byte : message) {
    for (int b = 7; b >= 0; --b) message_bits.push_back(static_cast<uint8_t>(bit_of(byte, b)));
  }

  // Catalogue check values of three non-reflected CRCs
  struct Known {
    const char* name;
    uint32_t poly;
    uint32_t init;
    int width;
    uint32_t check_value;
  };
  for (Known known : {Known{"CRC-16/CCITT-FALSE", 0x1021, 0xffff, 16, 0x29b1},
                      Known{"CRC-16/XMODEM", 0x1021, 0x0000, 16, 0x31c3},
                      Known{"CRC-32/MPEG-2", 0x04c11db7, 0xffffffff, 32, 0x0376e6e7}}) {
    uint32_t bitwise = crc_bits(known.poly, known.init, known.width, message_bits,
                                message_bits.size());
    uint32_t table = crc_bytes_table(known.poly, known.init, known.width, message);
    uint32_t division = ref_crc_division(known.poly, known.init, known.width, message_bits);
    check(bitwise == known.check_value, "%s bitwise %08x", known.name, bitwise);
    check(table == known.check_value, "%s table %08x", known.name, table);
    check(division == known.check_value, "%s division %08x", known.name, division);
  }

  // Random messages, polynomials and initial values
  Rng rng(16);
  for (int trial = 0; trial < 200; ++trial) {
    int width = trial % 2 ? 32 : 16;
    uint32_t mask = width == 32 ? 0xffffffffu : 0xffffu;
    uint32_t poly = static_cast<uint32_t>(rng.next()) & mask;
    uint32_t init = static_cast<uint32_t>(rng.next()) & mask;
    std::vector<uint8_t> bytes(1 + rng.below(64));
    for (auto& byte : bytes) byte = static_cast<uint8_t>(rng.next());
    std::vector<uint8_t> bits;
    for (uint8_t byte : bytes) {
      for (int b = 7; b >= 0; --b) bits.push_back(static_cast<uint8_t>(bit_of(byte, b)));
    }
    uint32_t bitwise = crc_bits(poly, init, width, bits, bits.size());
    check(bitwise == crc_bytes_table(poly, init, width, bytes), "table differs, trial %d", trial);
    check(bitwise == ref_crc_division(poly, init, width, bits), "division differs, trial %d",
          trial);
  }

  // Appended CRC leaves the register at 0
  for (const char* file : {"profile_r13_n1000.txt", "profile_r13_n8920.txt"}) {
    Profile profile = load(file);
    EngineParams params = engine_params(profile, true, make_perm(profile));
    for (int trial = 0; trial < 5; ++trial) {
      std::vector<uint8_t> bits = random_block(profile, rng);
      check(crc_register(params, bits) == 0, "%s: appended CRC does not check", file);
      check(ref_crc_division(profile.crc_poly, profile.crc_init, profile.crc_width(), bits) == 0,
            "%s: division of the block is not 0", file);
      bits[rng.below(profile.n)] ^= 1;
      check(crc_register(params, bits) != 0, "%s: single error not detected", file);
    }
  }
  end("CRC");
}

void test_channel_and_registers() {
  begin("channel and ingress scaling");

  // Normal draws
  AwgnChannel channel(5);
  double sum = 0.0;
  double squares = 0.0;
  const int draws = 200000;
  for (int i = 0; i < draws; ++i) {
    double value = channel.gaussian();
    sum += value;
    squares += value * value;
  }
  double mean = sum / draws;
  double variance = squares / draws - mean * mean;
  check(mean > -0.01 && mean < 0.01, "gaussian mean %.4f", mean);
  check(variance > 0.98 && variance < 1.02, "gaussian variance %.4f", variance);
  double sigma = ebn0_to_sigma(0.0, 0.5);
  check(sigma > 0.9999 && sigma < 1.0001, "sigma at 0 dB, rate 1/2: %.5f", sigma);

  // Amplitude, saturation, slips and polarity
  check(to_symbol(1.0, 20, 127) == 20 && to_symbol(-9.0, 20, 127) == -127 &&
            to_symbol(0.024, 20, 127) == 0 && to_symbol(0.026, 20, 127) == 1,
        "symbol scaling");
  std::vector<int> stream(100);
  for (int i = 0; i < 100; ++i) stream[i] = i;
  Rng rng(3);
  for (int slip : {-3, -2, -1, 1, 2, 3}) {
    std::vector<int> slipped = stream;
    slip_symbols(slipped, 40, slip, rng, 20);
    bool same_tail = slipped.back() == 99 && slipped[39] == 39;
    check(static_cast<int>(slipped.size()) == 100 + slip && same_tail,
          "slip %d: length %zu", slip, slipped.size());
    if (slip < 0) check(slipped[40] == 40 - slip, "deleted symbols");
    if (slip > 0) check(slipped[40 + slip] == 40, "inserted symbols");
  }
  std::vector<int> flipped = stream;
  flip_polarity(flipped, 50);
  check(flipped[49] == 49 && flipped[50] == -50 && flipped[99] == -99, "polarity flip");

  // Marker statistics and gain for a hand-worked marker
  std::vector<uint8_t> marker = {0, 1, 1, 0};
  std::vector<int> symbols = {10, -10, -10, 10};
  MarkerStats stats = marker_stats(symbols, 0, marker);
  check(stats.correlation == 40 && stats.energy == 400, "noiseless marker statistics");
  check(marker_gain(stats, 4, 128) == 65535 && marker_snr(stats, 4) == 65535, "D = 0");
  symbols = {12, -8, -10, 10};
  stats = marker_stats(symbols, 0, marker);
  // c = 40, e = 408, D = 4 * 408 - 1600 = 32
  check(stats.correlation == 40 && stats.energy == 408, "noisy marker statistics");
  check(marker_gain(stats, 4, 8) == 8 * 40 * 4 * 256 / 32, "gain %d", marker_gain(stats, 4, 8));
  check(marker_gain(stats, 4, 128) == 65535, "gain not limited to 65535");
  check(marker_snr(stats, 4) == 256 * 1600 / 32, "SNR %d", marker_snr(stats, 4));
  flipped = {-12, 8, 10, -10};
  check(marker_gain(marker_stats(flipped, 0, marker), 4, 128) == marker_gain(stats, 4, 128),
        "gain independent of polarity");

  end("channel and ingress scaling");
}

void test_permutations() {
  begin("permutations");
  for (int n : {256, 1000, 1784, 8920}) {
    check(is_permutation(perm_random(n, 3), n), "random permutation of %d", n);
  }
  for (int n : {1784, 3568, 7136, 8920}) {
    std::vector<uint16_t> pi = perm_ccsds(n);
    check(is_permutation(pi, n), "algorithmic permutation of %d", n);
  }
  check(perm_ccsds(1000).empty(), "algorithmic permutation accepted N = 1000");

  // Check the stride table and its bank runs
  for (int n : {256, 1000, 2000, 8920}) {
    std::vector<uint16_t> pi = perm_stride(n);
    check(is_permutation(pi, n), "stride permutation of %d", n);
    const int m = n / 8;
    int longest = 0;
    for (int k = 0, run = 0; k < n; ++k) {
      run = k > 0 && pi[k] % 8 == pi[k - 1] % 8 ? run + 1 : 1;
      longest = std::max(longest, run);
    }
    check(longest == m, "stride permutation of %d: longest run in one bank %d, expected %d", n, longest, m);
  }
  check(perm_stride(1001).empty(), "stride permutation accepted N = 1001");
  end("permutations");
}

// Noiseless round trip through both builds and the floating-point decoder
void test_round_trip() {
  begin("noiseless round trip");
  Rng rng(2024);
  for (const char* file :
       {"profile_r12_n1784.txt", "profile_r13_n1784.txt", "profile_r14_n1784.txt",
        "profile_r16_n1784.txt", "profile_r13_n1000.txt", "profile_r13_n8920.txt"}) {
    Profile profile = load(file);
    std::vector<uint16_t> pi = make_perm(profile);
    check(is_permutation(pi, profile.n), "%s: permutation", file);
    std::vector<uint8_t> bits = random_block(profile, rng);
    std::vector<uint8_t> codeword = encode_codeword(profile, pi, bits);
    std::vector<int> llr = noiseless_llr(profile, codeword, 12);
    int iterations = profile.n > 4000 ? 2 : 4;

    for (bool logmap : {true, false}) {
      EngineParams params = engine_params(profile, logmap, pi);
      EngineOptions options;
      options.bound = iterations;
      EngineResult result = decode_frame(params, llr, options);
      int errors = count_errors(result.bits, bits);
      check(errors == 0, "%s %s: %d bit errors", file, build_name(logmap), errors);
      check(result.errors == 0, "%s %s: channel-error count %d", file, build_name(logmap),
            result.errors);
      if (profile.crc_en) {
        check(result.crc_result == kCrcPass, "%s %s: CRC result %d", file, build_name(logmap),
              result.crc_result);
      } else {
        check(result.crc_result == kCrcNone, "%s %s: CRC result %d with CRC off", file,
              build_name(logmap), result.crc_result);
      }
      if (profile.stop_mode == kStopFixed) {
        check(result.iterations == iterations && result.reason == kReasonLimit,
              "%s %s: %d iterations, reason %d", file, build_name(logmap), result.iterations,
              result.reason);
      } else {
        int expected_reason = profile.stop_mode == kStopCrc ? kReasonCrc : kReasonS2;
        check(result.iterations <= 2 && result.reason == expected_reason,
              "%s %s: %d iterations, reason %d", file, build_name(logmap), result.iterations,
              result.reason);
      }
      check(result.spread_violations == 0 && result.max_spread < 2048, "%s %s: spread %d", file,
            build_name(logmap), result.max_spread);
      std::printf("  %-22s %s: %d bit errors, %d iterations, reason %d, CRC %d, spread %d\n",
                  file, build_name(logmap), errors, result.iterations, result.reason,
                  result.crc_result, result.max_spread);
    }

    EngineParams params = engine_params(profile, true, pi);
    FloatOptions float_options;
    float_options.iterations = iterations;
    FloatResult reference = float_decode(params, to_double(llr, 0.25), float_options);
    int errors = count_errors(reference.bits, bits);
    check(errors == 0, "%s float: %d bit errors", file, errors);
    if (profile.crc_en) check(reference.crc_pass, "%s float: CRC fails", file);
    std::printf("  %-22s float: %d bit errors\n", file, errors);
  }
  end("noiseless round trip");
}

// Trace of every half against the independent recursions
void verify_trace(const EngineParams& params, const EngineResult& result,
                  const FrameInput& input, const char* label) {
  int n = params.n;
  int v = params.acq_len;
  std::vector<int> ram(n, 0);
  const HalfTrace* previous[2] = {nullptr, nullptr};

  for (const HalfTrace& half : result.trace) {
    int c = half.constituent;
    check(c == (half.h % 2 == 0 ? 1 : 0), "%s: half %d constituent", label, half.h);
    check(static_cast<int>(half.steps.size()) == n, "%s: half %d has %zu steps", label, half.h,
          half.steps.size());
    check(half.first == (previous[c] == nullptr) && half.iteration == half.h / 2 + 1,
          "%s: half %d first flag or iteration", label, half.h);

    // Inputs and a-priori values
    for (int k = 0; k < n; ++k) {
      const StepInput& in = half.steps[k].in;
      const StepInput& source = input.steps[c][k];
      int expected_apri = half.h == 0 ? 0 : ram[source.addr];
      bool same = in.apri == expected_apri && in.rs == source.rs && in.r[0] == source.r[0] &&
                  in.r[1] == source.r[1] && in.r[2] == source.r[2] && in.tx == source.tx &&
                  in.addr == (c == 0 ? k : params.pi[k]) && half.steps[k].k == k;
      if (!same) {
        check(false, "%s: half %d step %d inputs", label, half.h, k);
        break;
      }
    }

    // Forward recursion
    MetricVector alpha;
    for (int s = 0; s < 16; ++s) alpha[s] = static_cast<uint16_t>(s == 0 ? 0 : 4096 - 384);
    for (int k = 0; k < n; ++k) {
      if (half.steps[k].alpha != alpha) {
        check(false, "%s: half %d alpha_%d", label, half.h, k);
        break;
      }
      const StepInput& in = half.steps[k].in;
      int a_sum = in.apri + (c == 0 ? in.rs : 0);
      MetricVector next;
      for (int j = 0; j < 8; ++j) {
        for (int a = 0; a < 2; ++a) {
          int x0 = alpha[j] + ref_gamma(params, c, j, a, a_sum, in.r);
          int x1 = alpha[j + 8] + ref_gamma(params, c, j + 8, a, a_sum, in.r);
          next[2 * j + a] = static_cast<uint16_t>(ref_maxstar(x0, x1, params, true));
        }
      }
      alpha = next;
    }

    // Windows, start vectors and seeds
    int windows = (n + 63) / 64;
    check(static_cast<int>(half.windows.size()) == windows, "%s: half %d window count", label,
          half.h);
    int window_errors = 0;
    for (int w = 0; w < windows && w < static_cast<int>(half.windows.size()); ++w) {
      const WindowTrace& window = half.windows[w];
      int first_k = 64 * w;
      int last_k = std::min(64 * w + 63, n - 1);
      int start = std::min(64 * (w + 1) + v, n);
      window_errors += window.start_pos != start;

      MetricVector expected_start;
      if (start == n) {
        expected_start = result.beta_n[c];
      } else if (previous[c] == nullptr) {
        expected_start.fill(0);
      } else {
        bool found = false;
        for (const WindowTrace& writer : previous[c]->windows) {
          if (writer.seed_stored && writer.seed_window == w) {
            found = true;
            window_errors += writer.seed_pos != start;
            for (int s = 0; s < 16; ++s) {
              expected_start[s] = static_cast<uint16_t>((4096 - 16 * writer.seed[s]) % 4096);
            }
          }
        }
        if (!found) {
          check(false, "%s: half %d window %d has no seed from the previous half", label,
                half.h, w);
          continue;
        }
      }
      window_errors += window.start != expected_start;

      // Backward from the start vector
      MetricVector beta = window.start;
      int seed_pos = first_k + v % 64;
      int seed_window = w - 1 - v / 64;
      bool seed_expected = seed_window >= 0 && (v % 64 == 0 || seed_pos <= last_k);
      window_errors += window.seed_stored != seed_expected;
      for (int position = start - 1; position >= first_k; --position) {
        if (position <= last_k && half.steps[position].beta != beta) {
          ++window_errors;
          break;
        }
        beta = ref_beta_step(params, c, half.steps[position].in, beta);
        if (seed_expected && position == seed_pos) {
          window_errors += window.seed_pos != seed_pos || window.seed_window != seed_window ||
                           window.seed != ref_seed(beta);
        }
      }
    }
    check(window_errors == 0, "%s: half %d has %d window errors", label, half.h, window_errors);

    // Lambda, decisions and extrinsic
    int step_errors = 0;
    int min_abs = INT_MAX;
    for (int k = 0; k < n; ++k) {
      const StepTrace& step = half.steps[k];
      StepOutput expected = ref_llr(params, c, step.alpha, step.beta, step.in);
      step_errors += expected.lambda[0] != step.out.lambda[0] ||
                     expected.lambda[1] != step.out.lambda[1] ||
                     expected.llr != step.out.llr || expected.hard != step.out.hard ||
                     expected.extrinsic != step.out.extrinsic;
      min_abs = std::min(min_abs, std::abs(expected.llr));
    }
    check(step_errors == 0, "%s: half %d has %d step output errors", label, half.h, step_errors);
    check(half.min_abs_llr == min_abs, "%s: half %d minL %d, expected %d", label, half.h,
          half.min_abs_llr, min_abs);
    if (c == 1) check(half.s2_met == (min_abs >= params.theta), "%s: half %d S2", label, half.h);

    // CRC and channel errors of constituent-1 halves
    if (c == 0) {
      std::vector<uint8_t> hard(n);
      for (int k = 0; k < n; ++k) hard[k] = static_cast<uint8_t>(half.steps[k].out.hard);
      uint32_t reg = ref_crc_division(params.crc_poly, params.crc_init, params.crc_wide ? 32 : 16,
                                      hard);
      check(half.crc_reg == reg, "%s: half %d CRC register %x, expected %x", label, half.h,
            half.crc_reg, reg);
    }

    for (int k = 0; k < n; ++k) ram[half.steps[k].in.addr] = half.steps[k].out.extrinsic;
    previous[c] = &half;
  }
}

// Channel errors by the encoder: constituent-1 outputs of the regular part
int expected_channel_errors(const Profile& profile, const std::vector<uint16_t>& pi,
                            const std::vector<uint8_t>& bits,
                            const std::vector<int>& derandomized) {
  std::vector<uint8_t> reencoded = encode_codeword(profile, pi, bits);
  int position = 0;
  int errors = 0;
  for (int k = 0; k < profile.n; ++k) {
    uint8_t mask = profile.punct_mask[k % profile.punct_period];
    for (int j = 0; j < 7; ++j) {
      if (!bit_of(mask, j)) continue;
      int received = derandomized[position] < 0;
      if (j < 4 && received != reencoded[position]) ++errors;
      ++position;
    }
  }
  return errors;
}

void test_channel_errors() {
  begin("channel-error count on every puncture pattern");
  for (const char* file : {"profile_r12_n1784.txt", "profile_r13_n1784.txt",
                           "profile_r14_n1784.txt", "profile_r16_n1784.txt"}) {
    Profile profile = load(file);
    std::vector<uint16_t> pi = make_perm(profile);
    Rng rng(7);
    std::vector<uint8_t> bits = random_block(profile, rng);
    AwgnChannel channel(8);
    ReceivedFrame frame = receive_frame(profile, encode_codeword(profile, pi, bits), channel,
                                        ebn0_to_sigma(0.0, profile.rate()), 20, 127);
    for (bool logmap : {true, false}) {
      EngineParams params = engine_params(profile, logmap, pi);
      EngineOptions options;
      options.bound = 1;
      EngineResult result = decode_frame(params, frame.llr, options);
      FrameInput input = split_frame(params, frame.llr);
      int expected = expected_channel_errors(profile, pi, result.bits, input.derandomized);
      check(result.errors == expected, "%s %s: %d channel errors, expected %d", file,
            build_name(logmap), result.errors, expected);
      int from_steps = channel_errors_from_steps(params, result.bits, input.steps[0]);
      check(from_steps == expected, "%s %s: %d channel errors from the step stream", file,
            build_name(logmap), from_steps);
      std::printf("  %-22s %s: %d channel errors\n", file, build_name(logmap), result.errors);
    }
  }
  end("channel-error count on every puncture pattern");
}

void test_windows() {
  begin("windowed schedule, seeds and lambda against independent recursions");
  Profile base = load("profile_r13_n1000.txt");
  std::vector<uint16_t> pi = make_perm(base);
  Rng rng(64);
  for (int v : {0, 64, 80, 128, 17, 127}) {
    for (bool logmap : {true, false}) {
      Profile profile = base;
      profile.acq_len = v;
      profile.stop_mode = kStopFixed;
      EngineParams params = engine_params(profile, logmap, pi);
      std::vector<uint8_t> bits = random_block(profile, rng);
      std::vector<uint8_t> codeword = encode_codeword(profile, pi, bits);
      AwgnChannel channel(1000 + v);
      ReceivedFrame frame =
          receive_frame(profile, codeword, channel, ebn0_to_sigma(0.6, profile.rate()), 20, 127);
      EngineOptions options;
      options.bound = 3;
      options.trace = true;
      EngineResult result = decode_frame(params, frame.llr, options);
      FrameInput input = split_frame(params, frame.llr);
      char label[64];
      std::snprintf(label, sizeof label, "V=%d %s", v, build_name(logmap));
      check(static_cast<int>(result.trace.size()) == 6, "%s: %zu halves traced", label,
            result.trace.size());
      verify_trace(params, result, input, label);

      // Termination against the encoder run from every state
      for (int c = 0; c < 2; ++c) {
        for (int s = 0; s < 16; ++s) {
          int state = s;
          int sum = 0;
          for (int t = 0; t < 4; ++t) {
            int u = rsc_tail_input(profile.poly[c], state);
            RscOutput out = rsc_step(profile.poly[c], state, u);
            check(out.a == 0, "tail step with a = 1");
            sum += (u ? -1 : 1) * input.tail[c][t][0];
            for (int j = 0; j < 3; ++j) sum += (out.p[j] ? -1 : 1) * input.tail[c][t][1 + j];
            state = out.next;
          }
          check(result.beta_n[c][s] == ((sum % 4096) + 4096) % 4096, "%s: beta_N(%d) of %d",
                label, s, c);
        }
      }

      int expected_errors = expected_channel_errors(profile, pi, result.bits, input.derandomized);
      check(result.errors == expected_errors, "%s: channel errors %d, expected %d", label,
            result.errors, expected_errors);
      std::printf("  %-12s %d bit errors after 3 iterations, %d channel errors, spread %d\n",
                  label, count_errors(result.bits, bits), result.errors, result.max_spread);
    }
  }
  end("windowed schedule, seeds and lambda against independent recursions");
}

void test_saturated() {
  begin("saturated inputs, kappa 63");
  Profile base = load("profile_r13_n1000.txt");
  std::vector<uint16_t> pi = make_perm(base);
  Rng rng(63);
  int worst = 0;
  for (bool logmap : {true, false}) {
    for (int table = 0; table < 2; ++table) {
      for (int v : {0, 128}) {
        Profile profile = base;
        profile.kappa = 63;
        profile.acq_len = v;
        profile.stop_mode = kStopFixed;
        if (table == 1) std::fill(profile.corr, profile.corr + 8, 15);
        EngineParams params = engine_params(profile, logmap, pi);
        EngineOptions options;
        options.bound = 6;
        options.check_spread = false;

        // Codeword at full scale, then random signs at full scale
        std::vector<uint8_t> bits = random_block(profile, rng);
        std::vector<int> llr = noiseless_llr(profile, encode_codeword(profile, pi, bits), 31);
        EngineResult result = decode_frame(params, llr, options);
        check(result.spread_violations == 0, "codeword: %ld spread violations",
              result.spread_violations);
        check(count_errors(result.bits, bits) == 0, "saturated codeword decoded wrongly");
        worst = std::max(worst, result.max_spread);
        for (int& value : llr) value = rng.bit() ? 31 : -31;
        result = decode_frame(params, llr, options);
        check(result.spread_violations == 0, "random signs: %ld spread violations",
              result.spread_violations);
        worst = std::max(worst, result.max_spread);
      }

      // Random step streams over the whole input range
      Profile profile = base;
      profile.kappa = 63;
      if (table == 1) std::fill(profile.corr, profile.corr + 8, 15);
      EngineParams params = engine_params(profile, logmap, pi);
      MetricVector beta_n;
      int tail[4][4];
      for (auto& row : tail) {
        for (int& value : row) value = rng.bit() ? 31 : -31;
      }
      for (int c = 0; c < 2; ++c) {
        beta_n = termination(params, c, tail);
        SeedStore seeds;
        for (int half = 0; half < 4; ++half) {
          std::vector<StepInput> steps(profile.n);
          for (int k = 0; k < profile.n; ++k) {
            int extreme = rng.below(4) != 0;
            auto pick = [&](int limit) {
              return extreme ? (rng.bit() ? limit : -limit)
                             : static_cast<int>(rng.below(2 * limit + 1)) - limit;
            };
            steps[k].apri = pick(63);
            steps[k].rs = c == 0 ? pick(31) : 0;
            for (int& value : steps[k].r) value = pick(31);
            steps[k].addr = static_cast<uint16_t>(k);
          }
          SeedStore stored;
          HalfSums sums =
              run_half(params, c, half == 0, steps, beta_n, seeds, stored, nullptr, false);
          seeds = stored;
          check(sums.spread_violations == 0, "random stream: %ld spread violations",
                sums.spread_violations);
          worst = std::max(worst, sums.max_spread);
        }
      }
    }
  }
  check(worst < 2048, "largest spread %d", worst);
  std::printf("  largest state-metric spread seen: %d (limit 2047)\n", worst);
  end("saturated inputs, kappa 63");
}

void test_stopping() {
  begin("stopping rules and precedence");
  Profile base = load("profile_r13_n1000.txt");
  std::vector<uint16_t> pi = make_perm(base);
  Rng rng(99);
  std::vector<uint8_t> bits = random_block(base, rng);
  std::vector<int> clean = noiseless_llr(base, encode_codeword(base, pi, bits), 20);

  // Same block with a wrong CRC field, still a valid codeword
  std::vector<uint8_t> bad_bits = bits;
  bad_bits[base.n - 1] ^= 1;
  std::vector<int> bad = noiseless_llr(base, encode_codeword(base, pi, bad_bits), 20);

  // minL of the first two constituent-2 halves, checked by the trace test
  int first_min[2];
  int second_min[2];
  for (bool logmap : {true, false}) {
    Profile profile = base;
    profile.stop_mode = kStopFixed;
    EngineParams params = engine_params(profile, logmap, pi);
    EngineOptions options;
    options.bound = 2;
    options.trace = true;
    EngineResult result = decode_frame(params, clean, options);
    verify_trace(params, result, split_frame(params, clean), build_name(logmap));
    first_min[logmap] = result.trace[0].min_abs_llr;
    second_min[logmap] = result.trace[2].min_abs_llr;
    std::printf("  %s: minL %d in half 0, %d in half 2\n", build_name(logmap),
                first_min[logmap], second_min[logmap]);
    check(second_min[logmap] > first_min[logmap], "%s: minL does not grow",
          build_name(logmap));
  }
  const int kThetaFirst = -1;
  const int kThetaSecond = -2;

  struct Case {
    const char* name;
    int mode;
    int theta;
    int bound;
    int budget_from;
    bool bad_crc;
    bool crc_en;
    int iterations;
    int reason;
    int crc_result;
  };
  const Case cases[] = {
      {"fixed runs its bound", kStopFixed, 0, 3, 0, false, true, 3, kReasonLimit, kCrcPass},
      {"S2 at the first evaluation", kStopS2, kThetaFirst, 8, 0, false, true, 1, kReasonS2,
       kCrcPass},
      {"S2 at the second evaluation", kStopS2, kThetaSecond, 8, 0, false, true, 2, kReasonS2,
       kCrcPass},
      {"S2 before limit", kStopS2, kThetaFirst, 1, 0, false, true, 1, kReasonS2, kCrcPass},
      {"S2 before budget", kStopS2, kThetaSecond, 8, 2, false, true, 2, kReasonS2, kCrcPass},
      {"S2 never met", kStopS2, 4095, 2, 0, false, true, 2, kReasonLimit, kCrcPass},
      {"CRC at once", kStopCrc, 0, 8, 0, false, true, 1, kReasonCrc, kCrcPass},
      {"CRC before limit", kStopCrc, 0, 1, 0, false, true, 1, kReasonCrc, kCrcPass},
      {"CRC failing runs to limit", kStopCrc, 0, 3, 0, true, true, 3, kReasonLimit, kCrcFail},
      {"CRC failing, budget", kStopCrc, 0, 8, 2, true, true, 2, kReasonBudget, kCrcFail},
      {"budget before limit", kStopCrc, 0, 2, 2, true, true, 2, kReasonBudget, kCrcFail},
      {"budget in fixed mode", kStopFixed, 0, 8, 4, false, true, 4, kReasonBudget, kCrcPass},
      {"combined at once", kStopCombined, kThetaFirst, 8, 0, false, true, 1, kReasonCombined,
       kCrcPass},
      {"combined after S2", kStopCombined, kThetaSecond, 8, 0, false, true, 2, kReasonCombined,
       kCrcPass},
      {"combined before limit", kStopCombined, kThetaFirst, 1, 0, false, true, 1,
       kReasonCombined, kCrcPass},
      {"combined without S2", kStopCombined, 4095, 3, 0, false, true, 3, kReasonLimit, kCrcPass},
      {"combined failing CRC", kStopCombined, kThetaFirst, 2, 0, true, true, 2, kReasonLimit,
       kCrcFail},
      {"CRC mode with CRC off", kStopCrc, 0, 2, 0, false, false, 2, kReasonLimit, kCrcNone},
  };
  for (const Case& test : cases) {
    Profile profile = base;
    profile.stop_mode = test.mode;
    profile.crc_en = test.crc_en;
    for (bool logmap : {true, false}) {
      profile.theta = test.theta == kThetaFirst    ? first_min[logmap]
                      : test.theta == kThetaSecond ? first_min[logmap] + 1
                                                   : test.theta;
      EngineParams params = engine_params(profile, logmap, pi);
      EngineOptions options;
      options.bound = test.bound;
      options.budget_from = test.budget_from;
      options.trace = true;
      EngineResult result = decode_frame(params, test.bad_crc ? bad : clean, options);
      check(result.iterations == test.iterations && result.reason == test.reason &&
                result.crc_result == test.crc_result && result.halves == 2 * test.iterations,
            "%s %s: iterations %d reason %d CRC %d halves %d, expected %d %d %d", test.name,
            build_name(logmap), result.iterations, result.reason, result.crc_result,
            result.halves, test.iterations, test.reason, test.crc_result);
      check(count_errors(result.bits, test.bad_crc ? bad_bits : bits) == 0, "%s: decisions",
            test.name);
    }
  }

  // Budget hook asked once per constituent-2 half, with its iteration
  Profile profile = base;
  profile.stop_mode = kStopFixed;
  EngineParams params = engine_params(profile, true, pi);
  EngineOptions options;
  options.bound = 5;
  std::vector<int> asked;
  options.budget_pending = [&](int iteration) {
    asked.push_back(iteration);
    return iteration == 3;
  };
  EngineResult result = decode_frame(params, clean, options);
  check(asked == std::vector<int>({1, 2, 3}), "budget hook asked %zu times", asked.size());
  check(result.iterations == 3 && result.reason == kReasonBudget, "hook stop: %d %d",
        result.iterations, result.reason);

  // Budget table helper
  profile.iter_max = 10;
  profile.budget[0] = {6, 1000};
  profile.budget[1] = {3, 5000};
  profile.budget[2] = {0, 0};
  check(budget_cap(profile, 999) == 10 && !budget_pending(profile, 999, 10, 10),
        "cap below every threshold");
  check(budget_cap(profile, 1000) == 6 && frame_bound(profile, 1000) == 6, "cap at threshold");
  check(budget_cap(profile, 7000) == 3 && budget_pending(profile, 7000, 3, 10) &&
            !budget_pending(profile, 7000, 2, 10),
        "smallest cap applies");
  check(!budget_pending(profile, 7000, 3, 3) && !budget_pending(profile, 1000, 6, 6),
        "cap equal to the bound is the limit");
  profile.iter_max = 4;
  check(budget_cap(profile, 1000) == 6 && frame_bound(profile, 1000) == 4 &&
            !budget_pending(profile, 1000, 4, 4),
        "cap above the iteration maximum");
  end("stopping rules and precedence");
}

void test_high_snr() {
  begin("fixed-point against floating-point at high SNR");
  Profile profile = load("profile_r13_n1784.txt");
  std::vector<uint16_t> pi = make_perm(profile);
  double ebn0 = 2.0;
  int frames = 30;
  double sigma = ebn0_to_sigma(ebn0, profile.rate());
  int frame_errors[3] = {0, 0, 0};
  long bit_errors[3] = {0, 0, 0};
  Rng rng(1784);
  AwgnChannel channel(31);
  for (int frame_index = 0; frame_index < frames; ++frame_index) {
    std::vector<uint8_t> bits = random_block(profile, rng);
    std::vector<uint8_t> codeword = encode_codeword(profile, pi, bits);
    ReceivedFrame frame = receive_frame(profile, codeword, channel, sigma, 20, 127);
    for (int model = 0; model < 2; ++model) {
      EngineParams params = engine_params(profile, model == 0, pi);
      EngineOptions options;
      options.bound = 6;
      EngineResult result = decode_frame(params, frame.llr, options);
      int errors = count_errors(result.bits, bits);
      bit_errors[model] += errors;
      frame_errors[model] += errors != 0;
    }
    EngineParams params = engine_params(profile, true, pi);
    FloatOptions float_options;
    float_options.iterations = 6;
    FloatResult reference = float_decode(params, frame.exact_llr, float_options);
    int errors = count_errors(reference.bits, bits);
    bit_errors[2] += errors;
    frame_errors[2] += errors != 0;
  }
  const char* names[3] = {"large", "small", "float"};
  for (int model = 0; model < 3; ++model) {
    std::printf("  Eb/N0 %.1f dB, %d frames, 6 iterations, %s: %d frame errors, %ld bit errors\n",
                ebn0, frames, names[model], frame_errors[model], bit_errors[model]);
    check(frame_errors[model] == 0, "%s: %d frame errors", names[model], frame_errors[model]);
  }
  end("fixed-point against floating-point at high SNR");
}

void test_units() {
  begin("arithmetic building blocks");
  EngineParams params;
  params.logmap = true;

  // max* over every 12-bit pair class
  int mismatches = 0;
  for (int x0 = 0; x0 < 4096; x0 += 7) {
    for (int x1 = 0; x1 < 4096; x1 += 5) {
      mismatches += maxstar12(x0, x1, params) != ref_maxstar(x0, x1, params, true);
    }
  }
  check(mismatches == 0, "maxstar12 differs in %d cases", mismatches);
  check(maxstar12(100, 100, params) == 105, "equal inputs take corr[0]");
  check(maxstar12(100, 101, params) == 106, "d = -1 takes corr[0] on x1");
  check(maxstar12(131, 100, params) == 131, "d = 31 takes corr[7]");
  check(maxstar12(132, 100, params) == 132, "d = 32 takes no correction");
  check(maxstar12(4090, 10, params) == 10 + 1, "wrap: 4090 is below 10 (d = -16, corr[3])");
  params.logmap = false;
  check(maxstar12(100, 100, params) == 100, "max-log has no correction");

  // Seeds
  MetricVector beta;
  for (int s = 0; s < 16; ++s) beta[s] = static_cast<uint16_t>((4000 + 37 * s) % 4096);
  SeedVector seed = seed_from_metrics(beta);
  check(seed == ref_seed(beta), "seed differs from the reference");
  check(seed[15] == 0 && seed[0] == 15, "seed extremes");
  MetricVector restored = metrics_from_seed(seed);
  check(restored[15] == 0 && restored[0] == 4096 - 240, "seed restore");

  // Three quarters, rounded half away from zero
  const int inputs[] = {0, 1, 2, 3, 4, 5, 6, -1, -2, -3, -6, 63, -63};
  const int outputs[] = {0, 1, 2, 2, 3, 4, 5, -1, -2, -2, -5, 47, -47};
  for (size_t i = 0; i < sizeof inputs / sizeof inputs[0]; ++i) {
    check(scale_three_quarters(inputs[i]) == outputs[i], "t(%d) = %d, expected %d", inputs[i],
          scale_three_quarters(inputs[i]), outputs[i]);
  }

  // Quantizer symmetry and saturation
  for (int y = -128; y < 128; ++y) {
    check(quantize(y, 4096) == std::max(-31, std::min(31, y)), "quantize(%d, 4096)", y);
    if (y > -128) check(quantize(-y, 1234) == -quantize(y, 1234), "quantize symmetry %d", y);
  }
  check(quantize(1, 2048) == 1 && quantize(1, 2047) == 0, "quantizer rounding");

  // Decision words
  std::vector<uint8_t> decisions(40, 0);
  decisions[0] = 1;
  decisions[31] = 1;
  decisions[33] = 1;
  std::vector<uint32_t> words = pack_decisions(decisions);
  check(words.size() == 2 && words[0] == 0x80000001u && words[1] == 0x40000000u,
        "decision packing");

  // Output order
  std::vector<int> order = output_order(130);
  check(order.size() == 130 && order[0] == 63 && order[63] == 0 && order[64] == 127 &&
            order[128] == 129 && order[129] == 128,
        "output order");
  end("arithmetic building blocks");
}


// Code slot registers

const Quiesced kAllQuiesced(true, true, true);
const Quiesced kSlot0Live(false, false, true);
const Quiesced kBothLive(false, false, false);

uint32_t slot_offset(int slot) { return slot == 0 ? 0 : reg::kSlotStride; }

void write_slot(RegisterModel& registers, const Profile& profile, int slot, int base, bool enable) {
  for (const auto& entry : profile_registers(profile, slot)) registers.write(entry.first, entry.second, 0xf, kAllQuiesced);
  uint32_t prof_slot = static_cast<uint32_t>(base) | (enable ? reg::kProfSlotEnable : 0);
  registers.write(reg::kProfSlot + slot_offset(slot), prof_slot, 0xf, kAllQuiesced);
}

void write_field(RegisterModel& registers, uint32_t address, uint32_t value) {
  registers.write(address, value, 0xf, kAllQuiesced);
}

void load_slot_table(RegisterModel& registers, int slot, int entries, const Quiesced& quiesced, int first = 0) {
  registers.write(reg::kPiAddr, static_cast<uint32_t>(first) | (slot == 0 ? 0 : reg::kPiAddrSlot), 0xf, quiesced);
  for (int k = first; k < entries; ++k) registers.write(reg::kPiData, static_cast<uint32_t>(k), 0xf, quiesced);
  registers.write(reg::kPiCommit, 0, 0xf, quiesced);
}

// Apply under CTRL.QUIESCE when the block is quiesced, else under the slot requests
AccessResult apply_slot(RegisterModel& registers, int slot, const Quiesced& quiesced) {
  uint32_t quiesce = quiesced.all ? reg::kCtrlQuiesce : 0;
  uint32_t requests = 0;
  for (int s = 0; s < kSlots; ++s)
    if (quiesced.slot[s]) requests |= 1u << (reg::kSlotCtrlQuiesceShift + s);
  registers.write(reg::kSlotCtrl, requests, 0xf, quiesced);
  registers.write(reg::kCtrl, quiesce, 0xf, quiesced);
  uint32_t ctrl = quiesce | reg::kCtrlApply | (slot == 0 ? 0 : reg::kCtrlApplySlot);
  return registers.write(reg::kCtrl, ctrl, 0xf, quiesced);
}

int status_apply_error(const RegisterModel& registers) {
  return static_cast<int>((registers.read(reg::kStatus, kAllQuiesced).data >> reg::kStatusApplyErrShift) & 0xf);
}

Profile slot_code(int n) {
  Profile profile = load("profile_r13_n1784.txt");
  profile.n = n;
  return profile;
}

void test_slot_apply_errors() {
  begin("two slots: apply errors in order");
  RegisterModel registers(build_config("large"));
  Profile code = slot_code(1784);

  // Check 1, then check 2 before any table
  write_slot(registers, code, 0, 0, true);
  AccessResult result = apply_slot(registers, 0, Quiesced(false, false, true));
  check(result.apply_error == 1 && result.resp == reg::kRespSlverr && !registers.profile_valid(0),
        "slot 0 not quiesced: error %d", result.apply_error);
  result = apply_slot(registers, 0, kAllQuiesced);
  check(result.apply_error == 2 && status_apply_error(registers) == 2, "no table: error %d", result.apply_error);
  load_slot_table(registers, 0, 1784, kAllQuiesced);
  check(registers.table_loaded(0) && !registers.table_loaded(1), "commit naming slot 0 sets TABLE_LOADED0 alone");

  // Give each fault alone its own code, restoring the shadow after each
  struct Fault {
    uint32_t address;
    uint32_t value;
    int error;
  };
  const Fault faults[] = {
      {reg::kProfN, 100, 3},
      {reg::kProfPolyA, 0x1f151b18, 4},
      {reg::kProfPunct, 0, 5},
      {reg::kProfMarkerLen, 8, 6},
      {reg::kProfDec, 0x08005000, 7},
      {reg::kProfCorr0, 0x01020310, 8},
      {reg::kProfSync, 0x00000305, 9},
      {reg::kProfDerandCfg, 0x00000001, 10},
      {reg::kProfCrcPoly, 0x00011021, 11},
      {reg::kProfGain, 0x00080080, 12},
      {reg::kProfSlot, reg::kProfSlotEnable | 1000, 13},
  };
  for (const Fault& fault : faults) {
    uint32_t kept = registers.shadow(fault.address);
    write_field(registers, fault.address, fault.value);
    result = apply_slot(registers, 0, kAllQuiesced);
    check(result.apply_error == fault.error && status_apply_error(registers) == fault.error &&
              result.resp == reg::kRespSlverr && !result.applied,
          "fault at 0x%03x: error %d, expected %d", fault.address, result.apply_error, fault.error);
    write_field(registers, fault.address, kept);
  }

  // The first failing check wins
  write_field(registers, reg::kProfN, 100);
  write_field(registers, reg::kProfMarkerLen, 8);
  result = apply_slot(registers, 0, kAllQuiesced);
  check(result.apply_error == 3, "N and marker both bad: error %d, expected 3", result.apply_error);
  write_field(registers, reg::kProfN, 1784);
  write_field(registers, reg::kProfMarkerLen, 96);

  // The table stays loaded across N and BASE changes made before the apply
  check(registers.table_loaded(0), "TABLE_LOADED0 kept while the profile is written after the load");
  result = apply_slot(registers, 0, kAllQuiesced);
  check(result.applied && result.apply_error == 0 && result.resp == reg::kRespOkay && result.apply_shared,
        "valid profile refused with error %d", result.apply_error);
  check(registers.profile_valid(0) && registers.ready(0) && !registers.profile_valid(1),
        "VALID0 and READY0 after the apply");

  // After the apply a change of N clears the flag
  write_field(registers, reg::kProfN, 1785);
  check(!registers.table_loaded(0), "N changed after the apply keeps TABLE_LOADED0");
  write_field(registers, reg::kProfN, 1784);

  // Check 2 passes without slot 1's flag for exactly the active region of the ready slot 0
  write_slot(registers, code, 1, 0, true);
  check(!registers.table_loaded(1), "slot 1 written after the commit has TABLE_LOADED1");
  result = apply_slot(registers, 1, kAllQuiesced);
  check(result.applied && result.apply_error == 0 && registers.ready(1) && !registers.table_loaded(1),
        "slot 1 joining the active region of the ready slot 0: error %d", result.apply_error);
  end("two slots: apply errors in order");
}

void test_slot_shared_apply() {
  begin("two slots: shared and one-slot apply");
  RegisterModel registers(build_config("large"));
  Profile code = slot_code(1784);
  write_slot(registers, code, 0, 0, true);
  write_slot(registers, code, 1, 0, true);

  // Both shadow regions are (0, 1784), so one commit loads both flags
  load_slot_table(registers, 0, 1784, kAllQuiesced);
  check(registers.table_loaded(0) && registers.table_loaded(1), "shared region: one commit sets both flags");
  AccessResult result = apply_slot(registers, 0, kAllQuiesced);
  check(result.applied && result.apply_shared, "slot 0 with both quiesced: applied %d shared %d", result.applied,
        result.apply_shared);

  // Shared faults are not judged while slot 0 runs, and the shared registers stay
  write_field(registers, reg::kProfMarkerLen, 8);
  write_field(registers, reg::kProfSync, 0x00000305);
  result = apply_slot(registers, 1, kSlot0Live);
  check(result.applied && !result.apply_shared && result.apply_error == 0,
        "slot 1 alone with bad shared shadows: error %d shared %d", result.apply_error, result.apply_shared);
  check(registers.active_profile(1).at(reg::kProfMarkerLen) == 96 &&
            registers.active_profile(0).at(reg::kProfSync) == 0x00000301,
        "one-slot apply took the shared registers");
  check(registers.profile_valid(1) && registers.ready(1) && registers.ready(0), "VALID1 and READY1, READY0 kept");

  // With both quiesced the same apply judges the shared registers
  result = apply_slot(registers, 1, kAllQuiesced);
  check(result.apply_error == 6, "slot 1 with both quiesced and F 8: error %d, expected 6", result.apply_error);
  write_field(registers, reg::kProfMarkerLen, 96);
  result = apply_slot(registers, 1, kAllQuiesced);
  check(result.apply_error == 9, "confirmation count 5: error %d, expected 9", result.apply_error);
  write_field(registers, reg::kProfSync, 0x00000302);
  result = apply_slot(registers, 1, kAllQuiesced);
  check(result.applied && result.apply_shared && registers.active_profile(0).at(reg::kProfSync) == 0x00000302,
        "shared apply of slot 1 did not take PROF_SYNC");

  // Under CTRL.QUIESCE the block must be quiesced, whatever the slot shows
  registers.write(reg::kCtrl, reg::kCtrlQuiesce, 0xf, kAllQuiesced);
  result = registers.write(reg::kCtrl, reg::kCtrlQuiesce | reg::kCtrlApply | reg::kCtrlApplySlot, 0xf,
                           Quiesced(false, true, true));
  check(result.apply_error == 1, "apply under CTRL.QUIESCE before STATUS.QUIESCED: error %d", result.apply_error);

  // Both slot requests without CTRL.QUIESCE still leave the shared registers
  write_field(registers, reg::kProfSync, 0x00000305);
  result = apply_slot(registers, 1, Quiesced(false, true, true));
  check(result.applied && !result.apply_shared, "apply under both slot requests: error %d shared %d",
        result.apply_error, result.apply_shared);
  write_field(registers, reg::kProfSync, 0x00000302);

  // Slot 1 code registers live at +0x200, its shared offsets are unmapped
  check(registers.mapped(0x240) && registers.mapped(0x2BC) && !registers.mapped(0x254) && !registers.mapped(0x298),
        "slot 1 register map");
  check(registers.write(0x298, 1, 0xf, kAllQuiesced).resp == reg::kRespSlverr, "write to 0x298 not refused");

  // Acceptance per slot
  registers.write(reg::kCtrl, 0, 0xf, kAllQuiesced);
  registers.write(reg::kSlotCtrl, 1u << (reg::kSlotCtrlQuiesceShift + 1), 0xf, kAllQuiesced);
  check(registers.accept(0) && !registers.accept(1), "QUIESCE1 stops slot 1 alone");
  registers.write(reg::kCtrl, reg::kCtrlQuiesce, 0xf, kAllQuiesced);
  check(!registers.accept(0) && !registers.accept(1), "CTRL.QUIESCE stops both slots");
  // A sharer's flag is cleared with the moved slot's unless the sharer had its own commit
  {
    RegisterModel sharing(build_config("large"));
    write_slot(sharing, code, 0, 0, true);
    write_slot(sharing, code, 1, 0, true);
    load_slot_table(sharing, 0, 1784, kAllQuiesced);
    check(apply_slot(sharing, 0, kAllQuiesced).applied && apply_slot(sharing, 1, kAllQuiesced).applied,
          "sharing set-up refused");
    write_field(sharing, reg::kProfN, 1776);
    check(!sharing.table_loaded(0) && !sharing.table_loaded(1), "N of slot 0 moved: flags %d %d",
          sharing.table_loaded(0), sharing.table_loaded(1));
    write_field(sharing, reg::kProfN, 1784);
    sharing.write(reg::kPiAddr, reg::kPiAddrSlot, 0xf, kAllQuiesced);
    sharing.write(reg::kPiData, 0, 0xf, kAllQuiesced);
    sharing.write(reg::kPiCommit, 0, 0xf, kAllQuiesced);
    write_field(sharing, reg::kProfN, 1776);
    check(!sharing.table_loaded(0) && sharing.table_loaded(1), "after slot 1's own commit: flags %d %d",
          sharing.table_loaded(0), sharing.table_loaded(1));
  }
  end("two slots: shared and one-slot apply");
}

void test_slot_regions() {
  begin("two slots: regions");

  // Two slots at N 4,460 need 558 + 558 words, one too many when disjoint.
  // A load of slot 1 while slot 0 runs is refused in slot 0's words, so a
  // shared region gets its flag from slot 0's load.
  const int shared_bases[] = {558, 557, 1, 0};
  const int shared_errors[] = {13, 13, 13, 0};
  for (int i = 0; i < 4; ++i) {
    RegisterModel registers(build_config("large"));
    Profile code = slot_code(4460);
    write_slot(registers, code, 0, 0, true);
    write_slot(registers, code, 1, shared_bases[i], true);
    load_slot_table(registers, 0, 4460, kAllQuiesced);
    AccessResult result = apply_slot(registers, 0, kAllQuiesced);
    check(result.applied, "slot 0 at N 4460: error %d", result.apply_error);
    int first = shared_bases[i] < 558 ? (558 - shared_bases[i]) * 8 : 0;
    if (shared_bases[i] != 0) load_slot_table(registers, 1, 4460, kSlot0Live, first);
    check(registers.table_loaded(1), "slot 1 at base %d: no table", shared_bases[i]);
    result = apply_slot(registers, 1, kSlot0Live);
    check(result.apply_error == shared_errors[i], "slot 1 at N 4460, base %d: error %d, expected %d",
          shared_bases[i], result.apply_error, shared_errors[i]);
  }

  // N 1,784 (223 words) and N 7,136 (892 words) fill the RAM exactly
  RegisterModel registers(build_config("large"));
  Profile small_code = slot_code(1784);
  Profile large_code = slot_code(7136);
  write_slot(registers, small_code, 0, 0, true);
  load_slot_table(registers, 0, 1784, kAllQuiesced);
  AccessResult result = apply_slot(registers, 0, kAllQuiesced);
  check(result.applied, "slot 0 at N 1784: error %d", result.apply_error);
  const int bases[] = {222, 224, 223};
  const int errors[] = {13, 13, 0};
  for (int i = 0; i < 3; ++i) {
    // Start the load of base 222 at entry 8, since PI_ADDR into word 222 is refused
    write_slot(registers, large_code, 1, bases[i], true);
    load_slot_table(registers, 1, 7136, kSlot0Live, bases[i] == 222 ? 8 : 0);
    result = apply_slot(registers, 1, kSlot0Live);
    check(result.apply_error == errors[i], "slot 1 at N 7136, base %d: error %d, expected %d", bases[i],
          result.apply_error, errors[i]);
  }
  check(registers.profile_valid(0) && registers.profile_valid(1), "both slots valid at an exact fill");

  // Slot 0 cannot grow to N 8,920 while slot 1 is valid
  Profile full_code = slot_code(8920);
  write_slot(registers, full_code, 0, 0, true);
  load_slot_table(registers, 0, 8920, kAllQuiesced);
  result = apply_slot(registers, 0, kAllQuiesced);
  check(result.apply_error == 13, "N 8920 beside a valid slot 1: error %d, expected 13", result.apply_error);

  // Disable slot 1, which runs check 1 alone even with a bad N
  write_field(registers, reg::kProfSlot + reg::kSlotStride, 223);
  write_field(registers, reg::kProfN + reg::kSlotStride, 0);
  result = apply_slot(registers, 1, Quiesced(false, true, false));
  check(result.apply_error == 1, "disable of a running slot: error %d, expected 1", result.apply_error);
  bool loaded = registers.table_loaded(1);
  result = apply_slot(registers, 1, kAllQuiesced);
  check(result.applied && result.apply_disabled && !result.apply_shared && result.apply_error == 0 &&
            result.resp == reg::kRespOkay,
        "disable refused with error %d", result.apply_error);
  check(!registers.profile_valid(1) && !registers.ready(1) && registers.table_loaded(1) == loaded,
        "disable: VALID1 %d READY1 %d, TABLE_LOADED1 changed", registers.profile_valid(1), registers.ready(1));

  // The freed region lets slot 0 take the whole RAM
  result = apply_slot(registers, 0, kAllQuiesced);
  check(result.applied && registers.active_region(0).words == 1115, "N 8920 after the disable: error %d",
        result.apply_error);
  end("two slots: regions");
}

void test_slot_table_access() {
  begin("two slots: table access and refusals");
  RegisterModel registers(build_config("large"));
  Profile small_code = slot_code(1784);
  Profile large_code = slot_code(7136);
  write_slot(registers, small_code, 0, 0, true);
  write_slot(registers, large_code, 1, 223, true);
  load_slot_table(registers, 0, 1784, kAllQuiesced);
  load_slot_table(registers, 1, 7136, kAllQuiesced);
  check(apply_slot(registers, 0, kAllQuiesced).applied && apply_slot(registers, 1, kAllQuiesced).applied,
        "set-up applies refused");

  // Slot 0 runs and slot 1 is quiesced
  AccessResult result = registers.write(reg::kPiAddr, 5, 0xf, kSlot0Live);
  check(result.resp == reg::kRespSlverr && registers.pi_addr() == reg::kPiAddrSlot + 7136,
        "PI_ADDR into the live region taken (PI_ADDR 0x%x)", registers.pi_addr());
  result = registers.write(reg::kPiAddr, reg::kPiAddrSlot | 16, 0xf, kSlot0Live);
  check(result.resp == reg::kRespOkay && registers.pi_word() == 225, "PI_ADDR of slot 1 entry 16: word %d",
        registers.pi_word());
  check(!registers.table_loaded(1) && registers.table_loaded(0), "PI_ADDR of slot 1 cleared the wrong flag");
  check(registers.ready(1), "PI_ADDR cleared READY1");
  result = registers.write(reg::kPiData, 77, 0xf, kSlot0Live);
  check(result.resp == reg::kRespOkay && (registers.pi_addr() & reg::kPiAddrIndexMask) == 17,
        "PI_DATA outside the live region refused");
  check(!registers.ready(1) && registers.ready(0), "PI_DATA in slot 1's region: READY1 %d READY0 %d",
        registers.ready(1), registers.ready(0));
  check(registers.table()[225 * 8] == 77, "entry 16 of slot 1 not stored at entry 1800");

  // The same accesses refused once slot 1 runs too
  result = registers.write(reg::kPiData, 78, 0xf, kBothLive);
  check(result.resp == reg::kRespSlverr && (registers.pi_addr() & reg::kPiAddrIndexMask) == 17,
        "PI_DATA into slot 1's live region taken");
  AccessResult read = registers.read(reg::kPiData, kBothLive);
  check(read.resp == reg::kRespSlverr && read.data == 0, "PI_DATA read in a live region taken");
  result = registers.write(reg::kPiCommit, 0, 0xf, kBothLive);
  check(result.resp == reg::kRespSlverr && !registers.table_loaded(1), "PI_COMMIT of a live staged word taken");
  result = registers.write(reg::kPiCommit, 0, 0xf, kSlot0Live);
  check(result.resp == reg::kRespOkay && registers.table_loaded(1) && registers.table_loaded(0),
        "PI_COMMIT with slot 1 quiesced refused");

  // Take PI_ADDR past word 1,114 but refuse PI_DATA there
  result = registers.write(reg::kPiAddr, reg::kPiAddrSlot | 7136, 0xf, kSlot0Live);
  check(result.resp == reg::kRespOkay && registers.pi_word() == 1115, "PI_ADDR past the RAM refused");
  result = registers.write(reg::kPiData, 1, 0xf, kSlot0Live);
  check(result.resp == reg::kRespSlverr && (registers.pi_addr() & reg::kPiAddrIndexMask) == 7136,
        "PI_DATA past word 1114 taken");
  read = registers.read(reg::kPiData, kAllQuiesced);
  check(read.resp == reg::kRespSlverr && read.data == 0, "PI_DATA read past word 1114 taken");

  // Expect QUIESCED1, VALID0, VALID1, TABLE_LOADED0 and READY0, since
  // the last PI_ADDR write cleared TABLE_LOADED1
  read = registers.read(reg::kSlotStatus, kSlot0Live);
  check(read.data == 0x1132 && read.mask == 0xffffffff, "SLOT_STATUS 0x%08x, expected 0x00001132", read.data);
  read = registers.read(reg::kSlotStatus, Quiesced(false));
  check((read.mask & 3) == 0, "SLOT_STATUS.QUIESCED predicted from the global flag alone");
  read = registers.read(reg::kStatus, kSlot0Live);
  check((read.data & 0x7) == 0x6, "STATUS shows slot 0: 0x%x", read.data & 0x7);
  end("two slots: table access and refusals");
}

void test_slot_records() {
  begin("two slots: record slot field");
  Record record;
  record.type = kRecordFrame;
  record.slot = 1;
  record.crc = 2;
  record.slip = -1;
  std::vector<uint32_t> words = record.words();
  check(words[5] == 0x0000ff06, "word 5 0x%08x, expected 0x0000ff06", words[5]);
  Record parsed;
  std::string error;
  check(parse_record(words, parsed, error) && parsed.slot == 1 && parsed.reserved == 0 && parsed.crc == 2,
        "slot not parsed from word 5");
  Record other = parsed;
  other.slot = 0;
  check(compare_records(parsed, other).size() == 1, "slot difference not reported");
  words[5] |= 1u << 3;
  parse_record(words, parsed, error);
  check(compare_records(record, parsed).size() == 1, "bit 3 of word 5 not checked");
  end("two slots: record slot field");
}

// Code slot synchronizer on noiseless streams. Codewords are zeros, so
// the markers are the only correlation peaks and every position below is
// the sum of the frame lengths before it.

constexpr int kTestMarker = 32;
constexpr int kTestAmplitude = 20;
const int kTestCodeword[2] = {600, 900};

struct SlotStream {
  std::vector<int8_t> symbols;
  std::vector<int> slots;
  std::vector<uint64_t> markers;
  std::vector<int> frame_slots;
};

std::vector<uint8_t> test_marker() { return random_marker(kTestMarker, 29); }

// Frames of the given slots after a zero prefix; inserted[k] zeros go into codeword k
SlotStream slot_stream(const std::vector<int>& pattern, int frames, int prefix, const std::vector<int>& inserted = {},
                       int weak_frame = -1) {
  SlotStream stream;
  std::vector<uint8_t> marker = test_marker();
  stream.symbols.assign(prefix, 0);
  stream.slots.assign(prefix, pattern[0]);
  for (int k = 0; k <= frames; ++k) {
    int slot = pattern[k % pattern.size()];
    int amplitude = k == weak_frame ? kTestAmplitude * 3 / 4 : kTestAmplitude;
    stream.markers.push_back(stream.symbols.size());
    stream.frame_slots.push_back(slot);
    for (int i = 0; i < kTestMarker; ++i) {
      stream.symbols.push_back(static_cast<int8_t>(marker[i] ? -amplitude : amplitude));
      stream.slots.push_back(slot);
    }
    int length = kTestCodeword[slot] + (k < static_cast<int>(inserted.size()) ? inserted[k] : 0);
    stream.symbols.insert(stream.symbols.end(), length, 0);
    stream.slots.insert(stream.slots.end(), length, slot);
  }
  return stream;
}

SyncParams slot_sync_params(int conf_count, bool slot1_valid) {
  SyncParams params;
  params.marker_len = kTestMarker;
  params.marker = test_marker();
  params.conf_count = conf_count;
  params.miss_limit = 3;
  params.acq_thresh = 24 * kTestAmplitude;
  params.track_thresh = 20 * kTestAmplitude;
  for (int slot = 0; slot < kSlots; ++slot) {
    SlotLength length;
    length.valid = slot == 0 || slot1_valid;
    length.cw_len = kTestCodeword[slot];
    length.frame_len = kTestMarker + kTestCodeword[slot];
    params.set_slot(slot, length);
  }
  return params;
}

void run_stream(SyncModel& model, const SlotStream& stream) {
  for (size_t i = 0; i < stream.symbols.size(); ++i)
    model.push_beat(&stream.symbols[i], 1, i, stream.slots[i]);
}

// Marker index of the lock on the chain from marker 0. A complete chain moves
// on to its next marker X once offset X is correlated, up to the attempt's
// last offset E.
size_t lock_index(const SlotStream& stream, int conf, uint64_t last_offset) {
  size_t k = conf - 1;
  while (k + 1 < stream.markers.size() && stream.markers[k + 1] <= last_offset) ++k;
  return k;
}

const SyncFrame* frame_led_by(const SyncModel& model, uint64_t lead) {
  for (const SyncFrame& frame : model.frames())
    if (frame.lead == lead) return &frame;
  return nullptr;
}

std::vector<const SyncFrame*> accepted_frames(const SyncModel& model) {
  std::vector<const SyncFrame*> frames;
  for (const SyncFrame& frame : model.frames())
    if (frame.accepted) frames.push_back(&frame);
  return frames;
}

void test_slot_acquisition() {
  begin("two slots: acquisition on alternating slots");

  // The test marker's sidelobes stay under both thresholds
  std::vector<uint8_t> marker = test_marker();
  int sidelobe = 0;
  for (int shift = 1; shift < kTestMarker; ++shift) {
    int sum = 0;
    for (int i = shift; i < kTestMarker; ++i) sum += (marker[i] == marker[i - shift] ? 1 : -1) * kTestAmplitude;
    sidelobe = std::max(sidelobe, std::abs(sum));
  }
  check(sidelobe < 20 * kTestAmplitude, "test marker sidelobe %d", sidelobe);

  // Close at j0 + n_conf*B - 1 with one valid slot, as before
  for (int conf = 1; conf <= 4; ++conf) {
    SyncModel model;
    model.apply(slot_sync_params(conf, false));
    model.set_accept(true);
    SlotStream stream = slot_stream({0}, 10, 100);
    run_stream(model, stream);
    const AcqAttempt& attempt = model.attempts().front();
    check(attempt.locked && attempt.winner == 100 && attempt.first_len == 632 &&
              attempt.decided_at == static_cast<uint64_t>(conf * 632 - 1 + kTestMarker - 1),
          "one slot, confirmation count %d: winner %llu, decided at %llu", conf,
          static_cast<unsigned long long>(attempt.winner), static_cast<unsigned long long>(attempt.decided_at));
  }

  // Alternating slots lock on the true chain at every confirmation count. The
  // attempt ends at E = n_conf*932 - 1, and a lock past the last confirmation
  // leads with a predicted marker of strength 0, so right-justified.
  for (int first = 0; first < 2; ++first) {
    for (int conf = 1; conf <= 4; ++conf) {
      SyncModel model;
      model.apply(slot_sync_params(conf, true));
      model.set_accept(true);
      SlotStream stream = slot_stream({first, 1 - first}, 14, 100);
      run_stream(model, stream);
      const uint64_t last_offset = static_cast<uint64_t>(conf) * 932 - 1;
      const size_t lock = lock_index(stream, conf, last_offset);
      const bool moved = lock != static_cast<size_t>(conf - 1);
      std::vector<const SyncFrame*> frames = accepted_frames(model);
      check(model.locks() == 1 && model.misses() == 0 && model.refused() == 0,
            "first slot %d, count %d: %llu locks, %llu misses", first, conf,
            static_cast<unsigned long long>(model.locks()), static_cast<unsigned long long>(model.misses()));
      check(!model.attempts().empty() && model.attempts().front().decided_at == last_offset + kTestMarker - 1,
            "first slot %d, count %d: attempt not closed at E", first, conf);
      check(!model.markers().empty() && model.markers().front().offset == stream.markers[lock],
            "first slot %d, count %d: lock at %llu, expected %llu", first, conf,
            static_cast<unsigned long long>(model.markers().front().offset),
            static_cast<unsigned long long>(stream.markers[lock]));
      int expected = 14 - static_cast<int>(lock);
      check(static_cast<int>(frames.size()) == expected, "first slot %d, count %d: %zu frames, expected %d", first,
            conf, frames.size(), expected);
      for (size_t j = 0; j < frames.size() && static_cast<int>(j) < expected; ++j) {
        size_t k = lock + j;
        const SyncFrame& frame = *frames[j];
        uint8_t flags = 0;
        if (j == 0) flags = kFlagFirstAfterAcq | (moved ? kFlagLeadPredicted | kFlagRightJustified : 0);
        check(frame.seq == j && frame.lead == stream.markers[k] && frame.trail == stream.markers[k + 1] &&
                  frame.slot == stream.frame_slots[k] && frame.start == stream.markers[k] + kTestMarker &&
                  frame.slip == 0 && frame.flags == flags &&
                  static_cast<int>(frame.copy_llrs.size()) == kTestCodeword[frame.slot],
              "first slot %d, count %d, frame %zu: lead %llu slot %d slip %d flags 0x%02x", first, conf, k,
              static_cast<unsigned long long>(frame.lead), frame.slot, frame.slip, frame.flags);
      }
    }
  }

  // Slot 0 frames with B_max = 932 and E = 931. A first marker at 300 puts the
  // next window (916 to 948) open at E, so it is followed and the trailing
  // marker is located. One at 283 puts the next marker at 915, inside the
  // attempt, so the chain has moved on to it and the lock is declared there
  // as predicted, with the frame after it right-justified.
  for (int prefix : {300, 283}) {
    SyncModel model;
    model.apply(slot_sync_params(1, true));
    model.set_accept(true);
    SlotStream stream = slot_stream({0}, 4, prefix);
    run_stream(model, stream);
    const bool moved = prefix == 283;
    const SyncFrame* frame = frame_led_by(model, stream.markers[moved ? 1 : 0]);
    const uint8_t flags = moved ? kFlagFirstAfterAcq | kFlagLeadPredicted | kFlagRightJustified : kFlagFirstAfterAcq;
    check(model.locks() == 1 && model.misses() == 0 && frame != nullptr && frame->accepted &&
              frame->trail == stream.markers[moved ? 2 : 1] && frame->flags == flags &&
              (!moved || frame_led_by(model, stream.markers[0]) == nullptr),
          "first marker at %d: %llu misses, lock not where the chain stands", prefix,
          static_cast<unsigned long long>(model.misses()));
  }

  // Find a marker at 700, past B0, since the first interval spans the longer frame
  SyncModel model;
  model.apply(slot_sync_params(1, true));
  model.set_accept(true);
  SlotStream stream = slot_stream({1, 0}, 4, 700);
  run_stream(model, stream);
  check(model.attempts().size() >= 1 && model.attempts()[0].locked && model.attempts()[0].winner == 700,
        "marker at 700 not found in the first interval");
  end("two slots: acquisition on alternating slots");
}

void test_slot_tracking() {
  begin("two slots: slips, refusals and stream end");

  // Two zeros inserted into frame 3 (slot 1) slip by 2 against B1, and a weak
  // leading marker of frame 5 (slot 1) makes it right-justified
  {
    SyncModel model;
    model.apply(slot_sync_params(1, true));
    model.set_accept(true);
    SlotStream stream = slot_stream({0, 1}, 8, 100, {0, 0, 0, 2}, 5);
    run_stream(model, stream);
    const SyncFrame* slipped = frame_led_by(model, stream.markers[3]);
    const SyncFrame* weak = frame_led_by(model, stream.markers[5]);
    check(accepted_frames(model).size() == 7, "%zu frames, expected 7 after the lock at marker 1",
          accepted_frames(model).size());
    check(slipped != nullptr && slipped->slot == 1 && slipped->slip == 2 && slipped->trail == stream.markers[4],
          "frame 3 not slipped by 2 against B1");
    check(frame_led_by(model, stream.markers[2])->slip == 0 && frame_led_by(model, stream.markers[4])->slip == 0,
          "slip spread to a neighbour");
    check(weak != nullptr && weak->flags == kFlagRightJustified && weak->start == stream.markers[6] - kTestCodeword[1],
          "frame 5 not right-justified");
    check(model.slips() == 1, "%llu slips counted", static_cast<unsigned long long>(model.slips()));
  }

  // Refuse the frames of a valid slot 1 that is not accepting, and keep tracking
  {
    SyncModel model;
    model.apply(slot_sync_params(1, true));
    model.set_accept(0, true);
    model.set_accept(1, false);
    SlotStream stream = slot_stream({0, 1}, 10, 100);
    run_stream(model, stream);
    std::vector<const SyncFrame*> frames = accepted_frames(model);
    // Lock at marker 1 (moved on), then frames 1 to 9 of which the odd ones are slot 1
    check(model.refused() == 5 && frames.size() == 4 && model.locks() == 1 && model.misses() == 0,
          "refused %llu, accepted %zu, locks %llu", static_cast<unsigned long long>(model.refused()), frames.size(),
          static_cast<unsigned long long>(model.locks()));
    for (size_t j = 0; j < frames.size(); ++j)
      check(frames[j]->seq == j && frames[j]->slot == 0 && frames[j]->lead == stream.markers[2 * j + 2],
            "accepted frame %zu: lead %llu", j, static_cast<unsigned long long>(frames[j]->lead));
  }

  // With slot 1 invalid the frame after each slot-1 marker is refused and
  // acquisition restarts 64 symbols past that marker, with B_max = B0
  {
    SyncModel model;
    model.apply(slot_sync_params(1, false));
    model.set_accept(true);
    SlotStream stream = slot_stream({0, 1}, 8, 100);
    run_stream(model, stream);
    const uint64_t m1 = stream.markers[1];
    const std::vector<AcqAttempt>& attempts = model.attempts();
    check(attempts.size() >= 3, "%zu attempts", attempts.size());
    if (attempts.size() >= 3) {
      check(attempts[0].first_len == 632 && attempts[0].locked && attempts[0].winner == 100, "attempt 0");
      check(attempts[1].j0 == m1 + 64 && !attempts[1].locked, "attempt 1 at %llu, expected %llu",
            static_cast<unsigned long long>(attempts[1].j0), static_cast<unsigned long long>(m1 + 64));
      check(attempts[2].j0 == m1 + 64 + 632 && attempts[2].locked && attempts[2].winner == stream.markers[2],
            "attempt 2 at %llu winner %llu", static_cast<unsigned long long>(attempts[2].j0),
            static_cast<unsigned long long>(attempts[2].winner));
    }
    std::vector<const SyncFrame*> frames = accepted_frames(model);
    check(frames.size() == 4 && model.refused() == 4, "accepted %zu, refused %llu", frames.size(),
          static_cast<unsigned long long>(model.refused()));
    for (size_t j = 0; j < frames.size(); ++j)
      check(frames[j]->slot == 0 && frames[j]->lead == stream.markers[2 * j] &&
                frames[j]->trail == stream.markers[2 * j + 1],
            "accepted frame %zu: lead %llu", j, static_cast<unsigned long long>(frames[j]->lead));
    int invalid = 0;
    for (const SyncFrame& frame : model.frames()) invalid += frame.invalid_slot ? 1 : 0;
    check(invalid == 4, "%d frames of the invalid slot listed", invalid);
  }
  // Apply slot 1 with a codeword 8 symbols longer at points around its frame
  // 3, with slot 1 accepting again at once: after the slot sample, between
  // the leading marker and the sample, and 4 symbols after the marker. Either
  // window finds the marker one old codeword on. The frame is refused, and
  // in the third case its outcome is left open.
  for (const int after_marker : {kTestMarker + 16 + 64, 20, 4}) {
    SyncModel model;
    model.apply(slot_sync_params(1, true));
    model.set_accept(true);
    SlotStream stream = slot_stream({0, 0, 0, 1, 0}, 6, 100);
    const uint64_t m3 = stream.markers[3];
    const uint64_t apply_at = m3 + after_marker;
    SlotLength longer;
    longer.valid = true;
    longer.cw_len = kTestCodeword[1] + 8;
    longer.frame_len = kTestMarker + longer.cw_len;
    for (size_t i = 0; i < stream.symbols.size(); ++i) {
      if (i == apply_at) model.apply_slot(1, longer);
      model.push_beat(&stream.symbols[i], 1, i, stream.slots[i]);
    }
    const bool band = after_marker <= 8;
    const SyncFrame* tracked = frame_led_by(model, m3);
    check(tracked != nullptr && tracked->refused && !tracked->accepted && tracked->trail == stream.markers[4] &&
              tracked->open == band,
          "apply %d symbols after marker 3: frame refused %d, accepted %d, open %d", after_marker,
          tracked != nullptr && tracked->refused, tracked != nullptr && tracked->accepted,
          tracked != nullptr && tracked->open);
    check(model.refused() == 1 && model.open_outcomes() == (band ? 1u : 0u) && model.misses() == 0 &&
              model.losses() == 0,
          "apply %d symbols after marker 3: refused %llu, open %llu, misses %llu", after_marker,
          static_cast<unsigned long long>(model.refused()), static_cast<unsigned long long>(model.open_outcomes()),
          static_cast<unsigned long long>(model.misses()));
    for (int k = 4; k < 6; ++k) {
      const SyncFrame* frame = frame_led_by(model, stream.markers[k]);
      check(frame != nullptr && frame->accepted && frame->slip == 0, "frame %d after the apply not accepted", k);
    }
  }

  // With a codeword 64 symbols longer the window of the new length misses
  // the marker that the old one finds, so the trailing marker is left open
  {
    SyncModel model;
    model.apply(slot_sync_params(1, true));
    model.set_accept(true);
    SlotStream stream = slot_stream({0, 0, 0, 1, 0}, 6, 100);
    const uint64_t m3 = stream.markers[3];
    SlotLength longer;
    longer.valid = true;
    longer.cw_len = kTestCodeword[1] + 64;
    longer.frame_len = kTestMarker + longer.cw_len;
    for (size_t i = 0; i < stream.symbols.size(); ++i) {
      if (i == m3 + kTestMarker + 16 + 64) model.apply_slot(1, longer);
      model.push_beat(&stream.symbols[i], 1, i, stream.slots[i]);
    }
    const SyncFrame* tracked = frame_led_by(model, m3);
    check(tracked != nullptr && tracked->refused && tracked->open && tracked->trail == stream.markers[4] &&
              model.open_outcomes() == 1,
          "trailing marker of a frame across an apply 64 symbols longer not left open");
  }

  // Apply slot 1 during the first attempt, after the slot sample of its frame
  // 1, on whose marker the chain of frame 0 locks. The chain keeps the next
  // marker it placed with the old length, and the frame is refused.
  for (const int change : {8, 64}) {
    SyncModel model;
    model.apply(slot_sync_params(1, true));
    model.set_accept(true);
    SlotStream stream = slot_stream({0, 1, 0, 0}, 5, 100);
    const uint64_t m1 = stream.markers[1];
    SlotLength longer;
    longer.valid = true;
    longer.cw_len = kTestCodeword[1] + change;
    longer.frame_len = kTestMarker + longer.cw_len;
    for (size_t i = 0; i < stream.symbols.size(); ++i) {
      if (i == m1 + kTestMarker + 16 + 20) model.apply_slot(1, longer);
      model.push_beat(&stream.symbols[i], 1, i, stream.slots[i]);
    }
    const SyncFrame* locked = frame_led_by(model, m1);
    check(model.locks() == 1 && !model.markers().empty() && model.markers().front().offset == m1,
          "apply during acquisition: no lock at marker 1");
    check(locked != nullptr && locked->refused && !locked->accepted && locked->trail == stream.markers[2] &&
              locked->open == (change == 64) && model.open_outcomes() == (change == 64 ? 1u : 0u),
          "apply during acquisition, codeword %d longer: frame of the lock refused %d, trail %llu, open %d", change,
          locked != nullptr && locked->refused, locked != nullptr ? static_cast<unsigned long long>(locked->trail) : 0ull,
          locked != nullptr && locked->open);
    const SyncFrame* next = frame_led_by(model, stream.markers[2]);
    check(next != nullptr && next->accepted && next->slip == 0, "frame 2 after the apply during acquisition not accepted");
  }

  // Move the end of the second search interval with B_max when slot 1, which
  // no frame uses, is applied 200 symbols longer or disabled in it at count
  // 2. The interval ends at its own offset B_max - 1, so E is 932 + 1,132 - 1
  // or 932 + 632 - 1. The chain from marker 0 locks on the last marker it
  // reached by then, and no outcome is left open.
  for (const bool longer : {true, false}) {
    SyncModel model;
    model.apply(slot_sync_params(2, true));
    model.set_accept(true);
    SlotStream stream = slot_stream({0}, 6, 100);
    SlotLength length;
    length.valid = longer;
    length.cw_len = kTestCodeword[1] + 200;
    length.frame_len = kTestMarker + length.cw_len;
    for (size_t i = 0; i < stream.symbols.size(); ++i) {
      if (i == 1000) model.apply_slot(1, length);
      model.push_beat(&stream.symbols[i], 1, i, stream.slots[i]);
    }
    const uint64_t end = longer ? 932 + 1132 - 1 : 932 + 632 - 1;
    const uint64_t lock = longer ? stream.markers[3] : stream.markers[2];
    const bool done = !model.attempts().empty() && !model.markers().empty();
    check(done && model.attempts().front().end == end &&
              model.attempts().front().decided_at == end + kTestMarker - 1 && model.markers().front().offset == lock,
          "apply of slot 1 %s during the attempt: end %llu, lock at %llu, expected %llu and %llu",
          longer ? "longer" : "disabled", done ? static_cast<unsigned long long>(model.attempts().front().end) : 0ull,
          done ? static_cast<unsigned long long>(model.markers().front().offset) : 0ull,
          static_cast<unsigned long long>(end), static_cast<unsigned long long>(lock));
    check(model.locks() == 1 && model.open_outcomes() == 0 && model.refused() == 0,
          "apply of slot 1 %s during the attempt: %llu locks, %llu open, %llu refused", longer ? "longer" : "disabled",
          static_cast<unsigned long long>(model.locks()), static_cast<unsigned long long>(model.open_outcomes()),
          static_cast<unsigned long long>(model.refused()));
  }

  // Leave the end open when the apply takes effect within 8 offsets of the
  // second interval's old end (1,863) or new end (1,563), or of the first
  // interval's end (931)
  for (const uint64_t next_offset : {1856ull, 1862ull, 1560ull, 1570ull, 936ull}) {
    SyncModel model;
    model.apply(slot_sync_params(2, true));
    model.set_accept(true);
    SlotStream stream = slot_stream({0}, 6, 100);
    SlotLength length;
    length.valid = next_offset > 1800;
    length.cw_len = kTestCodeword[1] + 200;
    length.frame_len = kTestMarker + length.cw_len;
    for (size_t i = 0; i < stream.symbols.size(); ++i) {
      if (i + 1 == next_offset + kTestMarker) model.apply_slot(1, length);
      model.push_beat(&stream.symbols[i], 1, i, stream.slots[i]);
    }
    check(model.open_outcomes() >= 1, "apply taking effect at offset %llu: %llu outcomes open",
          static_cast<unsigned long long>(next_offset), static_cast<unsigned long long>(model.open_outcomes()));
  }

  // Leave the end open as well when the apply takes effect up to 8 offsets
  // after the old E (1,863), which the model has already decided, and keep
  // the lock at E when it takes effect 9 offsets after it
  struct LateCase {
    uint64_t next_offset;
    bool longer;
    bool open;
  };
  for (const LateCase& late : {LateCase{1869, true, true}, LateCase{1871, false, true}, LateCase{1872, true, false}}) {
    SyncModel model;
    model.apply(slot_sync_params(2, true));
    model.set_accept(true);
    SlotStream stream = slot_stream({0}, 6, 100);
    SlotLength length;
    length.valid = late.longer;
    length.cw_len = kTestCodeword[1] + 200;
    length.frame_len = kTestMarker + length.cw_len;
    for (size_t i = 0; i < stream.symbols.size(); ++i) {
      if (i + 1 == late.next_offset + kTestMarker) model.apply_slot(1, length);
      model.push_beat(&stream.symbols[i], 1, i, stream.slots[i]);
    }
    const bool done = !model.attempts().empty() && !model.markers().empty();
    check(done && model.attempts().front().end == 1863 && model.locks() == 1 &&
              (model.open_outcomes() >= 1) == late.open,
          "apply %s taking effect at offset %llu after the attempt: end %llu, %llu locks, %llu open, expected %s",
          late.longer ? "raising B_max" : "lowering B_max", static_cast<unsigned long long>(late.next_offset),
          done ? static_cast<unsigned long long>(model.attempts().front().end) : 0ull,
          static_cast<unsigned long long>(model.locks()), static_cast<unsigned long long>(model.open_outcomes()),
          late.open ? "open" : "none open");
  }

  // End the interval in progress at once when slot 1 is disabled after it has
  // covered more than the new B_max of 632: in the first interval at count 1
  // and in the second at count 2. The attempt ends at the last offset
  // correlated before the apply, and the chain from marker 0 locks on the
  // marker it has moved on to, as predicted. An end within 8 offsets of the
  // marker it moved on to is left open.
  struct CutCase {
    int conf;
    uint64_t next_offset;
    size_t lock;
    bool open;
  };
  for (const CutCase& cut : {CutCase{1, 800, 1, false}, CutCase{1, 735, 1, true}, CutCase{2, 1700, 2, false}}) {
    SyncModel model;
    model.apply(slot_sync_params(cut.conf, true));
    model.set_accept(true);
    SlotStream stream = slot_stream({0}, 6, 100);
    SlotLength length;
    length.valid = false;
    length.cw_len = kTestCodeword[1];
    length.frame_len = kTestMarker + length.cw_len;
    for (size_t i = 0; i < stream.symbols.size(); ++i) {
      if (i + 1 == cut.next_offset + kTestMarker) model.apply_slot(1, length);
      model.push_beat(&stream.symbols[i], 1, i, stream.slots[i]);
    }
    const bool done = !model.attempts().empty() && !model.markers().empty();
    if (cut.open) {
      check(model.open_outcomes() >= 1, "count %d, cut at offset %llu: no outcome left open", cut.conf,
            static_cast<unsigned long long>(cut.next_offset));
      continue;
    }
    check(done && model.attempts().front().end + 1 == cut.next_offset &&
              model.markers().front().offset == stream.markers[cut.lock] && model.markers().front().moved_on &&
              model.open_outcomes() == 0 && model.locks() == 1,
          "count %d, cut at offset %llu: end %llu, lock at %llu (moved on %d), %llu open, expected end at the cut "
          "and lock at %llu",
          cut.conf, static_cast<unsigned long long>(cut.next_offset),
          done ? static_cast<unsigned long long>(model.attempts().front().end) : 0ull,
          done ? static_cast<unsigned long long>(model.markers().front().offset) : 0ull,
          done && model.markers().front().moved_on, static_cast<unsigned long long>(model.open_outcomes()),
          static_cast<unsigned long long>(stream.markers[cut.lock]));
    const SyncFrame* first = frame_led_by(model, stream.markers[cut.lock]);
    check(first != nullptr && first->accepted && (first->flags & kFlagLeadPredicted) != 0,
          "count %d, cut at offset %llu: the frame after the lock is not accepted with a predicted lead", cut.conf,
          static_cast<unsigned long long>(cut.next_offset));
  }

  // End the stream after the codeword of a slot-1 frame, which is accepted
  // with B1 and a predicted trailing marker. Ending inside it discards the frame.
  for (int cut = 0; cut < 2; ++cut) {
    SyncModel model;
    model.apply(slot_sync_params(1, true));
    model.set_accept(true);
    SlotStream stream = slot_stream({0, 1}, 4, 100);
    const uint64_t m3 = stream.markers[3];
    const uint64_t end = m3 + kTestMarker + kTestCodeword[1] - (cut ? 10 : 0);
    for (uint64_t i = 0; i < end; ++i) model.push_beat(&stream.symbols[i], 1, i, stream.slots[i]);
    check(model.flush(), "flush refused");
    const SyncFrame& last = model.frames().back();
    check(last.slot == 1 && last.lead == m3 && last.trail == m3 + kTestMarker + kTestCodeword[1] &&
              last.cut == (cut != 0) && last.accepted == !cut && !last.refused &&
              (last.flags & kFlagTrailPredicted) != 0,
          "flush %s the codeword: slot %d trail %llu cut %d accepted %d", cut ? "inside" : "after", last.slot,
          static_cast<unsigned long long>(last.trail), last.cut, last.accepted);
    check(model.next_seq() == (cut ? 2u : 3u) && model.refused() == 0, "flush: %u accepted", model.next_seq());
  }

  // End the stream before the slot sample of the pending frame, with the last
  // symbol in slot 1, which was never applied. Only the miss is counted.
  {
    SyncModel model;
    SyncParams params = slot_sync_params(1, false);
    params.set_slot(1, SlotLength());
    model.apply(params);
    model.set_accept(true);
    SlotStream stream = slot_stream({0}, 4, 100);
    const uint64_t m3 = stream.markers[3];
    const uint64_t end = m3 + kTestMarker + 16;
    stream.slots[end - 1] = 1;
    for (uint64_t i = 0; i < end; ++i) model.push_beat(&stream.symbols[i], 1, i, stream.slots[i]);
    const size_t frames = model.frames().size();
    const uint32_t accepted = model.next_seq();
    const uint64_t misses = model.misses();
    check(model.state() == kSyncLocked && model.markers().back().offset == m3, "not tracking marker 3 at the end");
    check(model.flush(), "flush refused");
    check(model.frames().size() == frames && model.next_seq() == accepted && model.refused() == 0 &&
              model.misses() == misses + 1,
          "flush before the slot sample: %zu frames closed, %llu misses, %llu refused", model.frames().size() - frames,
          static_cast<unsigned long long>(model.misses() - misses), static_cast<unsigned long long>(model.refused()));
  }
  end("two slots: slips, refusals and stream end");
}

// Two codes through the system model

struct SlotFrameSent {
  int slot = 0;
  uint64_t marker = 0;
  std::vector<uint8_t> info;
};

void test_slot_system() {
  begin("two slots: system model with two codes at N 1784");
  Profile codes[2] = {load("profile_r13_n1784.txt"), load("profile_r12_n1784.txt")};
  Profile sent_codes[2] = {codes[0], codes[1]};
  sent_codes[1].marker_len = codes[0].marker_len;
  sent_codes[1].marker = codes[0].marker;
  std::vector<uint16_t> pi = make_perm(codes[0]);
  check(pi == make_perm(codes[1]), "the two profiles do not share one permutation");

  // Register mode, stream mode, and stream mode with slot 1 quiesced
  for (int mode = 0; mode < 3; ++mode) {
    const int stream_mode = mode == 0 ? 0 : 1;
    const bool quiesce1 = mode == 2;
    SystemModel model(build_config("large"));

    // Both slots on one region, so one load of slot 0 loads both
    for (const auto& entry : profile_registers(codes[0])) model.write(entry.first, entry.second, 0xf, kAllQuiesced);
    for (const auto& entry : profile_registers(codes[1], 1)) model.write(entry.first, entry.second, 0xf, kAllQuiesced);
    model.write(reg::kProfSlot + reg::kSlotStride, reg::kProfSlotEnable, 0xf, kAllQuiesced);
    model.write(reg::kProfBudget0, 100 | (6u << 16), 0xf, kAllQuiesced);
    model.write(reg::kPiAddr, 0, 0xf, kAllQuiesced);
    for (int k = 0; k < codes[0].n; ++k) model.write(reg::kPiData, pi[k], 0xf, kAllQuiesced);
    model.write(reg::kPiCommit, 0, 0xf, kAllQuiesced);
    for (int slot = 0; slot < 2; ++slot) {
      uint32_t ctrl = reg::kCtrlQuiesce | reg::kCtrlApply | (slot == 0 ? 0 : reg::kCtrlApplySlot);
      AccessResult result = model.write(reg::kCtrl, ctrl, 0xf, kAllQuiesced);
      check(result.applied && result.apply_shared, "mode %d: apply of slot %d refused with error %d", stream_mode,
            slot, result.apply_error);
      model.apply_taken();
    }
    uint32_t slot_ctrl = (stream_mode ? reg::kSlotCtrlSource : 0) |
                         (quiesce1 ? 1u << (reg::kSlotCtrlQuiesceShift + 1) : 0);
    model.write(reg::kSlotCtrl, slot_ctrl, 0xf, kAllQuiesced);
    model.write(reg::kCtrl, 0, 0xf, kBothLive);

    // Bound each slot by its maximum or the shared cap of 6
    std::vector<int> bounds[2] = {model.legal_bounds(0), model.legal_bounds(1)};
    check(bounds[0] == std::vector<int>({8, 6}) && bounds[1] == std::vector<int>({10, 6}),
          "mode %d: legal bounds differ from {8, 6} and {10, 6}", stream_mode);

    // Send alternating frames, noiseless. The other slot source carries the wrong slot.
    Rng rng(41 + stream_mode);
    std::vector<SlotFrameSent> sent;
    const int frames = 6;
    std::vector<int8_t> prefix(50, 0);
    for (int8_t& symbol : prefix) model.push_beat(&symbol, 1, 0, 0);
    uint64_t position = prefix.size();
    auto send = [&](int count) {
      for (int k = 0; k < count; ++k) {
        int slot = sent.size() % 2 == 0 ? 0 : 1;
        SlotFrameSent frame;
        frame.slot = slot;
        frame.marker = position;
        frame.info = random_block(sent_codes[slot], rng);
        std::vector<uint8_t> bits = frame_bits(sent_codes[slot], encode_codeword(sent_codes[slot], pi, frame.info));
        if (!stream_mode) model.write(reg::kSlotCtrl, slot == 1 ? reg::kSlotCtrlSelect : 0, 0xf, kBothLive);
        for (uint8_t bit : bits) {
          int8_t symbol = static_cast<int8_t>(bit ? -kTestAmplitude : kTestAmplitude);
          int tuser = stream_mode ? slot : 1 - slot;
          model.push_beat(&symbol, 1, position++, tuser);
        }
        sent.push_back(frame);
      }
    };
    send(frames + 1);

    // With QUIESCE1 the three slot-1 frames are refused and lock holds
    if (quiesce1) {
      check(model.sync().next_seq() == 3 && model.sync().refused() == 3 && model.sync().locks() == 1,
            "slot 1 quiesced: %u accepted, %llu refused", model.sync().next_seq(),
            static_cast<unsigned long long>(model.sync().refused()));
      for (uint32_t seq = 0; seq < model.sync().next_seq() && seq < 3; ++seq) {
        Record record = model.expected_frame(seq, 8, 0);
        check(record.slot == 0 && model.frame(seq)->lead == sent[2 * seq].marker &&
                  record.payload == pack_decisions(sent[2 * seq].info),
              "slot 1 quiesced, frame %u not slot-0 frame %u", seq, 2 * seq);
      }

      // Apply slot 1 alone with kappa 40 while slot 0 runs, keeping the lock
      size_t attempts = model.sync().attempts().size();
      model.write(reg::kProfDec + reg::kSlotStride, 0x0a005028, 0xf, kSlot0Live);
      AccessResult result = model.write(reg::kCtrl, reg::kCtrlApply | reg::kCtrlApplySlot, 0xf, kSlot0Live);
      check(result.applied && !result.apply_shared, "one-slot apply of slot 1: error %d", result.apply_error);
      model.apply_taken();
      model.write(reg::kSlotCtrl, reg::kSlotCtrlSource, 0xf, kBothLive);
      send(4);
      check(model.sync().attempts().size() == attempts && model.sync().locks() == 1 && model.sync().next_seq() == 7,
            "after the one-slot apply: %zu attempts, %llu locks, %u accepted", model.sync().attempts().size(),
            static_cast<unsigned long long>(model.sync().locks()), model.sync().next_seq());
      check(model.active_profile(1).kappa == 40 && model.active_profile(1).iter_max == 10 &&
                model.active_profile(0).kappa == 32,
            "kappa per slot after the one-slot apply");
      const SyncFrame* frame = model.frame(3);
      check(frame != nullptr && frame->slot == 0 && frame->lead == sent[6].marker, "frame 3 is not sent frame 6");
      frame = model.frame(4);
      check(frame != nullptr && frame->slot == 1 && frame->lead == sent[7].marker &&
                model.expected_frame(4, 10, 0).payload == pack_decisions(sent[7].info),
            "frame 4 is not sent frame 7 decoded with slot 1's new profile");
      continue;
    }

    // Every frame after the first marker decodes as sent with its own code
    check(model.sync().next_seq() == static_cast<uint32_t>(frames) && model.sync().refused() == 0,
          "mode %d: %u frames accepted, expected %d", stream_mode, model.sync().next_seq(), frames);
    for (uint32_t seq = 0; seq < model.sync().next_seq() && seq < static_cast<uint32_t>(frames); ++seq) {
      const SyncFrame* frame = model.frame(seq);
      const SlotFrameSent& want = sent[seq];
      int iterations = codes[want.slot].iter_max;
      Record record = model.expected_frame(seq, iterations, 0);
      check(frame->slot == want.slot && frame->lead == want.marker && frame->slip == 0,
            "mode %d, frame %u: slot %d lead %llu", stream_mode, seq, frame->slot,
            static_cast<unsigned long long>(frame->lead));
      check(record.slot == want.slot && record.count == 1784 && record.iterations == iterations &&
                record.bound == iterations && record.payload == pack_decisions(want.info),
            "mode %d, frame %u: record slot %d count %d iterations %d", stream_mode, seq, record.slot, record.count,
            record.iterations);
      int crc = want.slot == 0 ? 1 : 0;
      check(record.crc == crc, "mode %d, frame %u: CRC result %d, expected %d", stream_mode, seq, record.crc, crc);
    }
    // Sequence 4 is the last frame of slot 0 and 5 the last of slot 1
    check(model.slot_in_flight(0, 4) && !model.slot_in_flight(0, 5) && model.slot_in_flight(1, 5) &&
              !model.slot_in_flight(1, 6),
          "mode %d: frames in flight per slot", stream_mode);
  }
  end("two slots: system model with two codes at N 1784");
}

void test_slot_table_errors() {
  begin("two slots: table error in one slot's region");
  SystemModel model(build_config("large"));
  Profile code = load("profile_r13_n1784.txt");
  std::vector<uint16_t> pi = make_perm(code);
  for (const auto& entry : profile_registers(code)) model.write(entry.first, entry.second, 0xf, kAllQuiesced);
  for (const auto& entry : profile_registers(code, 1)) model.write(entry.first, entry.second, 0xf, kAllQuiesced);
  model.write(reg::kProfSlot + reg::kSlotStride, reg::kProfSlotEnable | 223, 0xf, kAllQuiesced);

  // Load both tables, with two bits inverted in word 3 of slot 1 (RAM word 226)
  for (int slot = 0; slot < 2; ++slot) {
    model.write(reg::kPiAddr, slot == 0 ? 0 : reg::kPiAddrSlot, 0xf, kAllQuiesced);
    for (int k = 0; k < code.n; ++k) {
      if (slot == 1 && k == 24) model.write(reg::kPiInject, 5 | (9u << 8) | (3u << 16), 0xf, kAllQuiesced);
      model.write(reg::kPiData, pi[k], 0xf, kAllQuiesced);
    }
    model.write(reg::kPiCommit, 0, 0xf, kAllQuiesced);
    uint32_t ctrl = reg::kCtrlQuiesce | reg::kCtrlApply | (slot == 0 ? 0 : reg::kCtrlApplySlot);
    check(model.write(reg::kCtrl, ctrl, 0xf, kAllQuiesced).applied, "apply of slot %d refused", slot);
    model.apply_taken();
  }
  check(model.registers().word_errors(226) == 2 && model.registers().word_errors(3) == 0, "injected word misplaced");
  check(!model.table_uncorrectable(0) && model.table_uncorrectable(1) && !model.table_corrected(0),
        "uncorrectable flags per slot: %d %d", model.table_uncorrectable(0), model.table_uncorrectable(1));
  end("two slots: table error in one slot's region");
}

}  // namespace

int main(int argc, char** argv) {
  if (argc > 1) cases_dir = argv[1];
  auto started = std::chrono::steady_clock::now();
  test_units();
  test_labels();
  test_derandomizer();
  test_depuncturing();
  test_crc();
  test_permutations();
  test_channel_and_registers();
  test_round_trip();
  test_windows();
  test_channel_errors();
  test_saturated();
  test_stopping();
  test_high_snr();
  test_slot_apply_errors();
  test_slot_shared_apply();
  test_slot_regions();
  test_slot_table_access();
  test_slot_records();
  test_slot_acquisition();
  test_slot_tracking();
  test_slot_system();
  test_slot_table_errors();
  double seconds =
      std::chrono::duration<double>(std::chrono::steady_clock::now() - started).count();
  std::printf("[model] SUMMARY: %s (%d checks, %d failed, %.1f s)\n",
              failures == 0 ? "PASS" : "FAIL", checks, failures, seconds);
  return failures == 0 ? 0 : 1;
}
