// =============================================================================
// core.h : two-thread core model on the load and store ports
// =============================================================================
#pragma once

#include <deque>
#include <functional>
#include <memory>
#include <vector>

#include "dut.h"

namespace stv {

struct Op {
  enum Kind { LOAD, STORE_PORT };
  Kind kind = LOAD;
  int thread = 0;
  int port = -1;  // load port wanted, -1 for either
  LoadReq ld;
  StoreReq st;
  uint64_t not_before = 0;
  bool streamed = false;  // made for a free slot, withdrawn if not accepted

  // Progress, filled by the core model
  bool presented = false;
  bool accepted = false;
  uint64_t first_accept = 0;
  uint64_t accept_cycle = 0;
  int issue_port = -1;
  int replays = 0;
  bool done = false;
  uint64_t done_cycle = 0;
  LoadRsp ld_rsp;
  TxRsp tx_rsp;

  // Filled by the reference model
  bool tracked = false;
  uint64_t tx_serial = 0;
  uint8_t spec_mask = 0;
  uint64_t spec_value = 0;
  bool checked = false;
  uint64_t holder_serial = 0;  // sibling transaction whose write set the load met
};
using OpP = std::shared_ptr<Op>;

class Core {
 public:
  Core();

  OpP load(int thread, uint64_t addr, int size = SIZE_8, int port = -1);
  OpP store(int thread, uint64_t addr, uint64_t data, uint8_t mask = 0xff);
  OpP txop(int thread, int op, bool constrained = false, uint8_t code = 0);
  OpP push(const OpP& op);

  // Drop the ops of a thread that are not yet presented
  void flush_program(int thread);
  // Reset in the core: everything outstanding is forgotten
  void reset();

  bool idle(int thread) const;
  bool idle() const { return idle(0) && idle(1); }
  size_t queued(int thread) const { return prog_[thread].size(); }
  size_t loads_in_flight(int thread) const { return loads_[thread].size(); }
  size_t tx_in_flight(int thread) const { return txs_[thread].size(); }
  // An earlier load of the thread to this word has not answered yet
  bool load_pending(int thread, uint64_t addr) const;

  // Per cycle: choose requests, then finalize them once readies are known
  void present(DutInputs& in, uint64_t cycle);
  void finalize(DutInputs& in, const DutOutputs& ready_sample);
  void observe(const DutOutputs& out, uint64_t cycle);

  // Observers (reference model)
  std::function<void(uint64_t, const OpP&)> on_accept;
  std::function<void(uint64_t, const OpP&)> on_load_rsp;
  std::function<void(uint64_t, const OpP&)> on_tx_rsp;
  std::function<void(uint64_t, const AbortNote&)> on_abort;

  // Random stream, asked for a load or a store whenever a slot is left free
  std::function<OpP(int thread, bool store)> stream;

  bool enabled = true;
  // Loads may follow an unanswered TXEND of their thread, which the core
  // rules allow and the default program order does not do
  bool loads_pass_txend = false;
  // TXABORT may leave while earlier loads of its thread are in flight, which
  // the core rules allow and the default program order does not do
  bool txabort_passes_loads = false;
  int replay_limit = 2000;
  uint64_t loads_ok = 0;
  uint64_t loads_replayed = 0;
  uint64_t stores_accepted = 0;
  uint64_t load_stalls = 0;   // presented loads not accepted
  uint64_t load_slots_idle = 0;  // load ports left without a request
  uint64_t store_stalls = 0;  // presented store-port ops not accepted
  uint64_t store_slots_idle = 0;  // cycles without a store-port request

 private:
  int alloc_id(int thread);
  bool load_gated(int thread) const;
  bool waits_for_loads(int op) const;
  bool final_loads_pending(int thread) const;
  bool streamable(int thread) const;
  void withdraw(const OpP& op);

  std::deque<OpP> prog_[2];
  std::deque<OpP> replay_[2];
  std::vector<OpP> loads_[2];
  std::deque<OpP> txs_[2];
  bool id_used_[2][64];
  int next_id_[2] = {0, 0};

  // This cycle's presentation
  OpP ld_slot_[2];
  OpP st_slot_;
  std::vector<OpP> presented_[2];
  int rr_ = 0;
  uint64_t cycle_ = 0;
};

}  // namespace stv
