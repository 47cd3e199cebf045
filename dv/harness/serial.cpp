// =============================================================================
// serial.cpp : serial memory image and serializability checker
// =============================================================================
#include "serial.h"

namespace stv {

namespace {
constexpr size_t kHistoryDepth = 24;
constexpr uint64_t kStaleWindow = 4096;

std::string hex(uint64_t v) {
  char buf[32];
  snprintf(buf, sizeof buf, "0x%016llx", (unsigned long long)v);
  return buf;
}
}  // namespace

Serial::Word& Serial::word(uint64_t waddr) {
  auto it = words_.find(waddr);
  if (it != words_.end()) return it->second;
  Word& w = words_[waddr];
  w.value = initial(waddr);
  w.history.push_back({0, w.value});
  return w;
}

uint64_t Serial::committed(uint64_t waddr) { return word(waddr).value; }

void Serial::set_value(Word& w, uint64_t value, uint64_t cycle) {
  w.value = value;
  w.history.push_back({cycle, value});
  while (w.history.size() > kHistoryDepth) w.history.pop_front();
}

// A store of one thread accepted before the last store of the other thread
// was known to be performed may have gone first, because a store that waits
// for a fill is performed only when the pipe takes it after the install.
void Serial::perform_prefix(Word& w, size_t count, uint64_t cycle) {
  uint64_t value = w.value;
  for (size_t i = 0; i < count && !w.pending.empty(); ++i) {
    const Pending& p = w.pending.front();
    const bool either = w.last_writer >= 0 && w.last_writer != p.writer && p.cycle < w.last_bound;
    if (either) {
      w.swapped = merge_bytes(merge_bytes(w.last_before, p.data, p.mask), w.last_data, w.last_mask);
      w.swapped_valid = true;
    } else if (w.swapped_valid) {
      w.swapped = merge_bytes(w.swapped, p.data, p.mask);
    }
    w.last_writer = p.writer;
    w.last_bound = cycle;
    w.last_before = value;
    w.last_data = p.data;
    w.last_mask = p.mask;
    value = merge_bytes(value, p.data, p.mask);
    w.pending.pop_front();
  }
  set_value(w, value, cycle);
  if (w.swapped_valid && w.swapped == w.value) w.swapped_valid = false;
}

void Serial::forget_order(Word& w) {
  w.last_writer = -1;
  w.swapped_valid = false;
}

// The other order of the last two plain stores explains `seen`, so it is
// taken as the order in which they were performed
bool Serial::take_swapped(Word& w, const WordRef& seen, int observer, uint64_t t0, uint64_t cycle) {
  if (!w.swapped_valid) return false;
  const int k = match_prefix(w, w.swapped, seen, observer, t0);
  if (k < 0) return false;
  const uint64_t swapped = w.swapped;
  forget_order(w);
  set_value(w, swapped, cycle);
  if (k > 0) perform_prefix(w, size_t(k), cycle);
  return true;
}

// Index of the pending-store prefix that explains `seen`, or -1. The
// observer sees exactly its own stores accepted before t0.
int Serial::match_prefix(const Word& w, const WordRef& seen, int observer, uint64_t t0) const {
  return match_prefix(w, w.value, seen, observer, t0);
}

int Serial::match_prefix(const Word& w, uint64_t base, const WordRef& seen, int observer,
                         uint64_t t0) const {
  uint64_t m = byte_mask64(seen.mask);
  uint64_t value = base;
  size_t need = 0;       // prefix must cover the observer's older stores
  size_t limit = w.pending.size();  // and stop before its newer ones
  for (size_t k = 0; k < w.pending.size(); ++k) {
    if (w.pending[k].writer != observer) continue;
    if (w.pending[k].cycle < t0)
      need = k + 1;
    else if (limit == w.pending.size())
      limit = k;
  }
  if (need == 0 && (value & m) == (seen.value & m)) return 0;
  for (size_t k = 0; k < limit; ++k) {
    value = merge_bytes(value, w.pending[k].data, w.pending[k].mask);
    if (k + 1 >= need && (value & m) == (seen.value & m)) return int(k + 1);
  }
  return -1;
}

bool Serial::commit(int writer, uint64_t cycle, const std::vector<WordRef>& reads,
                    const std::vector<WordRef>& writes, std::string& why) {
  ++commits_;
  if (writer < kWriterAgentBase) perform_all(writer, cycle);
  bool ok = true;
  for (const auto& r : reads) {
    ++checked_reads_;
    Word& w = word(r.waddr);
    int k = match_prefix(w, r, writer, ~uint64_t(0));
    if (k < 0 && take_swapped(w, r, writer, ~uint64_t(0), cycle)) continue;
    if (k < 0) {
      uint64_t m = byte_mask64(r.mask);
      why = "commit of writer " + std::to_string(writer) + " read " + hex(r.value & m) + " at " +
            hex(r.waddr) + " but the serial image holds " + hex(w.value & m);
      if (is_speculative(r.value)) why += " (the value read was speculative)";
      ok = false;
      break;
    }
    if (k > 0) perform_prefix(w, size_t(k), cycle);
  }
  for (const auto& wr : writes) {
    speculative_.erase(wr.value);
    Word& w = word(wr.waddr);
    forget_order(w);
    w.commit_cycle = cycle;
    w.before_commit = w.value;
    w.commit_data = wr.value;
    w.commit_mask = wr.mask;
    set_value(w, merge_bytes(w.value, wr.value, wr.mask), cycle);
    w.after_commit = w.value;
    speculative_.erase(w.value);
  }
  return ok;
}

void Serial::plain_store(int writer, const WordRef& store, uint64_t cycle) {
  word(store.waddr).pending.push_back({writer, store.value, store.mask, cycle});
}

void Serial::perform_all(int writer, uint64_t cycle) {
  for (auto& kv : words_) {
    Word& w = kv.second;
    size_t last = 0;
    for (size_t k = 0; k < w.pending.size(); ++k)
      if (w.pending[k].writer == writer) last = k + 1;
    if (last) perform_prefix(w, last, cycle);
  }
}

void Serial::drop_pending(int writer) {
  for (auto& kv : words_) {
    auto& pend = kv.second.pending;
    for (auto it = pend.begin(); it != pend.end();) {
      if (it->writer == writer)
        it = pend.erase(it);
      else
        ++it;
    }
  }
}

bool Serial::observe(int observer, const WordRef& seen, uint64_t t0, uint64_t cycle,
                     std::string& why) {
  Word& w = word(seen.waddr);
  int k = match_prefix(w, seen, observer, t0);
  if (k > 0) {
    // A thread sees its own stores before they are performed, so only a
    // store of another writer seen here proves the prefix performed.
    bool foreign = false;
    for (int i = 0; i < k; ++i) foreign |= w.pending[size_t(i)].writer != observer;
    if (foreign) perform_prefix(w, size_t(k), cycle);
  }
  if (k >= 0) return true;
  if (take_swapped(w, seen, observer, t0, cycle)) return true;

  bool own_older = false;
  for (const auto& p : w.pending) own_older |= p.writer == observer && p.cycle < t0;
  uint64_t m = byte_mask64(seen.mask);
  if (!own_older) {
    for (size_t i = 0; i < w.history.size(); ++i) {
      uint64_t until = (i + 1 < w.history.size()) ? w.history[i + 1].first : cycle;
      if (until + 1 >= t0 && (w.history[i].second & m) == (seen.value & m)) return true;
    }
  }
  why = "read " + hex(seen.value & m) + " at " + hex(seen.waddr) + ", expected " +
        hex(w.value & m);
  if (!w.pending.empty()) why += " or a pending plain store";
  if (is_speculative(seen.value)) why += " (speculative data of an uncommitted transaction)";
  return false;
}

bool Serial::check_outgoing(uint64_t waddr, uint64_t value, uint64_t cycle, std::string& why,
                            uint64_t fixed) {
  WordRef seen{waddr, 0xff, value};
  Word& w = word(waddr);

  // A writeback read before a commit that wrote the word shows pending plain
  // stores applied to the older image, so they are ordered before the commit
  // rather than after it.
  if (w.commit_cycle > fixed && w.value == w.after_commit && !w.history.empty() &&
      w.history.back().first == w.commit_cycle) {
    int early = match_prefix(w, w.before_commit, seen, -1, 0);
    if (early > 0) {
      uint64_t image = w.before_commit;
      for (int i = 0; i < early; ++i) {
        image = merge_bytes(image, w.pending.front().data, w.pending.front().mask);
        w.pending.pop_front();
      }
      image = merge_bytes(image, w.commit_data, w.commit_mask);
      if (image != w.value) {
        set_value(w, image, cycle);
        w.after_commit = w.value;
      }
      return true;
    }
  }

  int k = match_prefix(w, seen, -1, 0);
  if (k > 0) perform_prefix(w, size_t(k), cycle);
  if (k >= 0) return true;
  if (take_swapped(w, seen, -1, 0, cycle)) return true;

  // A writeback that lost a race with a newer owner carries an older value,
  // which the home node discards.
  for (size_t i = 0; i < w.history.size(); ++i) {
    uint64_t until = (i + 1 < w.history.size()) ? w.history[i + 1].first : cycle;
    if (until + kStaleWindow >= cycle && w.history[i].second == value) return true;
  }
  if (is_speculative(value)) {
    why = "speculative value " + hex(value) + " of " + hex(waddr) + " left the cache";
  } else {
    why = "outgoing data " + hex(value) + " of " + hex(waddr) + ", serial image holds " +
          hex(w.value);
  }
  return false;
}

void Serial::revert(uint64_t waddr, uint64_t value, uint64_t cycle) {
  Word& w = word(waddr);
  forget_order(w);
  if (w.value != value) set_value(w, value, cycle);
}

}  // namespace stv
