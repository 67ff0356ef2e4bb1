// Collector random tests and cut campaign

#include <algorithm>
#include <cinttypes>
#include <vector>

#include "env.h"
#include "gc_regs.h"

namespace bza {
namespace gc {
namespace {

// Erase completions seen at the flash port
class EraseWatch : public Observer {
 public:
  void flash_command(const FlashCommand& command) override {
    if (command.op == kErase) pending.push_back(sb_of(command.src));
  }
  void flash_completion(const FlashCompletion& completion) override {
    if (completion.tag != kTagErase || pending.empty()) return;
    if (completion.status == kPass) passed.push_back(pending.front());
    pending.erase(pending.begin());
  }
  std::vector<uint32_t> pending;
  std::vector<uint32_t> passed;
};

void power_up(Env& env, uint32_t reset_cycles = 10) {
  env.assert_reset();
  env.step(reset_cycles);
  env.release_reset();
}

// Compare the collector's counters with the transfers the models saw
void check_counters(Env& env) {
  const Env::Stats& s = env.stats();
  struct Counter {
    const char* name;
    uint16_t addr;
    uint64_t expected;
  } counters[] = {
      {"CNT_RELEASES", reg::kCntReleases, s.releases}, {"CNT_SEALS", reg::kCntSeals, s.seals},
      {"CNT_COPIES", reg::kCntCopies, s.copies},       {"CNT_LANDED", reg::kCntLanded, s.landed},
      {"CNT_DROPPED", reg::kCntDropped, s.dropped},    {"CNT_REMAP_ERRORS", reg::kCntRemapErrors, s.errors},
      {"CNT_ERASES", reg::kCntErases, s.erases},       {"CNT_ERASE_FAILS", reg::kCntEraseFails, s.erase_fails},
  };
  for (const Counter& counter : counters) env.apb_expect(counter.addr, (uint32_t)counter.expected, ~0u, counter.name);
  uint32_t freed = env.apb_read(reg::kCntFreed);
  if (freed < s.frees || freed > s.frees + 1)
    env.report.fail("CNT_FREED is %u with %" PRIu64 " superblocks taken from the free output", freed, s.frees);
}

// Print the erase-rule registers, to show why an erase waits
void dump_erase_state(Env& env) {
  uint32_t status = env.apb_read(reg::kStatus);
  env.report.note("STATUS 0x%08x: erase wait %u, free count %u, floors %s, %" PRIu64 " fences, %zu flash commands out",
                  status, reg::status_erase_wait(status), reg::status_free_count(status),
                  (status & reg::kStatusFloorsOk) ? "written" : "not written", env.stats().fences,
                  env.flash_outstanding());
  for (uint16_t sb : env.superblocks()) {
    TableResult entry = env.table_op(kRead, sb);
    if (entry.state >= kVictim) env.report.note("superblock %u: state %u count %d", sb, entry.state, entry.count);
  }
  for (int s = 0; s < kShards; s++)
    env.report.note("shard %d: HEAD_SEQ 0x%016" PRIx64 " FLOOR 0x%016" PRIx64 " REL_SEQ_MAX 0x%016" PRIx64
                    ", model head 0x%016" PRIx64 " next 0x%016" PRIx64,
                    s, env.apb_read64(reg::head_seq_lo(s)), env.apb_read64(reg::floor_lo(s)),
                    env.apb_read64(reg::rel_seq_max_lo(s)), env.head_seq(s), env.next_seq(s));
}

// Rates of a busy drive with rare failures
void random_knobs(Env& env, double failures) {
  Knobs& k = env.knobs;
  k.set_backpressure(0.25);
  k.flash.copy_read_fail = 0.002 * failures;
  k.flash.copy_program_fail = 0.004 * failures;
  k.flash.copy_erase_status = 0.001 * failures;
  k.flash.erase_fail = 0.01 * failures;
  k.flash.load_fail = 0.005 * failures;
  k.dram.error_probability = 0.0005 * failures;
  for (auto& shard : k.shard) {
    shard.retire_probability = 0.01 * failures;
    shard.rollback_probability = 0.01 * failures;
  }
  k.firmware.errlog_poll = 4000;
  env.allow_error(kCopyRetry);
  env.allow_error(kStuckError);
}

void gc_smoke(Env& env) {
  EraseWatch erases;
  env.add_observer(&erases);
  env.knobs.set_fast();
  for (auto& shard : env.knobs.shard) {
    shard.lpns = 256;
    shard.retire_probability = 0;
    shard.rollback_probability = 0;
  }
  MountPlan plan;
  plan.superblocks = 24;
  plan.sb_pages = 64;
  plan.prefill_sealed = 6;
  plan.prefill_valid = 0.4;
  plan.gc_low = 18;
  plan.gc_high = 20;
  plan.host_traffic = false;
  power_up(env);
  if (!env.mount(plan)) return;

  // Collect one victim end to end
  env.run_until([&] { return !erases.passed.empty(); }, 200000, "the first passing erase");
  if (!env.ok()) {
    env.report.halted = false;
    dump_erase_state(env);
    return;
  }
  uint32_t victim = erases.passed.front();
  env.report.note("superblock %u erased", victim);
  env.run_until([&] { return env.allocator_state((uint16_t)victim) == kFree; }, 1000, "the victim back in the free pool");
  TableResult entry = env.table_op(kRead, (uint16_t)victim);
  if (entry.state != kFree && entry.state != kOpen)
    env.report.fail("erased superblock %u is %u in the table", victim, entry.state);
  if (env.apb_read(reg::kCntVictims) == 0) env.report.fail("CNT_VICTIMS is 0 after an erase");

  env.drain();
  env.final_checks();
  check_counters(env);
  env.remove_observer(&erases);
}

void gc_random(Env& env) {
  EraseWatch erases;
  env.add_observer(&erases);
  random_knobs(env, 1.0);
  for (auto& shard : env.knobs.shard) {
    shard.lpns = 256;
    shard.write_interval = 150;
  }
  MountPlan plan;
  plan.superblocks = 40;
  plan.sb_pages = 64;
  plan.prefill_sealed = 8;
  plan.prefill_valid = 0.3;
  plan.gc_low = 8;
  plan.gc_high = 12;
  plan.max_inflight = env.rng.uniform(1, 4) == 1 ? env.rng.uniform(1, 16) : 256;
  uint64_t cycles = env.plusarg_number("cycles", 200000);
  power_up(env);
  if (!env.mount(plan)) return;

  env.step(cycles);
  env.report.note("%zu erases passed", erases.passed.size());
  if (erases.passed.size() < 2) env.report.fail("only %zu erases passed in %" PRIu64 " cycles", erases.passed.size(), cycles);
  env.drain(400000);
  env.final_checks();
  check_counters(env);
  env.remove_observer(&erases);
}

void gc_reset_alone(Env& env) {
  random_knobs(env, 0.5);
  env.knobs.firmware.errlog_poll = 300;
  env.allow_error(kUnknownFtag);
  env.allow_error(kUnknownRtag);
  for (auto& shard : env.knobs.shard) {
    shard.lpns = 256;
    shard.write_interval = 150;
  }
  MountPlan plan;
  plan.superblocks = 40;
  plan.sb_pages = 64;
  plan.prefill_sealed = 10;
  plan.prefill_valid = 0.3;
  plan.gc_low = 8;
  plan.gc_high = 12;
  power_up(env);
  if (!env.mount(plan)) return;

  for (int round = 0; round < 2 && env.ok(); round++) {
    // Reset while copies and remaps are in flight
    env.run_until(
        [&] {
          size_t remaps = 0;
          for (int s = 0; s < kShards; s++) remaps += env.remaps_pending(s);
          return env.flash_outstanding() > 2 && remaps > 0;
        },
        300000, "copies and remaps in flight");
    if (!env.ok()) return;
    env.report.note("resetting the collector alone, %zu flash commands outstanding", env.flash_outstanding());
    env.assert_reset();
    env.step(env.rng.uniform(1, 20));

    // Access the registers in the first cycle after reset
    env.apb_start(false, reg::kId);
    env.release_reset();
    env.run_until([&] { return !env.apb_busy(); }, 10, "the first APB access after reset");
    ApbAccess first = env.apb_last();
    if (first.rdata != reg::kIdValue || first.slverr)
      env.report.fail("ID read in the first cycle after reset gave 0x%08x%s", first.rdata, first.slverr ? " with PSLVERR" : "");
    if (first.cycle > env.cycle) env.report.fail("first APB access after reset did not finish");

    env.rebuild_table();
    env.step(60000);
  }
  env.drain(400000);
  env.final_checks();
}

void gc_power(Env& env) {
  random_knobs(env, 0);
  for (auto& shard : env.knobs.shard) {
    shard.lpns = 256;
    shard.write_interval = 150;
  }
  MountPlan plan;
  plan.superblocks = 40;
  plan.sb_pages = 64;
  plan.prefill_sealed = 10;
  plan.prefill_valid = 0.3;
  plan.gc_low = 8;
  plan.gc_high = 12;
  plan.debounce = env.rng.uniform(4, 40);
  power_up(env);
  if (!env.mount(plan)) return;
  env.step(20000);

  // Glitches one cycle short of the debounce and of one cycle
  uint32_t glitches = env.apb_read(reg::kCntGlitches);
  uint32_t lengths[] = {plan.debounce - 1, 1};
  for (uint32_t length : lengths) {
    env.set_power_fail_n(false);
    env.step(length);
    env.set_power_fail_n(true);
    env.step(20);
    glitches++;
    env.apb_expect(reg::kCntGlitches, glitches, ~0u, "CNT_GLITCHES after a glitch");
    env.apb_expect(reg::kStatus, 0, reg::kStatusFrozen, "STATUS.FROZEN after a glitch");
  }

  // Take a power failure while copies are in flight
  env.run_until([&] { return env.flash_outstanding() > 2; }, 300000, "copies in flight");
  if (!env.ok()) return;
  uint64_t releases = env.stats().releases;
  env.set_power_fail_n(false);
  env.step(plan.debounce + 20);
  env.apb_expect(reg::kStatus, reg::kStatusFrozen, reg::kStatusFrozen, "STATUS.FROZEN after a power failure");
  env.apb_expect(reg::kIrqStatus, reg::kIrqPowerFail, reg::kIrqPowerFail, "IRQ_STATUS.POWER_FAIL");
  env.step(8000);
  if (env.stats().releases == releases) env.report.fail("no release taken after the power failure");
  env.allow_errors(true);
  env.drain(100000);
  env.final_checks();
}

void gc_random_init(Env& env) {
  random_knobs(env, 0.5);
  for (auto& shard : env.knobs.shard) {
    shard.lpns = 200;
    shard.write_interval = 120;
  }
  MountPlan plan;
  plan.superblocks = 32;
  plan.sb_pages = 32;
  plan.prefill_sealed = 8;
  plan.prefill_valid = 0.4;
  plan.gc_low = 8;
  plan.gc_high = 12;

  // Leave random state with a single reset cycle
  power_up(env, 1);
  if (!env.mount(plan)) return;
  env.step(env.plusarg_number("cycles", 80000));
  env.drain(400000);
  env.final_checks();
  check_counters(env);
}

void gc_cut_campaign(Env& env) {
  EraseWatch erases;
  env.add_observer(&erases);
  random_knobs(env, 0.3);
  env.knobs.set_fast();
  env.allow_error(kUnknownFtag);
  env.allow_error(kUnknownRtag);
  for (auto& shard : env.knobs.shard) {
    shard.lpns = 128;
    shard.write_interval = 60;
    shard.checkpoint_interval = 1200;
  }
  MountPlan plan;
  plan.superblocks = 32;
  plan.sb_pages = 32;
  plan.prefill_sealed = 8;
  plan.prefill_valid = 0.4;
  plan.gc_low = 8;
  plan.gc_high = 12;
  uint64_t cycles = env.plusarg_number("cycles", 120000);
  uint64_t cut_count = env.plusarg_number("cuts", 50);
  uint64_t only = env.plusarg_number("cut_cycle", 0);
  bool reset_alone = env.seed % 3 == 0;
  power_up(env);
  if (!env.mount(plan)) return;

  // Draw the cut points, also for a single cut, so that the run is the same
  uint64_t begin = env.cycle;
  std::vector<uint64_t> cuts;
  for (uint64_t i = 0; i < cut_count; i++) cuts.push_back(begin + env.rng.uniform(0, (uint32_t)cycles));
  if (only) cuts.assign(1, only);
  std::sort(cuts.begin(), cuts.end());
  uint64_t reset_at = reset_alone ? begin + cycles / 2 : UINT64_MAX;

  // Cut at each point and check what replay would map
  int checked = 0, corrupt = 0;
  auto run_to = [&](uint64_t target) {
    if (reset_at <= target && env.cycle < reset_at) {
      env.step(reset_at - env.cycle);
      env.report.note("resetting the collector alone");
      env.reset_collector(env.rng.uniform(1, 10));
      env.rebuild_table();
      reset_at = UINT64_MAX;
    }
    if (target > env.cycle) env.step(target - env.cycle);
  };
  for (uint64_t cut : cuts) {
    run_to(cut);
    if (!env.ok()) break;
    CutImage image = env.cut();
    int found = env.check_cut(image);
    checked++;
    corrupt += found;
    size_t records = 0;
    for (const auto& shard : image.shard) records += shard.journal.size();
    if (only || checked % 10 == 0 || found)
      env.report.note("cut %d at cycle %" PRIu64 ": %zu records to replay, %zu superblocks erased, %d corruptions",
                      checked, image.cycle, records, image.erased.size(), found);
  }
  run_to(begin + cycles);
  env.report.note("%d cuts checked, %d corruptions, %zu erases passed", checked, corrupt, erases.passed.size());
  if (!only && erases.passed.empty()) env.report.fail("no erase passed, so no cut tested erase safety");
  env.drain(400000);
  env.final_checks();
  env.remove_observer(&erases);
}

TestRegistrar smoke("gc_smoke", gc_smoke);
TestRegistrar random("gc_random", gc_random);
TestRegistrar reset_alone("gc_reset_alone", gc_reset_alone);
TestRegistrar power("gc_power", gc_power);
TestRegistrar random_init("gc_random_init", gc_random_init);
TestRegistrar cut_campaign("gc_cut_campaign", gc_cut_campaign);

}  // namespace
}  // namespace gc
}  // namespace bza
