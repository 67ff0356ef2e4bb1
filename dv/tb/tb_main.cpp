// Testbench entry point

#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>

#include "env.h"
#include "tests.h"

namespace {

const char* plusarg(int argc, char** argv, const char* name) {
  size_t length = strlen(name);
  for (int i = 1; i < argc; i++)
    if (argv[i][0] == '+' && !strncmp(argv[i] + 1, name, length) && argv[i][1 + length] == '=')
      return argv[i] + 2 + length;
  return nullptr;
}

}  // namespace

int main(int argc, char** argv) {
  const char* test = plusarg(argc, argv, "test");
  const char* seed = plusarg(argc, argv, "seed");
  const auto& table = bza::test_table();
  if (!test || !table.count(test)) {
    fprintf(stderr, "usage: %s +test=NAME +seed=N [+verilator+rand+reset+2 +verilator+seed+N]\ntests:", argv[0]);
    for (const auto& entry : table) fprintf(stderr, " %s", entry.first.c_str());
    fprintf(stderr, "\n");
    return 2;
  }
  uint64_t seed_value = seed ? strtoull(seed, nullptr, 0) : 1;
  printf("RUN %s seed=%llu\n", test, (unsigned long long)seed_value);
  fflush(stdout);
  bza::Env env(test, seed_value, argc, argv);
  const char* coverage_name = plusarg(argc, argv, "coverage_file");
  env.coverage_file = coverage_name ? coverage_name : "coverage.dat";

  // Let a run take the releases of one record in any order, to look past an ordering fault
  const char* order = plusarg(argc, argv, "release_order");
  if (order && !strcmp(order, "record")) {
    env.strict_release_order = false;
    env.model->strict_release_order = false;
  }
  table.at(test)(env);
  int status = env.finish();
#if VM_COVERAGE
  env.context->coveragep()->write(env.coverage_file);
#endif
  return status;
}
