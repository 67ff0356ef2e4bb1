// Directed collector tests of held ports, waits and error floods

#include <algorithm>
#include <cinttypes>
#include <vector>

#include "Vbza_gc_top.h"
#include "env.h"
#include "gc_directed_support.h"
#include "gc_regs.h"

namespace bza {
namespace gc {
namespace {

// Valid MUs of a superblock as the shard models map them
uint32_t mapped_mus(Env& env, uint16_t sb) {
  const std::vector<uint32_t>& summary = env.summary(sb);
  uint32_t valid = 0;
  for (uint32_t offset = 0; offset < summary.size(); offset++) {
    uint32_t lpn = summary[offset];
    if (lpn != kNone && env.l2p(shard_of(lpn), local_lpn(lpn)) == make_ppa(sb, offset)) valid++;
  }
  return valid;
}

// A LOAD_P2L, COPYs and an ERASE held together at the flash command port

void gc_flash_port_held(Env& env) {
  AttachedModel checked(env);
  PortLog log(env);
  env.knobs.set_fast();
  env.knobs.flash.copy_latency = 1500;
  MountPlan plan = victim_plan(16, 32, 5, 0.5);
  power_up(env);
  if (!env.mount(plan)) return;
  env.hold_fence(true);

  // Collect a first victim up to its fence request
  force(env);
  int first = next_load(env, log, 10000);
  if (first < 0) return;
  env.run_until([&] { return !log.fence_rises.empty(); }, 100000, "the fence request of the first victim");
  if (!env.ok()) return;
  env.report.note("victim %d waits at the fence", first);

  // Start a second victim and hold the port once its copies start
  force(env);
  int second = next_load(env, log, 10000);
  if (second < 0) return;
  env.run_until([&] { return log.count(kCopy, second) > 0; }, 20000, "a COPY of the second victim");
  if (!env.ok()) return;
  env.knobs.flash.cmd_backpressure = 1.0;
  size_t held_at = log.commands.size();
  env.report.note("victim %d copying, flash command port held", second);

  // Claim a third victim, whose LOAD_P2L waits behind the held COPYs
  // A pass over 4,096 entries takes about 2,100 cycles, the second scan less.
  force(env);
  env.step(6000);
  if (!(env.apb_read(reg::kStatus) & reg::kStatusScanning) || log.count(kLoadP2l) != 2 || !env.top->fcmd_valid)
    env.report.fail("no scan waits for its LOAD_P2L behind the held port");
  if (!env.ok()) return;

  // Let the first victim's ERASE join them, then open the port
  env.hold_fence(false);
  env.run_until([&] { return !log.fence_acks.empty(); }, 2000, "the fence acknowledge");
  env.step(300);
  if (log.commands.size() != held_at)
    env.report.fail("%zu flash commands taken while fcmd_ready was low", log.commands.size() - held_at);
  env.knobs.flash.cmd_backpressure = 0.25;
  int third = next_load(env, log, 5000);
  env.report.note("port opened, victim %d loaded after %zu held commands", third, log.commands.size() - held_at);
  if (third < 0 || third == first || third == second) env.report.fail("no third victim was loaded");
  env.run_until([&] { return log.count(kErase, first) > 0; }, 5000, "the first victim's ERASE");

  // Check that every victim ends erased
  env.run_until([&] { return third >= 0 && log.count(kErase, second) && log.count(kErase, third); }, 200000,
                "the ERASE of the second and third victims");
  finish(env, checked);
}

// Remap requests shown on all four lanes and held across a power failure

void gc_remap_held_freeze(Env& env) {
  AttachedModel checked(env);
  PortLog log(env);
  env.knobs.set_fast();
  for (auto& shard : env.knobs.shard) shard.req_backpressure = 1.0;
  MountPlan plan = victim_plan(12, 64, 3, 0.6);
  plan.debounce = 8;
  power_up(env);
  if (!env.mount(plan)) return;
  force(env);
  int victim = next_load(env, log, 10000);
  if (victim < 0) return;

  // Count the victim's valid MUs of each shard
  int remaining[kShards] = {0, 0, 0, 0};
  const std::vector<uint32_t>& summary = env.summary((uint16_t)victim);
  for (uint32_t offset = 0; offset < summary.size(); offset++) {
    uint32_t lpn = summary[offset];
    if (lpn != kNone && env.l2p(shard_of(lpn), local_lpn(lpn)) == make_ppa((uint32_t)victim, offset))
      remaining[shard_of(lpn)]++;
  }
  for (int s = 0; s < kShards; s++)
    if (!remaining[s]) env.report.fail("victim %d has no valid MU of shard %d, the case cannot be reached", victim, s);
  if (!env.ok()) return;

  // Hold each lane once the rest of its requests fit in its queue
  // A full lane queue holds the completions of every lane, so a lane with
  // more requests than its queue holds passes the first ones.
  const int queued = 4;
  env.run_until(
      [&] {
        int taken[kShards] = {0, 0, 0, 0};
        for (const auto& request : log.requests) taken[request.first]++;
        for (int s = 0; s < kShards; s++)
          env.knobs.shard[s].req_backpressure = remaining[s] - taken[s] <= queued ? 1.0 : 0.0;
        return env.top->remap_req_valid == 0xF;
      },
      100000, "a request on every remap lane");
  if (!env.ok()) return;
  for (auto& shard : env.knobs.shard) shard.req_backpressure = 1.0;
  env.step(500);
  size_t before = log.requests.size();
  env.report.note("victim %d with %d, %d, %d and %d valid MUs by shard, %zu requests passed, every lane shown", victim,
                  remaining[0], remaining[1], remaining[2], remaining[3], before);

  // Take a power failure with the requests still shown
  env.set_power_fail_n(false);
  env.step(plan.debounce + 12);
  env.apb_expect(reg::kStatus, reg::kStatusFrozen, reg::kStatusFrozen, "STATUS.FROZEN");
  env.step(200);
  if (env.top->remap_req_valid != 0xF)
    env.report.fail("remap_req_valid is 0x%x after the freeze, a shown request was withdrawn", env.top->remap_req_valid);

  // Open the lanes, so each shown request is taken and nothing follows
  for (auto& shard : env.knobs.shard) shard.req_backpressure = 0.25;
  env.run_until([&] { return log.requests.size() >= before + kShards; }, 2000, "the shown requests");
  env.step(3000);
  int taken[kShards] = {0, 0, 0, 0};
  for (size_t i = before; i < log.requests.size(); i++) taken[log.requests[i].first]++;
  for (int s = 0; s < kShards; s++)
    if (taken[s] != 1) env.report.fail("lane %d passed %d requests after the freeze, expected the shown one", s, taken[s]);
  env.report.note("%zu requests taken after the freeze, %zu flash commands outstanding", log.requests.size() - before,
                  env.flash_outstanding());
  env.drain(100000);
  env.final_checks();
}

// Errors from every source at once, faster than the log takes them

void gc_error_flood(Env& env) {
  AttachedModel checked(env);
  PortLog log(env);
  env.knobs.set_fast();
  env.knobs.allocator.take_free = false;
  env.knobs.allocator.seal_gap = 0;
  env.knobs.flash.cpl_gap = 0;
  env.knobs.dram.r_backpressure = 0;
  for (auto& shard : env.knobs.shard) {
    shard.rel_gap = 0;
    shard.rsp_gap = 0;
  }
  for (uint8_t code : {kCountLimit, kReleaseState, kSealState, kWriteRefused, kUnknownFtag, kUnknownRtag, kAxiRead,
                       kStuckError})
    env.allow_error(code);
  MountPlan plan = victim_plan(12, 64, 3, 0.6);
  plan.settle = 600;
  plan.rescan_limit = 1;
  power_up(env);
  if (!env.mount(plan)) return;
  env.apb_write(reg::kIrqStatus, 0x7F);

  // Start a victim whose L2P reads all fail
  for (int s = 0; s < kShards; s++) env.knobs.dram.error_ranges.push_back({env.l2p_base[s], env.l2p_base[s] + 0x3FFFFF});
  force(env);
  int victim = next_load(env, log, 10000);
  if (victim < 0) return;

  // Park two superblocks SEALED far below 0, so that each seal logs twice
  uint16_t absent = unused_sb(env, 0);
  uint16_t sealed[2] = {unused_sb(env, 1), unused_sb(env, 2)};
  for (uint16_t sb : sealed) env.table_op(kSet, sb, kSealed, -100000);
  env.run_until(
      [&] {
        for (const auto& beat : log.beats)
          if (beat.resp != 0) return true;
        return false;
      },
      20000, "the first failed L2P read");
  env.report.note("victim %d scanning with failing L2P reads, flooding", victim);

  // Flood the table, the flash port and the mover, and refuse table writes
  const int rounds = 600;
  for (int i = 0; i < rounds; i++) {
    for (int s = 0; s < kShards; s++)
      env.inject_release(s, Release{make_ppa(absent, (uint32_t)(i * kShards + s)), kOverwritten, 1, 0});
    env.inject_answer(i % kShards, (uint8_t)(0x80 + i % 0x70), kLanded);
    env.inject_completion((uint16_t)(0x102 + i % 0xF0), kPass);
    if (i % 3 == 0) env.inject_seal(sealed[i % 2], 1);
  }
  for (int i = 0; i < 40 && env.ok(); i++) {
    env.table_op(kWrite, absent, kStuck, 0);
    if (i < 20 && i % 4 == 0) env.apb_write(reg::kErrlogPop, 2);
  }
  env.run_until([&] { return env.stats().releases >= (uint64_t)rounds * kShards; }, 40000, "the flood's releases");
  uint32_t status = env.apb_read(reg::kErrlogStatus);
  env.report.note("after the flood ERRLOG_STATUS 0x%08x", status);
  if ((status & 0x1F) != 16 || !(status & 0x100))
    env.report.fail("ERRLOG_STATUS is 0x%08x, expected a full log with OVERFLOW", status);
  env.apb_expect(reg::kIrqStatus, reg::kIrqErrlog | reg::kIrqErrlogOverflow, reg::kIrqErrlog | reg::kIrqErrlogOverflow,
                 "IRQ_STATUS after the flood");

  // Let the victim end STUCK, then read the log empty
  env.run_until(
      [&] { return env.cycle % 64 == 0 && env.table_op(kRead, (uint16_t)victim).state == kStuck; }, 60000,
      "the victim to go STUCK");
  env.knobs.dram.error_ranges.clear();
  env.step(200);
  env.drain_errlog();
  expect_entry(env, env.table_op(kRead, absent), kAbsent, -rounds * kShards, "superblock released into");
  for (uint16_t sb : sealed) {
    expect_entry(env, env.table_op(kRead, sb), kSealed, -100000 + rounds / 6, "superblock sealed into");
    env.table_op(kSet, sb, kStuck, 0);
  }
  env.drain(100000);
  env.final_checks();
}

// An error from each of the six sources in one cycle
// The table, the flash port and the mover log back to back, and a second
// victim's scan logs its failed L2P reads. The first victim's ERASE fails
// while they run. The refused table WRITE starts in the cycle after the
// ERASE completion is seen, so its WRITE_REFUSED comes in the cycle of the
// ERASE_FAIL.

void gc_error_sources(Env& env) {
  AttachedModel checked(env);
  PortLog log(env);
  env.knobs.set_fast();
  env.knobs.flash.cpl_gap = 0;
  env.knobs.allocator.seal_gap = 0;
  env.knobs.dram.latency = 2;
  env.knobs.dram.ar_backpressure = 0;
  env.knobs.dram.r_backpressure = 0;
  for (auto& shard : env.knobs.shard) {
    shard.rel_gap = 0;
    shard.rsp_gap = 0;
  }
  for (uint8_t code : {kCountLimit, kReleaseState, kSealState, kWriteRefused, kUnknownFtag, kUnknownRtag, kAxiRead,
                       kStuckError, kEraseFailError})
    env.allow_error(code);
  MountPlan plan = victim_plan(16, 512, 3, 0.15);
  plan.settle = 300;
  plan.rescan_limit = 1;
  power_up(env);
  if (!env.mount(plan)) return;

  // Collect a first victim up to its fence request
  env.hold_fence(true);
  force(env);
  int first = next_load(env, log, 10000);
  if (first < 0) return;
  env.run_until([&] { return !log.fence_rises.empty(); }, 200000, "the fence request of the first victim");
  if (!env.ok()) return;
  for (auto& shard : env.knobs.shard) shard.checkpoint_interval = 0;
  env.step(200);

  // Start a second victim whose L2P reads all fail
  uint16_t absent = unused_sb(env, 0);
  uint16_t sealed = unused_sb(env, 1);
  env.table_op(kSet, sealed, kStuck, 0);
  for (int s = 0; s < kShards; s++) env.knobs.dram.error_ranges.push_back({env.l2p_base[s], env.l2p_base[s] + 0x3FFFFF});
  env.force_status(kErase, kEraseFail, 1);
  force(env);
  int second = next_load(env, log, 10000);
  if (second < 0) return;
  env.table_op(kSet, sealed, kSealed, -100000);
  env.apb_write(reg::kTblArg, 0);
  env.run_until(
      [&] {
        for (const auto& beat : log.beats)
          if (beat.resp != 0) return true;
        return false;
      },
      20000, "the first failed L2P read");
  env.report.note("victim %d at the fence, victim %d scanning with failing L2P reads", first, second);

  // Flood until the ERASE completion, then refuse a table WRITE
  env.hold_fence(false);
  bool refused = false;
  uint64_t erase_taken = 0;
  for (int i = 0; i < 3000 && env.ok(); i++) {
    env.inject_release(i % kShards, Release{make_ppa(absent, (uint32_t)i), kOverwritten, 1, 0});
    env.inject_answer(i % kShards, (uint8_t)(0x80 + i % 0x70), kLanded);
    env.inject_completion((uint16_t)(0x102 + i % 0xF0), kPass);
    if (i % 3 == 0) env.inject_seal(sealed, 1);
    env.step(1);
    if (!erase_taken)
      for (const auto& completion : log.completions)
        if (completion.tag == kTagErase) erase_taken = completion.cycle;
    if (erase_taken && !refused) {
      env.apb_start(true, reg::kTblCmd, reg::tbl_cmd(kWrite, absent, kStuck));
      refused = true;
    }
    if (refused && env.cycle > erase_taken + 50) break;
  }
  if (!refused) env.report.fail("the ERASE did not complete during the flood");
  env.report.note("ERASE completion taken at cycle %" PRIu64 ", refused WRITE started after it", erase_taken);
  uint32_t result = 0;
  env.run_until(
      [&] {
        if (env.cycle % 8) return false;
        result = env.apb_read(reg::kTblResult);
        return !(result & reg::kTblBusy);
      },
      2000, "the refused WRITE");
  if (!(result & reg::kTblRefused)) env.report.fail("TBL_RESULT 0x%08x after a WRITE without HOLD", result);

  // Let the second victim end STUCK, then check the entries
  env.run_until(
      [&] { return env.cycle % 64 == 0 && env.table_op(kRead, (uint16_t)second).state == kStuck; }, 60000,
      "the second victim to go STUCK");
  env.knobs.dram.error_ranges.clear();
  env.step(200);
  env.drain_errlog();
  expect_entry(env, env.table_op(kRead, (uint16_t)first), kBad, 0, "first victim after its failed erase");
  env.apb_expect(reg::kCntEraseFails, 1, ~0u, "CNT_ERASE_FAILS");
  env.table_op(kSet, sealed, kStuck, 0);
  env.drain(100000);
  env.final_checks();
}

// A RETIRED release waits at its lane head while the bad-page FIFO is full

void gc_bad_fifo_full(Env& env) {
  AttachedModel checked(env);
  PortLog log(env);
  env.knobs.set_fast();
  env.knobs.firmware.bad_backpressure = 1.0;
  for (auto& shard : env.knobs.shard) shard.rel_gap = 0;
  power_up(env);
  if (!env.mount(quiet_plan(4, 32))) return;

  // Retire more PPAs on lane 0 than the bad-page FIFO and the lane FIFO hold
  uint16_t retired = unused_sb(env, 0), other = unused_sb(env, 1);
  const uint32_t count = 30;
  env.table_op(kSet, retired, kSealed, (int32_t)count);
  env.table_op(kSet, other, kSealed, (int32_t)count);
  std::vector<uint32_t> ppas;
  for (uint32_t i = 0; i < count; i++) {
    ppas.push_back(make_ppa(retired, i));
    env.inject_release(0, Release{ppas.back(), kRetired, 2, 0});
  }
  env.step(300);
  size_t lane0 = 0;
  for (const auto& release : log.releases) lane0 += release.first == 0;
  env.report.note("%zu RETIRED releases taken with bad_ready low", lane0);
  if (lane0 >= count) env.report.fail("lane 0 took all %u RETIRED releases with the bad-page output held", count);
  if (!env.top->bad_valid || env.top->bad_ppa != ppas[0])
    env.report.fail("the bad-page output does not show the first retired PPA 0x%08x", ppas[0]);

  // Check that another lane still flows
  for (uint32_t i = 0; i < count; i++) env.inject_release(1, Release{make_ppa(other, i), kOverwritten, 2, 0});
  env.step(300);
  size_t lane1 = 0;
  for (const auto& release : log.releases) lane1 += release.first == 1;
  if (lane1 != count) env.report.fail("lane 1 took %zu of %u releases while lane 0 waited", lane1, count);
  expect_entry(env, env.table_op(kRead, other), kSealed, 0, "superblock released on lane 1");

  // Open the output and check the order
  env.knobs.firmware.bad_backpressure = 0;
  env.run_until([&] { return log.bad.size() >= count; }, 5000, "every retired PPA");
  env.step(100);
  for (uint32_t i = 0; i < count && i < log.bad.size(); i++)
    if (log.bad[i] != ppas[i]) {
      env.report.fail("bad-page output %u is 0x%08x, expected 0x%08x", i, log.bad[i], ppas[i]);
      break;
    }
  if (log.bad.size() != count) env.report.fail("%zu PPAs on the bad-page output, expected %u", log.bad.size(), count);
  expect_entry(env, env.table_op(kRead, retired), kSealed, 0, "superblock after its retirements");
  env.table_op(kSet, retired, kStuck, 0);
  env.table_op(kSet, other, kStuck, 0);
  finish(env, checked);
}

// A recount waits while a second victim starts behind the first

void gc_recount_behind_victims(Env& env) {
  AttachedModel checked(env);
  PortLog log(env);
  env.knobs.set_fast();
  env.knobs.flash.copy_latency = 1500;
  MountPlan plan = victim_plan(12, 64, 4, 0.5);
  power_up(env);
  if (!env.mount(plan)) return;

  // Ask for a recount of the fullest SEALED superblock during the first victim
  uint16_t target = 0;
  int32_t fullest = -1;
  for (uint16_t sb : env.superblocks())
    if (env.allocator_state(sb) == kSealed && env.expected_count(sb) > fullest) {
      fullest = env.expected_count(sb);
      target = sb;
    }
  force(env);
  int first = next_load(env, log, 10000);
  if (first < 0) return;
  env.apb_write(reg::kRecount, target);
  uint32_t expected = mapped_mus(env, target);
  env.report.note("victim %d, recount of %u asked for, %u valid MUs", first, target, expected);

  // Claim a second victim, which starts while the recount waits
  force(env);
  int second = next_load(env, log, 20000);
  if (second < 0) return;
  if (log.count(kLoadP2l, target)) env.report.fail("the recount of %u started before the second victim", target);
  if (!(env.apb_read(reg::kRecountResult) & reg::kRecountBusy)) env.report.fail("RECOUNT_RESULT not BUSY behind two victims");

  // Check that the recount runs once both victims have ended
  uint32_t value = 0;
  env.run_until(
      [&] {
        if (env.cycle % 16) return false;
        value = env.apb_read(reg::kRecountResult);
        return !(value & reg::kRecountBusy);
      },
      200000, "the recount");
  env.report.note("victim %d second, RECOUNT_RESULT 0x%08x", second, value);
  if ((value & 0x1FFFFF) != expected || (value & reg::kRecountFailed))
    env.report.fail("RECOUNT_RESULT 0x%08x, expected %u valid MUs", value, expected);
  uint64_t last_answer = 0;
  for (const auto& answer : log.answers) last_answer = std::max(last_answer, answer.second.cycle);
  std::vector<FlashCommand> loads = log.of(kLoadP2l, target);
  if (loads.empty() || loads.back().cycle < last_answer)
    env.report.fail("the recount of %u started while a victim had remaps outstanding", target);
  finish(env, checked);
}

}  // namespace

TestRegistrar flash_port_held("gc_flash_port_held", gc_flash_port_held);
TestRegistrar remap_held_freeze("gc_remap_held_freeze", gc_remap_held_freeze);
TestRegistrar error_flood("gc_error_flood", gc_error_flood);
TestRegistrar error_sources("gc_error_sources", gc_error_sources);
TestRegistrar bad_fifo_full("gc_bad_fifo_full", gc_bad_fifo_full);
TestRegistrar recount_behind_victims("gc_recount_behind_victims", gc_recount_behind_victims);

}  // namespace gc
}  // namespace bza
