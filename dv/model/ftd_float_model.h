// Floating-point turbo decoder

#pragma once

#include <cstdint>
#include <vector>

#include "ftd_engine_model.h"

namespace ftd {

struct FloatOptions {
  int iterations = 10;       // iterations when no stop applies
  bool stop_on_crc = false;  // stop after a constituent-1 half whose CRC passes
  bool max_log = false;      // max-log with the small build's 3/4 extrinsic scaling
};

struct FloatResult {
  std::vector<uint8_t> bits;  // N decisions of the last constituent-1 half
  int iterations = 0;
  bool crc_pass = false;
  std::vector<int> errors_per_iteration;  // decisions differing from reference, if given
};

// Decode from the received codeword LLRs, log(P(0) / P(1)) in transmission
// order, before derandomizing (derandomized here as the engine does). The
// code, puncturing, tail and permutation come from params; the fixed-point
// fields (kappa, V, correction table) are not used.
FloatResult float_decode(const EngineParams& params, const std::vector<double>& llr,
                         const FloatOptions& options,
                         const std::vector<uint8_t>* reference = nullptr);

}  // namespace ftd
