// Completions for commands still held at the flash command port

#include <cinttypes>
#include <vector>

#include "Vbza_gc_top.h"
#include "env.h"
#include "gc_directed_support.h"
#include "gc_regs.h"

namespace bza {
namespace gc {
namespace {

const char* op_name(uint8_t op) { return op == kCopy ? "COPY" : op == kErase ? "ERASE" : "LOAD_P2L"; }

// Counter of commands issued, where the op has one
int counter_of(uint8_t op) { return op == kCopy ? reg::kCntCopies : op == kErase ? reg::kCntErases : -1; }

// Count expected while a command waits at fcmd
// CNT_COPIES counts a COPY at its fcmd transfer, and CNT_ERASES counts an
// ERASE when the erase control hands it to the flash port, before that.
uint32_t counted_while_held(uint8_t op, size_t issued) { return (uint32_t)issued + (op == kErase ? 1u : 0u); }

bool offered(Env& env, uint8_t op) { return env.top->fcmd_valid && env.top->fcmd_op == op; }

// First real completion of a tag taken after a cycle
uint64_t completed_after(const PortLog& log, uint16_t tag, uint64_t cycle, size_t skip_from, size_t skip_to) {
  for (size_t i = 0; i < log.completions.size(); i++) {
    if (i >= skip_from && i < skip_to) continue;
    if (log.completions[i].tag == tag && log.completions[i].cycle > cycle) return log.completions[i].cycle;
  }
  return 0;
}

// Held command of one op, the stray completion sent for its tag, and the
// command's transfer once the port takes it again
struct HeldCommand {
  uint16_t tag = 0;
  uint32_t src = 0;
  uint64_t stray_cycle = 0;
  size_t stray_index = 0;
  uint64_t taken_cycle = 0;
};

bool send_stray(Env& env, PortLog& log, uint8_t op, HeldCommand* held) {
  if (!env.run_until([&] { return offered(env, op); }, 100000, "the command to be offered")) return false;
  held->tag = env.top->fcmd_tag;
  held->src = env.top->fcmd_src;
  env.step(20);
  if (!offered(env, op) || env.top->fcmd_tag != held->tag) {
    env.report.fail("%s tag 0x%03x was withdrawn while fcmd_ready was low", op_name(op), held->tag);
    return false;
  }

  // Check the issue counter while the command waits
  size_t issued = log.count(op);
  int counter = counter_of(op);
  if (counter >= 0)
    env.apb_expect((uint16_t)counter, counted_while_held(op, issued), ~0u, "issue counter while the command waits at fcmd");

  // Send a PASS completion with the held tag
  size_t before = log.completions.size();
  env.report.note("%s tag 0x%03x src 0x%08x held at fcmd, %zu taken before; stray PASS completion sent", op_name(op),
                  held->tag, held->src, issued);
  env.inject_completion(held->tag, kPass);
  env.expect_error(kUnknownFtag, held->tag);
  if (!env.run_until([&] { return log.completions.size() > before; }, 5000, "the stray completion")) return false;
  held->stray_index = before;
  held->stray_cycle = log.completions[before].cycle;
  if (!offered(env, op) || env.top->fcmd_tag != held->tag || log.count(op) != issued) {
    env.report.fail("%s tag 0x%03x left fcmd while fcmd_ready was low", op_name(op), held->tag);
    return false;
  }

  // Hold on for a while, then check the counter again
  env.step(400);
  if (counter >= 0)
    env.apb_expect((uint16_t)counter, counted_while_held(op, issued), ~0u, "issue counter after the stray completion");
  return env.ok();
}

// Let the port take the held command and check what follows it
bool release_held(Env& env, PortLog& log, uint8_t op, HeldCommand* held) {
  size_t issued = log.count(op);
  env.knobs.flash.hold_ops = 0;
  if (!env.run_until([&] { return log.count(op) > issued; }, 2000, "the held command's transfer")) return false;
  held->taken_cycle = log.of(op).back().cycle;
  if (log.of(op).back().tag != held->tag) env.report.fail("%s taken with tag 0x%03x, expected the held 0x%03x",
                                                           op_name(op), log.of(op).back().tag, held->tag);
  env.step(8);
  int counter = counter_of(op);
  if (counter >= 0)
    env.apb_expect((uint16_t)counter, (uint32_t)log.count(op), ~0u, "issue counter after the fcmd transfer");
  return env.ok();
}

// The first COPY waits at fcmd while a PASS completion with its tag arrives

void gc_fcmd_copy(Env& env) {
  AttachedModel checked(env);
  PortLog log(env);
  env.knobs.set_fast();
  env.knobs.flash.copy_latency = 600;
  env.knobs.flash.hold_ops = 1u << kCopy;
  power_up(env);
  if (!env.mount(victim_plan(16, 32, 4, 0.6))) return;
  force(env);

  HeldCommand held;
  if (!send_stray(env, log, kCopy, &held)) return;
  for (const auto& request : log.requests)
    if (request.second.tag == held.tag)
      env.report.fail("remap request tag %u at cycle %" PRIu64 " for a COPY the flash port never took",
                      request.second.tag, request.second.cycle);
  if (!release_held(env, log, kCopy, &held)) return;

  // Expect the remap only after the real completion
  if (!env.run_until(
          [&] {
            for (const auto& request : log.requests)
              if (request.second.tag == held.tag && request.second.cycle > held.taken_cycle) return true;
            return false;
          },
          20000, "the remap of the held COPY"))
    return;
  uint64_t remap_cycle = 0;
  for (const auto& request : log.requests)
    if (request.second.tag == held.tag && !remap_cycle) remap_cycle = request.second.cycle;
  uint64_t real = completed_after(log, held.tag, held.taken_cycle, held.stray_index, held.stray_index + 1);
  if (!real || remap_cycle < real)
    env.report.fail("remap of tag %u at cycle %" PRIu64 ", expected after the COPY's own completion (cycle %" PRIu64
                    ", COPY taken at %" PRIu64 ")",
                    held.tag, remap_cycle, real, held.taken_cycle);
  env.report.note("COPY tag %u taken at %" PRIu64 ", completed at %" PRIu64 ", remap at %" PRIu64, held.tag,
                  held.taken_cycle, real, remap_cycle);
  finish(env, checked);
}

// The LOAD_P2L of a victim waits at fcmd while a PASS completion with tag 0x100 arrives

void gc_fcmd_load(Env& env) {
  AttachedModel checked(env);
  PortLog log(env);
  env.knobs.set_fast();
  env.knobs.flash.hold_ops = 1u << kLoadP2l;
  power_up(env);
  if (!env.mount(victim_plan(16, 32, 4, 0.6))) return;
  force(env);

  HeldCommand held;
  if (!send_stray(env, log, kLoadP2l, &held)) return;
  if (!log.reads.empty())
    env.report.fail("summary read at 0x%010" PRIx64 " (cycle %" PRIu64 ") for a LOAD_P2L the flash port never took",
                    log.reads.front().addr, log.reads.front().cycle);
  if (!release_held(env, log, kLoadP2l, &held)) return;

  // Expect the first summary read only after the real completion
  if (!env.run_until([&] { return !log.reads.empty(); }, 20000, "the first summary read")) return;
  uint64_t real = completed_after(log, held.tag, held.taken_cycle, held.stray_index, held.stray_index + 1);
  uint64_t first_read = log.reads.front().cycle;
  if (!real || first_read < real)
    env.report.fail("first summary read at cycle %" PRIu64 ", expected after the LOAD_P2L's own completion (cycle "
                    "%" PRIu64 ")",
                    first_read, real);
  env.report.note("LOAD_P2L taken at %" PRIu64 ", completed at %" PRIu64 ", first summary read at %" PRIu64,
                  held.taken_cycle, real, first_read);
  finish(env, checked);
}

// The ERASE of a finished victim waits at fcmd while a PASS completion with tag 0x101 arrives

void gc_fcmd_erase(Env& env) {
  AttachedModel checked(env);
  PortLog log(env);
  env.knobs.set_fast();
  env.knobs.flash.hold_ops = 1u << kErase;
  power_up(env);
  if (!env.mount(victim_plan(12, 32, 2, 0.4))) return;
  force(env);

  HeldCommand held;
  if (!send_stray(env, log, kErase, &held)) return;
  uint16_t victim = (uint16_t)sb_of(held.src);
  expect_entry(env, env.table_op(kRead, victim), kErasing, 0, "victim after a stray ERASE completion");
  for (const auto& free : log.frees)
    if (free.first == victim)
      env.report.fail("superblock %u offered free at cycle %" PRIu64 " before its ERASE was taken", victim, free.second);
  if (!release_held(env, log, kErase, &held)) return;

  // Expect the victim free only after the real completion
  if (!env.run_until([&] { return env.table_op(kRead, victim).state == kFree; }, 20000, "the erased victim to be FREE"))
    return;
  uint64_t real = completed_after(log, held.tag, held.taken_cycle, held.stray_index, held.stray_index + 1);
  if (!real) env.report.fail("superblock %u FREE without a completion of its ERASE", victim);
  env.report.note("ERASE of superblock %u taken at %" PRIu64 ", completed at %" PRIu64, victim, held.taken_cycle, real);
  finish(env, checked);
}

}  // namespace

TestRegistrar fcmd_copy("gc_fcmd_copy", gc_fcmd_copy);
TestRegistrar fcmd_load("gc_fcmd_load", gc_fcmd_load);
TestRegistrar fcmd_erase("gc_fcmd_erase", gc_fcmd_erase);

}  // namespace gc
}  // namespace bza
