// =============================================================================
// core.cpp : two-thread core model on the load and store ports
// =============================================================================
#include "core.h"

#include <algorithm>

namespace stv {

namespace {

// One request on the store port, a store or a transaction operation
OpP store_port_op(int thread, int code) {
  auto op = std::make_shared<Op>();
  op->kind = Op::STORE_PORT;
  op->thread = thread;
  op->st.thread = thread;
  op->st.op = code;
  return op;
}
}  // namespace

Core::Core() {
  for (auto& t : id_used_)
    for (auto& u : t) u = false;
}

OpP Core::push(const OpP& op) {
  prog_[op->thread].push_back(op);
  return op;
}

OpP Core::load(int thread, uint64_t addr, int size, int port) {
  auto op = std::make_shared<Op>();
  op->kind = Op::LOAD;
  op->thread = thread;
  op->port = port;
  op->ld.thread = thread;
  op->ld.addr = addr;
  op->ld.size = size;
  return push(op);
}

OpP Core::store(int thread, uint64_t addr, uint64_t data, uint8_t mask) {
  auto op = store_port_op(thread, OP_ST);
  op->st.addr = addr;
  op->st.data = data;
  op->st.mask = mask;
  return push(op);
}

OpP Core::txop(int thread, int txop, bool constrained, uint8_t code) {
  auto op = store_port_op(thread, txop);
  op->st.constrained = constrained;
  op->st.code = code;
  return push(op);
}

void Core::flush_program(int thread) { prog_[thread].clear(); }

void Core::reset() {
  for (int t = 0; t < 2; ++t) {
    prog_[t].clear();
    replay_[t].clear();
    loads_[t].clear();
    txs_[t].clear();
    presented_[t].clear();
    for (auto& u : id_used_[t]) u = false;
  }
  ld_slot_[0].reset();
  ld_slot_[1].reset();
  st_slot_.reset();
}

bool Core::idle(int t) const {
  return prog_[t].empty() && replay_[t].empty() && loads_[t].empty() && txs_[t].empty();
}

int Core::alloc_id(int thread) {
  for (int i = 0; i < 64; ++i) {
    int id = (next_id_[thread] + i) & 63;
    if (!id_used_[thread][id]) {
      id_used_[thread][id] = true;
      next_id_[thread] = (id + 1) & 63;
      return id;
    }
  }
  return -1;
}

// Loads wait for the response of every earlier TX operation except TXSTAT,
// so that each load is tracked or untracked without doubt. TXEND and TXABORT
// wait for every earlier load to respond, and the other TX operations only
// for the loads presented with them.
bool Core::load_gated(int thread) const {
  for (auto& op : txs_[thread]) {
    if (op->st.op == OP_TXSTAT || (loads_pass_txend && op->st.op == OP_TXEND)) continue;
    return true;
  }
  return false;
}

bool Core::waits_for_loads(int op) const {
  return op == OP_TXEND || (op == OP_TXABORT && !txabort_passes_loads);
}

bool Core::final_loads_pending(int thread) const {
  return !loads_[thread].empty() || !replay_[thread].empty();
}

bool Core::load_pending(int thread, uint64_t addr) const {
  auto same_word = [&](const OpP& op) { return op->kind == Op::LOAD && word_addr(op->ld.addr) == word_addr(addr); };
  return std::any_of(loads_[thread].begin(), loads_[thread].end(), same_word) ||
         std::any_of(replay_[thread].begin(), replay_[thread].end(), same_word) ||
         std::any_of(presented_[thread].begin(), presented_[thread].end(), same_word);
}

// A stream op goes after the whole program of its thread, so every earlier op
// must already be presented in this cycle, and none may be a TX operation
bool Core::streamable(int thread) const {
  for (auto& op : prog_[thread])
    if (!op->presented || (op->kind == Op::STORE_PORT && op->st.op != OP_ST)) return false;
  return true;
}

void Core::withdraw(const OpP& op) {
  int t = op->thread;
  if (op->kind == Op::LOAD) {
    int p = ld_slot_[0] == op ? 0 : 1;
    if (!op->accepted && op->replays == 0) id_used_[t][op->ld.id] = false;
    ld_slot_[p].reset();
  } else {
    st_slot_.reset();
  }
  op->presented = false;
  auto it = std::find(prog_[t].begin(), prog_[t].end(), op);
  if (it != prog_[t].end()) prog_[t].erase(it);
  auto at = std::find(presented_[t].begin(), presented_[t].end(), op);
  if (at != presented_[t].end()) presented_[t].erase(at);
}

// =============================================================================
// Presentation
// =============================================================================
void Core::present(DutInputs& in, uint64_t cycle) {
  in.ld_valid[0] = in.ld_valid[1] = false;
  in.st_valid = false;
  ld_slot_[0].reset();
  ld_slot_[1].reset();
  st_slot_.reset();
  presented_[0].clear();
  presented_[1].clear();
  cycle_ = cycle;
  if (!enabled || !in.rst_n) return;

  bool port_free[2] = {true, true};
  bool st_free = true;
  bool store_presented[2] = {false, false};
  rr_ ^= 1;
  for (int k = 0; k < 2; ++k) {
    int t = (rr_ + k) & 1;

    // Replayed loads first, they are older than anything in the program. A
    // replay waits for a TX response like a new load, because it is tracked
    // by the state at its new acceptance.
    for (auto& op : replay_[t]) {
      if (load_gated(t)) break;
      int p = op->issue_port;
      if (p < 0 || !port_free[p]) continue;
      port_free[p] = false;
      ld_slot_[p] = op;
      op->presented = true;
      presented_[t].push_back(op);
    }

    for (auto& op : prog_[t]) {
      if (op->not_before > cycle) break;
      if (op->kind == Op::LOAD) {
        // A load accepted with a store of its thread is ordered before it
        if (load_gated(t) || store_presented[t]) break;
        int p = op->port;
        if (p < 0) p = port_free[0] ? 0 : (port_free[1] ? 1 : -1);
        if (p < 0 || !port_free[p]) break;
        port_free[p] = false;
        ld_slot_[p] = op;
      } else {
        if (!st_free) break;
        if (waits_for_loads(op->st.op) && final_loads_pending(t)) break;
        bool older_loads_presented = false;
        for (auto& q : presented_[t]) older_loads_presented |= q->kind == Op::LOAD;
        if (op->st.op != OP_ST && older_loads_presented) break;
        st_free = false;
        st_slot_ = op;
        store_presented[t] = true;
      }
      op->presented = true;
      presented_[t].push_back(op);
      if (op->kind == Op::STORE_PORT && op->st.op != OP_ST) break;
    }
  }

  // Stream fill, loads before the store so that program order holds
  if (stream) {
    for (int p = 0; p < 2; ++p) {
      for (int k = 0; k < 2 && port_free[p]; ++k) {
        int t = (rr_ + p + k) & 1;
        if (!streamable(t) || load_gated(t) || store_presented[t]) continue;
        OpP op = stream(t, false);
        if (!op) continue;
        op->port = p;
        op->streamed = true;
        op->presented = true;
        port_free[p] = false;
        ld_slot_[p] = op;
        presented_[t].push_back(op);
      }
    }
    for (int k = 0; k < 2 && st_free; ++k) {
      int t = (rr_ + k) & 1;
      if (!streamable(t)) continue;
      OpP op = stream(t, true);
      if (!op) continue;
      op->streamed = true;
      op->presented = true;
      st_free = false;
      st_slot_ = op;
      store_presented[t] = true;
      presented_[t].push_back(op);
    }
  }

  for (int p = 0; p < 2; ++p) {
    if (!ld_slot_[p]) continue;
    auto& op = ld_slot_[p];
    if (!op->accepted && op->replays == 0) {
      int id = alloc_id(op->thread);
      if (id < 0) {
        ld_slot_[p].reset();
        continue;
      }
      op->ld.id = id;
      op->ld.thread = op->thread;
    }
    in.ld_valid[p] = true;
    in.ld[p] = op->ld;
  }
  if (st_slot_) {
    in.st_valid = true;
    in.st = st_slot_->st;
  }
}

// Keep program order: an op is presented only if every earlier op of its
// thread in this cycle is accepted too.
void Core::finalize(DutInputs& in, const DutOutputs& r) {
  bool store_refused = false;
  for (int t = 0; t < 2; ++t) {
    bool blocked = false;
    auto list = presented_[t];
    for (auto& op : list) {
      bool ready;
      if (op->kind == Op::LOAD) {
        int p = ld_slot_[0] == op ? 0 : 1;
        ready = r.ld_ready[p];
      } else {
        ready = r.st_ready[t];
      }
      bool is_replay = op->replays > 0 && op->kind == Op::LOAD;
      if (op->streamed && (blocked || !ready)) {
        if (!ready && op->kind == Op::LOAD) ++load_stalls;
        store_refused |= !ready && op->kind == Op::STORE_PORT;
        withdraw(op);
        if (op->kind == Op::LOAD)
          in.ld_valid[op->port] = false;
        else
          in.st_valid = false;
        continue;
      }
      if (blocked && !is_replay) {
        if (op->kind == Op::LOAD) {
          int p = ld_slot_[0] == op ? 0 : 1;
          if (!op->accepted && op->replays == 0) id_used_[t][op->ld.id] = false;
          ld_slot_[p].reset();
          in.ld_valid[p] = false;
        } else {
          st_slot_.reset();
          in.st_valid = false;
        }
        op->presented = false;
        continue;
      }
      if (!ready && !is_replay) blocked = true;
    }
  }

  // The other thread may use the store port while this one is not ready
  if (!st_slot_ || !r.st_ready[st_slot_->thread]) {
    for (int t = 0; t < 2; ++t) {
      if (st_slot_ && st_slot_->thread == t) continue;
      if (!r.st_ready[t]) continue;
      if (stream && streamable(t)) {
        OpP op = stream(t, true);
        if (!op) continue;
        if (st_slot_) st_slot_->presented = false;
        op->streamed = true;
        op->presented = true;
        st_slot_ = op;
        presented_[t].push_back(op);
        in.st_valid = true;
        in.st = op->st;
        break;
      }
      if (prog_[t].empty()) continue;
      auto& op = prog_[t].front();
      if (op->kind != Op::STORE_PORT || op->presented) continue;
      if (op->not_before > cycle_) continue;
      if (waits_for_loads(op->st.op) && final_loads_pending(t)) continue;
      bool loads_presented = false;
      for (auto& q : presented_[t]) loads_presented |= q->kind == Op::LOAD && q->presented;
      if (op->st.op != OP_ST && loads_presented) continue;
      if (st_slot_) st_slot_->presented = false;
      st_slot_ = op;
      op->presented = true;
      in.st_valid = true;
      in.st = op->st;
      break;
    }
  }
  if (store_refused && !st_slot_) ++store_stalls;
}

// =============================================================================
// Handshakes and responses
// =============================================================================
void Core::observe(const DutOutputs& out, uint64_t cycle) {
  // Abort notes first: they may doom loads answered in the same cycle
  for (int t = 0; t < 2; ++t) {
    if (!out.abort_valid[t]) continue;
    if (out.abort_note[t].thread != t)
      STV_FAIL(cycle, "core: abort note on channel %d names thread %d", t, out.abort_note[t].thread);
    STV_INFO(cycle, "core: abort note thread %d cause %s", t, cause_name(out.abort_note[t].cause));
    if (on_abort) on_abort(cycle, out.abort_note[t]);
  }

  for (int t = 0; t < 2; ++t) {
    if (!out.tx_rsp_valid[t]) continue;
    const TxRsp& rsp = out.tx_rsp[t];
    if (rsp.thread != t) STV_FAIL(cycle, "core: TX response on channel %d names thread %d", t, rsp.thread);
    if (txs_[t].empty()) {
      STV_FAIL(cycle, "core: TX response %s for thread %d with no TX operation outstanding",
               op_name(rsp.op), t);
      continue;
    }
    OpP op = txs_[t].front();
    txs_[t].pop_front();
    if (rsp.op != op->st.op)
      STV_FAIL(cycle, "core: thread %d expected a response to %s, got %s", t, op_name(op->st.op),
               op_name(rsp.op));
    op->tx_rsp = rsp;
    STV_INFO(cycle, "core: thread %d %s -> status %d depth %d cause %s", t, op_name(rsp.op), rsp.status, rsp.depth,
             cause_name(rsp.cause));
    op->done = true;
    op->done_cycle = cycle;
    if (on_tx_rsp) on_tx_rsp(cycle, op);
  }

  for (int p = 0; p < 2; ++p) {
    if (!out.ld_rsp_valid[p]) continue;
    const LoadRsp& rsp = out.ld_rsp[p];
    auto& list = loads_[rsp.thread & 1];
    auto it = std::find_if(list.begin(), list.end(),
                           [&](const OpP& o) { return o->ld.id == rsp.id; });
    if (it == list.end()) {
      STV_FAIL(cycle, "core: load response on port %d for thread %d id %d that is not outstanding",
               p, rsp.thread, rsp.id);
      continue;
    }
    OpP op = *it;
    if (op->issue_port != p)
      STV_FAIL(cycle, "core: load id %d issued on port %d answered on port %d", rsp.id,
               op->issue_port, p);
    op->ld_rsp = rsp;
    STV_INFO(cycle, "core: port %d thread %d load 0x%llx id %d -> %s 0x%llx", p, rsp.thread,
             (unsigned long long)op->ld.addr, rsp.id, status_name(rsp.status), (unsigned long long)rsp.data);
    if (rsp.status == LD_REPLAY) {
      ++loads_replayed;
      ++op->replays;
      if (op->replays > replay_limit)
        STV_FAIL(cycle, "core: load 0x%llx replayed %d times", (unsigned long long)op->ld.addr,
                 op->replays);
      list.erase(it);
      op->accepted = false;
      replay_[rsp.thread & 1].push_back(op);
      if (on_load_rsp) on_load_rsp(cycle, op);
      continue;
    }
    if (rsp.status == LD_OK) ++loads_ok;
    list.erase(it);
    id_used_[rsp.thread & 1][rsp.id & 63] = false;
    op->done = true;
    op->done_cycle = cycle;
    if (on_load_rsp) on_load_rsp(cycle, op);
  }

  // Accepts
  for (int p = 0; p < 2; ++p) {
    if (!ld_slot_[p]) ++load_slots_idle;
    if (!ld_slot_[p]) continue;
    OpP op = ld_slot_[p];
    if (!out.ld_ready[p]) {
      ++load_stalls;
      if (op->replays == 0 && !op->accepted) id_used_[op->thread][op->ld.id] = false;
      op->presented = false;
      continue;
    }
    int t = op->thread;
    op->accepted = true;
    op->accept_cycle = cycle;
    if (op->replays == 0) op->first_accept = cycle;
    op->issue_port = p;
    op->presented = false;
    if (op->replays > 0) {
      auto it = std::find(replay_[t].begin(), replay_[t].end(), op);
      if (it != replay_[t].end()) replay_[t].erase(it);
    } else {
      auto it = std::find(prog_[t].begin(), prog_[t].end(), op);
      if (it != prog_[t].end()) prog_[t].erase(it);
    }
    loads_[t].push_back(op);
    STV_INFO(cycle, "core: port %d accepts thread %d load 0x%llx size %d id %d", p, t, (unsigned long long)op->ld.addr,
             size_bytes(op->ld.size), op->ld.id);
    if (on_accept) on_accept(cycle, op);
  }
  if (!st_slot_) ++store_slots_idle;
  if (st_slot_) {
    OpP op = st_slot_;
    int t = op->thread;
    op->presented = false;
    if (!out.st_ready[t]) ++store_stalls;
    if (out.st_ready[t]) {
      op->accepted = true;
      op->accept_cycle = op->first_accept = cycle;
      auto it = std::find(prog_[t].begin(), prog_[t].end(), op);
      if (it != prog_[t].end()) prog_[t].erase(it);
      STV_INFO(cycle, "core: store port accepts thread %d %s 0x%llx data 0x%llx mask 0x%02x", t, op_name(op->st.op),
               (unsigned long long)op->st.addr, (unsigned long long)op->st.data, op->st.mask);
      if (op->st.op == OP_ST) {
        op->done = true;
        op->done_cycle = cycle;
        ++stores_accepted;
      } else {
        txs_[t].push_back(op);
      }
      if (on_accept) on_accept(cycle, op);
    }
  }
  for (int t = 0; t < 2; ++t)
    for (auto& op : presented_[t]) op->presented = false;
}

}  // namespace stv
