// Directed collector tests of selection, relocation, erase and targets

#include <algorithm>
#include <cinttypes>
#include <set>
#include <vector>

#include "env.h"
#include "gc_directed_support.h"
#include "gc_regs.h"

namespace bza {
namespace gc {
namespace {

// Valid MUs of a superblock as the shard models map them
uint32_t valid_mus(Env& env, uint16_t sb) {
  const std::vector<uint32_t>& summary = env.summary(sb);
  uint32_t valid = 0;
  for (uint32_t offset = 0; offset < summary.size(); offset++) {
    uint32_t lpn = summary[offset];
    if (lpn != kNone && env.l2p(shard_of(lpn), local_lpn(lpn)) == make_ppa(sb, offset)) valid++;
  }
  return valid;
}

// The SEALED superblock of lowest count, lowest index on a tie, among those given
int expected_victim(Env& env, const std::vector<uint16_t>& candidates, int32_t limit = 0x100000) {
  int best = -1;
  int32_t best_count = 0;
  for (uint16_t sb : candidates) {
    if (env.allocator_state(sb) != kSealed) continue;
    int32_t count = env.expected_count(sb);
    if (count > limit) continue;
    if (best < 0 || count < best_count || (count == best_count && sb < best)) {
      best = sb;
      best_count = count;
    }
  }
  return best;
}

// Print what the collector shows of a victim that does not move on
void describe_stall(Env& env, uint16_t sb) {
  env.report.halted = false;
  uint32_t status = env.apb_read(reg::kStatus);
  TableResult entry = env.table_op(kRead, sb);
  env.report.note("stalled: STATUS 0x%08x (ERASE_WAIT %u), superblock %u state %u count %d, OUTSTANDING 0x%08x", status,
                  reg::status_erase_wait(status), sb, entry.state, entry.count, env.apb_read(reg::kOutstanding));
  for (int s = 0; s < kShards; s++)
    env.report.note("stalled: shard %d REL_SEQ_MAX 0x%" PRIx64 " HEAD_SEQ 0x%" PRIx64 " FLOOR 0x%" PRIx64, s,
                    env.apb_read64(reg::rel_seq_max_lo(s)), env.apb_read64(reg::head_seq_lo(s)),
                    env.apb_read64(reg::floor_lo(s)));
  env.report.halted = true;
}

bool wait_erase(Env& env, PortLog& log, uint16_t sb, uint64_t timeout) {
  bool done = env.run_until([&] { return log.count(kErase, sb) > 0; }, timeout, "the victim's ERASE");
  if (!done) describe_stall(env, sb);
  return done;
}

// Drain the error log and look for one entry in it
bool logged(Env& env, uint32_t code, const std::vector<uint32_t>& details) {
  bool found = false;
  for (const ErrlogEntry& entry : env.drain_errlog())
    if (entry.code == code && std::find(details.begin(), details.end(), entry.detail) != details.end()) found = true;
  return found;
}

uint64_t last_erase_cycle(const PortLog& log, uint16_t sb) {
  uint64_t cycle = 0;
  for (const auto& command : log.of(kErase, sb)) cycle = command.cycle;
  return cycle;
}

// Selection by lowest count and index, VICTIM_MAX_VALID, and a refused claim

void gc_select(Env& env) {
  AttachedModel checked(env);
  PortLog log(env);
  env.knobs.set_fast();
  MountPlan plan = victim_plan(12, 32, 6, 0.5);
  plan.indices = {40, 41, 90, 600, 1500, 2500, 3000, 3100, 3200, 3300, 3400, 3500};
  power_up(env);
  if (!env.mount(plan)) return;
  std::vector<uint16_t> sealed(plan.indices.begin(), plan.indices.begin() + 6);

  // Bring two superblocks to a shared lowest count
  int32_t lowest = INT32_MAX;
  for (uint16_t sb : sealed) lowest = std::min(lowest, env.expected_count(sb));
  int32_t target = std::max(lowest - 1, 0);
  int32_t offset_600 = target - env.expected_count(600), offset_2500 = target - env.expected_count(2500);
  env.table_op(kAdd, 600, 0, offset_600);
  env.table_op(kAdd, 2500, 0, offset_2500);
  int expected = -1;
  for (uint16_t sb : sealed) {
    int32_t count = env.expected_count(sb) + (sb == 600 ? offset_600 : 0) + (sb == 2500 ? offset_2500 : 0);
    if (count == target && expected < 0) expected = sb;
  }
  env.report.note("lowest count %d shared by 600 and 2500, expected victim %d", target, expected);

  // One forced pass claims it
  force(env);
  int victim = next_load(env, log, 10000);
  env.table_op(kAdd, 600, 0, -offset_600);
  env.table_op(kAdd, 2500, 0, -offset_2500);
  if (victim != expected) env.report.fail("forced pass claimed superblock %d, expected %d", victim, expected);
  if (victim < 0 || !wait_erase(env, log, (uint16_t)victim, 100000)) return;
  env.report.note("superblock %d erased", victim);
  env.step(1000);

  // No claim with VICTIM_MAX_VALID below every count
  int32_t remaining = INT32_MAX;
  for (uint16_t sb : sealed)
    if (env.allocator_state(sb) == kSealed) remaining = std::min(remaining, env.expected_count(sb));
  if (remaining > 0) {
    env.apb_write(reg::kVictimMaxValid, (uint32_t)remaining - 1);
    uint32_t passes = env.apb_read(reg::kCntPasses);
    size_t loads = log.count(kLoadP2l);
    force(env);
    env.step(8000);
    if (log.count(kLoadP2l) != loads) env.report.fail("a superblock above VICTIM_MAX_VALID %d was claimed", remaining - 1);
    if (env.apb_read(reg::kCntPasses) == passes) env.report.fail("CNT_PASSES did not move after a forced pass");
    env.apb_write(reg::kVictimMaxValid, 0x100000);
  } else {
    env.report.note("a superblock with no valid MU remains, VICTIM_MAX_VALID below it is not tried");
  }

  // A result that stops being SEALED before its claim. A forced pass makes one
  // attempt, and while collection runs a new pass takes the next result.
  std::vector<uint16_t> early = {40, 41, 90};
  int refused = expected_victim(env, early);
  if (refused >= 0) {
    int32_t count = env.expected_count((uint16_t)refused);
    int32_t low = INT32_MAX;
    std::vector<uint16_t> others;
    for (uint16_t sb : sealed)
      if (sb != refused && env.allocator_state(sb) == kSealed) {
        low = std::min(low, env.expected_count(sb));
        others.push_back(sb);
      }
    int32_t shift = std::max(low - 1, 0) - count;
    int next = expected_victim(env, others);
    if (low > 0 && next >= 0) {
      for (int running = 0; running < 2 && env.ok(); running++) {
        env.table_op(kAdd, (uint16_t)refused, 0, shift);
        size_t before = log.count(kLoadP2l);
        if (running) {
          env.apb_write(reg::kGcHigh, 8191);
          env.apb_write(reg::kGcLow, 8191);
          set_ctrl(env, reg::kCtrlEnable);
        } else {
          force(env);
        }
        env.step(1000);
        env.table_op(kSet, (uint16_t)refused, kStuck, 0);
        env.report.note("superblock %d set STUCK during a %s pass", refused, running ? "collecting" : "forced");
        if (!running) {
          env.step(8000);
          if (log.count(kLoadP2l) != before) env.report.fail("a forced pass claimed again after its claim was refused");
        } else {
          int claimed = next_load(env, log, 12000);
          set_ctrl(env, 0);
          if (claimed != next) env.report.fail("claim after the refused one took superblock %d, expected %d", claimed, next);
        }
        if (log.count(kLoadP2l, refused)) env.report.fail("superblock %d was loaded after it left SEALED", refused);
        env.table_op(kSet, (uint16_t)refused, kSealed, -shift);
      }
      env.apb_write(reg::kGcLow, plan.gc_low);
      env.apb_write(reg::kGcHigh, plan.gc_high);
    } else {
      env.report.note("no room below the other counts, the refused claim is not tried");
    }
  }
  finish(env, checked);
}

// GC_LOW and GC_HIGH hysteresis

void gc_hysteresis(Env& env) {
  AttachedModel checked(env);
  PortLog log(env);
  env.knobs.set_fast();
  env.knobs.allocator.host_open = 0;
  MountPlan plan = victim_plan(16, 32, 8, 0.1);
  plan.enable = true;
  power_up(env);
  if (!env.mount(plan)) return;

  // FREE_COUNT at GC_LOW does not start collection
  env.step(3000);
  uint32_t base = reg::status_free_count(env.apb_read(reg::kStatus));
  env.apb_write(reg::kGcLow, base);
  env.report.note("FREE_COUNT %u, GC_LOW set to it", base);
  env.step(8000);
  if (log.count(kLoadP2l)) env.report.fail("collection started with FREE_COUNT %u at GC_LOW", base);

  // Below GC_LOW it runs until FREE_COUNT reaches GC_HIGH
  env.apb_write(reg::kGcHigh, base + 3);
  env.apb_write(reg::kGcLow, base + 1);
  env.report.note("GC_LOW %u, GC_HIGH %u", base + 1, base + 3);
  uint64_t reached = 0;
  env.run_until(
      [&] {
        if (env.cycle % 64) return false;
        return reg::status_free_count(env.apb_read(reg::kStatus)) >= base + 3;
      },
      300000, "FREE_COUNT to reach GC_HIGH");
  reached = env.cycle;
  size_t loads = log.count(kLoadP2l);
  std::set<uint32_t> victims;
  for (const auto& command : log.of(kLoadP2l)) victims.insert(sb_of(command.src));
  env.step(30000);
  std::set<uint32_t> later;
  for (size_t i = 0; i < log.commands.size(); i++) {
    const auto& command = log.commands[i];
    if (command.op == kLoadP2l && command.cycle > reached && !victims.count(sb_of(command.src))) later.insert(sb_of(command.src));
  }
  env.report.note("FREE_COUNT reached GC_HIGH at cycle %" PRIu64 " after %zu loads, %zu new victims later", reached, loads,
                  later.size());
  if (later.size() > 1) env.report.fail("%zu victims claimed after FREE_COUNT reached GC_HIGH", later.size());
  finish(env, checked);
}

// LANDED, DROPPED and ERROR answers

void gc_relocate_answers(Env& env) {
  AttachedModel checked(env);
  PortLog log(env);
  env.knobs.set_fast();
  env.knobs.flash.copy_latency = 1500;
  for (auto& shard : env.knobs.shard) {
    shard.lpns = 96;
    shard.write_interval = 0;
  }
  env.knobs.shard[1].force_result = kDropped;
  env.knobs.shard[2].force_result = kError;
  env.allow_error(kRemapError);
  MountPlan plan = victim_plan(24, 32, 6, 0.6);
  plan.gc_low = 30;
  plan.gc_high = 31;
  plan.enable = true;
  power_up(env);
  if (!env.mount(plan)) return;

  // Forced DROPPED and ERROR answers on two shards
  env.run_until([&] { return log.answered(kDropped) >= 3 && log.answered(kError) >= 3; }, 200000,
                "forced DROPPED and ERROR answers");
  env.report.note("%zu LANDED, %zu DROPPED, %zu ERROR answers", log.answered(kLanded), log.answered(kDropped),
                  log.answered(kError));
  for (auto& shard : env.knobs.shard) shard.force_result = -1;

  // Host overwrites during copies give DROPPED answers of their own
  size_t dropped = log.answered(kDropped);
  for (auto& shard : env.knobs.shard) shard.write_interval = 15;
  env.set_host_traffic(true);
  env.step(60000);
  env.set_host_traffic(false);
  env.report.note("%zu DROPPED answers under host overwrites, %zu erases", log.answered(kDropped) - dropped,
                  log.count(kErase));
  if (log.answered(kDropped) == dropped) env.report.note("no host overwrite met a copy in flight in this run");
  if (log.count(kErase) == 0) env.report.fail("no victim was erased");
  finish(env, checked);
  env.apb_expect(reg::kCntLanded, (uint32_t)log.answered(kLanded), ~0u, "CNT_LANDED");
  env.apb_expect(reg::kCntDropped, (uint32_t)log.answered(kDropped), ~0u, "CNT_DROPPED");
  env.apb_expect(reg::kCntRemapErrors, (uint32_t)log.answered(kError), ~0u, "CNT_REMAP_ERRORS");
}

// LANDED and its GC_SOURCE release in either order, one side held back

void gc_answer_order(Env& env) {
  AttachedModel checked(env);
  PortLog log(env);
  env.knobs.set_fast();
  MountPlan plan = victim_plan(12, 32, 3, 0.6);
  plan.settle = 400;
  power_up(env);
  if (!env.mount(plan)) return;

  for (int round = 0; round < 2 && env.ok(); round++) {
    bool answers_first = round == 0;
    for (auto& shard : env.knobs.shard) {
      shard.release_first = answers_first ? 0.0 : 1.0;
      shard.hold_releases = answers_first;
      shard.hold_answers = !answers_first;
    }
    force(env);
    int victim = next_load(env, log, 10000);
    if (victim < 0) return;
    env.report.note("victim %d with %s held back", victim, answers_first ? "releases" : "answers");

    // Wait until the unheld side is complete, then well past SETTLE
    env.run_until(
        [&] {
          size_t copies = log.count(kCopy);
          size_t seen = answers_first ? log.answers.size() : 0;
          if (!answers_first)
            for (const auto& release : log.releases)
              if (release.second.reason == kGcSource) seen++;
          return copies > 0 && env.flash_outstanding() == 0 && seen >= log.requests.size();
        },
        100000, "the unheld side");
    env.step(4 * plan.settle);
    if (log.count(kErase, victim)) env.report.fail("victim %d erased before its %s", victim, answers_first ? "releases" : "answers");
    if (log.count(kLoadP2l, victim) > 1) env.report.fail("victim %d rescanned while its balance was open", victim);

    // Let the held side through
    for (auto& shard : env.knobs.shard) shard.hold_releases = shard.hold_answers = false;
    wait_erase(env, log, (uint16_t)victim, 60000);
    if (log.count(kLoadP2l, victim) > 1) env.report.fail("victim %d was rescanned", victim);
  }
  env.apb_expect(reg::kCntRescans, 0, ~0u, "CNT_RESCANS");
  finish(env, checked);
}

// Program failures of copies, past COPY_RETRY, and later collection of the GC superblock

void gc_copy_program_fail(Env& env) {
  AttachedModel checked(env);
  PortLog log(env);
  env.knobs.set_fast();
  env.allow_error(kCopyRetry);
  MountPlan plan = victim_plan(16, 32, 3, 0.6);
  plan.copy_retry = 2;
  plan.max_inflight = 1;
  plan.gc_low = 30;
  plan.gc_high = 31;
  plan.enable = true;
  power_up(env);
  if (!env.mount(plan)) return;

  // Two failures, then a passing program
  env.force_status(kCopy, kProgramFail, 2);
  env.run_until([&] { return log.bad.size() >= 2 && log.count(kCopy) >= 3; }, 100000, "two retried copies");
  std::vector<FlashCommand> copies = log.of(kCopy);
  if (copies.size() >= 3 && (copies[1].src != copies[0].src || copies[2].src != copies[0].src ||
                             copies[1].tag != copies[0].tag || copies[1].dst == copies[0].dst))
    env.report.fail("a failed copy was not reissued from the same source with a new destination");

  // Every program of one copy fails
  env.run_until([&] { return env.flash_outstanding() == 0; }, 10000, "a quiet flash port");
  size_t before = log.count(kCopy);
  env.force_status(kCopy, kProgramFail, 3);
  env.run_until([&] { return log.bad.size() >= 5; }, 100000, "three more program failures");
  std::vector<FlashCommand> all = log.of(kCopy);
  if (all.size() > before) {
    uint32_t src = all[before].src;
    env.expect_error(kCopyRetry, src);
    env.report.note("copy of 0x%08x failed three times", src);
  }

  // The GC superblocks with retired pages are collected in the end
  std::set<uint16_t> gc_sbs;
  for (uint32_t ppa : log.bad) gc_sbs.insert((uint16_t)sb_of(ppa));
  env.run_until(
      [&] {
        for (uint16_t sb : gc_sbs)
          if (!log.count(kErase, sb)) return false;
        return true;
      },
      1500000, "the GC superblocks with retired pages to be erased");
  env.report.note("%zu GC superblocks with retired pages erased", gc_sbs.size());
  finish(env, checked);
}

// A copy that fails to read

void gc_copy_read_fail(Env& env) {
  AttachedModel checked(env);
  PortLog log(env);
  env.knobs.set_fast();
  MountPlan plan = victim_plan(12, 32, 2, 0.6);
  plan.max_inflight = 1;
  plan.settle = 300;
  power_up(env);
  if (!env.mount(plan)) return;
  env.force_status(kCopy, kReadFail, 1);
  force(env);
  int victim = next_load(env, log, 10000);
  env.run_until([&] { return log.completions.size() > 1; }, 20000, "the first COPY completion");
  std::vector<FlashCommand> copies = log.of(kCopy);
  env.step(100);
  if (copies.empty() || !logged(env, kCopyReadFail, {copies.front().src}))
    env.report.fail("COPY_READ_FAIL of the first copy's source is not in the error log");
  if (victim < 0 || !wait_erase(env, log, (uint16_t)victim, 200000)) return;
  env.report.note("victim %d erased after %zu loads", victim, log.count(kLoadP2l, victim));
  if (log.count(kLoadP2l, victim) < 2) env.report.fail("the victim was not scanned again after the read failure");
  env.apb_expect(reg::kCntReadFails, 1, ~0u, "CNT_READ_FAILS");
  finish(env, checked);
}

// Summary load failure and AXI errors on summary and L2P reads

void gc_scan_errors(Env& env) {
  AttachedModel checked(env);
  PortLog log(env);
  env.knobs.set_fast();
  MountPlan plan = victim_plan(12, 64, 3, 0.5);
  plan.settle = 300;
  power_up(env);
  if (!env.mount(plan)) return;
  std::vector<uint16_t> sealed = env.superblocks();
  sealed.resize(3);

  // LOAD_P2L fails once
  env.force_status(kLoadP2l, kReadFail, 1);
  force(env);
  int victim = next_load(env, log, 10000);
  if (victim < 0) return;
  env.run_until([&] { return log.count(kLoadP2l, victim) > 1; }, 20000, "the scan after the failed load");
  if (!logged(env, kP2lFail, {(uint32_t)victim})) env.report.fail("P2L_FAIL of superblock %d is not in the error log", victim);
  env.report.note("LOAD_P2L of %d fails", victim);
  if (!wait_erase(env, log, (uint16_t)victim, 200000)) return;

  // A summary beat answers SLVERR once
  uint64_t bad_beat = env.p2l_buf + 128;
  env.knobs.dram.error_ranges = {{bad_beat, bad_beat + 15}};
  size_t beats = log.beats.size();
  force(env);
  victim = next_load(env, log, 10000);
  env.run_until(
      [&] {
        for (size_t i = beats; i < log.beats.size(); i++)
          if (log.beats[i].resp) return true;
        return false;
      },
      20000, "the summary read error");
  env.knobs.dram.error_ranges.clear();
  env.step(100);
  if (!logged(env, kAxiRead, {(uint32_t)bad_beat}))
    env.report.fail("AXI_READ of the summary burst is not in the error log");
  env.report.note("summary read error on victim %d", victim);
  if (victim < 0 || !wait_erase(env, log, (uint16_t)victim, 200000)) return;

  // An L2P read of a valid MU answers SLVERR once
  std::vector<uint16_t> left;
  for (uint16_t sb : sealed)
    if (!log.count(kErase, sb)) left.push_back(sb);
  int next = expected_victim(env, left);
  if (next < 0) return;
  const std::vector<uint32_t>& summary = env.summary((uint16_t)next);
  uint32_t lpn = kNone;
  for (uint32_t offset = 0; offset < summary.size() && lpn == kNone; offset++)
    if (summary[offset] != kNone &&
        env.l2p(shard_of(summary[offset]), local_lpn(summary[offset])) == make_ppa((uint16_t)next, offset))
      lpn = summary[offset];
  if (lpn == kNone) {
    env.report.note("victim %d holds no valid MU, the L2P error is not tried", next);
  } else {
    uint64_t addr = env.l2p_base[shard_of(lpn)] + 4ull * local_lpn(lpn);
    env.knobs.dram.error_ranges = {{addr, addr + 3}};
    beats = log.beats.size();
    force(env);
    victim = next_load(env, log, 10000);
    env.run_until(
        [&] {
          for (size_t i = beats; i < log.beats.size(); i++)
            if (log.beats[i].resp) return true;
          return false;
        },
        20000, "the L2P read error");
    env.knobs.dram.error_ranges.clear();
    env.step(100);
    if (!logged(env, kAxiRead, {lpn})) env.report.fail("AXI_READ of LPN 0x%08x is not in the error log", lpn);
    env.report.note("L2P read error for LPN 0x%08x of victim %d", lpn, victim);
    if (victim >= 0) wait_erase(env, log, (uint16_t)victim, 200000);
    if (log.count(kLoadP2l, victim) < 2) env.report.fail("victim %d was not scanned again after the skipped MU", victim);
  }
  finish(env, checked);
}

// Counts that never settle above 0, and a count below 0 at the finish

void gc_stuck(Env& env) {
  AttachedModel checked(env);
  PortLog log(env);
  env.knobs.set_fast();
  env.allow_error(kStuckError);
  MountPlan plan = victim_plan(12, 32, 3, 0.5);
  plan.rescan_limit = 2;
  plan.settle = 300;
  power_up(env);
  if (!env.mount(plan)) return;
  env.apb_write(reg::kIrqStatus, 0x7F);

  // Count one above the valid MUs, rescanned RESCAN_LIMIT times, then STUCK
  force(env);
  int victim = next_load(env, log, 10000);
  if (victim < 0) return;
  env.table_op(kAdd, (uint16_t)victim, 0, 1);
  env.expect_error(kStuckError, (uint32_t)victim);
  env.run_until(
      [&] {
        if (env.cycle % 256) return false;
        return env.table_op(kRead, (uint16_t)victim).state == kStuck;
      },
      100000, "the victim to go STUCK");
  env.report.note("victim %d STUCK after %zu loads", victim, log.count(kLoadP2l, victim));
  if (log.count(kLoadP2l, victim) != 1 + plan.rescan_limit)
    env.report.fail("victim %d was loaded %zu times, expected %u", victim, log.count(kLoadP2l, victim), 1 + plan.rescan_limit);
  env.apb_expect(reg::kCntRescans, plan.rescan_limit, ~0u, "CNT_RESCANS");
  env.apb_expect(reg::kCntStuck, 1, ~0u, "CNT_STUCK");
  env.apb_expect(reg::kIrqStatus, reg::kIrqStuck, reg::kIrqStuck, "IRQ_STATUS.STUCK");
  expect_entry(env, env.table_op(kRead, (uint16_t)victim), kStuck, 1, "STUCK victim");
  env.table_op(kAdd, (uint16_t)victim, 0, -1);

  // Count one below the valid MUs, STUCK at the finish with no rescan
  force(env);
  int second = next_load(env, log, 10000);
  if (second < 0) return;
  env.table_op(kAdd, (uint16_t)second, 0, -1);
  env.expect_error(kStuckError, (uint32_t)second);
  env.expect_error(kCountLimit, (uint32_t)second);
  env.run_until(
      [&] {
        if (env.cycle % 256) return false;
        return env.table_op(kRead, (uint16_t)second).state == kStuck;
      },
      100000, "the second victim to go STUCK");
  if (log.count(kLoadP2l, second) != 1) env.report.fail("victim %d below 0 was scanned again", second);
  if (log.count(kErase, victim) || log.count(kErase, second)) env.report.fail("a STUCK victim was erased");
  expect_entry(env, env.table_op(kRead, (uint16_t)second), kStuck, -1, "STUCK victim below 0");
  env.table_op(kAdd, (uint16_t)second, 0, 1);
  finish(env, checked);
}

// Erase held by the HEAD_SEQ of each shard in turn, then by the fence

void gc_erase_head(Env& env) {
  AttachedModel checked(env);
  PortLog log(env);
  env.knobs.set_fast();
  env.knobs.firmware.write_heads = false;
  env.knobs.flash.cmd_backpressure = 0;
  MountPlan plan = victim_plan(16, 32, 5, 0.4);
  power_up(env);
  if (!env.mount(plan)) return;
  uint16_t spare = unused_sb(env, 0);
  env.table_op(kSet, spare, kStuck, 100);
  uint64_t held_seq[kShards] = {0, 0, 0, 0};

  for (int lagging = 0; lagging < kShards && env.ok(); lagging++) {
    // A release on the lagging shard with a sequence number above all others
    held_seq[lagging] = env.next_seq(lagging) + 1000;
    env.inject_release(lagging, Release{make_ppa(spare, lagging), kOverwritten, held_seq[lagging], 0});
    env.step(50);

    force(env);
    int victim = next_load(env, log, 10000);
    if (victim < 0) return;
    wait_moves(env, 100000);
    env.step(2000);
    env.checkpoint_all();
    for (int s = 0; s < kShards; s++) {
      uint64_t head = env.head_seq(s);
      if (s != lagging) head = std::max(head, held_seq[s] + 1);
      env.apb_write64(reg::head_seq_lo(s), head);
    }
    env.step(4000);
    if (log.count(kErase, victim)) {
      env.report.fail("victim %d erased while HEAD_SEQ[%d] had not passed 0x%" PRIx64, victim, lagging, held_seq[lagging]);
      continue;
    }

    // The last head passes, the fence is held, then acknowledged
    env.hold_fence(true);
    size_t rises = log.fence_rises.size();
    env.apb_write64(reg::head_seq_lo(lagging), held_seq[lagging] + 1);
    env.run_until([&] { return log.fence_rises.size() > rises; }, 2000, "the fence request");
    env.step(1000);
    if (log.count(kErase, victim)) env.report.fail("victim %d erased before the fence acknowledge", victim);
    env.hold_fence(false);
    wait_erase(env, log, (uint16_t)victim, 2000);
    if (!log.fence_acks.empty()) {
      uint64_t delay = last_erase_cycle(log, (uint16_t)victim) - log.fence_acks.back();
      env.report.note("victim %d erased %" PRIu64 " cycles after the fence acknowledge, shard %d last", victim, delay, lagging);
      if (delay > 64) env.report.fail("ERASE %" PRIu64 " cycles after the fence acknowledge", delay);
    }
  }
  finish(env, checked);
}

// Erase waits for all four floors after a reset

void gc_erase_floors(Env& env) {
  AttachedModel checked(env);
  PortLog log(env);
  env.knobs.set_fast();
  MountPlan plan = victim_plan(16, 32, 4, 0.4);
  power_up(env);
  if (!env.mount(plan)) return;
  env.report.note("collector reset, three floors written");
  env.reset_collector(5);
  rebuild_with_floors(env, 3);
  env.apb_expect(reg::kStatus, 0, reg::kStatusFloorsOk, "STATUS.FLOORS_OK with three floors");

  force(env);
  int victim = next_load(env, log, 10000);
  if (victim < 0) return;
  wait_moves(env, 100000);
  env.step(10000);
  if (log.count(kErase)) env.report.fail("ERASE before the fourth floor was written");
  env.apb_write64(reg::floor_lo(3), env.next_seq(3) - 1);
  env.step(4);
  env.apb_expect(reg::kStatus, reg::kStatusFloorsOk, reg::kStatusFloorsOk, "STATUS.FLOORS_OK with four floors");
  wait_erase(env, log, (uint16_t)victim, 60000);
  finish(env, checked);
}

// A quiet shard across a reset of the collector alone, then cuts and replay

void gc_reset_quiet_shard(Env& env) {
  AttachedModel checked(env);
  PortLog log(env);
  env.knobs.set_fast();
  env.allow_error(kUnknownFtag);
  env.allow_error(kUnknownRtag);
  for (auto& shard : env.knobs.shard) {
    shard.lpns = 160;
    shard.write_interval = 80;
  }
  MountPlan plan = busy_plan(32, 32);
  power_up(env);
  if (!env.mount(plan)) return;
  env.step(20000);

  // Shard 2 writes once more after its last checkpoint, then goes quiet
  env.knobs.shard[2].checkpoint_interval = 0;
  env.step(3000);
  env.knobs.shard[2].write_interval = 0;
  env.step(2000);
  env.report.note("shard 2 head 0x%" PRIx64 " next 0x%" PRIx64, env.head_seq(2), env.next_seq(2));
  if (env.head_seq(2) >= env.next_seq(2)) env.report.fail("shard 2 has no record after its head, the case is not set up");

  // Reset alone and rebuild with floors
  env.reset_collector(6);
  env.rebuild_table();
  size_t erases = log.count(kErase);
  for (int cut = 0; cut < 5 && env.ok(); cut++) {
    env.step(6000);
    int corrupt = env.check_cut(env.cut());
    if (corrupt) env.report.fail("%d corruptions at a cut with shard 2 quiet", corrupt);
  }
  if (log.count(kErase) != erases) env.report.fail("ERASE while HEAD_SEQ[2] had not passed shard 2's floor");
  env.report.note("no erase with shard 2 behind its floor, %zu victims loaded", log.count(kLoadP2l));

  // A checkpoint of shard 2 lets erases go on
  env.knobs.shard[2].checkpoint_interval = 1500;
  env.checkpoint(2);
  env.run_until([&] { return log.count(kErase) > erases; }, 100000, "an erase after shard 2's checkpoint");
  for (int cut = 0; cut < 5 && env.ok(); cut++) {
    env.step(4000);
    int corrupt = env.check_cut(env.cut());
    if (corrupt) env.report.fail("%d corruptions at a cut after the erases resumed", corrupt);
  }
  env.report.note("%zu erases after the checkpoint", log.count(kErase) - erases);
  finish(env, checked);
}

// Erase failure to BAD

void gc_erase_fail(Env& env) {
  AttachedModel checked(env);
  PortLog log(env);
  env.knobs.set_fast();
  MountPlan plan = victim_plan(12, 32, 2, 0.4);
  power_up(env);
  if (!env.mount(plan)) return;
  env.apb_write(reg::kIrqStatus, 0x7F);
  env.apb_write(reg::kIrqEnable, reg::kIrqEraseFail);
  env.force_status(kErase, kEraseFail, 1);
  force(env);
  int victim = next_load(env, log, 10000);
  if (victim < 0 || !wait_erase(env, log, (uint16_t)victim, 100000)) return;
  env.run_until([&] { return env.flash_outstanding() == 0; }, 20000, "the ERASE completion");
  env.step(50);
  expect_entry(env, env.table_op(kRead, (uint16_t)victim), kBad, 0, "superblock after a failed erase");
  env.apb_expect(reg::kIrqStatus, reg::kIrqEraseFail, reg::kIrqEraseFail, "IRQ_STATUS.ERASE_FAIL");
  if (!env.top->irq) env.report.fail("irq is low with ERASE_FAIL set and enabled");
  env.apb_expect(reg::kCntEraseFails, 1, ~0u, "CNT_ERASE_FAILS");
  if (!logged(env, kEraseFailError, {(uint32_t)victim})) env.report.fail("ERASE_FAIL of superblock %d is not in the error log", victim);
  env.step(3000);
  for (const auto& free : log.frees)
    if (free.first == victim) env.report.fail("BAD superblock %d was offered on the free output", victim);
  env.apb_write(reg::kIrqEnable, 0);
  finish(env, checked);
}

// In-flight table limits

void gc_inflight(Env& env) {
  AttachedModel checked(env);
  uint32_t limit = (uint32_t)env.plusarg_number("max_inflight", 256);
  for (auto& shard : env.knobs.shard) shard.lpns = 600;

  // Long copies let the full table build up; a small table needs few MUs to fill
  bool full = limit > 16;
  env.knobs.flash.copy_latency = full ? 8000 : 400;
  MountPlan plan = victim_plan(24, 256, full ? 4 : 1, full ? 0.95 : 0.3);
  plan.max_inflight = limit;
  plan.gc_low = 30;
  plan.gc_high = 31;
  plan.enable = true;
  power_up(env);
  if (!env.mount(plan)) return;

  uint32_t most = 0, reads = 0;
  for (int i = 0; i < 3000 && env.ok(); i++) {
    uint32_t outstanding = env.apb_read(reg::kOutstanding);
    most = std::max(most, (outstanding >> 16) & 0x1FF);
    reads = std::max(reads, outstanding & 0x1F);
    env.step(17);
  }
  env.report.note("at most %u entries in flight with MAX_INFLIGHT %u, %u AXI reads", most, limit, reads);
  if (most > limit) env.report.fail("%u entries in flight, MAX_INFLIGHT is %u", most, limit);
  if (most < limit) env.report.fail("in-flight entries never reached MAX_INFLIGHT %u (at most %u)", limit, most);
  if (reads > 16) env.report.fail("%u AXI reads outstanding", reads);
  finish(env, checked);
}

// A full erase-wait queue

void gc_erase_wait_full(Env& env) {
  AttachedModel checked(env);
  PortLog log(env);
  env.knobs.set_fast();
  MountPlan plan = victim_plan(24, 32, 8, 0.2);
  plan.gc_low = 30;
  plan.gc_high = 31;
  plan.enable = true;
  power_up(env);
  if (!env.mount(plan)) return;

  // A fence that is never acknowledged holds every erase
  env.hold_fence(true);
  uint32_t most = 0;
  for (int i = 0; i < 400 && env.ok(); i++) {
    env.step(100);
    most = std::max(most, reg::status_erase_wait(env.apb_read(reg::kStatus)));
  }
  env.report.note("erase-wait queue held at most %u, %zu victims loaded", most, log.count(kLoadP2l));
  if (most > 4) env.report.fail("STATUS.ERASE_WAIT reads %u", most);
  if (most < 4) env.report.fail("the erase-wait queue never filled (at most %u)", most);
  if (log.count(kErase)) env.report.fail("ERASE while the fence was not acknowledged");
  std::set<uint32_t> loaded;
  for (const auto& command : log.of(kLoadP2l)) loaded.insert(sb_of(command.src));
  if (loaded.size() > 4 + 2) env.report.fail("%zu victims claimed with four waiting for erase and two slots", loaded.size());

  // The queue drains in order once the fence answers
  env.hold_fence(false);
  env.run_until([&] { return log.count(kErase) >= 4; }, 60000, "four erases");
  finish(env, checked);
}

// Recount results, BUSY, and waiting for a victim

void gc_recount(Env& env) {
  AttachedModel checked(env);
  PortLog log(env);
  env.knobs.set_fast();
  env.allow_error(kP2lFail);
  MountPlan plan = victim_plan(12, 64, 4, 0.5);
  power_up(env);
  if (!env.mount(plan)) return;
  std::vector<uint16_t> sealed = env.superblocks();
  sealed.resize(4);
  auto result = [&](uint16_t sb, const char* what) {
    uint32_t value = 0;
    env.run_until(
        [&] {
          if (env.cycle % 16) return false;
          value = env.apb_read(reg::kRecountResult);
          return !(value & reg::kRecountBusy);
        },
        60000, what);
    env.report.note("recount of %u: 0x%08x", sb, value);
    return value;
  };

  // Plain recount, then a second one while BUSY
  env.apb_write(reg::kIrqStatus, 0x7F);
  uint16_t target = sealed[0];
  uint32_t expected = valid_mus(env, target);
  env.apb_write(reg::kRecount, target);
  if (!env.apb_write(reg::kRecount, target)) env.report.fail("RECOUNT while BUSY was not refused");
  uint32_t value = result(target, "the recount");
  if ((value & 0x1FFFFF) != expected || (value & reg::kRecountFailed))
    env.report.fail("RECOUNT_RESULT 0x%08x, expected %u valid MUs", value, expected);
  env.apb_expect(reg::kIrqStatus, reg::kIrqRecountDone, reg::kIrqRecountDone, "IRQ_STATUS.RECOUNT_DONE");
  expect_entry(env, env.table_op(kRead, target), kSealed, env.expected_count(target), "entry after a recount");

  // A recount asked for during a victim waits for it
  int victim = expected_victim(env, sealed);
  uint16_t other = sealed[0] == victim ? sealed[1] : sealed[0];
  force(env);
  next_load(env, log, 10000);
  env.apb_write(reg::kRecount, other);
  expected = valid_mus(env, other);
  value = result(other, "the waiting recount");
  uint64_t last_answer = 0;
  for (const auto& answer : log.answers) last_answer = std::max(last_answer, answer.second.cycle);
  std::vector<FlashCommand> loads = log.of(kLoadP2l, other);
  if (loads.empty() || loads.back().cycle < last_answer)
    env.report.fail("the recount of %u started while victim %d had copies in flight", other, victim);
  if ((value & 0x1FFFFF) != expected) env.report.fail("waiting recount gave %u, expected %u", value & 0x1FFFFF, expected);

  // A summary that cannot be loaded
  env.force_status(kLoadP2l, kReadFail, 1);
  env.apb_write(reg::kRecount, other);
  value = result(other, "the failing recount");
  if (!(value & reg::kRecountFailed)) env.report.fail("RECOUNT_RESULT.FAILED is clear after a load failure");
  finish(env, checked);
}

// Protocol model counterexample, a victim finishes before the floors are written

void gc_floor_before_entry(Env& env) {
  AttachedModel checked(env);
  PortLog log(env);
  env.knobs.set_fast();
  for (auto& shard : env.knobs.shard) shard.write_interval = 0;
  MountPlan plan = victim_plan(16, 32, 4, 0.4);
  power_up(env);
  if (!env.mount(plan)) return;

  // Shard 1 holds a record after its head
  env.knobs.shard[1].checkpoint_interval = 0;
  env.knobs.shard[1].write_interval = 40;
  env.set_host_traffic(true);
  env.step(600);
  env.set_host_traffic(false);
  env.knobs.shard[1].write_interval = 0;
  env.step(1000);
  if (env.head_seq(1) >= env.next_seq(1)) env.report.fail("shard 1 has no record after its head, the case is not set up");

  // Reset alone with no floors, let a victim finish, then write the floors
  env.reset_collector(4);
  rebuild_with_floors(env, 0);
  force(env);
  int victim = next_load(env, log, 10000);
  if (victim < 0) return;
  wait_moves(env, 100000);
  env.step(3000);
  env.write_floors();
  env.report.note("floors written after victim %d finished, shard 1 floor 0x%" PRIx64 " head 0x%" PRIx64, victim,
                  env.next_seq(1) - 1, env.head_seq(1));
  env.step(10000);
  if (log.count(kErase, victim)) env.report.fail("victim %d erased while HEAD_SEQ[1] was at or below its floor", victim);
  int corrupt = env.check_cut(env.cut());
  if (corrupt) env.report.fail("%d corruptions at a cut", corrupt);

  env.knobs.shard[1].checkpoint_interval = 1500;
  env.checkpoint(1);
  wait_erase(env, log, (uint16_t)victim, 60000);
  finish(env, checked);
}

// Protocol model counterexample, the erase-wait snapshot is taken when the count reaches 0

void gc_snapshot_at_zero(Env& env) {
  AttachedModel checked(env);
  PortLog log(env);
  env.knobs.set_fast();
  env.knobs.firmware.write_heads = false;
  MountPlan plan = victim_plan(12, 32, 3, 0.6);
  plan.settle = 2000;
  power_up(env);
  if (!env.mount(plan)) return;

  // Hold every release until the answers are in
  for (auto& shard : env.knobs.shard) shard.hold_releases = true;
  force(env);
  int victim = next_load(env, log, 10000);
  if (victim < 0) return;
  env.run_until([&] { return log.count(kCopy) > 0 && env.flash_outstanding() == 0 && log.answers.size() >= log.requests.size(); },
                100000, "every answer");
  for (auto& shard : env.knobs.shard) shard.hold_releases = false;
  env.step(2000);
  uint64_t last[kShards] = {0, 0, 0, 0};
  for (const auto& release : log.releases) last[release.first] = std::max(last[release.first], release.second.seq);

  // Heads at the last released sequence number do not pass it
  env.checkpoint_all();
  int lagging = 0;
  for (int s = 1; s < kShards; s++)
    if (last[s] > last[lagging]) lagging = s;
  for (int s = 0; s < kShards; s++) env.apb_write64(reg::head_seq_lo(s), s == lagging ? last[s] : env.head_seq(s));
  env.step(5000);
  if (log.count(kErase, victim))
    env.report.fail("victim %d erased with HEAD_SEQ[%d] at its last release 0x%" PRIx64, victim, lagging, last[lagging]);
  env.apb_write64(reg::head_seq_lo(lagging), std::max(env.head_seq(lagging), last[lagging] + 1));
  wait_erase(env, log, (uint16_t)victim, 20000);
  env.knobs.firmware.write_heads = true;
  finish(env, checked);
}

// Protocol model counterexample, answers held across a reset of the
// collector come back under tags that new entries use again

void gc_stale_answers(Env& env) {
  AttachedModel checked(env);
  PortLog log(env);
  env.knobs.set_fast();
  env.allow_error(kUnknownFtag);
  env.allow_error(kUnknownRtag);
  env.allow_error(kReleaseState);
  env.allow_error(kStuckError);
  env.allow_error(kCountLimit);
  env.knobs.firmware.errlog_poll = 100;
  MountPlan plan = victim_plan(16, 32, 6, 0.6);
  power_up(env);
  if (!env.mount(plan)) return;

  // Remaps of the first victim are applied but their answers are held
  for (auto& shard : env.knobs.shard) shard.hold_answers = true;
  force(env);
  int first = next_load(env, log, 10000);
  if (first < 0) return;
  env.run_until([&] { return log.requests.size() >= 4 && env.flash_outstanding() == 0; }, 100000, "remaps of the first victim");
  env.step(500);
  env.report.note("reset with %zu remap answers held", log.requests.size());
  env.reset_collector(5);
  env.rebuild_table();

  // A new victim takes the same tags, then the old answers arrive. The first
  // claim after the reset can be the old victim, which has nothing left to move.
  size_t requests = log.requests.size();
  int second = -1;
  for (int attempt = 0; attempt < 4 && env.ok() && log.requests.size() == requests; attempt++) {
    force(env);
    second = next_load(env, log, 10000);
    for (int i = 0; i < 200 && env.ok() && log.requests.size() == requests; i++) env.step(100);
  }
  if (log.requests.size() == requests) env.report.fail("no victim after the reset sent a remap request");
  env.report.note("victim %d after the reset, %zu answers released", second, requests);
  for (auto& shard : env.knobs.shard) shard.hold_answers = false;
  env.step(20000);

  // Nothing may map into an erased superblock at any cut
  int corrupt = env.check_cut(env.cut());
  if (corrupt) env.report.fail("%d corruptions at a cut after stale answers", corrupt);
  finish(env, checked);
}

// Host traffic with rare failures of every kind, judged by the reference model

void gc_model_traffic(Env& env) {
  AttachedModel checked(env);
  PortLog log(env);
  Knobs& k = env.knobs;
  k.set_backpressure(0.25);
  k.flash.copy_read_fail = 0.002;
  k.flash.copy_program_fail = 0.004;
  k.flash.copy_erase_status = 0.001;
  k.flash.erase_fail = 0.01;
  k.flash.load_fail = 0.005;
  k.dram.error_probability = 0.0005;
  k.firmware.errlog_poll = 1000;
  for (auto& shard : k.shard) {
    shard.lpns = 256;
    shard.write_interval = 150;
    shard.retire_probability = 0.01;
    shard.rollback_probability = 0.01;
  }
  env.allow_error(kCopyRetry);
  env.allow_error(kStuckError);
  env.allow_error(kCountLimit);
  MountPlan plan = busy_plan(40, 64);
  plan.max_inflight = env.rng.uniform(1, 4) == 1 ? env.rng.uniform(1, 16) : 256;
  power_up(env);
  if (!env.mount(plan)) return;

  uint64_t cycles = env.plusarg_number("cycles", 150000);
  for (uint64_t done = 0; done < cycles && env.ok(); done += 25000) {
    env.step(25000);
    env.report.note("%zu copies, %zu erases, %zu bad pages, %zu answers", log.count(kCopy), log.count(kErase), log.bad.size(),
                    log.answers.size());
  }
  if (log.count(kErase) < 2) env.report.fail("only %zu erases in %" PRIu64 " cycles", log.count(kErase), cycles);
  finish(env, checked);
}

// Resets of the collector alone under traffic, with cuts checked after each

void gc_model_reset(Env& env) {
  AttachedModel checked(env);
  PortLog log(env);
  env.knobs.set_fast();
  env.knobs.firmware.errlog_poll = 500;
  for (auto& shard : env.knobs.shard) {
    shard.lpns = 200;
    shard.write_interval = 100;
  }
  env.allow_error(kUnknownFtag);
  env.allow_error(kUnknownRtag);
  env.allow_error(kReleaseState);
  env.allow_error(kSealState);
  env.allow_error(kStuckError);
  env.allow_error(kCountLimit);
  MountPlan plan = busy_plan(40, 32);
  power_up(env);
  if (!env.mount(plan)) return;

  for (int round = 0; round < 3 && env.ok(); round++) {
    env.step(env.rng.uniform(5000, 20000));
    env.report.note("reset %d with %zu flash commands outstanding", round, env.flash_outstanding());
    env.reset_collector(env.rng.uniform(1, 10));
    env.rebuild_table();
    env.step(3000);
    int corrupt = env.check_cut(env.cut());
    if (corrupt) env.report.fail("%d corruptions at a cut after reset %d", corrupt, round);
  }
  env.step(20000);
  env.report.note("%zu copies, %zu erases", log.count(kCopy), log.count(kErase));
  if (!log.count(kErase)) env.report.fail("no erase after the resets");
  finish(env, checked);
}

// Performance targets

struct Target {
  const char* name;
  double measured;
  double required;
  bool at_most;
};

void report_target(Env& env, const Target& target) {
  bool met = target.at_most ? target.measured <= target.required : target.measured >= target.required;
  printf("TARGET %s measured=%.2f required=%s%.2f%s\n", target.name, target.measured, target.at_most ? "<=" : ">=",
         target.required, met ? "" : " MISSED");
  fflush(stdout);
  if (!met) env.report.fail("target %s missed: %.2f against %.2f", target.name, target.measured, target.required);
}

// Releases taken per cycle, all lanes together
double intake_rate(Env& env, PortLog& log, uint16_t sb, uint32_t per_lane) {
  size_t first = log.releases.size();
  for (int s = 0; s < kShards; s++)
    for (uint32_t i = 0; i < per_lane; i++) env.inject_release(s, Release{make_ppa(sb, i & 0xFFF), kOverwritten, 1, 0});
  env.run_until([&] { return log.releases.size() >= first + kShards * per_lane; }, 20000, "the injected releases");
  if (log.releases.size() < first + kShards * per_lane) return 0;
  uint64_t start = log.releases[first].second.cycle, end = log.releases.back().second.cycle;
  return (double)(kShards * per_lane) / (double)(end - start + 1);
}

void gc_targets(Env& env) {
  AttachedModel checked(env);
  PortLog log(env);
  env.knobs.flash.cmd_backpressure = 0;
  env.knobs.flash.copy_latency = 2000;
  env.knobs.flash.copy_spread = 0;
  for (auto& shard : env.knobs.shard) {
    shard.lpns = 600;
    shard.rel_gap = 0;
    shard.answer_delay_max = 200;
  }
  MountPlan plan = victim_plan(16, 1024, 3, 0.02);
  plan.indices = {100, 200, 300, 400, 500, 600, 700, 800, 900, 1000, 1100, 1200, 1300, 1400, 1500, 1600};
  power_up(env);
  if (!env.mount(plan)) return;
  uint16_t spare = unused_sb(env, 0);
  env.table_op(kSet, spare, kStuck, 0);

  // Release intake with no pass, and during a pass over the whole table
  report_target(env, {"release_intake_idle", intake_rate(env, log, spare, 400), 1.0, false});
  env.apb_write(reg::kVictimMaxValid, 0);
  force(env);
  report_target(env, {"release_intake_during_pass", intake_rate(env, log, spare, 200), 0.5, false});
  env.step(4000);

  // Pass length with a release every two cycles
  for (auto& shard : env.knobs.shard) shard.rel_gap = 0.5;
  for (uint32_t i = 0; i < 1200; i++) env.inject_release(i % 2, Release{make_ppa(spare, i), kOverwritten, 1, 0});
  env.step(10);
  uint32_t passes = env.apb_read(reg::kCntPasses);
  uint64_t start = env.cycle;
  force(env);
  env.run_until([&] { return env.apb_read(reg::kCntPasses) != passes; }, 10000, "the end of the pass");
  report_target(env, {"pass_cycles_4096", (double)(env.cycle - start), 2100, true});
  for (auto& shard : env.knobs.shard) shard.rel_gap = 0;
  env.step(3000);
  env.apb_write(reg::kVictimMaxValid, 0x100000);

  // Scan of a victim whose MUs are nearly all stale
  size_t beats = log.beats.size();
  force(env);
  int victim = next_load(env, log, 10000);
  if (victim < 0) return;
  wait_erase(env, log, (uint16_t)victim, 400000);
  uint64_t loaded = 0, last_l2p = 0, l2p_reads = 0;
  for (const auto& completion : log.completions)
    if (completion.tag == kTagLoadP2l) loaded = completion.cycle;
  for (size_t i = beats; i < log.beats.size(); i++)
    if (log.beats[i].id >= 4) {
      last_l2p = log.beats[i].cycle;
      l2p_reads++;
    }
  if (l2p_reads >= 64 && last_l2p > loaded)
    report_target(env, {"scan_cycles_per_stale_entry", (double)(last_l2p - loaded) / l2p_reads, 10, true});
  else
    env.report.fail("only %u stale entries read, too few to measure the scan rate", (unsigned)l2p_reads);

  // ERASE after the fence acknowledge, from the model's view of every erase
  if (checked.model.erased().empty())
    env.report.fail("no ERASE was issued, so the erase target was not measured");
  else
    report_target(env, {"erase_after_fence_ack", (double)checked.model.erase_after_ack_max, 64, true});
  finish(env, checked);
}

// Move rate of a victim whose MUs are all valid

void gc_targets_move(Env& env) {
  AttachedModel checked(env);
  PortLog log(env);
  env.knobs.flash.cmd_backpressure = 0;
  env.knobs.flash.copy_latency = 2000;
  env.knobs.flash.copy_spread = 0;
  for (auto& shard : env.knobs.shard) {
    shard.lpns = 600;
    shard.answer_delay_max = 200;
  }
  MountPlan plan = victim_plan(8, 1024, 2, 1.0);
  power_up(env);
  if (!env.mount(plan)) return;

  force(env);
  int victim = next_load(env, log, 10000);
  if (victim < 0) return;
  uint32_t valid = valid_mus(env, (uint16_t)victim);
  wait_erase(env, log, (uint16_t)victim, 600000);
  uint64_t first_copy = 0, last_answer = 0;
  for (const auto& command : log.of(kCopy, victim))
    if (!first_copy) first_copy = command.cycle;
  for (const auto& answer : log.answers) last_answer = std::max(last_answer, answer.second.cycle);
  size_t moved = log.count(kCopy, victim);
  if (!env.ok()) return;
  env.report.note("%zu of %u valid MUs moved between cycles %" PRIu64 " and %" PRIu64, moved, valid, first_copy, last_answer);
  if (moved >= 64 && last_answer > first_copy)
    report_target(env, {"move_cycles_per_valid_mu", (double)(last_answer - first_copy) / moved, 16, true});
  else
    env.report.fail("only %zu valid MUs moved, too few to measure the move rate", moved);
  if (checked.model.erased().empty())
    env.report.fail("no ERASE was issued, so the erase target was not measured");
  else
    report_target(env, {"erase_after_fence_ack_move", (double)checked.model.erase_after_ack_max, 64, true});
  finish(env, checked);
}

TestRegistrar select("gc_select", gc_select);
TestRegistrar hysteresis("gc_hysteresis", gc_hysteresis);
TestRegistrar relocate_answers("gc_relocate_answers", gc_relocate_answers);
TestRegistrar answer_order("gc_answer_order", gc_answer_order);
TestRegistrar copy_program_fail("gc_copy_program_fail", gc_copy_program_fail);
TestRegistrar copy_read_fail("gc_copy_read_fail", gc_copy_read_fail);
TestRegistrar scan_errors("gc_scan_errors", gc_scan_errors);
TestRegistrar stuck("gc_stuck", gc_stuck);
TestRegistrar erase_head("gc_erase_head", gc_erase_head);
TestRegistrar erase_floors("gc_erase_floors", gc_erase_floors);
TestRegistrar reset_quiet_shard("gc_reset_quiet_shard", gc_reset_quiet_shard);
TestRegistrar erase_fail("gc_erase_fail", gc_erase_fail);
TestRegistrar inflight("gc_inflight", gc_inflight);
TestRegistrar erase_wait_full("gc_erase_wait_full", gc_erase_wait_full);
TestRegistrar recount("gc_recount", gc_recount);
TestRegistrar floor_before_entry("gc_floor_before_entry", gc_floor_before_entry);
TestRegistrar snapshot_at_zero("gc_snapshot_at_zero", gc_snapshot_at_zero);
TestRegistrar stale_answers("gc_stale_answers", gc_stale_answers);
TestRegistrar model_traffic("gc_model_traffic", gc_model_traffic);
TestRegistrar model_reset("gc_model_reset", gc_model_reset);
TestRegistrar targets("gc_targets", gc_targets);
TestRegistrar targets_move("gc_targets_move", gc_targets_move);

}  // namespace
}  // namespace gc
}  // namespace bza
