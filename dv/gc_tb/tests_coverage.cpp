// Directed collector tests of firmware takeovers, full queues and freezes

#include <cinttypes>
#include <cstring>
#include <vector>

#include "env.h"
#include "gc_directed_support.h"
#include "gc_regs.h"

namespace bza {
namespace gc {
namespace {

// Poll STATUS.ERASE_WAIT every 64 cycles
bool erase_wait_reaches(Env& env, uint32_t entries, uint64_t timeout) {
  return env.run_until(
      [&] { return env.cycle % 64 == 0 && reg::status_erase_wait(env.apb_read(reg::kStatus)) == entries; }, timeout,
      "the erase-wait queue");
}

// A full free FIFO drops and logs, and copies that are no longer FREE are dropped at its head

void gc_free_fifo_full(Env& env) {
  AttachedModel checked(env);
  PortLog log(env);
  env.knobs.set_fast();
  env.knobs.allocator.take_free = false;
  env.knobs.allocator.gc_reserve = 0;
  MountPlan plan = quiet_plan(2, 32);
  power_up(env);
  if (!env.mount(plan)) return;
  env.step(50);
  std::vector<uint16_t> declared = env.superblocks();
  if (!env.top->free_valid || env.top->free_sb != declared.front())
    env.report.fail("the free output does not offer superblock %u, the first declared", declared.front());

  // Queue one undeclared superblock again and again while the head offer is held
  uint16_t repeated = unused_sb(env, 0);
  const int drops = 5;
  int pushes = kSuperblocks - (int)(declared.size() - 1) + drops;
  env.report.note("queueing superblock %u %d times behind %zu declared", repeated, pushes, declared.size());
  for (int i = 0; i < pushes && env.ok(); i++) {
    TableResult pushed = env.table_op(kSet, repeated, kFree, 0);
    if (pushed.refused) env.report.fail("SET FREE of ABSENT superblock %u was refused on push %d", repeated, i);
    env.table_op(kSet, repeated, kAbsent, 0);
    if (i % 1024 == 1023) env.report.note("%d pushes", i + 1);
  }
  for (int i = 0; i < drops; i++) env.expect_error(kFreeFifoFull, repeated);
  uint32_t status = env.apb_read(reg::kStatus);
  if (reg::status_free_count(status) != declared.size() - 1)
    env.report.fail("STATUS.FREE_COUNT is %u, expected %zu", reg::status_free_count(status), declared.size() - 1);
  if (log.frees.size()) env.report.fail("%zu superblocks taken while the allocator took none", log.frees.size());

  // Let the allocator open the declared superblocks, then drop every queued copy at the head
  env.knobs.allocator.take_free = true;
  env.run_until([&] { return log.frees.size() >= declared.size(); }, 20000, "the declared superblocks to be taken");
  env.step(10 * kSuperblocks);
  for (const auto& taken : log.frees)
    if (taken.first == repeated) env.report.fail("superblock %u was offered while ABSENT", repeated);
  if (env.top->free_valid) env.report.fail("superblock %u offered with no FREE entry left", env.top->free_sb);
  env.report.note("%zu superblocks taken, none of the copies offered", log.frees.size());
  finish(env, checked);
}

// An erase-wait entry whose count is no longer 0 at the head becomes STUCK

void gc_head_stuck(Env& env) {
  AttachedModel checked(env);
  PortLog log(env);
  env.knobs.set_fast();
  env.knobs.firmware.write_heads = false;
  env.allow_error(kStuckError);
  MountPlan plan = victim_plan(12, 32, 3, 0.5);
  power_up(env);
  if (!env.mount(plan)) return;

  // Hold the victim in the erase-wait queue on HEAD_SEQ
  force(env);
  int victim = next_load(env, log, 10000);
  if (victim < 0) return;
  wait_moves(env, 100000);
  if (!erase_wait_reaches(env, 1, 60000)) return;
  expect_entry(env, env.table_op(kRead, (uint16_t)victim), kErasing, 0, "victim waiting for erase");

  // Add to its count, then let HEAD_SEQ pass
  env.table_op(kAdd, (uint16_t)victim, 0, 1);
  env.expect_error(kStuckError, (uint32_t)victim);
  env.step(2000);
  env.checkpoint_all();
  env.step(100);
  env.write_head_seqs();
  env.run_until(
      [&] { return env.cycle % 64 == 0 && env.table_op(kRead, (uint16_t)victim).state == kStuck; }, 20000,
      "the victim to go STUCK at the erase-wait head");
  env.step(1000);
  env.report.note("victim %d STUCK at the head, erase-wait queue %u", victim,
                  reg::status_erase_wait(env.apb_read(reg::kStatus)));
  if (log.count(kErase, victim)) env.report.fail("victim %d was erased with a count of 1", victim);
  if (!log.fence_rises.empty()) env.report.fail("fence requested for a victim that went STUCK");
  env.apb_expect(reg::kStatus, 0, 7u << 8, "STATUS.ERASE_WAIT after the STUCK head");
  env.apb_expect(reg::kCntStuck, 1, ~0u, "CNT_STUCK");
  expect_entry(env, env.table_op(kRead, (uint16_t)victim), kStuck, 1, "STUCK victim");
  env.table_op(kAdd, (uint16_t)victim, 0, -1);
  finish(env, checked);
}

// A power failure while the erase head waits for its fence or its ERASE completion

void gc_frozen_erase(Env& env) {
  AttachedModel checked(env);
  PortLog log(env);
  env.knobs.set_fast();
  env.knobs.flash.erase_latency = 2000;
  const char* stage = env.plusarg("frozen_at");
  bool at_fence = stage && std::strcmp(stage, "fence") == 0;
  if (!stage || (!at_fence && std::strcmp(stage, "erase") != 0)) {
    env.report.fail("+frozen_at must be fence or erase");
    return;
  }
  MountPlan plan = victim_plan(12, 32, 3, 0.5);
  plan.debounce = 8;
  power_up(env);
  if (!env.mount(plan)) return;
  env.hold_fence(at_fence);

  // Run one victim up to the fence or the ERASE
  force(env);
  int victim = next_load(env, log, 10000);
  if (victim < 0) return;
  if (at_fence) {
    env.run_until([&] { return !log.fence_rises.empty(); }, 100000, "the fence request");
  } else {
    env.run_until([&] { return log.count(kErase, victim) > 0; }, 100000, "the ERASE");
  }
  if (!env.ok()) return;

  // Take a power failure, then answer the fence or complete the ERASE
  env.report.note("power failure with the %s outstanding", at_fence ? "fence" : "ERASE");
  env.set_power_fail_n(false);
  env.step(plan.debounce + 10);
  env.apb_expect(reg::kStatus, reg::kStatusFrozen, reg::kStatusFrozen, "STATUS.FROZEN");
  size_t commands = log.commands.size();
  size_t frees = log.frees.size();
  if (at_fence) {
    env.hold_fence(false);
    env.run_until([&] { return !log.fence_acks.empty(); }, 2000, "the fence acknowledge");
  } else {
    env.run_until(
        [&] {
          for (const auto& completion : log.completions)
            if (completion.tag == kTagErase) return true;
          return false;
        },
        5000, "the ERASE completion");
  }
  env.step(5000);

  // Check that nothing follows and the victim stays ERASING
  if (log.commands.size() > commands)
    env.report.fail("%zu flash commands after the freeze", log.commands.size() - commands);
  if (log.frees.size() > frees) env.report.fail("superblock %u taken after the freeze", log.frees.back().first);
  expect_entry(env, env.table_op(kRead, (uint16_t)victim), kErasing, 0, "victim after the freeze");
  uint32_t status = env.apb_read(reg::kStatus);
  env.report.note("victim %d still ERASING, %zu ERASE commands, STATUS.ERASE_WAIT %u, STATUS.IDLE %u", victim,
                  log.count(kErase), reg::status_erase_wait(status), (status & reg::kStatusIdle) ? 1u : 0u);

  // Check that the frozen entry still waits, as a dropped completion leaves it
  if (reg::status_erase_wait(status) == 0) env.report.fail("STATUS.ERASE_WAIT is 0 after the freeze");
  if (status & reg::kStatusIdle) env.report.fail("STATUS.IDLE is set with an erase-wait entry left");
  env.drain(100000);
  env.final_checks();
}

// Firmware takes over a victim while it settles and while it waits for the floors

void gc_victim_taken_over(Env& env) {
  AttachedModel checked(env);
  PortLog log(env);
  env.knobs.set_fast();
  MountPlan plan = victim_plan(16, 32, 4, 0.4);
  plan.settle = 3000;
  power_up(env);
  if (!env.mount(plan)) return;
  env.report.note("collector reset, three floors written");
  env.reset_collector(5);
  rebuild_with_floors(env, 3);

  // Take over a victim at count 0 that waits for the last floor
  force(env);
  int first = next_load(env, log, 10000);
  if (first < 0) return;
  wait_moves(env, 100000);
  env.step(3000);
  expect_entry(env, env.table_op(kRead, (uint16_t)first), kVictim, 0, "victim waiting for the floors");
  env.report.note("victim %d waits for the last floor, firmware makes it STUCK", first);
  env.table_op(kSet, (uint16_t)first, kStuck, 0);
  env.apb_write64(reg::floor_lo(3), env.next_seq(3) - 1);
  env.step(2000);
  expect_entry(env, env.table_op(kRead, (uint16_t)first), kStuck, 0, "victim taken over before its SET ERASING");
  env.apb_expect(reg::kStatus, reg::kStatusIdle, reg::kStatusIdle, "STATUS.IDLE after the refused SET ERASING");
  env.apb_expect(reg::kStatus, 0, 7u << 8, "STATUS.ERASE_WAIT after the refused SET ERASING");

  // Move a victim that settles above 0 back to SEALED
  force(env);
  int second = next_load(env, log, 10000);
  if (second < 0) return;
  env.table_op(kAdd, (uint16_t)second, 0, 2);
  wait_moves(env, 100000);
  env.step(500);
  TableResult settling = env.table_op(kRead, (uint16_t)second);
  if (settling.state != kVictim || settling.count != 2)
    env.report.fail("victim %d reads state %u count %d while it settles", second, settling.state, settling.count);
  env.report.note("victim %d settles at a count of 2, firmware makes it SEALED", second);
  env.table_op(kSet, (uint16_t)second, kSealed, 0);
  env.step(2 * plan.settle);
  expect_entry(env, env.table_op(kRead, (uint16_t)second), kSealed, 2, "victim taken over while it settles");
  env.apb_expect(reg::kStatus, reg::kStatusIdle, reg::kStatusIdle, "STATUS.IDLE after the takeover");
  env.table_op(kAdd, (uint16_t)second, 0, -2);

  // Check that neither was erased, rescanned or logged
  for (int sb : {first, second}) {
    if (log.count(kErase, sb)) env.report.fail("victim %d taken over by firmware was erased", sb);
    if (log.count(kLoadP2l, sb) != 1) env.report.fail("victim %d was loaded %zu times", sb, log.count(kLoadP2l, sb));
  }
  env.apb_expect(reg::kCntRescans, 0, ~0u, "CNT_RESCANS");
  env.apb_expect(reg::kCntStuck, 0, ~0u, "CNT_STUCK");
  finish(env, checked);
}

// CTRL writes whose strobes leave out byte 0

void gc_ctrl_strobes(Env& env) {
  AttachedModel checked(env);
  PortLog log(env);
  env.knobs.set_fast();
  MountPlan plan = victim_plan(12, 32, 3, 0.5);
  power_up(env);
  if (!env.mount(plan)) return;

  // Write CTRL without byte 0, which changes nothing
  uint32_t all = reg::kCtrlEnable | reg::kCtrlForce | reg::kCtrlHold;
  if (env.apb_write(reg::kCtrl, all, 0xE)) env.report.fail("CTRL write without byte 0 answered PSLVERR");
  env.step(5000);
  env.apb_expect(reg::kCtrl, 0, all, "CTRL after a write without byte 0");
  if (log.count(kLoadP2l)) env.report.fail("a write without byte 0 started a victim");

  // Write byte 0 alone to force a pass
  if (env.apb_write(reg::kCtrl, reg::kCtrlForce | 0xFF00u, 0x1)) env.report.fail("CTRL write of byte 0 answered PSLVERR");
  int victim = next_load(env, log, 10000);
  if (victim >= 0) env.report.note("byte 0 forced a pass that claimed superblock %d", victim);
  env.apb_expect(reg::kCtrl, 0, all, "CTRL after FORCE");
  finish(env, checked);
}

}  // namespace

TestRegistrar free_fifo_full("gc_free_fifo_full", gc_free_fifo_full);
TestRegistrar head_stuck("gc_head_stuck", gc_head_stuck);
TestRegistrar frozen_erase("gc_frozen_erase", gc_frozen_erase);
TestRegistrar victim_taken_over("gc_victim_taken_over", gc_victim_taken_over);
TestRegistrar ctrl_strobes("gc_ctrl_strobes", gc_ctrl_strobes);

}  // namespace gc
}  // namespace bza
