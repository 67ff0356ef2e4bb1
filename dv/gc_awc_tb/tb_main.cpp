// Collector and shard 0 test entry

#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>

#include "bench.h"

namespace {

const char* plusarg(int argc, char** argv, const char* name) {
  size_t length = strlen(name);
  for (int i = 1; i < argc; i++)
    if (argv[i][0] == '+' && !strncmp(argv[i] + 1, name, length) && argv[i][length + 1] == '=')
      return argv[i] + length + 2;
  return nullptr;
}

}  // namespace

int main(int argc, char** argv) {
  const char* test = plusarg(argc, argv, "test");
  const char* seed_text = plusarg(argc, argv, "seed");
  std::string name = test ? test : "gc_awc_collect";
  uint64_t seed = seed_text ? strtoull(seed_text, nullptr, 0) : 1;
  if (name != "gc_awc_collect" && name != "gc_awc_read_starve") {
    printf("unknown test %s\nRESULT FAIL %s seed=%" PRIu64 "\n", name.c_str(), name.c_str(), seed);
    return 1;
  }

  // Mount both blocks, collect under host writes, then drain and compare
  bza::gcawc::Bench bench(name, seed, argc, argv);
  bench.report.note("seed %" PRIu64 ", target %u erased superblocks", seed, bench.knobs.target_erases);
  bench.power_up();
  bench.mount_awc();
  bench.mount_gc();
  if (bench.ok()) bench.collect();
  if (bench.ok()) bench.drain();
  bench.final_checks();
  return bench.finish();
}
