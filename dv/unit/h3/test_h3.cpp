// =============================================================================
// test_h3.cpp : H3 hash against a regenerated table
// =============================================================================

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <random>

#include "Vtb_h3.h"
#include "verilated.h"

namespace {

// ----------------------------------------------------------------------------
// Reference table
// ----------------------------------------------------------------------------

// splitmix64 from the fixed seed, rows in order hash then key bit, each row the
// low 10 bits of one draw, draws with zero low 8 bits discarded.
constexpr uint64_t kSeed = 0x53545648544D0001ull;
constexpr int kHashes = 4;
constexpr int kKeyBits = 44;
constexpr int kKeys = 200000;

uint16_t table[kHashes][kKeyBits];

uint64_t splitmix64(uint64_t &state) {
  state += 0x9E3779B97F4A7C15ull;
  uint64_t z = state;
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

void build_table() {
  uint64_t state = kSeed;
  for (int hash = 0; hash < kHashes; ++hash) {
    int bit = 0;
    while (bit < kKeyBits) {
      const uint64_t value = splitmix64(state);
      if ((value & 0xFF) == 0) continue;
      table[hash][bit++] = static_cast<uint16_t>(value & 0x3FF);
    }
  }
}

unsigned h3(int hash, uint64_t key, int key_bits, int hash_bits) {
  unsigned result = 0;
  for (int bit = 0; bit < key_bits; ++bit) {
    if ((key >> bit) & 1) result ^= table[hash][bit];
  }
  return result & ((1u << hash_bits) - 1);
}

}  // namespace

int main(int argc, char **argv) {
  const uint64_t seed = (argc > 1) ? std::strtoull(argv[argc - 1], nullptr, 0) : 11;
  auto context = std::make_unique<VerilatedContext>();
  auto dut = std::make_unique<Vtb_h3>(context.get());
  build_table();
  std::mt19937_64 random(seed);
  long errors = 0;

  for (int trial = 0; trial < kKeys; ++trial) {
    uint64_t key = random() & ((uint64_t{1} << kKeyBits) - 1);
    if (trial < kKeyBits) key = uint64_t{1} << trial;
    dut->key_i = key;
    dut->eval();
    for (int hash = 0; hash < kHashes; ++hash) {
      const unsigned line = (dut->line_hash_o >> (8 * hash)) & 0xFF;
      const unsigned full = (dut->full_hash_o >> (10 * hash)) & 0x3FF;
      const unsigned small = (dut->small_hash_o >> (4 * hash)) & 0xF;
      const bool bad = line != h3(hash, key, 38, 8) || full != h3(hash, key, 44, 10) ||
                       small != h3(hash, key, 12, 4);
      if (bad && errors++ < 20) {
        std::printf("ERROR: key %011llx hash %d\n", static_cast<unsigned long long>(key), hash);
      }
    }
  }

  // Every row used by the signature must be non-zero
  for (int hash = 0; hash < kHashes; ++hash) {
    for (int bit = 0; bit < kKeyBits; ++bit) {
      if ((table[hash][bit] & 0xFF) == 0 && errors++ < 20) std::printf("ERROR: zero row\n");
    }
  }

  dut->final();
  std::printf("h3: %d keys through %d hashes at three sizes\n", kKeys, kHashes);
  if (errors != 0) {
    std::printf("FAIL unit-h3 (%ld errors)\n", errors);
    return 1;
  }
  std::printf("PASS unit-h3\n");
  return 0;
}
