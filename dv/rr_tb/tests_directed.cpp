// Directed job-flow tests

#include <algorithm>
#include <numeric>

#include "tests_common.h"

namespace bza {
namespace rr {

namespace {

// One codeword whose right step is the first retry step
void test_smoke(Env& env) {
  env.knobs.set_fast();
  narrow_cells(env);
  env.set_shift(0, 1, step_level(1));
  uint64_t addr = address(1, 0);
  env.write_codeword(addr, 0, 0);
  env.wait_fl_seen();
  env.apb_expect(reg::kId, reg::kIdValue, ~0u, "ID");
  uint16_t host = env.request(addr, 0, 0);
  env.drain();
  expect_case(env, status_is(env, host, kRetryOk) && env.result_of(host).reads == 1,
              "a codeword corrected by its first retry step");
}

// A second recovery on the same die and page type starts at the remembered step
void test_history(Env& env) {
  env.knobs.set_fast();
  narrow_cells(env);
  const int die = 3, page = 1, step = 6;
  env.set_shift(die, 2, step_level(step));
  env.set_shift(die, 5, step_level(step));
  env.wait_fl_seen();

  uint64_t first = address(2, 10);
  env.write_codeword(first, die, page);
  uint16_t walk = env.request(first, die, page);
  env.drain();
  expect_case(env, status_is(env, walk, kRetryOk) && env.result_of(walk).step == step,
              "a walk that ends at the die's step");
  write_reg(env, reg::kHistAddr, 4 * die + page);
  env.apb_read(reg::kHistData);

  // The same die and page type in another block, and another page type
  uint64_t second = address(5, 11);
  env.write_codeword(second, die, page);
  uint16_t remembered = env.request(second, die, page);
  env.drain();
  expect_case(env, status_is(env, remembered, kRetryOk) && env.result_of(remembered).reads == 1,
              "a second recovery that succeeds at its first read through the history");

  uint64_t other = address(2, 12);
  env.write_codeword(other, die, 2);
  uint16_t fresh = env.request(other, die, 2);
  env.drain();
  expect_case(env, env.request_done(fresh) && env.result_of(fresh).reads > 1, "another page type without history");

  // Firmware writes and clears the table
  write_reg(env, reg::kHistAddr, 4 * die + 2);
  write_reg(env, reg::kHistData, step);
  env.apb_read(reg::kHistData);
  uint64_t preset = address(2, 13);
  env.write_codeword(preset, die, 2);
  uint16_t preset_host = env.request(preset, die, 2);
  env.drain();
  expect_case(env, status_is(env, preset_host, kRetryOk) && env.result_of(preset_host).reads == 1,
              "a history entry written by firmware");
  write_reg(env, reg::kCtrl, reg::kCtrlEnable | reg::kCtrlHistClear);
  env.apb_read(reg::kHistData);
  write_reg(env, reg::kHistAddr, 4 * die + page);
  env.apb_read(reg::kHistData);

  // A request of the same die and page type taken while a success's result
  // is held back, so its copy may or may not see the update
  env.set_shift(4, 3, step_level(3));
  env.write_codeword(address(3, 0), 4, 0);
  env.write_codeword(address(3, 1), 4, 0);
  env.knobs.host.hold_outputs = true;
  uint16_t held = env.request(address(3, 0), 4, 0);
  env.run_until(
      [&] { return !env.decodes.empty() && env.decodes.back().host_tag == held && env.decodes.back().success; },
      200000, "the held job's successful decode");
  env.step(3000);
  uint16_t racing = env.request(address(3, 1), 4, 0);
  env.step(3000);
  env.knobs.host.hold_outputs = false;
  env.drain();
  expect_case(env, status_is(env, held, kRetryOk) && status_is(env, racing, kRetryOk),
              "a request copied while the history update waited for its result");
}

// Soft sets whose bursts arrive in order, reversed, shuffled and interleaved
void test_soft_order(Env& env) {
  env.knobs.set_fast();
  env.knobs.flash.beat_gap = 0.05;
  soft_cells(env);
  env.wait_fl_seen();
  write_reg(env, reg::kRetryMax, 1);

  const int jobs = (int)env.plusarg_number("jobs", 12);
  std::map<uint64_t, std::vector<int>> order;
  std::map<uint64_t, int> issued;
  std::vector<uint16_t> hosts;
  for (int k = 0; k < jobs; k++) {
    uint64_t addr = address(3, k);
    env.write_codeword(addr, (uint8_t)k, (uint8_t)(k & 3));
    std::vector<int> perm(7);
    std::iota(perm.begin(), perm.end(), 0);
    if (k % 4 == 1) std::reverse(perm.begin(), perm.end());
    if (k % 4 == 2) std::shuffle(perm.begin(), perm.end(), env.rng.engine());
    if (k % 4 == 3) perm.assign(7, 0);
    order[addr] = perm;
  }
  env.knobs.flash.latency = [&](const Command& command) -> int64_t {
    int n = issued[command.addr]++;
    if (n == 0) return 300;
    return 1500 + 400 * order[command.addr][(n - 1) % 7];
  };
  for (int k = 0; k < jobs; k++) hosts.push_back(env.request(address(3, k), (uint8_t)k, (uint8_t)(k & 3)));
  env.drain();
  int soft = 0;
  for (uint16_t host : hosts) soft += status_is(env, host, kSoftOk);
  expect_case(env, soft >= jobs - 2, "soft successes after every order of bursts");
  env.knobs.flash.latency = nullptr;
}

// A read failure or a wrong length in the middle of a soft set
void test_soft_read_fail(Env& env) {
  env.knobs.set_fast();
  soft_cells(env);
  env.wait_fl_seen();
  write_reg(env, reg::kRetryMax, 1);

  // Fault of each job's soft read, by job: failed, short, long, failed first, failed last
  const char faults[5] = {'F', 'S', 'L', 'F', 'F'};
  const int reads[5] = {3, 4, 2, 0, 6};
  std::map<uint64_t, int> issued;
  env.knobs.flash.fault = [&](const Command& command) -> char {
    int n = issued[command.addr]++;
    int k = (int)(command.addr & 0xFF);
    if (k < 5 && n == 1 + reads[k]) return faults[k];
    return 0;
  };
  std::vector<uint16_t> hosts;
  for (int k = 0; k < 5; k++) {
    env.write_codeword(address(4, k), (uint8_t)(10 + k), 0);
    hosts.push_back(env.request(address(4, k), (uint8_t)(10 + k), 0));
  }
  env.drain();
  int failed = 0;
  for (uint16_t host : hosts) failed += status_is(env, host, kReadFail) && env.result_of(host).reads == 8;
  expect_case(env, failed == 5, "five soft sets ended READ_FAIL after all eight reads");
  env.knobs.flash.fault = nullptr;
}

// More requests than jobs, so the table fills
void test_full_table(Env& env) {
  env.knobs.set_fast();
  env.knobs.flash.latency_min = 3000;
  env.knobs.flash.latency_max = 6000;
  narrow_cells(env);
  env.wait_fl_seen();
  int peak = 0;
  env.on_cycle = [&] { peak = std::max(peak, env.model.active_jobs()); };
  for (int k = 0; k < 40; k++) {
    uint8_t die = (uint8_t)(k % 8);
    env.set_shift(die, 6, step_level(1 + k % 5));
    uint64_t addr = address(6, k);
    env.write_codeword(addr, die, (uint8_t)(k & 3));
    env.request(addr, die, (uint8_t)(k & 3));
  }
  env.run_until([&] { return peak == kJobs; }, 200000, "all 16 jobs in use");

  // STATUS with the table full, judged only when no job came or went
  uint64_t before = env.model.requests() + env.model.results();
  uint32_t status = env.apb_read(reg::kStatus);
  bool steady = env.model.requests() + env.model.results() == before && env.model.active_jobs() == kJobs;
  printf("STATUS with the table full: 0x%08x%s\n", status, steady ? "" : " (a job came or went)");
  if (steady && (status & 0x1F0002u) != (uint32_t)kJobs << 16)
    env.report.fail("STATUS 0x%08x with 16 jobs in use, expected JOBS_IN_USE 16 and IDLE 0", status);
  env.drain();
  env.on_cycle = nullptr;
  expect_case(env, peak == kJobs && env.model.results() == 40, "40 requests through a full job table");
}

// Outputs held back long enough for every job to wait on them
void test_hold_outputs(Env& env) {
  env.knobs.set_fast();
  narrow_cells(env);
  env.wait_fl_seen();
  env.knobs.host.hold_outputs = true;
  for (int k = 0; k < 24; k++) {
    env.set_shift((uint8_t)k, 7, step_level(1 + k % 3));
    env.write_codeword(address(7, k), (uint8_t)k, 0);
    env.request(address(7, k), (uint8_t)k, 0);
  }
  env.watchdog_limit = 1000000;
  env.step(400000);
  expect_case(env, env.model.results() == 0, "no result while the outputs are held");
  env.knobs.host.hold_outputs = false;
  env.knobs.host.dout_backpressure = 0.5;
  env.drain();
  expect_case(env, env.model.results() == 24, "24 results after the outputs open");
}

// Decodes that end at HARD_ITER and SOFT_ITER
void test_iteration_limits(Env& env) {
  env.knobs.set_fast();
  env.knobs.cells.independent = true;
  env.wait_fl_seen();

  // Too many errors for 31 iterations
  write_reg(env, reg::kIter, 31 | 20 << 8);
  write_reg(env, reg::kRetryMax, 2);
  env.knobs.cells.error_rate = 0.03;
  env.write_codeword(address(8, 0), 1, 0);
  uint16_t heavy = env.request(address(8, 0), 1, 0, kFlagNoSoft);
  env.drain();
  expect_case(env, status_is(env, heavy, kUncorrectable) && env.result_of(heavy).iterations == 31,
              "a decode that ends at 31 iterations");

  // One iteration is not enough for a few hundred errors
  write_reg(env, reg::kIter, 1 | 2 << 8);
  env.knobs.cells.error_rate = 0.006;
  std::vector<uint16_t> hosts;
  for (int k = 1; k < 6; k++) {
    env.write_codeword(address(8, k), 1, 0);
    hosts.push_back(env.request(address(8, k), 1, 0));
  }
  env.drain();
  int limited = 0;
  for (uint16_t host : hosts) limited += env.request_done(host) && env.result_of(host).iterations <= 2;
  expect_case(env, limited == 5, "decodes limited to one hard and two soft iterations");
  write_reg(env, reg::kIter, 10 | 20 << 8);
}

// Two jobs reading one codeword at once
void test_same_codeword(Env& env) {
  env.knobs.set_fast();
  narrow_cells(env);
  env.set_shift(9, 9, step_level(4));
  env.wait_fl_seen();
  uint64_t addr = address(9, 0);
  env.write_codeword(addr, 9, 2);
  uint16_t a = env.request(addr, 9, 2);
  uint16_t b = env.request(addr, 9, 2);
  env.drain();
  uint16_t c = env.request(addr, 9, 2);
  env.run_until([&] { return env.model.requests() == 3 && !env.model.waiting_for_first_read(addr); }, 100000,
                "the third job's first read");
  uint16_t d = env.request(addr, 9, 2, kFlagNoHistoryUpdate);
  env.drain();
  expect_case(env, status_is(env, a, kRetryOk) && status_is(env, b, kRetryOk) && status_is(env, c, kRetryOk) &&
                       status_is(env, d, kRetryOk) && env.result_of(c).reads == 1,
              "four jobs on one codeword, the later two through the history");
}

// Strays before fl_idle is seen after a reset, and after it
void test_strays(Env& env) {
  env.knobs.set_fast();
  narrow_cells(env);
  env.wait_fl_seen();

  // Before fl_idle: counted in CNT_RESET_BURSTS, never logged
  env.knobs.flash.hold_idle_low = true;
  env.reset_block(10);
  for (int k = 0; k < 5; k++) env.send_stray((uint8_t)(k * 13 % 128), 1 + k % 3);
  env.step(200);
  env.apb_expect(reg::kStatus, 0, reg::kStatusFlSeen, "STATUS.FL_SEEN before fl_idle");
  env.apb_read(reg::kCntResetBursts);
  env.knobs.flash.hold_idle_low = false;
  env.wait_fl_seen();
  env.step(20);
  env.apb_read(reg::kCntResetBursts);
  env.drain();

  // After fl_idle: counted in CNT_STRAY_BEATS and logged within 8 cycles
  for (int k = 0; k < 4; k++) {
    uint32_t strays = env.model.counter(reg::kCntStrayBeats);
    int beats = 1 + k % 2;
    env.send_stray((uint8_t)(k * 29 % 128), beats);
    env.run_until([&] { return env.model.counter(reg::kCntStrayBeats) == strays + (uint32_t)beats; }, 1000,
                  "the stray beats");
    env.step(6);
    uint32_t held = env.apb_read(reg::kErrlogStatus) & 0x1F;
    if ((int)held != env.model.errlog_pending())
      env.report.fail("ERRLOG_STATUS holds %u entries 8 cycles after a stray, expected %d", held,
                      env.model.errlog_pending());
    env.step(50);
  }
  env.drain();

  // Strays among traffic
  env.knobs.flash.stray = 0.002;
  for (int k = 0; k < 12; k++) {
    env.set_shift((uint8_t)k, 10, step_level(1 + k % 4));
    env.write_codeword(address(10, k), (uint8_t)k, 1);
    env.request(address(10, k), (uint8_t)k, 1);
    env.step(env.rng.uniform(0, 800));
  }
  env.drain();
  env.knobs.flash.stray = 0;
  expect_case(env, env.model.counter(reg::kCntStrayBeats) > 6, "strays after fl_idle among traffic");
}

// Short and long bursts in the hard and soft phases
void test_wrong_length(Env& env) {
  env.knobs.set_fast();
  soft_cells(env);
  env.wait_fl_seen();
  write_reg(env, reg::kRetryMax, 2);
  const char faults[6] = {'S', 'L', 'S', 'L', 'F', 0};
  const int position[6] = {0, 1, 3, 7, 5, 0};
  std::map<uint64_t, int> issued;
  env.knobs.flash.fault = [&](const Command& command) -> char {
    int n = issued[command.addr]++;
    int k = (int)(command.addr & 0xFF);
    return k < 6 && n == position[k] ? faults[k] : 0;
  };
  std::vector<uint16_t> hosts;
  for (int k = 0; k < 6; k++) {
    env.write_codeword(address(11, k), (uint8_t)(20 + k), 3);
    hosts.push_back(env.request(address(11, k), (uint8_t)(20 + k), 3));
  }
  env.drain();
  int failed = 0;
  for (int k = 0; k < 5; k++) failed += status_is(env, hosts[k], kReadFail);
  expect_case(env, failed == 5, "five reads of the wrong length or failed, each ending its job READ_FAIL");
  env.knobs.flash.fault = nullptr;

  // A failed read sent with several beats before its FAIL beat
  env.knobs.flash.read_fail = 1.0;
  env.knobs.flash.fail_long = 1.0;
  env.write_codeword(address(11, 9), 30, 0);
  uint16_t long_fail = env.request(address(11, 9), 30, 0);
  env.drain();
  env.knobs.flash.read_fail = 0;
  expect_case(env, status_is(env, long_fail, kReadFail), "a failed read of several beats");

  // A burst of 73 or more beats ending with FAIL: LENGTH at the 72nd beat
  env.knobs.flash.fault = [&](const Command& command) -> char {
    int n = issued[command.addr]++;
    return n == 0 ? 'X' : 0;
  };
  env.write_codeword(address(11, 10), 31, 0);
  uint16_t long_fail_status = env.request(address(11, 10), 31, 0);
  env.drain();
  expect_case(env, status_is(env, long_fail_status, kReadFail), "a long burst ending with FAIL");

  // Bursts that never end with rd_last, answered by fl_idle, while other
  // jobs keep reads going, so fl_idle rises only because no command is formed
  env.knobs.flash.latency_min = 2000;
  env.knobs.flash.latency_max = 6000;
  env.knobs.flash.fault = [&](const Command& command) -> char {
    int n = issued[command.addr]++;
    return (command.addr & 0xFF) >= 12 && (command.addr & 0xFF) < 16 && n == 1 ? 'R' : 0;
  };
  std::vector<uint16_t> runaway;
  for (int k = 12; k < 24; k++) {
    env.write_codeword(address(11, k), (uint8_t)(30 + k), 1);
    uint16_t host = env.request(address(11, k), (uint8_t)(30 + k), 1);
    if (k < 16) runaway.push_back(host);
  }
  env.drain();
  env.knobs.flash.fault = nullptr;
  int ended = 0;
  for (uint16_t host : runaway) ended += status_is(env, host, kReadFail);
  expect_case(env, ended == 4, "four reads drained until fl_idle, each ending its job READ_FAIL");
}

// NO_SOFT and NO_HISTORY_UPDATE
void test_flags(Env& env) {
  env.knobs.set_fast();
  narrow_cells(env);
  env.wait_fl_seen();
  write_reg(env, reg::kRetryMax, 3);

  // Right step beyond RETRY_MAX: NO_SOFT ends UNCORRECTABLE, else soft
  env.set_shift(12, 12, step_level(9));
  env.write_codeword(address(12, 0), 12, 0);
  env.write_codeword(address(12, 1), 12, 0);
  uint16_t no_soft = env.request(address(12, 0), 12, 0, kFlagNoSoft);
  uint16_t with_soft = env.request(address(12, 1), 12, 0);
  env.drain();
  expect_case(env, status_is(env, no_soft, kUncorrectable) && env.result_of(no_soft).reads == 3,
              "NO_SOFT after three hard reads");
  expect_case(env, env.request_done(with_soft) && env.result_of(with_soft).reads == 10, "a soft set after them");

  // NO_HISTORY_UPDATE leaves the entry
  write_reg(env, reg::kRetryMax, 15);
  env.set_shift(13, 12, step_level(5));
  env.write_codeword(address(12, 2), 13, 1);
  uint16_t quiet = env.request(address(12, 2), 13, 1, kFlagNoHistoryUpdate);
  env.drain();
  write_reg(env, reg::kHistAddr, 4 * 13 + 1);
  env.apb_read(reg::kHistData);
  env.write_codeword(address(12, 3), 13, 1);
  uint16_t after = env.request(address(12, 3), 13, 1, kFlagNoSoft | kFlagNoHistoryUpdate);
  env.drain();
  expect_case(env, status_is(env, quiet, kRetryOk) && env.result_of(after).reads == env.result_of(quiet).reads,
              "NO_HISTORY_UPDATE kept the walk of the next job");
}

// RETRY_MAX, RETRY_STEPS and SOFT_READS at their limits
void test_limits(Env& env) {
  env.knobs.set_fast();
  soft_cells(env);
  env.wait_fl_seen();
  struct Case {
    int retry_max, retry_steps, soft_reads;
    uint8_t flags;
  } cases[] = {{0, 16, 7, 0}, {0, 16, 0, 0}, {0, 16, 7, kFlagNoSoft}, {1, 1, 3, 0},  {3, 2, 5, 0},
               {15, 4, 5, 0}, {2, 16, 3, 0}, {15, 16, 0, 0},           {4, 16, 7, 0}, {1, 16, 5, kFlagNoSoft}};
  int k = 0;
  for (const Case& c : cases) {
    write_reg(env, reg::kRetryMax, (uint32_t)c.retry_max);
    write_reg(env, reg::kRetrySteps, (uint32_t)c.retry_steps);
    set_soft_reads(env, c.soft_reads);
    uint8_t die = (uint8_t)(40 + k);
    env.set_shift(die, 13, step_level(3) + 1);
    env.write_codeword(address(13, k), die, 0);
    uint16_t host = env.request(address(13, k), die, 0, c.flags);
    env.drain();
    int hard = std::min(c.retry_max, c.retry_steps - 1);
    int soft = (c.flags & kFlagNoSoft) ? 0 : c.soft_reads;
    printf("case RETRY_MAX %d RETRY_STEPS %d SOFT_READS %d flags %d: %s, %d reads\n", c.retry_max, c.retry_steps,
           c.soft_reads, c.flags, env.request_done(host) ? "answered" : "open",
           env.request_done(host) ? env.result_of(host).reads : -1);
    expect_case(env, env.request_done(host) && env.result_of(host).reads <= hard + soft,
                "no more reads than the limits allow");
    k++;
  }

  // A history step at or above RETRY_STEPS is not used
  narrow_cells(env);
  write_reg(env, reg::kRetrySteps, 16);
  write_reg(env, reg::kRetryMax, 15);
  set_soft_reads(env, 7);
  env.set_shift(60, 14, step_level(7));
  env.write_codeword(address(14, 0), 60, 2);
  env.request(address(14, 0), 60, 2);
  env.drain();
  write_reg(env, reg::kRetrySteps, 6);
  env.write_codeword(address(14, 1), 60, 2);
  uint16_t capped = env.request(address(14, 1), 60, 2);
  env.drain();
  expect_case(env, env.request_done(capped) && env.result_of(capped).reads >= 5, "history step 7 unused at steps 6");
  write_reg(env, reg::kRetrySteps, 16);

  // RETRY_MAX 0 with a usable history entry: no hard read, no history hit,
  // and the soft success at step 0 writes 0
  soft_cells(env);
  write_reg(env, reg::kHistAddr, 4 * 61 + 0);
  write_reg(env, reg::kHistData, 5);
  write_reg(env, reg::kRetryMax, 0);
  env.write_codeword(address(14, 2), 61, 0);
  uint16_t zero = env.request(address(14, 2), 61, 0);
  env.drain();
  env.apb_read(reg::kHistData);
  expect_case(env, status_is(env, zero, kSoftOk) && env.result_of(zero).reads == 7 && env.model.history(4 * 61) == 0,
              "a soft success at step 0 that clears a usable history entry");
  write_reg(env, reg::kRetryMax, 15);
}

// Every copied register rewritten between a job's request and its decode
void test_register_writes(Env& env) {
  env.knobs.set_fast();
  env.knobs.flash.latency_min = env.knobs.flash.latency_max = 3000;
  soft_cells(env);
  env.wait_fl_seen();
  write_reg(env, reg::kRetryMax, 1);

  for (int round = 0; round < 3; round++) {
    uint64_t addr = address(15, round);
    uint8_t page = (uint8_t)(round & 3);
    env.write_codeword(addr, (uint8_t)round, page);
    uint64_t before = env.model.requests();
    uint16_t host = env.request(addr, (uint8_t)round, page);
    env.run_until([&] { return env.model.requests() > before; }, 10000, "the request");

    // Rewrite the job's settings while its reads are outstanding
    write_reg(env, reg::llr_lo(page), round & 1 ? 0x01040A0Fu : 0x0204080Cu);
    write_reg(env, reg::llr_hi(page), round & 1 ? 0x111C1F1Fu : 0x14181C1Fu);
    write_reg(env, reg::delta(page), round & 1 ? 0x0A0602u : 0x100C06u);
    write_reg(env, reg::kHardMag, round & 1 ? 5 : 12);
    write_reg(env, reg::kOffset, round & 1 ? 0 : 2);
    write_reg(env, reg::kIter, round & 1 ? (3 | 6 << 8) : (12 | 25 << 8));
    write_reg(env, reg::kSoftReads, 5);
    write_reg(env, reg::kRetryMax, round & 1 ? 0 : 2);
    write_reg(env, reg::kRetrySteps, round & 1 ? 9 : 12);
    write_reg(env, reg::retry(page, 1), 0x02FE02FEu);
    env.step(1000);
    write_reg(env, reg::retry(page, 1), Registers::retry_reset(1));

    // Rewrite the best step while the soft set is being issued, with the
    // command port slowed so that the write lands between its commands
    auto commands_of = [&] {
      int count = 0;
      for (const auto& item : env.commands) count += item.second.addr == addr;
      return count;
    };
    env.run_until([&] { return commands_of() >= 1; }, 20000, "the hard read");
    env.knobs.flash.cmd_backpressure = 0.97;
    env.run_until([&] { return commands_of() >= 3; }, 60000, "two soft reads");
    write_reg(env, reg::retry(page, 1), 0x03FD03FDu);
    int issued_before = commands_of();
    env.run_until([&] { return commands_of() >= 8; }, 60000, "the rest of the soft set");
    write_reg(env, reg::retry(page, 1), Registers::retry_reset(1));
    env.knobs.flash.cmd_backpressure = 0.1;
    expect_case(env, issued_before < 8, "a retry table write between the commands of a soft set");
    env.drain();
    expect_case(env, env.request_done(host) && env.result_of(host).reads == 8,
                "a job that kept its own copy through the rewrite");

    // Restore the settings of the next round
    env.apb_write(reg::kRetryMax, 1);
    env.apb_write(reg::kSoftReads, 7);
  }
}

// Reset of the block alone with reads outstanding
void test_reset_alone(Env& env) {
  env.knobs.flash.latency_min = 2000;
  env.knobs.flash.latency_max = 20000;
  soft_cells(env);
  env.wait_fl_seen();
  write_reg(env, reg::kRetryMax, 1);
  write_reg(env, reg::kIter, 2 | 20 << 8);
  write_reg(env, reg::kIrqEnable, 0xF);
  for (int k = 0; k < 20; k++) {
    env.write_codeword(address(16, k), (uint8_t)k, (uint8_t)(k & 3));
    env.request(address(16, k), (uint8_t)k, (uint8_t)(k & 3));
  }
  env.run_until([&] { return env.bursts_owed() >= 24; }, 200000, "24 reads outstanding");
  printf("reset with %zu reads outstanding and %zu requests open\n", env.bursts_owed(), env.requests_open());
  env.reset_block(5);

  // An access in the first cycle after reset
  uint64_t started = env.cycle;
  bool slverr = false;
  uint32_t id = env.apb_read(reg::kId, &slverr);
  if (id != reg::kIdValue || slverr) env.report.fail("ID read in the first cycle after reset gave 0x%08x", id);
  printf("first access after reset took %" PRIu64 " cycles\n", env.cycle - started);

  // Registers and history are back at their reset values
  env.apb_read(reg::kRetryMax);
  env.apb_read(reg::kIrqEnable);
  env.apb_read(reg::kHistData);
  env.wait_fl_seen();
  env.step(20);
  env.check_counters("after the old bursts");
  std::vector<ErrlogEntry> logged = env.drain_errlog();
  expect_case(env, logged.empty() && env.model.counter(reg::kCntResetBursts) > 0,
              "old bursts counted in CNT_RESET_BURSTS and not logged");
  printf("CNT_RESET_BURSTS %u\n", env.model.counter(reg::kCntResetBursts));

  // Traffic after the reset
  for (int k = 20; k < 30; k++) {
    env.write_codeword(address(16, k), (uint8_t)k, 0);
    env.request(address(16, k), (uint8_t)k, 0);
  }
  env.drain();
}

// Traffic straight after a reset from a random initial state
void test_random_init(Env& env) {
  env.knobs.set_fast();
  narrow_cells(env);
  env.wait_fl_seen();
  for (int k = 0; k < 6; k++) {
    env.set_shift((uint8_t)k, 17, step_level(1 + k));
    env.write_codeword(address(17, k), (uint8_t)k, (uint8_t)(k & 3));
    env.request(address(17, k), (uint8_t)k, (uint8_t)(k & 3));
  }
  env.drain();
  expect_case(env, env.model.results() == 6, "six results after reset");
}

TestRegistrar smoke("rr_smoke", test_smoke);
TestRegistrar history("rr_history", test_history);
TestRegistrar soft_order("rr_soft_order", test_soft_order);
TestRegistrar soft_read_fail("rr_soft_read_fail", test_soft_read_fail);
TestRegistrar full_table("rr_full_table", test_full_table);
TestRegistrar hold_outputs("rr_hold_outputs", test_hold_outputs);
TestRegistrar iteration_limits("rr_iteration_limits", test_iteration_limits);
TestRegistrar same_codeword("rr_same_codeword", test_same_codeword);
TestRegistrar strays("rr_strays", test_strays);
TestRegistrar wrong_length("rr_wrong_length", test_wrong_length);
TestRegistrar flags("rr_flags", test_flags);
TestRegistrar limits("rr_limits", test_limits);
TestRegistrar register_writes("rr_register_writes", test_register_writes);
TestRegistrar reset_alone("rr_reset_alone", test_reset_alone);
TestRegistrar random_init("rr_random_init", test_random_init);

}  // namespace
}  // namespace rr
}  // namespace bza
