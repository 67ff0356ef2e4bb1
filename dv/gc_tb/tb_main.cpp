// Collector testbench entry point

#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <cstring>

#include "Vbza_gc_top.h"
#include "env.h"
#include "verilated.h"

int main(int argc, char** argv) {
  const char* test = nullptr;
  uint64_t seed = 1;
  for (int i = 1; i < argc; i++) {
    if (!strncmp(argv[i], "+test=", 6)) test = argv[i] + 6;
    if (!strncmp(argv[i], "+seed=", 6)) seed = strtoull(argv[i] + 6, nullptr, 0);
  }
  const auto& table = bza::gc::test_table();
  if (!test || !table.count(test)) {
    fprintf(stderr, "usage: %s +test=NAME +seed=N [+cut_cycle=C] [+verilator+rand+reset+2]\ntests:", argv[0]);
    for (const auto& entry : table) fprintf(stderr, " %s", entry.first.c_str());
    fprintf(stderr, "\n");
    return 2;
  }
  printf("RUN %s seed=%" PRIu64 "\n", test, seed);
  fflush(stdout);
  bza::gc::Env env(test, seed, argc, argv);
  const char* coverage = env.plusarg("coverage_file");
  env.coverage_file = coverage ? coverage : "coverage.dat";
  table.at(test)(env);
  int status = env.finish();
#if VM_COVERAGE
  env.context->coveragep()->write(env.coverage_file);
#endif
  return status;
}
