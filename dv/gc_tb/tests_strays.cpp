// Stray completions and answers at the top level

#include <cinttypes>
#include <vector>

#include "Vbza_gc_top.h"
#include "env.h"
#include "gc_directed_support.h"
#include "gc_regs.h"

namespace bza {
namespace gc {
namespace {

uint32_t in_flight(Env& env) { return (env.apb_read(reg::kOutstanding) >> 16) & 0x1FF; }

// Wait for one answer of a lane and tag taken after the first `from` answers
bool answer_taken(Env& env, PortLog& log, size_t from, int shard, uint8_t tag) {
  return env.run_until(
      [&] {
        for (size_t i = from; i < log.answers.size(); i++)
          if (log.answers[i].first == shard && log.answers[i].second.tag == tag) return true;
        return false;
      },
      5000, "the stray answer");
}

// Completions for entries whose COPYs the flash port has not taken, then
// answers for a remap request that no shard has taken yet and for an entry
// that is still copying. The reference model judges each stray when it is
// taken, and no remap may follow from one.

void gc_strays(Env& env) {
  AttachedModel checked(env);
  PortLog log(env);
  env.knobs.set_fast();
  env.knobs.flash.copy_latency = 800;
  env.knobs.allocator.grant_gap = 1.0;
  power_up(env);
  if (!env.mount(victim_plan(16, 32, 5, 0.6))) return;
  force(env);

  // Fill the first entries while no destination is granted
  const uint32_t kWaiting = 6;
  uint32_t entries = 0;
  for (int poll = 0; poll < 500 && entries < kWaiting; poll++) {
    env.step(40);
    entries = in_flight(env);
  }
  if (entries < kWaiting) {
    env.report.fail("only %u entries in use with the grants held", entries);
    return;
  }
  env.report.note("%u entries wait for their destinations", entries);

  // Grant while the flash port takes no command, so that the first COPY waits
  env.knobs.flash.cmd_backpressure = 1.0;
  env.knobs.allocator.grant_gap = 0.25;
  env.step(200);
  if (!log.of(kCopy).empty()) env.report.fail("a COPY was taken while the flash port was held");

  // Send PASS completions for entries 2 to 5. The COPYs of entries 0 and 1
  // can sit in the command register slice, which holds two, and entry 2's
  // waits at the mover's output.
  const uint16_t kFirst = 2;
  size_t completions = log.completions.size();
  for (uint16_t tag = kFirst; tag < kWaiting; tag++) {
    env.inject_completion(tag, kPass);
    env.expect_error(kUnknownFtag, tag);
  }
  env.run_until([&] { return log.completions.size() >= completions + kWaiting - kFirst; }, 5000,
                "the stray completions");
  if (!env.ok()) return;
  env.report.note("%u stray completions taken", kWaiting - kFirst);
  env.knobs.flash.cmd_backpressure = 0.25;

  // Hold every request port until a remap request waits on a lane
  for (auto& shard : env.knobs.shard) shard.req_backpressure = 1.0;
  env.run_until([&] { return (env.top->remap_req_valid & 0xF) != 0; }, 20000, "a remap request");
  if (!env.ok()) return;
  int lane = 0;
  while (!((env.top->remap_req_valid >> lane) & 1)) lane++;
  uint8_t asked = (uint8_t)((env.top->remap_req_tag >> (8 * lane)) & 0xFF);

  // Answer that request before the shard takes it
  size_t answers = log.answers.size();
  env.report.note("answer tag %u on shard %d before its request is taken", asked, lane);
  env.inject_answer(lane, asked, kLanded);
  env.expect_error(kUnknownRtag, ((uint32_t)lane << 8) | asked);
  if (!answer_taken(env, log, answers, lane, asked)) return;

  // Answer an entry whose COPY has no completion yet
  int copying = -1;
  std::vector<FlashCommand> copies = log.of(kCopy);
  for (auto it = copies.rbegin(); it != copies.rend() && copying < 0; ++it) {
    bool completed = false;
    for (const FlashCompletion& completion : log.completions)
      if (completion.tag == it->tag && completion.cycle > it->cycle) completed = true;
    if (!completed && it->tag != asked) copying = it->tag;
  }
  if (copying < 0) {
    env.report.fail("no COPY outstanding to answer");
    return;
  }
  answers = log.answers.size();
  env.report.note("answer tag %d on shard %d while its COPY is outstanding", copying, lane);
  env.inject_answer(lane, (uint8_t)copying, kLanded);
  env.expect_error(kUnknownRtag, ((uint32_t)lane << 8) | (uint32_t)copying);
  if (!answer_taken(env, log, answers, lane, (uint8_t)copying)) return;
  for (auto& shard : env.knobs.shard) shard.req_backpressure = 0.25;
  finish(env, checked);
}

}  // namespace

TestRegistrar strays("gc_strays", gc_strays);

}  // namespace gc
}  // namespace bza
