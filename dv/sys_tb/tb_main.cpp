// Four shards under the collector, test entry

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
  std::string name = test ? test : "sys_cuts";
  uint64_t seed = seed_text ? strtoull(seed_text, nullptr, 0) : 1;
  if (name != "sys_cuts" && name != "sys_long") {
    printf("unknown test %s\nRESULT FAIL %s seed=%" PRIu64 "\n", name.c_str(), name.c_str(), seed);
    return 1;
  }

  // Mount, then run segments with a cut or a collector reset after each
  bza::sys::Bench bench(name, seed, argc, argv);
  const bza::sys::Knobs& knobs = bench.knobs;
  bench.report.note("seed %" PRIu64 ", %u cuts and %u collector resets, %u erases between them", seed, knobs.cuts,
                    knobs.gc_resets, knobs.segment_erases);
  bench.power_up();
  bench.mount();
  std::vector<bool> events;
  for (uint32_t i = 0; i < knobs.cuts; i++) events.push_back(true);
  for (uint32_t i = 0; i < knobs.gc_resets; i++) events.push_back(false);
  for (size_t i = events.size(); i > 1; i--) {
    size_t j = bench.rng.uniform(0, (uint32_t)i - 1);
    bool swap = events[i - 1];
    events[i - 1] = events[j];
    events[j] = swap;
  }
  for (bool cut : events) {
    if (!bench.ok() || !bench.segment(knobs.segment_erases)) break;
    if (cut)
      bench.power_cut();
    else
      bench.gc_reset();
  }
  if (bench.ok()) bench.segment(knobs.segment_erases);
  if (bench.ok()) bench.drain();
  bench.final_checks();
  return bench.finish();
}
