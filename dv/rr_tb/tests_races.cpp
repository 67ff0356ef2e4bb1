// Strays, history races and result order

#include <algorithm>
#include <set>

#include "tests_common.h"

namespace bza {
namespace rr {

namespace {

// Strays on every read index during traffic, on jobs in use and on free jobs
void test_strays_traffic(Env& env) {
  env.knobs.set_fast();
  env.wait_fl_seen();
  write_reg(env, reg::kRetryMax, 2);
  env.knobs.flash.stray_any_index = true;
  env.knobs.flash.stray = 0.002;
  env.knobs.flash.stray_in_use = 0.6;

  // Hard successes and soft sets, so that the jobs in use read on every index
  const int jobs = (int)env.plusarg_number("jobs", 40);
  uint64_t next_pop = env.cycle + 1000;
  for (int k = 0; k < jobs && env.ok(); k++) {
    uint8_t die = (uint8_t)(k % 64), page = (uint8_t)(k & 3);
    env.set_shift(die, 30, step_level(1 + k % 2));
    if (k % 3 == 0)
      soft_cells(env);
    else
      narrow_cells(env);
    env.write_codeword(address(30, k), die, page);
    env.request(address(30, k), die, page);
    env.step(env.rng.uniform(100, 600));
    if (env.cycle >= next_pop) {
      env.drain_errlog();
      next_pop = env.cycle + 1000;
    }
  }
  while (!env.all_answered() && env.ok()) {
    env.step(500);
    if (env.cycle >= next_pop) {
      env.drain_errlog();
      next_pop = env.cycle + 1000;
    }
  }
  env.drain();

  // A long stray on a read index of a soft set sent as the set starts, so
  // that the command of that index waits behind it, and one on another job,
  // which is surely free while this job runs alone
  env.knobs.flash.stray = 0;
  write_reg(env, reg::kRetryMax, 1);
  write_reg(env, reg::kIter, 1 | 20 << 8);
  soft_cells(env);
  for (int k = 0; k < 8 && env.ok(); k++) {
    uint64_t addr = address(31, k);
    uint8_t die = (uint8_t)(k + 8);
    env.set_shift(die, 31, step_level(1));
    env.write_codeword(addr, die, 0);
    size_t first_command = env.commands.size();
    bool sent = false;
    env.on_cycle = [&, first_command, addr] {
      int count = 0;
      for (size_t i = first_command; i < env.commands.size(); i++)
        if (env.commands[i].second.addr == addr && ++count == 2 && !sent) {
          int job = env.commands[i].second.tag >> 3;
          env.send_stray((uint8_t)(job << 3 | (3 + k % 4)), 24);
          env.send_stray((uint8_t)(((job + 1 + k) % kJobs) << 3 | k), 2);
          sent = true;
        }
    };
    env.request(addr, die, 0);
    env.drain();
    env.on_cycle = nullptr;
  }
  write_reg(env, reg::kIter, 10 | 20 << 8);

  printf("stray beats by read index (job in use / free):");
  for (int r = 0; r < 8; r++)
    printf(" %d:%" PRIu64 "/%" PRIu64, r, env.stray_beats_in_use[r], env.stray_beats_free[r]);
  printf("\ncycles with a command held behind a stray: %" PRIu64 "\n", env.commands_held_for_strays);
  expect_case(env, env.commands_held_for_strays > 0, "a command held back behind a stray of its tag");
  for (int r = 0; r < 8; r++) {
    char what[80];
    snprintf(what, sizeof what, "a stray on read index %d of a job in use and of a free job", r);
    expect_case(env, env.stray_beats_in_use[r] > 0 && env.stray_beats_free[r] > 0, what);
  }
}

// A firmware access of a history entry in the cycles around a job's update
// of it. The update's cycle is not visible, so the test finds it first from
// requests copied in consecutive cycles, which the specification times
// exactly: a copy in the update's cycle does not see it. The main codeword is
// read the same way in every run, so its update comes at the same distance
// from its last beat.
void test_history_race(Env& env) {
  env.knobs.set_fast();
  env.knobs.set_backpressure(0);
  narrow_cells(env);
  env.knobs.flash.latency = [](const Command&) -> int64_t { return 300; };
  const uint8_t die = 21, page = 2;
  const int entry = 4 * die + page;
  const uint32_t old_step = 5, job_step = 1, firmware_step = 9;
  const int probes = 8;
  env.set_shift(die, 20, step_level((int)job_step));
  env.wait_fl_seen();
  write_reg(env, reg::kIter, 5 | 20 << 8);
  write_reg(env, reg::kHistAddr, (uint32_t)entry);
  const uint64_t main_addr = address(20, 0);
  env.write_codeword(main_addr, die, page);
  for (int k = 1; k <= probes; k++) env.write_codeword(address(20, k), die, page);

  // Recover the main codeword from the old entry, a failed read at step 5
  // and a success at step 1, running each action at its distance in cycles
  // from the last beat of the step-1 read
  std::map<int, std::function<void()>> actions;
  uint64_t last_beat = 0;
  auto run = [&](const char* what) {
    write_reg(env, reg::kHistData, old_step);
    env.step(20);
    size_t first_command = env.commands.size();
    uint16_t host = env.request(main_addr, die, page);
    last_beat = 0;
    env.on_cycle = [&, first_command] {
      if (last_beat == 0) {
        int seen = 0;
        for (size_t i = first_command; i < env.commands.size(); i++) {
          const auto& item = env.commands[i];
          if (item.second.addr != main_addr || ++seen != 2) continue;
          auto beat = env.last_beat_cycle.find(item.second.tag);
          if (beat != env.last_beat_cycle.end() && beat->second > item.first) last_beat = beat->second;
        }
        if (last_beat == 0) return;
      }
      auto action = actions.find((int)(env.cycle - last_beat));
      if (action != actions.end()) action->second();
    };
    env.drain();
    env.on_cycle = nullptr;
    actions.clear();
    expect_case(env,
                status_is(env, host, kRetryOk) && env.result_of(host).reads == 2 &&
                    env.result_of(host).step == job_step,
                what);
  };

  // Read HIST_DATA back to back from a start distance until the update has
  // been seen for a while
  std::map<int, uint32_t> seen;
  std::map<int, uint64_t> seen_cycle;
  int updated_reads = 0;
  std::function<void()> read_next = [&] {
    env.apb_start(false, reg::kHistData, 0, 0, [&](uint32_t value, bool) {
      int distance = (int)(env.cycle - last_beat);
      seen[distance] = value;
      seen_cycle[distance] = env.cycle;
      updated_reads += value == job_step;
      if (updated_reads < 6 && distance < 20000) read_next();
    });
  };
  auto read_from = [&](int start) {
    actions[start - 2] = [&] {
      updated_reads = 0;
      read_next();
    };
  };

  // Reads at even and then odd distances give the first cycle that shows the update
  read_from(2);
  run("a recovery read back at even distances");
  read_from(3);
  run("a recovery read back at odd distances");
  int shown = -1;
  for (const auto& item : seen) {
    if (item.second != old_step && item.second != job_step)
      env.report.fail("HIST_DATA read %u at %d cycles after the last beat, neither the old nor the job's step",
                      item.second, item.first);
    if (shown < 0 && item.second == job_step) shown = item.first;
    if (shown >= 0 && item.second != job_step)
      env.report.fail("HIST_DATA read the old step at %d cycles after the last beat, after the update was seen at %d",
                      item.first, shown);
  }
  if (shown < 0) {
    env.report.fail("HIST_DATA never showed the job's update");
    return;
  }
  printf("HIST_DATA first showed the update %d cycles after the last beat\n", shown);

  // Requests taken in consecutive cycles around it: the first copy that sees
  // the update is taken in the cycle after the update
  std::vector<uint16_t> probe_hosts(probes);
  int first_probe = shown - probes / 2;
  actions[first_probe - 1] = [&] {
    for (int k = 0; k < probes; k++) probe_hosts[k] = env.request(address(20, k + 1), die, page);
  };
  run("a recovery with requests copied around its update");
  int copied = -1;
  for (int k = 0; k < probes; k++) {
    int distance = (int)(env.request_cycle[probe_hosts[k]] - last_beat);
    if (distance != first_probe + k)
      env.report.fail("request %d was taken %d cycles after the last beat, not %d", k, distance, first_probe + k);
    uint32_t offsets = 0;
    for (const auto& item : env.commands)
      if (item.second.addr == address(20, k + 1)) {
        offsets = item.second.offsets;
        break;
      }
    bool updated = offsets == Registers::retry_reset((int)job_step);
    if (!updated && offsets != Registers::retry_reset((int)old_step))
      env.report.fail("the request taken at %d read first at offsets 0x%08x", distance, offsets);
    if (updated && copied < 0) copied = distance;
    if (!updated && copied >= 0)
      env.report.fail("the request taken at %d copied the old entry, after one at %d copied the update", distance,
                      copied);
  }
  if (copied <= first_probe) {
    env.report.fail("the update was not bracketed by the requests taken at %d to %d", first_probe,
                    first_probe + probes - 1);
    return;
  }
  const int update = copied - 1;
  printf("the update lands %d cycles after the last beat\n", update);

  // A read takes the entry in its setup cycle, so the first read to see the
  // update is the one whose access cycle is two cycles after it
  if (shown != update + 2)
    env.report.fail("HIST_DATA first showed the update in the access that ended %d cycles after the last beat, "
                    "where the update had landed at %d, so the first read to show it ends at %d",
                    shown, update, update + 2);
  if (seen.count(update + 1) && seen[update + 1] != old_step)
    env.report.fail("HIST_DATA read %u in the access that ended at cycle %" PRIu64 ", %d cycles after the last beat, "
                    "whose setup cycle was the update's own, expected the old step %u",
                    seen[update + 1], seen_cycle[update + 1], update + 1, old_step);

  // Firmware writes and clears one cycle before, in and one cycle after the
  // update. A write or clear in the same cycle wins.
  struct Race {
    int distance;
    bool clear;
    uint32_t expected;
    const char* what;
  } races[] = {
      {update - 1, false, job_step, "a HIST_DATA write the cycle before the update"},
      {update, false, firmware_step, "a HIST_DATA write in the cycle of the update"},
      {update + 1, false, firmware_step, "a HIST_DATA write the cycle after the update"},
      {update - 1, true, job_step, "HIST_CLEAR the cycle before the update"},
      {update, true, 0, "HIST_CLEAR in the cycle of the update"},
  };
  for (const Race& race : races) {
    uint64_t written = 0;
    actions[race.distance - 2] = [&] {
      if (race.clear)
        env.apb_start(true, reg::kCtrl, reg::kCtrlEnable | reg::kCtrlHistClear, 0xF,
                      [&](uint32_t, bool) { written = env.cycle; });
      else
        env.apb_start(true, reg::kHistData, firmware_step, 0xF, [&](uint32_t, bool) { written = env.cycle; });
    };
    run(race.what);
    if (written != last_beat + race.distance)
      env.report.fail("%s landed %d cycles after the last beat, not %d", race.what, (int)(written - last_beat),
                      race.distance);
    uint32_t value = env.apb_read(reg::kHistData);
    printf("%s: HIST_DATA %u, expected %u\n", race.what, value, race.expected);
    if (value != race.expected) env.report.fail("%s left HIST_DATA %u, expected %u", race.what, value, race.expected);
  }

  // The update still lands at the same distance after the races
  seen.clear();
  read_from(2);
  run("a last recovery read back at even distances");
  int again = -1;
  for (const auto& item : seen)
    if (again < 0 && item.second == job_step) again = item.first;
  if (again != shown && again != shown + 1)
    env.report.fail("the last run showed the update at %d cycles, the first runs at %d", again, shown);
  expect_case(env, env.model.covers["history_write_during_update"] >= 5, "firmware writes that met a job's update");
}

// Results queued behind held outputs leave in the order in which their jobs
// ended: failed reads and jobs without reads end in a cycle the ports show,
// and a decode ends after its last beat
void test_result_order(Env& env) {
  env.knobs.set_fast();
  narrow_cells(env);
  env.wait_fl_seen();
  std::set<uint64_t> failing;
  env.knobs.flash.fault = [&](const Command& command) -> char { return failing.count(command.addr) ? 'F' : 0; };
  uint64_t decided = env.model.covers["result_order_decided"];

  for (int round = 0; round < 3 && env.ok(); round++) {
    env.knobs.host.hold_outputs = true;
    for (int k = 0; k < 12 && env.ok(); k++) {
      uint8_t die = (uint8_t)(16 * round + k), page = (uint8_t)(k & 3);
      uint64_t addr = address(round, 100 + k);
      env.set_shift(die, round, step_level(1 + k % 2));
      env.write_codeword(addr, die, page);
      int kind = (int)env.rng.uniform(0, 3);
      if (kind == 1) failing.insert(addr);

      // A job without reads ends when its request is taken
      if (kind == 2) write_reg(env, reg::kRetryMax, 0);
      uint64_t before = env.model.requests();
      env.request(addr, die, page, kind == 2 ? kFlagNoSoft : 0);
      env.run_until([&] { return env.model.requests() > before; }, 20000, "the request");
      if (kind == 2) write_reg(env, reg::kRetryMax, 15);
      env.step(env.rng.uniform(50, 1500));
    }
    env.step(30000);
    env.knobs.host.hold_outputs = false;
    env.drain();
  }
  env.knobs.flash.fault = nullptr;
  uint64_t pairs = env.model.covers["result_order_decided"] - decided;
  printf("results whose order the ends decided: %" PRIu64 "\n", pairs);
  expect_case(env, pairs >= 12, "results queued behind held outputs whose order the ends decide");
}

TestRegistrar strays_traffic("rr_strays_traffic", test_strays_traffic);
TestRegistrar history_race("rr_history_race", test_history_race);
TestRegistrar result_order("rr_result_order", test_result_order);

}  // namespace
}  // namespace rr
}  // namespace bza
