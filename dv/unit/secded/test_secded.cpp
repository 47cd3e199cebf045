// =============================================================================
// test_secded.cpp : SECDED encoder and decoder against a C++ reference
// =============================================================================

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <random>
#include <string>

#include "Vtb_secded.h"
#include "verilated.h"

namespace {

// ----------------------------------------------------------------------------
// Reference code
// ----------------------------------------------------------------------------

// Columns built from the rule in the datasheet, not from the RTL table. Data
// bits 0 to 55 take the weight-3 bytes in ascending order, data bits 56 to 63
// take 0x1F rotated left by 0 to 7, and check bit k has the column 1 << k.
constexpr int kDataBits = 64;
constexpr int kCodeBits = 72;
constexpr uint8_t kPoisonSyndrome = 0xFF;
constexpr int kPoisonAliasPairs = 8;
constexpr int kWords = 1000;

uint8_t column[kCodeBits];

void build_columns() {
  int next = 0;
  for (int value = 0; value < 256; ++value) {
    if (__builtin_popcount(value) == 3) column[next++] = static_cast<uint8_t>(value);
  }
  for (int shift = 0; shift < 8; ++shift) {
    column[next++] = static_cast<uint8_t>(((0x1F << shift) | (0x1F >> (8 - shift))) & 0xFF);
  }
  for (int row = 0; row < 8; ++row) column[next++] = static_cast<uint8_t>(1 << row);
  if (next != kCodeBits) std::abort();
}

struct Code {
  uint64_t data;
  uint8_t check;
};

uint8_t check_of(uint64_t data) {
  uint8_t check = 0;
  for (int bit = 0; bit < kDataBits; ++bit) {
    if ((data >> bit) & 1) check ^= column[bit];
  }
  return check;
}

Code encode(uint64_t data, bool poison) {
  return Code{data, static_cast<uint8_t>(check_of(data) ^ (poison ? kPoisonSyndrome : 0))};
}

Code flip(Code code, int bit) {
  if (bit < kDataBits) {
    code.data ^= uint64_t{1} << bit;
  } else {
    code.check ^= static_cast<uint8_t>(1 << (bit - kDataBits));
  }
  return code;
}

enum class Outcome { kClean, kCorrected, kUncorrectable, kPoison };

struct Decoded {
  uint64_t data;
  bool nonzero;
  Outcome outcome;
};

Decoded decode(Code code) {
  const uint8_t syndrome = check_of(code.data) ^ code.check;
  Decoded result{code.data, syndrome != 0, Outcome::kClean};
  if (syndrome == 0) return result;
  if (syndrome == kPoisonSyndrome) {
    result.outcome = Outcome::kPoison;
    return result;
  }
  for (int bit = 0; bit < kCodeBits; ++bit) {
    if (column[bit] == syndrome) {
      if (bit < kDataBits) result.data ^= uint64_t{1} << bit;
      result.outcome = Outcome::kCorrected;
      return result;
    }
  }
  result.outcome = Outcome::kUncorrectable;
  return result;
}

// ----------------------------------------------------------------------------
// Design access
// ----------------------------------------------------------------------------

Vtb_secded *dut = nullptr;
long errors = 0;

void report(const std::string &what) {
  if (errors < 20) std::printf("ERROR: %s\n", what.c_str());
  ++errors;
}

Decoded run_decoder(Code code) {
  dut->code_i[0] = static_cast<uint32_t>(code.data);
  dut->code_i[1] = static_cast<uint32_t>(code.data >> 32);
  dut->code_i[2] = code.check;
  dut->eval();
  Decoded result{dut->data_o, dut->syndrome_nonzero_o != 0, Outcome::kClean};
  const int flags = dut->corrected_o + dut->uncorrectable_o + dut->poison_o;
  if (flags > 1) report("more than one decoder flag");
  if (dut->corrected_o) result.outcome = Outcome::kCorrected;
  if (dut->uncorrectable_o) result.outcome = Outcome::kUncorrectable;
  if (dut->poison_o) result.outcome = Outcome::kPoison;
  return result;
}

Code run_encoder(uint64_t data, bool poison) {
  dut->data_i = data;
  dut->poison_i = poison;
  dut->eval();
  const uint64_t code_data = (uint64_t{dut->code_o[1]} << 32) | dut->code_o[0];
  return Code{code_data, static_cast<uint8_t>(dut->code_o[2])};
}

void compare(Code code, const char *what) {
  const Decoded want = decode(code);
  const Decoded got = run_decoder(code);
  if (got.data != want.data || got.nonzero != want.nonzero || got.outcome != want.outcome) {
    char text[160];
    std::snprintf(text, sizeof text, "%s: code %02x_%016llx outcome %d want %d", what, code.check,
                  static_cast<unsigned long long>(code.data), static_cast<int>(got.outcome),
                  static_cast<int>(want.outcome));
    report(text);
  }
}

}  // namespace

