// =============================================================================
// inject.h : error injection through the APB registers, with its outcome list
// =============================================================================
#pragma once

#include <string>
#include <vector>

#include "env.h"

namespace stv {

struct Injection {
  uint64_t cycle = 0;
  uint64_t addr = 0;
  int bits = 1;
  int pos0 = 0;
  int pos1 = 0;
  std::string outcome;
  bool ok = false;
};

class Injector {
 public:
  explicit Injector(Env& env) : env_(env) {}

  // Arms a DATA injection, stores `value` to the word at `addr` (its line
  // owned and resident), and checks what a load of the word then returns.
  bool data_error(uint64_t addr, uint64_t value, int bits);

  // Register access check before any injection
  bool probe();
  void print() const;
  const std::vector<Injection>& list() const { return list_; }
  int single_missed() const;

 private:
  uint32_t read(uint32_t addr);
  Env& env_;
  std::vector<Injection> list_;
};

}  // namespace stv
