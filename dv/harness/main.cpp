// =============================================================================
// main.cpp : vstv, the harness binary
// =============================================================================
#include <cstdlib>
#include <cstring>
#include <string>

#include "env.h"
#include "verilated.h"

using namespace stv;

namespace {

void usage() {
  fprintf(stderr,
          "usage: vstv [--seed N] [--agents N] [--conflict P] [--inject R] [--cycles N]\n"
          "            [--test NAME] [--list] [--verbose] [--keep-going]\n"
          "  --agents counts every cache on the fabric, this L1 included (1 to 8).\n");
}

bool parse(int argc, char** argv, Options& o, bool& list) {
  for (int i = 1; i < argc; ++i) {
    std::string a = argv[i];
    auto value = [&](const char* name) -> const char* {
      if (i + 1 >= argc) {
        fprintf(stderr, "vstv: %s needs a value\n", name);
        exit(2);
      }
      return argv[++i];
    };
    if (a == "--seed") {
      o.seed = strtoull(value("--seed"), nullptr, 0);
    } else if (a == "--agents") {
      o.agents = atoi(value("--agents"));
      o.agents_given = true;
    } else if (a == "--conflict") {
      o.conflict = atof(value("--conflict"));
      o.conflict_given = true;
    } else if (a == "--inject") {
      o.inject = atof(value("--inject"));
      o.inject_given = true;
    } else if (a == "--cycles") {
      o.cycles = strtoull(value("--cycles"), nullptr, 0);
      o.cycles_given = true;
    } else if (a == "--test") {
      o.test = value("--test");
    } else if (a == "--list") {
      list = true;
    } else if (a == "--keep-going") {
      o.keep_going = true;
    } else if (a == "--verbose") {
      o.verbose = true;
    } else if (a.rfind("+verilator", 0) == 0) {
      // passed on to Verilator
    } else {
      usage();
      return false;
    }
  }
  if (o.agents < 1 || o.agents > 8) {
    fprintf(stderr, "vstv: --agents must be 1 to 8\n");
    return false;
  }
  if (o.conflict < 0 || o.conflict > 1 || o.inject < 0 || o.inject > 1) {
    fprintf(stderr, "vstv: --conflict and --inject are probabilities\n");
    return false;
  }
  return true;
}

}  // namespace

int main(int argc, char** argv) {
  Options o;
  bool list = false;
  if (!parse(argc, argv, o, list)) return 2;
  if (list) {
    for (auto& t : tests()) printf("%s\n", t.name);
    return 0;
  }
  Log::get().verbose = o.verbose;
  Log::get().keep_going = o.keep_going;

  const TestCase* chosen = nullptr;
  for (auto& t : tests())
    if (o.test == t.name) chosen = &t;
  if (!chosen) {
    printf("FAIL %s: no such test\n", o.test.c_str());
    return 1;
  }

  // Random state in every flop and RAM unless the caller chose otherwise
  std::vector<char*> args(argv, argv + argc);
  static char rand_reset[] = "+verilator+rand+reset+2";
  args.push_back(rand_reset);
  std::string seed_arg = "+verilator+seed+" + std::to_string((o.seed % 2147483646) + 1);
  args.push_back(&seed_arg[0]);

  Env env(o, int(args.size()), args.data());
  std::string why;
  if (!env.dut_.check_layout(why)) {
    printf("FAIL %s: struct layout self-test: %s\n", chosen->name, why.c_str());
    return 1;
  }
  chosen->run(env);
  if (!Log::get().failed()) env.home.final_checks(env.cycle());

  if (Log::get().failed()) {
    printf("FAIL %s: %s", chosen->name, Log::get().first().c_str());
    if (Log::get().count() > 1) printf(" (and %zu more)", Log::get().count() - 1);
    printf("\n");
    return 1;
  }
  printf("PASS %s\n", chosen->name);
  return 0;
}
