// =============================================================================
// env.h : harness environment, one clock cycle at a time
// =============================================================================
#pragma once

#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "agent.h"
#include "core.h"
#include "dut.h"
#include "home.h"
#include "ref.h"
#include "serial.h"

namespace stv {

struct Options {
  uint64_t seed = 1;
  int agents = 1;          // caches on the fabric, this L1 included
  double conflict = 0.2;
  double inject = 0.0;
  uint64_t cycles = 0;     // 0: the test's own length
  std::string test = "random";
  bool verbose = false;
  bool keep_going = false;
  bool cycles_given = false;
  bool agents_given = false;
  bool conflict_given = false;
  bool inject_given = false;
};

class Env {
 public:
  Env(const Options& opt, int argc, char** argv);
  ~Env();

  // Clock
  void tick();
  void run(uint64_t cycles);
  bool run_until(const std::function<bool()>& done, uint64_t limit, const char* what);
  bool wait(const OpP& op, uint64_t limit = 20000);
  bool wait_idle(uint64_t limit = 50000);
  uint64_t cycle() const { return dut_.cycle(); }

  // Reset of the whole block (the only clock domain)
  void reset(int cycles = 8);
  void hold_reset(bool on);
  // The block leaves reset two edges after rst_ni rises (E1, E2)
  bool in_reset() const { return !in_.rst_n || cycle() < release_ + 2; }
  uint64_t first_cycle_after_reset() const { return release_ + 2; }

  // Registers
  bool apb_write(uint32_t addr, uint32_t data, bool* slverr = nullptr, uint64_t limit = 200);
  bool apb_read(uint32_t addr, uint32_t* data, bool* slverr = nullptr, uint64_t limit = 200);

  // Agents on the fabric
  void add_agents(int count, const AgentConfig& cfg);
  void stop_agents();
  bool agents_quiet() const;

  // Blocking helpers for directed tests: run until the op completes
  OpP do_load(int thread, uint64_t addr, int size = SIZE_8, int port = -1);
  OpP do_store(int thread, uint64_t addr, uint64_t data, uint8_t mask = 0xff);
  OpP do_tx(int thread, int op, bool constrained = false, uint8_t code = 0);

  const Options& opt;
  Dut dut_;
  Serial serial;
  HomeNode home;
  Core core;
  RefModel ref;
  Rng rng;
  std::vector<std::unique_ptr<Agent>> agents;
  DutInputs in_;
  DutOutputs out_;
  uint64_t watchdog = 2000000;
  std::function<void(uint64_t)> per_cycle;  // test hook, before the edge
  // Harness self-test: corrupts what the DUT returned, to show a check fires
  enum Sabotage { SABOTAGE_NONE, SABOTAGE_LOAD, SABOTAGE_TX_STATUS, SABOTAGE_NOTE, SABOTAGE_WDAT };
  Sabotage sabotage = SABOTAGE_NONE;
  int sabotage_done = 0;

 private:
  bool apb_access(bool write, uint32_t addr, uint32_t wdata, uint32_t* rdata, bool* slverr,
                  uint64_t limit);
  void check_reset_outputs();
  void apply_sabotage();
  bool assert_reported_ = false;
  uint64_t release_ = 0;
};

// Test registry
struct TestCase {
  const char* name;
  void (*run)(Env&);
};
std::vector<TestCase>& tests();
struct RegisterTest {
  RegisterTest(const char* name, void (*run)(Env&)) { tests().push_back({name, run}); }
};
#define STV_TEST(fn)                  \
  static void fn(::stv::Env& env);   \
  static ::stv::RegisterTest reg_##fn(#fn, fn); \
  static void fn(::stv::Env& env)

// A check inside a test
#define EXPECT(env, cond, ...)                 \
  do {                                         \
    if (!(cond)) STV_FAIL((env).cycle(), __VA_ARGS__); \
  } while (0)

}  // namespace stv
