// Permutation tables for the extrinsic access testbench

#include <cstdint>
#include <cstdio>
#include <vector>

#include "ftd_code.h"

namespace {

constexpr int kTableRandom = 0;
constexpr int kTableHarness = 1;
constexpr int kTableAdverse = 2;

std::vector<uint16_t> loaded;

// Long runs of steps in one bank: pi(k) = 8 (k mod M) + floor(k / M), N = 8M
std::vector<uint16_t> adverse_table(int n) {
  std::vector<uint16_t> pi;
  if (n % 8 != 0) return pi;
  int m = n / 8;
  pi.resize(n);
  for (int k = 0; k < n; ++k) pi[k] = static_cast<uint16_t>(8 * (k % m) + k / m);
  return pi;
}

}  // namespace

// Build a table, return 1 when it is a permutation of 0 .. n - 1
extern "C" int tb_xbank_load_table(int kind, int n, int seed) {
  switch (kind) {
    case kTableRandom:
      loaded = ftd::perm_random(n, static_cast<uint64_t>(seed));
      break;
    case kTableHarness:
      loaded = ftd::perm_ccsds(n);
      break;
    case kTableAdverse:
      loaded = adverse_table(n);
      break;
    default:
      loaded.clear();
      break;
  }
  if (!ftd::is_permutation(loaded, n)) {
    std::printf("table kind %d at N = %d is not a permutation\n", kind, n);
    return 0;
  }
  return 1;
}

extern "C" int tb_xbank_table_entry(int k) {
  if (k < 0 || k >= static_cast<int>(loaded.size())) return -1;
  return loaded[k];
}