int main(int argc, char **argv) {
  const uint64_t seed = (argc > 1) ? std::strtoull(argv[argc - 1], nullptr, 0) : 11;
  auto context = std::make_unique<VerilatedContext>();
  auto model = std::make_unique<Vtb_secded>(context.get());
  dut = model.get();
  build_columns();
  std::mt19937_64 random(seed);

  long alias_pairs_total = 0;
  long poison_single_corrected = 0;
  long checked = 0;

  for (int word = 0; word < kWords; ++word) {
    uint64_t data = random();
    if (word == 0) data = 0;
    if (word == 1) data = ~uint64_t{0};

    // Encoder, clean and poison forms
    for (int poison = 0; poison < 2; ++poison) {
      const Code want = encode(data, poison != 0);
      const Code got = run_encoder(data, poison != 0);
      if (got.data != want.data || got.check != want.check) report("encoder mismatch");
    }

    const Code clean = encode(data, false);
    const Code poisoned = encode(data, true);

    // Clean and poison words
    {
      const Decoded got = run_decoder(clean);
      if (got.outcome != Outcome::kClean || got.nonzero || got.data != data) report("clean word");
      const Decoded poison_got = run_decoder(poisoned);
      if (poison_got.outcome != Outcome::kPoison || !poison_got.nonzero || poison_got.data != data) {
        report("poison word not reported as poison");
      }
      checked += 2;
    }

    // Every single-bit error
    for (int bit = 0; bit < kCodeBits; ++bit) {
      const Decoded got = run_decoder(flip(clean, bit));
      if (got.outcome != Outcome::kCorrected || got.data != data || !got.nonzero) {
        report("single-bit error at " + std::to_string(bit) + " not corrected");
      }
      ++checked;
    }

    // Every double-bit error
    int alias_pairs = 0;
    for (int first = 0; first < kCodeBits; ++first) {
      for (int second = first + 1; second < kCodeBits; ++second) {
        const Code code = flip(flip(clean, first), second);
        const bool alias = (column[first] ^ column[second]) == kPoisonSyndrome;
        const Decoded got = run_decoder(code);
        const Outcome want = alias ? Outcome::kPoison : Outcome::kUncorrectable;
        if (got.outcome != want || !got.nonzero) {
          report("double-bit error at " + std::to_string(first) + "," + std::to_string(second));
        }
        alias_pairs += alias ? 1 : 0;
        ++checked;
      }
    }
    if (alias_pairs != kPoisonAliasPairs) report("poison alias pairs " + std::to_string(alias_pairs));
    alias_pairs_total += alias_pairs;

    // One more flip on a poisoned word, against the reference
    for (int bit = 0; bit < kCodeBits; ++bit) {
      const Code code = flip(poisoned, bit);
      compare(code, "poison plus one");
      poison_single_corrected += decode(code).outcome == Outcome::kCorrected ? 1 : 0;
      ++checked;
    }

    // Random triple-bit errors, against the reference
    for (int trial = 0; trial < 64; ++trial) {
      const int first = static_cast<int>(random() % kCodeBits);
      int second = static_cast<int>(random() % kCodeBits);
      int third = static_cast<int>(random() % kCodeBits);
      if (second == first || third == first || third == second) continue;
      compare(flip(flip(flip(clean, first), second), third), "triple");
      ++checked;
    }
  }

  model->final();
  std::printf("secded: %d words, %ld decodes, %d poison alias pairs per word, "
              "%ld of %d poison-plus-one patterns miscorrected per word\n",
              kWords, checked, alias_pairs_total / kWords, poison_single_corrected / kWords, kCodeBits);
  if (errors != 0 || alias_pairs_total != long{kPoisonAliasPairs} * kWords) {
    std::printf("FAIL unit-secded (%ld errors)\n", errors);
    return 1;
  }
  std::printf("PASS unit-secded\n");
  return 0;
}
