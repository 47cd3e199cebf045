// =============================================================================
// env.cpp : harness environment, one clock cycle at a time
// =============================================================================
#include "env.h"

namespace stv {

std::vector<TestCase>& tests() {
  static std::vector<TestCase> list;
  return list;
}

Env::Env(const Options& o, int argc, char** argv)
    : opt(o),
      dut_(argc, argv, o.seed),
      serial(o.seed),
      home(HomeConfig(), serial, o.seed),
      ref(serial),
      rng(o.seed ^ 0xc0de) {
  core.on_accept = [this](uint64_t c, const OpP& op) { ref.accept(c, op); };
  core.on_load_rsp = [this](uint64_t c, const OpP& op) { ref.load_response(c, op); };
  core.on_tx_rsp = [this](uint64_t c, const OpP& op) { ref.tx_response(c, op); };
  core.on_abort = [this](uint64_t c, const AbortNote& n) { ref.abort_note(c, n); };
  home.on_snoop_sent = [this](uint64_t c, const FabSnp& s) { ref.snoop_sent(c, s); };
  home.on_snoop_answered = [this](uint64_t c, const FabSnp& s, int a) { ref.snoop_answered(c, s, a); };
  home.on_token_grant = [this](uint64_t c, int agent) {
    if (agent == kL1) ref.token(c, true);
  };
  home.on_token_release = [this](uint64_t c, int agent) {
    if (agent == kL1) ref.token(c, false);
  };
  home.l1_escalated = [this] {
    for (int t = 0; t < 2; ++t) {
      const RefThread& th = ref.thread(t);
      if (th.escalated && th.depth > 0 && !th.doomed) return true;
    }
    return false;
  };
  in_.rst_n = false;
}

Env::~Env() { dut_.finish(); }

// =============================================================================
// Clock
// =============================================================================
void Env::tick() {
  uint64_t c = dut_.cycle();
  for (auto& a : agents) a->step(c);
  home.drive(in_, c);
  bool block_reset = in_reset();
  core.enabled = !block_reset;
  core.present(in_, c);

  DutOutputs first;
  dut_.settle(in_);
  dut_.sample(first);
  core.finalize(in_, first);
  dut_.settle(in_);
  dut_.sample(out_);

  if (sabotage != SABOTAGE_NONE) apply_sabotage();
  if (block_reset) check_reset_outputs();
  if (in_.rst_n && c == release_ + 2 && !out_.fab_reset)
    STV_FAIL(c, "reset: fab_reset_o fell before the first edge after reset ended");
  if (in_.rst_n && c == release_ + 3 && out_.fab_reset)
    STV_FAIL(c, "reset: fab_reset_o still high after the first edge after reset ended");
  // Core events first, so that a commit point is known before snoop data of
  // the same cycle is checked against the serial image
  if (!block_reset) core.observe(out_, c);
  home.observe(out_, c);
  if (per_cycle) per_cycle(c);
  dut_.edge();
  if (dut_.assertion_failed() && !assert_reported_) {
    assert_reported_ = true;
    STV_FAIL(c, "an RTL assertion failed (its message is printed above)");
  }

  if (c + 1 == watchdog) STV_FAIL(c, "watchdog: the test ran %llu cycles", (unsigned long long)watchdog);
}

void Env::apply_sabotage() {
  if (sabotage_done) return;
  switch (sabotage) {
    case SABOTAGE_LOAD:
      for (int p = 0; p < 2; ++p)
        if (out_.ld_rsp_valid[p] && out_.ld_rsp[p].status == LD_OK && ++sabotage_done) {
          out_.ld_rsp[p].data ^= 0x20;
          break;
        }
      break;
    case SABOTAGE_TX_STATUS:
      for (int t = 0; t < 2; ++t)
        if (out_.tx_rsp_valid[t] && out_.tx_rsp[t].op == OP_TXEND && ++sabotage_done) {
          out_.tx_rsp[t].status ^= 1;
          break;
        }
      break;
    case SABOTAGE_NOTE:
      for (int t = 0; t < 2; ++t)
        if (out_.abort_valid[t] && ++sabotage_done) out_.abort_valid[t] = false;
      break;
    case SABOTAGE_WDAT:
      if (out_.wdat_valid && !out_.wdat.data.poison && ++sabotage_done) out_.wdat.data.word[1] ^= 0x400;
      break;
    default:
      break;
  }
}

void Env::check_reset_outputs() {
  uint64_t c = dut_.cycle();
  if (out_.ld_ready[0] || out_.ld_ready[1]) STV_FAIL(c, "reset: ld_req_ready_o high in reset");
  if (out_.st_ready[0] || out_.st_ready[1]) STV_FAIL(c, "reset: st_req_ready_o high in reset");
  if (out_.pready) STV_FAIL(c, "reset: PREADY high in reset");
  if (out_.irq) STV_FAIL(c, "reset: irq_o high in reset");
  if (!out_.fab_reset) STV_FAIL(c, "reset: fab_reset_o low in reset");
  if (out_.ld_rsp_valid[0] || out_.ld_rsp_valid[1] || out_.tx_rsp_valid[0] || out_.tx_rsp_valid[1] ||
      out_.abort_valid[0] || out_.abort_valid[1])
    STV_FAIL(c, "reset: core response valid in reset");
}

void Env::run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles && !Log::get().stopped(); ++i) tick();
}

