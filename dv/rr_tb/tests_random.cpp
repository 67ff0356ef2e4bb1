// Random traffic tests

#include <algorithm>

#include "tests_common.h"

namespace bza {
namespace rr {

namespace {

struct Written {
  uint64_t addr;
  uint8_t die;
  uint8_t page;
  uint8_t flags;
};

// Rewrite one register that jobs copy, with a value the register takes
void random_register_write(Env& env) {
  Rng& rng = env.rng;
  int page = (int)rng.uniform(0, 3);
  switch (rng.uniform(0, 9)) {
    case 0: env.apb_write(reg::kHardMag, rng.uniform(4, 15)); break;
    case 1: env.apb_write(reg::kOffset, rng.uniform(0, 3)); break;
    case 2: env.apb_write(reg::kIter, rng.uniform(4, 15) | rng.uniform(8, 31) << 8); break;
    case 3: set_soft_reads(env, (int)std::vector<uint32_t>{3, 5, 7, 7}[rng.uniform(0, 3)]); break;
    case 4: env.apb_write(reg::kRetryMax, rng.uniform(0, 15)); break;
    case 5: env.apb_write(reg::kRetrySteps, rng.uniform(2, 16)); break;
    case 6: env.apb_write(reg::delta(page), rng.uniform(2, 6) | rng.uniform(6, 10) << 8 | rng.uniform(10, 16) << 16); break;
    case 7: {
      // Scale the row of the current set size, keeping its signs
      uint64_t row = llr_row_for(env.model.regs().soft_reads);
      int scale = (int)rng.uniform(6, 10);
      uint64_t scaled = 0;
      for (int n = 0; n < 8; n++) {
        int value = (int8_t)((row >> (8 * n) & 0x1F) << 3) >> 3;
        value = value * scale / 8;
        value = value > 15 ? 15 : (value < -15 ? -15 : (value == 0 ? (n < 4 ? 1 : -1) : value));
        scaled |= (uint64_t)(value & 0x1F) << (8 * n);
      }
      env.apb_write(reg::llr_lo(page), (uint32_t)scaled);
      env.apb_write(reg::llr_hi(page), (uint32_t)(scaled >> 32));
      break;
    }
    default: {
      int step = (int)rng.uniform(1, 15);
      int level = step_level(step) + (int)rng.uniform(0, 2) - 1;
      uint32_t byte = (uint8_t)(int8_t)level;
      env.apb_write(reg::retry(page, step), byte | byte << 8 | byte << 16 | byte << 24);
      break;
    }
  }
}

// Random jobs with backpressure, faults, strays, register writes and resets
void test_random(Env& env) {
  Rng& rng = env.rng;
  const int jobs = (int)env.plusarg_number("jobs", 80);
  const bool faults = env.plusarg_number("faults", 1) != 0;
  const int resets = (int)env.plusarg_number("resets", 0);
  const bool writes = env.plusarg_number("writes", 1) != 0;
  env.knobs.set_backpressure((double)env.plusarg_number("backpressure", 25) / 100.0);
  if (env.plusarg_number("fast", 1)) env.knobs.set_fast();
  env.knobs.cells.mean = 12.0;
  env.knobs.cells.sigma = 4.2;
  if (faults) {
    env.knobs.flash.read_fail = 0.02;
    env.knobs.flash.fail_long = 0.3;
    env.knobs.flash.short_burst = 0.01;
    env.knobs.flash.long_burst = 0.01;
    env.knobs.flash.runaway_burst = 0.003;
    env.knobs.flash.stray = 0.0002;
  }
  if (env.plusarg_number("any_index_strays", 0)) {
    env.knobs.flash.stray_any_index = true;
    env.knobs.flash.stray = 0.001;
  }
  for (int die = 0; die < 64; die++)
    for (uint32_t block = 0; block < 4; block++)
      env.set_shift((uint8_t)die, block, step_level((int)rng.uniform(1, 9)) + (double)rng.uniform(0, 2) - 1);
  env.wait_fl_seen();
  write_reg(env, reg::kIrqEnable, 0xF);

  std::vector<Written> written;
  int resets_left = resets;
  int issued = 0;
  uint64_t next_drain = env.cycle + 5000;
  while (issued < jobs && env.ok()) {
    // Keep a few requests waiting
    if (env.requests_open() < 24 && rng.chance(0.3)) {
      // A second request of a codeword waits until the first has its first
      // read, so that its job is told apart by the command's job index
      const Written* again = written.empty() ? nullptr : &written[rng.uniform(0, (uint32_t)written.size() - 1)];
      if (again && rng.chance(0.08) && !env.queued(again->addr) && !env.model.waiting_for_first_read(again->addr)) {
        env.request(again->addr, again->die, again->page, again->flags);
      } else {
        uint8_t flags = (uint8_t)((rng.chance(0.1) ? kFlagNoSoft : 0) | (rng.chance(0.1) ? kFlagNoHistoryUpdate : 0));
        Written w{address(rng.uniform(0, 3), (uint32_t)issued), (uint8_t)rng.uniform(0, 63), (uint8_t)rng.uniform(0, 3),
                  flags};
        // Most codewords decode at a retry step, some only soft, a few not at all
        double kind = (double)rng.uniform(0, 99);
        env.knobs.cells.mean = kind < 70 ? 12.0 : 16.0;
        env.knobs.cells.sigma = kind < 70 ? 4.2 : (kind < 95 ? 8.0 : 12.0);
        env.write_codeword(w.addr, w.die, w.page);
        env.request(w.addr, w.die, w.page, flags);
        written.push_back(w);
      }
      issued++;
    }

    // Reset the block alone while reads are outstanding
    if (resets_left > 0 && issued > jobs / 4 && env.bursts_owed() >= 3 && rng.chance(0.02)) {
      resets_left--;
      env.reset_block(rng.uniform(1, 20));
      env.wait_fl_seen();
    }
    if (writes && rng.chance(0.0005)) random_register_write(env);
    if (env.cycle >= next_drain) {
      env.drain_errlog();
      next_drain = env.cycle + 5000;
    }
    env.step(rng.uniform(1, 200));
  }

  // Let the jobs finish while firmware keeps popping the log
  while (!env.all_answered() && env.ok()) {
    env.step(200);
    if (resets_left > 0 && env.bursts_owed() >= 1 && rng.chance(0.05)) {
      resets_left--;
      env.reset_block(rng.uniform(1, 20));
      env.wait_fl_seen();
    }
    if (env.cycle >= next_drain) {
      env.drain_errlog();
      next_drain = env.cycle + 5000;
    }
  }
  env.drain();
  std::map<int, int> counts = env.model.status_counts();
  printf("results: RETRY_OK %d, SOFT_OK %d, UNCORRECTABLE %d, READ_FAIL %d\n", counts[kRetryOk], counts[kSoftOk],
         counts[kUncorrectable], counts[kReadFail]);
  expect_case(env, counts[kRetryOk] > 0 && (counts[kSoftOk] > 0 || jobs < 40 || resets > 0),
              "random jobs with retry and soft successes");
  expect_case(env, resets_left == 0, "every reset taken with reads outstanding");
}

TestRegistrar random_test("rr_random", test_random);

}  // namespace
}  // namespace rr
}  // namespace bza
