// =============================================================================
// ref.cpp : transaction-level reference model of the cache and its TM rules
// =============================================================================
#include "ref.h"

#include <algorithm>

namespace stv {

namespace {

std::string hexs(uint64_t v) {
  char buf[24];
  snprintf(buf, sizeof buf, "%llx", (unsigned long long)v);
  return buf;
}

uint64_t lane_value(const OpP& op) {
  int offset = int(op->ld.addr & 7);
  return op->ld_rsp.data << (8 * offset);
}

// Accesses of the transaction, dropped when it starts and when it ends
void clear_accesses(RefThread& th) {
  th.spec.clear();
  th.read_lines.clear();
  th.touched.clear();
  th.counted.clear();
  th.written.clear();
  th.reads.clear();
}
}  // namespace

// =============================================================================
// Retry hint and TXSTAT prediction
// =============================================================================
int RefModel::retry_hint(const RefThread& th) const {
  if (th.consecutive >= kEscalateAborts) return RETRY_TOKEN;
  switch (th.cause) {
    case CAUSE_CONFLICT_EXT:
    case CAUSE_CONFLICT_SIB:
    case CAUSE_CONFLICT_SELF:
      return RETRY_NOW;
    default:
      return RETRY_NONE;
  }
}

TxRsp RefModel::predict_stat(int t) const {
  const RefThread& th = th_[t];
  TxRsp r;
  r.thread = t;
  r.op = OP_TXSTAT;
  r.status = th.doomed ? TX_ABORTED : TX_OK;
  r.depth = th.depth;
  r.cause = th.cause;
  r.code = th.code;
  r.conflict_valid = th.conflict_valid;
  r.conflict_addr = th.conflict_addr;
  r.retry = retry_hint(th);
  return r;
}

// =============================================================================
// Transactions
// =============================================================================
void RefModel::begin(int t, uint64_t cycle, bool constrained) {
  RefThread& th = th_[t];
  th.depth = 1;
  th.suspended = false;
  th.doomed = false;
  th.constrained = constrained;
  th.escalated = constrained && th.consecutive >= kEscalateAborts;
  th.serial = ++tx_serial_;
  th.start = cycle;
  clear_accesses(th);
  th.snoop_lines.clear();
  th.sibling_lines.clear();
  th.self_lines.clear();
  th.required_cause = CAUSE_NONE;
  th.required_why.clear();
  th.required_cycle = 0;
}

void RefModel::end_tx(int t, uint64_t cycle, bool committed) {
  RefThread& th = th_[t];
  if (committed) {
    std::vector<WordRef> writes;
    for (const auto& kv : th.spec) writes.push_back({kv.first, kv.second.second, kv.second.first});
    std::string why;
    if (!serial_.commit(t, cycle, th.reads, writes, why))
      STV_FAIL(cycle, "serializability: L1 thread %d: %s", t, why.c_str());
    ++stats_.commits[t];
    th.consecutive = 0;
    th.commit_point = cycle;
    th.commit_lines = th.touched;
  } else {
    ++stats_.aborts[t];
  }
  th.depth = 0;
  th.suspended = false;
  th.doomed = false;
  th.escalated = false;
  clear_accesses(th);
}

void RefModel::record_abort(int t, uint64_t cycle, int cause, uint64_t line, bool line_valid,
                            int code) {
  RefThread& th = th_[t];
  th.doomed = true;
  th.doom_cycle = cycle;
  th.cause = cause;
  th.code = code;
  th.conflict_valid = line_valid;
  th.conflict_addr = line_valid ? (line << kOffsetBits) : 0;
  th.addr_learned = line_valid || cause == CAUSE_EXPLICIT || cause == CAUSE_NEST_OVERFLOW;
  if (th.constrained && th.consecutive < kEscalateAborts) ++th.consecutive;
  ++stats_.causes[cause & 15];
}

void RefModel::require_abort(int t, int cause, const std::string& why, uint64_t cycle) {
  RefThread& th = th_[t];
  if (th.required_cause == CAUSE_NONE) {
    th.required_cause = cause;
    th.required_why = why;
    th.required_cycle = cycle;
  }
}

void RefModel::state_upset(int t, uint64_t line, uint64_t write) {
  RefThread& th = th_[t];
  const std::string why = "the state word of line 0x" + hexs(line << kOffsetBits) +
                          " held a parity upset from cycle " + std::to_string(write + 1);
  if (th.depth > 0 && !th.doomed && th.touched.count(line)) require_abort(t, CAUSE_TXS_PARITY, why, write);
  // The commit point is the cycle after the flash
  if (th.commit_point >= write + 2 && th.commit_lines.count(line))
    STV_FAIL(th.commit_point, "ref: thread %d committed, but %s, and the transaction had touched the line", t,
             why.c_str());
}

bool RefModel::cause_justified(int t, int cause, uint64_t cycle, std::string& why) const {
  const RefThread& th = th_[t];
  const RefThread& sib = th_[1 - t];
  (void)cycle;
  switch (cause) {
    case CAUSE_CONFLICT_EXT:
      if (!th.snoop_lines.empty()) return true;
      why = "CONFLICT_EXT with no snoop sent during the transaction";
      return false;
    case CAUSE_CONFLICT_SIB:
      if (!th.sibling_lines.empty()) return true;
      // A sibling miss issued again after its fill meets the line then
      for (uint64_t l : sib.loads_in_flight)
        if (th.touched.count(l)) return true;
      why = "CONFLICT_SIB with no sibling access to a line of the transaction";
      return false;
    case CAUSE_CONFLICT_SELF:
      if (!th.self_lines.empty()) return true;
      why = "CONFLICT_SELF with no untracked store of the thread to a line of its transaction";
      return false;
    case CAUSE_CAPACITY: {
      if (th.constrained && th.touched.size() > size_t(kConstrainedLines)) return true;
      std::map<int, int> per_set;
      for (uint64_t l : th.touched) ++per_set[set_of_line(l)];
      for (uint64_t l : sib.touched) ++per_set[set_of_line(l)];
      for (const auto& kv : per_set)
        if (kv.second > kWays) return true;
      why = "CAPACITY with " + std::to_string(th.touched.size()) +
            " lines and no set holding more lines than its ways";
      return false;
    }
    case CAUSE_NEST_OVERFLOW:
      if (th.pending_overflow > 0 || th.depth >= kMaxDepth) return true;
      why = "NEST_OVERFLOW below depth 15";
      return false;
    case CAUSE_EXPLICIT:
      if (th.pending_txabort > 0) return true;
      why = "EXPLICIT without a TXABORT";
      return false;
    case CAUSE_ECC:
      if (provoked.ecc || provoked.poison) return true;
      why = "ECC with no error injected";
      return false;
    case CAUSE_TXS_PARITY:
      if (provoked.parity) return true;
      why = "TXS_PARITY with no parity error injected";
      return false;
    case CAUSE_FABRIC:
      if (provoked.fabric) return true;
      why = "FABRIC with no fabric answer held back";
      return false;
    default:
      why = "abort cause " + std::to_string(cause) + " is not defined";
      return false;
  }
}

// =============================================================================
// Core port events
// =============================================================================
void RefModel::abort_note(uint64_t cycle, const AbortNote& note) {
  int t = note.thread & 1;
  RefThread& th = th_[t];
  bool begin_pending = false;
  for (const auto& op : th.pending) begin_pending |= op->st.op == OP_TXBEGIN;
  if (th.depth == 0 && !begin_pending) {
    STV_FAIL(cycle, "ref: abort note (%s) for thread %d outside a transaction", cause_name(note.cause), t);
    return;
  }
  if (th.doomed) {
    STV_FAIL(cycle, "ref: second abort note (%s) for one transaction of thread %d",
             cause_name(note.cause), t);
    return;
  }
  std::string why;
  if (!cause_justified(t, note.cause, cycle, why))
    STV_FAIL(cycle, "ref: thread %d abort note: %s", t, why.c_str());
  // Lines of sibling loads in flight become candidates for the address
  if (note.cause == CAUSE_CONFLICT_SIB)
    for (uint64_t l : th_[1 - t].loads_in_flight)
      if (th.touched.count(l)) th.sibling_lines.push_back(l);
  int code = note.cause == CAUSE_EXPLICIT ? -1 : 0;
  record_abort(t, cycle, note.cause, 0, false, code);
  // The address and code are read from the next response of the thread
  th.addr_learned = false;
}

// A store is performed some time after it is accepted, so a sibling store
// accepted before this thread touched the line, and not yet known to be
// performed, can still abort it.
void RefModel::note_touch(int t, uint64_t line, uint64_t cycle) {
  (void)cycle;
  RefThread& th = th_[t];
  const RefThread& sib = th_[1 - t];
  for (const auto& st : sib.unperformed)
    if (st.line == line) th.sibling_lines.push_back(line);
  // A tracked access also requests an abort of a sibling that holds the line
  RefThread& other = th_[1 - t];
  if (other.depth > 0 && other.touched.count(line)) other.sibling_lines.push_back(line);
}

// A TX response of thread t follows every earlier store of t being performed.
// A store performed over a line that the sibling had read before the store
// was accepted must have aborted the sibling.
void RefModel::performed(int t, uint64_t cycle) {
  RefThread& th = th_[t];
  RefThread& sib = th_[1 - t];
  serial_.perform_all(t, cycle);
  for (const auto& st : th.unperformed) {
    // Tracked stores of an aborted transaction may be dropped unperformed
    if (st.tracked && th.doomed) continue;
    if (sib.depth == 0 || sib.doomed || sib.escalated) continue;
    auto it = sib.read_lines.find(st.line);
    if (it != sib.read_lines.end() && it->second < st.cycle)
      require_abort(1 - t, CAUSE_CONFLICT_SIB,
                    "a sibling store to line 0x" + hexs(st.line) + " accepted at cycle " + std::to_string(st.cycle) +
                        " was performed over a line it had read",
                    cycle);
  }
  th.unperformed.clear();
  if (th.depth > 0 && !th.doomed)
    for (const auto& kv : th.spec) th.written.emplace(line_of(kv.first), cycle);
}

void RefModel::accept(uint64_t cycle, const OpP& op) {
  int t = op->thread;
  RefThread& th = th_[t];
  if (op->kind == Op::LOAD) {
    op->tracked = th.depth > 0 && !th.suspended;
    op->tx_serial = th.serial;
    op->spec_mask = 0;
    op->spec_value = 0;
    uint64_t waddr = word_addr(op->ld.addr);
    uint8_t mask = size_mask(op->ld.addr, op->ld.size);
    if (th.depth > 0 && !th.doomed) {
      auto it = th.spec.find(waddr);
      if (it != th.spec.end()) {
        op->spec_mask = uint8_t(it->second.second & mask);
        op->spec_value = it->second.first;
      }
    }
    uint64_t line = line_of(op->ld.addr);
    th.loads_in_flight.insert(line);
    if (op->tracked && !th.doomed) th.touched.insert(line);
    note_touch(t, line, cycle);
    // The load's conflict is decided in the next cycle, which may be the
    // cycle in which the writer's commit takes effect
    // Judged at the load's response: a tracked load whose own thread is
    // aborted by then returns LD_ABORTED and reads nothing.
    RefThread& other = th_[1 - t];
    op->holder_serial = 0;
    if (other.depth > 0 && !other.doomed && !other.escalated && other.written.count(line))
      op->holder_serial = other.serial;
    return;
  }
  th.pending.push_back(op);
  if (op->st.op == OP_TXABORT) ++th.pending_txabort;
  if (op->st.op == OP_TXBEGIN) {
    int begins = 0;
    for (const auto& q : th.pending) begins += q->st.op == OP_TXBEGIN;
    if (th.depth + begins > kMaxDepth) ++th.pending_overflow;
  }
  apply_stores(t, cycle);
}

void RefModel::apply_stores(int t, uint64_t cycle) {
  RefThread& th = th_[t];
  RefThread& sib = th_[1 - t];
  while (!th.pending.empty() && th.pending.front()->st.op == OP_ST) {
    OpP op = th.pending.front();
    th.pending.pop_front();
    uint64_t waddr = word_addr(op->st.addr);
    uint64_t line = line_of(op->st.addr);
    op->tracked = th.depth > 0 && !th.suspended;
    op->tx_serial = th.serial;
    th.unperformed.push_back({line, cycle, th.depth > 0 && !th.suspended});
    if (sib.depth > 0 && sib.touched.count(line)) sib.sibling_lines.push_back(line);
    if (op->tracked) note_touch(t, line, cycle);
    if (op->tracked) {
      if (th.doomed) continue;
      auto& slot = th.spec[waddr];
      uint64_t base = slot.second ? slot.first : serial_.committed(waddr);
      slot.first = merge_bytes(base, op->st.data, op->st.mask);
      slot.second |= op->st.mask;
      serial_.note_speculative(op->st.data);
      serial_.note_speculative(slot.first);
      th.touched.insert(line);
      th.counted.insert(line);
      if (th.constrained && th.counted.size() > size_t(kConstrainedLines))
        require_abort(t, CAUSE_CAPACITY, "constrained transaction touched a 33rd line");
    } else {
      serial_.plain_store(t, {waddr, op->st.mask, op->st.data}, cycle);
      if (th.depth > 0 && !th.doomed && th.touched.count(line)) {
        th.self_lines.push_back(line);
        bool definite = th.read_lines.count(line) != 0;
        for (const auto& kv : th.spec) definite |= line_of(kv.first) == line;
        if (definite)
          require_abort(t, CAUSE_CONFLICT_SELF, "untracked store to a line of its own transaction");
      }
    }
  }
}

void RefModel::load_response(uint64_t cycle, const OpP& op) {
  int t = op->thread;
  RefThread& th = th_[t];
  const LoadRsp& rsp = op->ld_rsp;
  auto inflight = th.loads_in_flight.find(line_of(op->ld.addr));
  if (inflight != th.loads_in_flight.end()) th.loads_in_flight.erase(inflight);
  if (rsp.thread != t) STV_FAIL(cycle, "ref: load response names thread %d for thread %d", rsp.thread, t);
  bool same_tx = op->tx_serial == th.serial && th.depth > 0;
  // A TXABORT can be answered before the loads that precede it, which then
  // respond after the note of a transaction that has already ended. A missed
  // load can wait through several later transactions.
  const auto closed = th.aborted_close.find(op->tx_serial);
  const bool ended_aborted = op->tracked && !same_tx && op->tx_serial && closed != th.aborted_close.end() &&
                             op->accept_cycle < closed->second;
  // The note is processed before the responses of its cycle
  bool doomed_before = (same_tx && th.doomed) || ended_aborted;
  if (rsp.status != LD_OK && rsp.data != 0)
    STV_FAIL(cycle, "ref: load 0x%llx returned %s with data 0x%016llx, zero expected",
             (unsigned long long)op->ld.addr, status_name(rsp.status), (unsigned long long)rsp.data);

  // With tag parity injected, a replayed load may have met a failing tag
  // copy, which finds no line and so decides no conflict (sections 4.4, 9.2)
  RefThread& holder = th_[1 - t];
  const bool looked_up = !(provoked.tag && rsp.status == LD_REPLAY);
  if (op->holder_serial && looked_up && rsp.status != LD_ABORTED && holder.serial == op->holder_serial &&
      holder.depth > 0 && !holder.doomed)
    require_abort(1 - t, CAUSE_CONFLICT_SIB,
                  "a sibling load of line 0x" + hexs(line_of(op->ld.addr)) + " was accepted at cycle " +
                      std::to_string(op->accept_cycle) + " while the line was in its write set",
                  op->accept_cycle + 1);
  op->holder_serial = 0;

  switch (rsp.status) {
    case LD_REPLAY:
      return;
    case LD_ABORTED:
      if (ended_aborted) return;
      if (!op->tracked || !same_tx || !th.doomed)
        STV_FAIL(cycle, "ref: load 0x%llx of thread %d returned ABORTED, but %s",
                 (unsigned long long)op->ld.addr, t,
                 !op->tracked ? "it is untracked" : "its transaction is not doomed");
      return;
    case LD_POISON:
      if (!provoked.ecc && !provoked.poison)
        STV_FAIL(cycle, "ref: load 0x%llx returned POISON with no error injected",
                 (unsigned long long)op->ld.addr);
      return;
    case LD_ERROR:
      if (!provoked.fabric)
        STV_FAIL(cycle, "ref: load 0x%llx returned ERROR with no fabric timeout provoked",
                 (unsigned long long)op->ld.addr);
      return;
    case LD_OK:
      break;
    default:
      STV_FAIL(cycle, "ref: load status %d is not defined", rsp.status);
      return;
  }

  ++stats_.loads_checked;
  if (op->tracked && doomed_before) {
    STV_FAIL(cycle, "ref: tracked load 0x%llx of thread %d returned OK in or after the cycle of its abort note",
             (unsigned long long)op->ld.addr, t);
    return;
  }

  uint64_t waddr = word_addr(op->ld.addr);
  uint8_t mask = size_mask(op->ld.addr, op->ld.size);
  uint64_t got = lane_value(op);
  uint64_t size_bits = op->ld.size == SIZE_8 ? ~uint64_t(0) : ((uint64_t(1) << (8 * size_bytes(op->ld.size))) - 1);
  if ((op->ld_rsp.data & ~size_bits) != 0)
    STV_FAIL(cycle, "ref: load 0x%llx size %d returned bits above its size: 0x%016llx",
             (unsigned long long)op->ld.addr, size_bytes(op->ld.size),
             (unsigned long long)op->ld_rsp.data);

  uint8_t spec_mask = op->spec_mask;
  bool doomed_since = same_tx ? th.doomed : (op->tx_serial != th.serial);
  if (spec_mask) {
    uint64_t m = byte_mask64(spec_mask);
    if ((got & m) != (op->spec_value & m)) {
      if (!doomed_since) {
        STV_FAIL(cycle, "ref: load 0x%llx of thread %d returned 0x%016llx, own transactional store holds 0x%016llx",
                 (unsigned long long)op->ld.addr, t, (unsigned long long)(got & m),
                 (unsigned long long)(op->spec_value & m));
        return;
      }
      spec_mask = 0;  // aborted meanwhile: the committed value is legal too
    }
  }
  uint8_t rest = uint8_t(mask & ~spec_mask);
  if (rest) {
    std::string why;
    WordRef seen{waddr, rest, got};
    if (!serial_.observe(t, seen, op->accept_cycle, cycle, why)) {
      STV_FAIL(cycle, "ref: load 0x%llx size %d of thread %d (%s): %s",
               (unsigned long long)op->ld.addr, size_bytes(op->ld.size), t,
               op->tracked ? "tracked" : "untracked", why.c_str());
      return;
    }
  }
  if (op->tracked && same_tx && !th.doomed) {
    uint64_t line = line_of(op->ld.addr);
    if (th.constrained && !th.counted.count(line) && th.counted.size() >= size_t(kConstrainedLines))
      STV_FAIL(cycle, "ref: load of a 33rd distinct line of a constrained transaction returned OK");
    th.counted.insert(line);
    if (!th.read_lines.count(line)) th.read_lines[line] = cycle;
    if (rest) th.reads.push_back({waddr, rest, got});
  }
}

void RefModel::tx_response(uint64_t cycle, const OpP& op) {
  int t = op->thread;
  RefThread& th = th_[t];
  apply_stores(t, cycle);
  if (th.pending.empty() || th.pending.front() != op) {
    STV_FAIL(cycle, "ref: thread %d TX response out of program order", t);
    return;
  }
  th.pending.pop_front();
  ++stats_.tx_checked;
  performed(t, cycle);
  const TxRsp& got = op->tx_rsp;
  int status = TX_OK;
  int depth_after = th.depth;

  bool doomed_before = th.doomed;
  switch (op->st.op) {
    case OP_TXBEGIN:
      if (th.pending_overflow > 0 && th.depth >= kMaxDepth) --th.pending_overflow;
      if (th.depth == 0) {
        // Snoops sent while the TXBEGIN was pending belong to the new
        // transaction, since the L1 may look them up after it began
        std::vector<std::pair<uint64_t, uint64_t>> early;
        for (const auto& s : th.snoop_lines)
          if (s.first >= op->accept_cycle) early.push_back(s);
        begin(t, cycle, op->st.constrained);
        th.snoop_lines = early;
        if (th.escalated && !token_held_)
          STV_FAIL(cycle, "ref: escalated TXBEGIN of thread %d answered before the token was granted", t);
        depth_after = 1;
        // An abort may already have hit the new transaction
        if (th_[t].doomed) status = TX_ABORTED;
      } else if (th.depth < kMaxDepth) {
        depth_after = ++th.depth;
      } else {
        if (!th.doomed) {
          STV_FAIL(cycle, "ref: thread %d NEST_OVERFLOW without an abort note in or before the response", t);
          record_abort(t, cycle, CAUSE_NEST_OVERFLOW, 0, false, 0);
          th.addr_learned = true;
        }
        status = TX_ABORTED;
      }
      break;
    case OP_TXEND:
      if (th.depth == 0) {
        status = TX_OK;
      } else if (th.depth > 1) {
        depth_after = --th.depth;
      } else {
        bool ok = !th.doomed;
        // The commit takes effect in the cycle before its response, and a
        // snoop answered in or after that cycle may have been decided after it.
        if (ok && got.status == TX_OK && th.required_cause != CAUSE_NONE && th.required_cycle + 1 < cycle)
          STV_FAIL(cycle, "ref: thread %d committed, but %s (%s)", t, th.required_why.c_str(),
                   cause_name(th.required_cause));
        if (ok && got.status == TX_ABORTED) {
          STV_FAIL(cycle, "ref: thread %d TXEND returned ABORTED without an abort note", t);
          ok = false;
        }
        end_tx(t, cycle, ok);
        if (!ok) th.aborted_close[th.serial] = op->accept_cycle;
        depth_after = 0;
      }
      break;
    case OP_TXABORT:
      if (th.pending_txabort > 0) --th.pending_txabort;
      if (th.depth > 0) {
        if (!th.doomed) {
          STV_FAIL(cycle, "ref: thread %d TXABORT without an abort note in or before the response", t);
          record_abort(t, cycle, CAUSE_EXPLICIT, 0, false, op->st.code);
          th.addr_learned = true;
        }
        end_tx(t, cycle, false);
        th.aborted_close[th.serial] = op->accept_cycle;
        status = TX_ABORTED;
        depth_after = 0;
      }
      break;
    case OP_TXSUSPEND:
      if (th.depth > 0) th.suspended = true;
      break;
    case OP_TXRESUME:
      if (th.depth > 0) th.suspended = false;
      break;
    default:
      break;
  }
  // A doomed thread answers every TX operation ABORTED
  if (doomed_before) status = TX_ABORTED;

  // An EXPLICIT abort noted before the response takes its code from the op
  if (th.cause == CAUSE_EXPLICIT && th.code < 0) th.code = op->st.code;
  if (th.cause != CAUSE_EXPLICIT) th.code = 0;

  // Learn the conflict address once, checking it against what could cause it
  if (!th.addr_learned) {
    th.addr_learned = true;
    if (got.conflict_valid) {
      uint64_t line = got.conflict_addr >> kOffsetBits;
      bool known = (got.conflict_addr & (kLineBytes - 1)) == 0;
      bool listed = false;
      if (th.cause == CAUSE_CONFLICT_EXT)
        for (const auto& s : th.snoop_lines) listed |= s.second == line;
      if (th.cause == CAUSE_CONFLICT_SIB)
        listed = std::find(th.sibling_lines.begin(), th.sibling_lines.end(), line) != th.sibling_lines.end();
      if (th.cause == CAUSE_CONFLICT_SELF)
        listed = std::find(th.self_lines.begin(), th.self_lines.end(), line) != th.self_lines.end();
      if (th.cause == CAUSE_ECC) listed = true;
      if (!known || !listed)
        STV_FAIL(cycle, "ref: thread %d conflict address 0x%llx is not a line that could cause %s", t,
                 (unsigned long long)got.conflict_addr, cause_name(th.cause));
      th.conflict_valid = true;
      th.conflict_addr = got.conflict_addr;
    } else {
      bool must = th.cause == CAUSE_CONFLICT_EXT || th.cause == CAUSE_CONFLICT_SIB ||
                  th.cause == CAUSE_CONFLICT_SELF || th.cause == CAUSE_ECC;
      if (must)
        STV_FAIL(cycle, "ref: thread %d %s abort without a conflict address", t, cause_name(th.cause));
      th.conflict_valid = false;
      th.conflict_addr = 0;
    }
  }

  TxRsp want = predict_stat(t);
  want.op = op->st.op;
  want.status = status;
  want.depth = depth_after;
  std::string diff;
  auto field = [&](const char* name, long long w, long long g) {
    if (w != g) diff += std::string(" ") + name + "=" + std::to_string(g) + " (expected " + std::to_string(w) + ")";
  };
  field("status", want.status, got.status);
  field("depth", want.depth, got.depth);
  field("cause", want.cause, got.cause);
  field("code", want.code, got.code);
  field("conflict_valid", want.conflict_valid, got.conflict_valid);
  field("conflict_addr", (long long)want.conflict_addr, (long long)got.conflict_addr);
  field("retry", want.retry, got.retry);
  if (!diff.empty())
    STV_FAIL(cycle, "ref: thread %d %s response:%s", t, op_name(op->st.op), diff.c_str());
  apply_stores(t, cycle);
}

// =============================================================================
// Fabric events
// =============================================================================
void RefModel::snoop_sent(uint64_t cycle, const FabSnp& snp) {
  snoop_sent_cycle_[snp.id] = cycle;
  for (int t = 0; t < 2; ++t) {
    RefThread& th = th_[t];
    bool begin_pending = false;
    for (const auto& op : th.pending) begin_pending |= op->st.op == OP_TXBEGIN;
    if (th.depth > 0 || begin_pending) th.snoop_lines.push_back({cycle, snp.line});
  }
}

void RefModel::snoop_answered(uint64_t cycle, const FabSnp& snp, int answer) {
  uint64_t sent = snoop_sent_cycle_.count(snp.id) ? snoop_sent_cycle_[snp.id] : cycle;

  // A snoop answered RETRY changes nothing, so it can no longer be the cause
  // or the conflict address of an abort
  if (answer == SRSP_RETRY) {
    const std::pair<uint64_t, uint64_t> entry(sent, snp.line);
    for (int t = 0; t < 2; ++t) {
      auto& lines = th_[t].snoop_lines;
      lines.erase(std::remove(lines.begin(), lines.end(), entry), lines.end());
    }
    return;
  }
  for (int t = 0; t < 2; ++t) {
    RefThread& th = th_[t];
    if (th.depth == 0 || th.doomed) continue;
    auto it = th.read_lines.find(snp.line);
    if (snp.op == SNP_INV && it != th.read_lines.end() && it->second < sent)
      require_abort(t, CAUSE_CONFLICT_EXT, "SNP_INV of line 0x" + hexs(snp.line) + " sent at cycle " +
                    std::to_string(sent) + " invalidated a line it had read", cycle);
    auto w = th.written.find(snp.line);
    if (w != th.written.end() && w->second < sent)
      require_abort(t, CAUSE_CONFLICT_EXT, "a snoop of line 0x" + hexs(snp.line) + " sent at cycle " +
                    std::to_string(sent) + " reached a line of its write set", cycle);
  }
}

void RefModel::reset(uint64_t cycle) {
  (void)cycle;
  for (int t = 0; t < 2; ++t) th_[t] = RefThread();
  serial_.drop_pending(0);
  serial_.drop_pending(1);
  snoop_sent_cycle_.clear();
  token_held_ = false;
}


}  // namespace stv
