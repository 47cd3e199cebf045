// =============================================================================
// ref.h : transaction-level reference model of the cache and its TM rules
// =============================================================================
#pragma once

#include <deque>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "core.h"
#include "serial.h"

namespace stv {

// What the harness knows it caused, so that an abort cause can be judged
struct Provocations {
  bool ecc = false;        // uncorrectable data or poison injected
  bool parity = false;     // state-word or signature parity injected
  bool fabric = false;     // answers held back past two timeouts
  bool poison = false;     // poison sent on RDAT
  bool tag = false;        // tag parity injected
};

struct RefThread {
  // Architectural state, as the responses have shown it
  int depth = 0;
  bool suspended = false;
  bool doomed = false;
  bool constrained = false;
  bool escalated = false;
  int consecutive = 0;

  // Last abort record
  int cause = CAUSE_NONE;
  int code = 0;
  bool conflict_valid = false;
  uint64_t conflict_addr = 0;

  // Current transaction
  uint64_t serial = 0;
  uint64_t start = 0;
  uint64_t doom_cycle = 0;
  std::map<uint64_t, std::pair<uint64_t, uint8_t>> spec;  // word -> (data, mask)
  std::map<uint64_t, uint64_t> read_lines;                 // line -> first OK response cycle
  std::set<uint64_t> touched;   // every line a tracked access was accepted for
  std::set<uint64_t> counted;   // lines with R or W surely set
  std::map<uint64_t, uint64_t> aborted_close;  // aborted serial -> acceptance of the TX operation that ended it
  uint64_t commit_point = 0;            // of the last committed transaction
  std::set<uint64_t> commit_lines;      // lines that transaction touched
  std::vector<WordRef> reads;
  std::vector<std::pair<uint64_t, uint64_t>> snoop_lines;  // (cycle, line) seen during the TX
  std::vector<uint64_t> sibling_lines;
  std::vector<uint64_t> self_lines;
  // Stores accepted since the thread's last TX response, which performs them
  struct Unperformed {
    uint64_t line;
    uint64_t cycle;
    bool tracked;
  };
  std::vector<Unperformed> unperformed;
  std::multiset<uint64_t> loads_in_flight;  // lines of accepted loads not yet answered
  std::map<uint64_t, uint64_t> written;  // line -> cycle its tracked store was surely performed
  int required_cause = CAUSE_NONE;
  std::string required_why;
  uint64_t required_cycle = 0;
  bool addr_learned = true;  // conflict address of the last abort still to be read

  // Store-port ops accepted but not yet applied, in program order
  std::deque<OpP> pending;
  int pending_txabort = 0;
  int pending_overflow = 0;
};

struct RefStats {
  uint64_t commits[2] = {0, 0};
  uint64_t aborts[2] = {0, 0};
  uint64_t causes[16] = {0};
  uint64_t loads_checked = 0;
  uint64_t tx_checked = 0;
};

class RefModel {
 public:
  explicit RefModel(Serial& serial) : serial_(serial) {}

  // Core port events
  void accept(uint64_t cycle, const OpP& op);
  void load_response(uint64_t cycle, const OpP& op);
  void tx_response(uint64_t cycle, const OpP& op);
  void abort_note(uint64_t cycle, const AbortNote& note);

  // Fabric events
  void snoop_sent(uint64_t cycle, const FabSnp& snp);
  void snoop_answered(uint64_t cycle, const FabSnp& snp, int answer);
  void token(uint64_t cycle, bool held) { token_held_ = held; (void)cycle; }

  void reset(uint64_t cycle);

  const RefThread& thread(int t) const { return th_[t]; }
  const RefStats& stats() const { return stats_; }
  Provocations provoked;
  // Predicted fields for a TXSTAT in the current state
  TxRsp predict_stat(int t) const;
  // The state word of the line took a parity upset in cycle `write`. A flash
  // of thread t that clears the line after that cycle must abort t with
  // TXS_PARITY, so no such commit may stand, earlier or later.
  void state_upset(int t, uint64_t line, uint64_t write);

 private:
  void apply_stores(int t, uint64_t cycle);
  void note_touch(int t, uint64_t line, uint64_t cycle);
  void performed(int t, uint64_t cycle);
  void begin(int t, uint64_t cycle, bool constrained);
  void end_tx(int t, uint64_t cycle, bool committed);
  void record_abort(int t, uint64_t cycle, int cause, uint64_t line, bool line_valid, int code);
  bool cause_justified(int t, int cause, uint64_t cycle, std::string& why) const;
  int retry_hint(const RefThread& th) const;
  void require_abort(int t, int cause, const std::string& why, uint64_t cycle = 0);

  Serial& serial_;
  RefThread th_[2];
  RefStats stats_;
  uint64_t tx_serial_ = 0;
  bool token_held_ = false;
  std::map<int, uint64_t> snoop_sent_cycle_;
};

}  // namespace stv
