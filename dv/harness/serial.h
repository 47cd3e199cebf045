// =============================================================================
// serial.h : serial memory image and serializability checker
// =============================================================================
#pragma once

#include <deque>
#include <string>
#include <unordered_map>
#include <unordered_set>
#include <vector>

#include "common.h"

namespace stv {

// Writers: L1 threads are 0 and 1, other agents are 2 and up.
constexpr int kWriterAgentBase = 2;

struct WordRef {
  uint64_t waddr = 0;
  uint8_t mask = 0;
  uint64_t value = 0;
};

class Serial {
 public:
  explicit Serial(uint64_t seed) : seed_(seed) {}

  uint64_t initial(uint64_t waddr) const { return mix64(waddr ^ (seed_ * 0x5bd1e995ull)); }
  uint64_t committed(uint64_t waddr);

  // One commit point: reads are checked against the image, then writes apply.
  bool commit(int writer, uint64_t cycle, const std::vector<WordRef>& reads,
              const std::vector<WordRef>& writes, std::string& why);

  // Plain stores of the L1 threads are pending until observed or ordered.
  void plain_store(int writer, const WordRef& store, uint64_t cycle);
  void perform_all(int writer, uint64_t cycle);
  void drop_pending(int writer);

  // A value seen outside a transaction between t0 and now
  bool observe(int observer, const WordRef& seen, uint64_t t0, uint64_t cycle, std::string& why);

  // Data leaving the L1 on the fabric (writebacks and snoop data). A
  // writeback's data was read from the line before its REQ was sent, at
  // cycle `fixed`.
  bool check_outgoing(uint64_t waddr, uint64_t value, uint64_t cycle, std::string& why,
                      uint64_t fixed = ~uint64_t(0));

  // Speculative values, unique per store, to name a leak when one is seen
  void note_speculative(uint64_t value) { speculative_.insert(value); }
  bool is_speculative(uint64_t value) const { return speculative_.count(value) != 0; }

  // The L1 lost its lines in reset: words fall back to what memory holds.
  void revert(uint64_t waddr, uint64_t value, uint64_t cycle);

  uint64_t commits() const { return commits_; }
  uint64_t checked_reads() const { return checked_reads_; }

 private:
  struct Pending {
    int writer;
    uint64_t data;
    uint8_t mask;
    uint64_t cycle;
  };
  struct Word {
    uint64_t value = 0;
    std::deque<std::pair<uint64_t, uint64_t>> history;  // (from cycle, value)
    std::deque<Pending> pending;
    // Last commit that wrote the word
    uint64_t commit_cycle = 0;
    uint64_t before_commit = 0;
    uint64_t after_commit = 0;
    uint64_t commit_data = 0;
    uint8_t commit_mask = 0;
    // Last plain store performed. Two plain stores of different threads
    // that were both pending may have been performed in either order, so
    // `swapped` is the value the other order gives.
    int last_writer = -1;
    uint64_t last_bound = 0;
    uint64_t last_before = 0;
    uint64_t last_data = 0;
    uint8_t last_mask = 0;
    bool swapped_valid = false;
    uint64_t swapped = 0;
  };
  Word& word(uint64_t waddr);
  void set_value(Word& w, uint64_t value, uint64_t cycle);
  void perform_prefix(Word& w, size_t count, uint64_t cycle);
  void forget_order(Word& w);
  bool take_swapped(Word& w, const WordRef& seen, int observer, uint64_t t0, uint64_t cycle);
  int match_prefix(const Word& w, const WordRef& seen, int observer, uint64_t t0) const;
  int match_prefix(const Word& w, uint64_t base, const WordRef& seen, int observer, uint64_t t0) const;

  uint64_t seed_;
  std::unordered_map<uint64_t, Word> words_;
  std::unordered_set<uint64_t> speculative_;
  uint64_t commits_ = 0;
  uint64_t checked_reads_ = 0;
};

inline uint64_t merge_bytes(uint64_t base, uint64_t data, uint8_t mask) {
  uint64_t m = 0;
  for (int b = 0; b < 8; ++b)
    if ((mask >> b) & 1) m |= uint64_t(0xff) << (8 * b);
  return (base & ~m) | (data & m);
}

inline uint64_t byte_mask64(uint8_t mask) { return merge_bytes(0, ~uint64_t(0), mask); }

}  // namespace stv
