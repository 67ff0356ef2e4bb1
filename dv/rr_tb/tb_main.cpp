// Read-recovery testbench entry point

#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <cstring>

#include "Vbza_rr_top.h"
#include "env.h"
#include "verilated.h"

int main(int argc, char** argv) {
  const char* test = nullptr;
  uint64_t seed = 1;
  for (int i = 1; i < argc; i++) {
    if (!strncmp(argv[i], "+test=", 6)) test = argv[i] + 6;
    if (!strncmp(argv[i], "+seed=", 6)) seed = strtoull(argv[i] + 6, nullptr, 0);
  }
  const auto& table = bza::rr::test_table();
  if (!test || !table.count(test)) {
    fprintf(stderr, "usage: %s +test=NAME +seed=N [+verilator+rand+reset+2]\ntests:", argv[0]);
    for (const auto& entry : table) fprintf(stderr, " %s", entry.first.c_str());
    fprintf(stderr, "\n");
    return 2;
  }
  printf("RUN %s seed=%" PRIu64 "\n", test, seed);
  fflush(stdout);
  bza::rr::Env env(test, seed, argc, argv);
  table.at(test)(env);
  int status = env.finish();
#if VM_COVERAGE
  const char* coverage = env.plusarg("coverage_file");
  env.context->coveragep()->write(coverage ? coverage : "coverage.dat");
#endif
  return status;
}