bool Env::run_until(const std::function<bool()>& done, uint64_t limit, const char* what) {
  uint64_t start = cycle();
  while (!done()) {
    if (Log::get().stopped()) return false;
    if (cycle() - start >= limit) {
      STV_FAIL(cycle(), "timeout after %llu cycles waiting for %s", (unsigned long long)limit, what);
      return false;
    }
    tick();
  }
  return true;
}

bool Env::wait(const OpP& op, uint64_t limit) {
  char what[96];
  if (op->kind == Op::LOAD)
    snprintf(what, sizeof what, "load 0x%llx of thread %d", (unsigned long long)op->ld.addr, op->thread);
  else
    snprintf(what, sizeof what, "%s of thread %d", op_name(op->st.op), op->thread);
  return run_until([&] { return op->done; }, limit, what);
}

bool Env::wait_idle(uint64_t limit) {
  return run_until([&] { return core.idle() && home.idle(); }, limit, "the core and fabric to drain");
}

void Env::hold_reset(bool on) {
  if (!on && !in_.rst_n) release_ = cycle();
  in_.rst_n = !on;
  if (on) {
    core.reset();
    ref.reset(cycle());
    in_.psel = in_.penable = false;
  }
}

void Env::reset(int cycles) {
  hold_reset(true);
  run(uint64_t(cycles));
  hold_reset(false);
}

// =============================================================================
// Registers
// =============================================================================
bool Env::apb_write(uint32_t addr, uint32_t data, bool* slverr, uint64_t limit) {
  return apb_access(true, addr, data, nullptr, slverr, limit);
}

bool Env::apb_read(uint32_t addr, uint32_t* data, bool* slverr, uint64_t limit) {
  return apb_access(false, addr, 0, data, slverr, limit);
}

bool Env::apb_access(bool write, uint32_t addr, uint32_t wdata, uint32_t* rdata, bool* slverr,
                     uint64_t limit) {
  const char* what = write ? "write to" : "read of";

  in_.psel = true;
  in_.penable = false;
  in_.pwrite = write;
  in_.paddr = addr;
  if (write) in_.pwdata = wdata;
  tick();

  in_.penable = true;
  uint64_t start = cycle();
  for (;;) {
    tick();
    if (out_.pready) break;
    if (!in_reset() && cycle() == start + 1)
      STV_FAIL(cycle(), "apb: %s 0x%03x had a wait state", what, addr);
    if (cycle() - start > limit) {
      in_.psel = in_.penable = false;
      STV_FAIL(cycle(), "apb: %s 0x%03x got no PREADY", what, addr);
      return false;
    }
  }

  if (rdata) *rdata = out_.prdata;
  if (slverr) *slverr = out_.pslverr;
  in_.psel = in_.penable = false;
  return true;
}

// =============================================================================
// Agents
// =============================================================================
void Env::add_agents(int count, const AgentConfig& cfg) {
  for (int i = 0; i < count; ++i) {
    int index = int(agents.size()) + 1;
    agents.emplace_back(new Agent(index, home, serial, cfg, opt.seed));
    home.add_client(index, agents.back().get());
  }
}

void Env::stop_agents() {
  for (auto& a : agents) a->stop();
}

bool Env::agents_quiet() const {
  for (auto& a : agents)
    if (!a->quiet()) return false;
  return true;
}

// =============================================================================
// Blocking helpers
// =============================================================================
OpP Env::do_load(int thread, uint64_t addr, int size, int port) {
  OpP op = core.load(thread, addr, size, port);
  wait(op);
  return op;
}

OpP Env::do_store(int thread, uint64_t addr, uint64_t data, uint8_t mask) {
  OpP op = core.store(thread, addr, data, mask);
  wait(op);
  return op;
}

OpP Env::do_tx(int thread, int txop, bool constrained, uint8_t code) {
  OpP op = core.txop(thread, txop, constrained, code);
  wait(op);
  return op;
}

}  // namespace stv
