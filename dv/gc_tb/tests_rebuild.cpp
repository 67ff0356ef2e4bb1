// Collector table rebuild after a cut

#include <algorithm>
#include <cinttypes>
#include <map>
#include <set>
#include <vector>

#include "env.h"
#include "gc_directed_support.h"
#include "gc_regs.h"
#include "models.h"

namespace bza {
namespace gc {

using namespace bench;

// What firmware knows of one superblock when it rebuilds the table
struct RebuiltEntry {
  uint8_t state = kAbsent;
  int32_t count = 0;
  uint32_t valid = 0;    // MUs the replayed L2P tables map into it
  uint32_t to_come = 0;  // releases the replays are still to deliver into it
};

// Cut and restart of the whole drive in the models
// The shards keep their journals and checkpoints, the flash keeps its data,
// and firmware keeps the allocator's view of every superblock. Everything the
// collector, the flash sequencer and the shards' live state held is lost.
struct RebuildBench {
  Env& env;
  Models& m;
  std::map<uint16_t, RebuiltEntry> table;
  size_t replayed_records = 0;
  size_t rolled_back = 0;
  size_t dropped = 0;

  explicit RebuildBench(Env& e) : env(e), m(*e.models_) {}

  // Take the persistent state at the cut
  // A warned cut rolls back each shard's records that were not durable with
  // one ROLLED_BACK record, as Bzura-AWC's power-loss controller does. A hard
  // cut leaves their PPAs unreleased for good.
  CutImage take_cut(bool warned) {
    CutImage image = m.cut();
    rolled_back = 0;
    if (!warned) return image;
    for (int s = 0; s < kShards; s++) {
      CutImage::Shard& shard = image.shard[s];
      CutImage::Record rollback;
      rollback.type = 2;
      rollback.reason = kRolledBack;
      rollback.cycle = image.cycle;
      rollback.seq = shard.journal.empty() ? shard.head_seq : shard.journal.back().seq + 1;
      for (const Record& record : m.shards[s].journal)
        if (record.durable > image.cycle && record.type != 1)
          rollback.ppas.insert(rollback.ppas.end(), record.ppas.begin(), record.ppas.end());
      if (rollback.ppas.empty()) continue;
      rolled_back += rollback.ppas.size();
      shard.journal.push_back(rollback);
    }
    return image;
  }

  // Bring the models up again from the image, with the collector in reset
  void restart(const CutImage& image, uint32_t release_spread) {
    replayed_records = 0;

    // Drop the flash sequencer's, allocator's and firmware's work in progress
    m.flash_jobs.clear();
    m.cpl_job = -1;
    m.seals.clear();
    m.seal_offer = false;
    m.grant_offer = false;
    m.head_writes.clear();
    m.apb_queue.clear();
    m.apb_phase = 0;
    m.errlog_polling = false;
    m.frozen = false;
    m.leak_pending = false;
    m.counts_exact = true;
    m.no_new_requests_from = UINT64_MAX;
    m.mounted = false;
    m.traffic = false;
    hold_checkpoints(false);
    env.power_low_run_ = 0;
    forget_lost_errors();

    // Replay every shard from its checkpointed head
    std::set<uint32_t> mapped;
    std::vector<Release> releases[kShards];
    for (int s = 0; s < kShards; s++) {
      ReplayResult result = m.replay(image, s);
      Shard& shard = m.shards[s];
      const CutImage::Shard& kept = image.shard[s];
      for (uint32_t local = 0; local < result.l2p.size(); local++) {
        m.set_l2p(s, (uint32_t)local, result.l2p[local], result.versions[local]);
        if (result.l2p[local] == kNone) continue;
        if (!mapped.insert(result.l2p[local]).second)
          m.fail("replay of shard %d maps PPA 0x%08x twice", s, result.l2p[local]);
      }
      shard.journal.clear();
      for (const CutImage::Record& saved : kept.journal) {
        Record record;
        record.seq = saved.seq;
        record.type = saved.type;
        record.lpns = saved.lpns;
        record.ppas = saved.ppas;
        record.versions = saved.versions;
        record.reason = saved.reason;
        record.forced_drop = saved.forced_drop;
        record.cycle = saved.cycle;
        record.durable = image.cycle;
        record.apply = image.cycle;
        record.applied = true;
        shard.journal.push_back(record);
      }
      if (!kept.journal.empty() && kept.journal.front().seq != kept.head_seq)
        m.fail("shard %d journal starts at 0x%" PRIx64 ", its head is 0x%" PRIx64, s, kept.journal.front().seq,
               kept.head_seq);
      replayed_records += kept.journal.size();
      shard.next_seq = kept.journal.empty() ? kept.head_seq : kept.journal.back().seq + 1;
      shard.applied = shard.next_seq;
      shard.release_scan = shard.next_seq;
      shard.last_durable = env.cycle;
      shard.releases.clear();
      shard.rel_offer = false;
      shard.answers.clear();
      shard.rsp_offer = false;
      shard.pending_tags.clear();
      releases[s] = result.releases;
    }

    // Settle the ledger: mapped, released again by replay, or gone
    std::set<uint32_t> unsettled;
    for (auto& entry : m.ppas) {
      if (mapped.count(entry.first)) {
        entry.second.state = kMapped;
      } else {
        if (entry.second.state != kReleased) unsettled.insert(entry.first);
        entry.second.state = kReleased;
      }
      entry.second.epoch = m.epoch;
    }
    std::set<uint32_t> queued;
    for (int s = 0; s < kShards; s++) {
      uint64_t due = env.cycle;
      for (const Release& r : releases[s]) {
        if (m.ppas.find(r.ppa) == m.ppas.end()) m.fail("replay of shard %d releases PPA 0x%08x, never granted", s, r.ppa);
        if (mapped.count(r.ppa)) m.fail("replay of shard %d maps and releases PPA 0x%08x", s, r.ppa);
        if (!queued.insert(r.ppa).second) m.fail("replay releases PPA 0x%08x twice", r.ppa);
        unsettled.erase(r.ppa);
        due += release_spread ? env.rng.uniform(0, release_spread) : 0;
        m.release(s, r.ppa, r.reason, r.seq, due);
      }
    }
    dropped = unsettled.size();

    // Recompute every declared superblock as firmware writes it
    std::map<uint32_t, uint32_t> live, valid, to_come;
    for (uint32_t ppa : mapped) valid[sb_of(ppa)]++;
    for (uint32_t ppa : queued) to_come[sb_of(ppa)]++;
    for (const auto& entry : m.ppas)
      if (entry.second.state == kMapped || entry.second.state == kReleaseQueued) live[sb_of(entry.first)]++;
    table.clear();
    for (uint16_t sb : m.declared) {
      Superblock& block = m.sbs[sb];
      if (!block.declared && !block.erased_once) continue;
      block.declared = true;

      // An erase cut short, or one whose completion the frozen collector
      // dropped, is done again, so its superblock goes back to SEALED
      if (block.erasing || (block.erased_once && block.state == kAbsent)) {
        block.erasing = false;
        block.state = kSealed;
      }
      block.unreleased = live[sb];
      switch (block.state) {
        case kFree:
          if (live[sb]) m.fail("FREE superblock %u holds %u live PPAs after replay", sb, live[sb]);
          block.count = 0;
          break;
        case kOpen: block.count = (int32_t)live[sb] - (int32_t)block.granted; break;
        default: block.count = (int32_t)live[sb]; break;
      }
      RebuiltEntry& rebuilt = table[sb];
      rebuilt.state = block.state;
      rebuilt.count = block.count;
      rebuilt.valid = valid[sb];
      rebuilt.to_come = to_come[sb];
    }
  }

  // Match the error log seen so far, and forget what the cut lost
  // Entries the collector had not yet shown are gone with its log, so their
  // expectations go too. Unexpected entries stay to be judged at the end.
  void forget_lost_errors() {
    std::vector<ErrlogEntry> unmatched;
    for (const ErrlogEntry& entry : m.errlog_seen) {
      auto it = m.errlog_expected.find({entry.code, entry.detail});
      auto beat = m.errlog_expected_beat.find({entry.code, entry.detail & ~3u});
      if (it != m.errlog_expected.end())
        m.errlog_expected.erase(it);
      else if (beat != m.errlog_expected_beat.end())
        m.errlog_expected_beat.erase(beat);
      else
        unmatched.push_back(entry);
    }
    m.errlog_seen = unmatched;
    m.errlog_expected.clear();
    m.errlog_expected_beat.clear();
  }

  // Stop the shards at the power failure
  // Records that are not durable when the failure is taken never become
  // durable, so the cut rolls them back.
  void freeze_shards() {
    for (int s = 0; s < kShards; s++) {
      for (Record& record : m.shards[s].journal)
        if (record.durable > env.cycle) record.durable = UINT64_MAX;
      m.shards[s].last_durable = UINT64_MAX;
    }
  }

  // Keep the heads still while replayed releases wait on the lanes
  void hold_checkpoints(bool hold) {
    for (int s = 0; s < kShards; s++)
      m.shards[s].next_checkpoint = hold ? UINT64_MAX : env.cycle + env.rng.uniform(1, 1000);
  }

  bool lanes_empty() const {
    for (int s = 0; s < kShards; s++)
      if (!m.shards[s].releases.empty()) return false;
    return true;
  }

  void start(bool traffic) {
    m.mounted = true;
    m.start_traffic(traffic);
  }
};

namespace {

// Passing erases, and erases cut short by a reset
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
  void reset_changed(bool asserted, uint64_t /*cycle*/) override {
    if (asserted) pending.clear();
  }
  std::vector<uint32_t> pending;
  std::vector<uint32_t> passed;
};

// Releases and seals must wait until firmware clears CTRL.HOLD
class HoldWatch : public Observer {
 public:
  explicit HoldWatch(Env& env) : env_(env) {}
  void release_taken(int shard, const Release& release) override {
    if (closed) env_.report.fail("lane %d took a release of PPA 0x%08x before CTRL.HOLD was cleared", shard, release.ppa);
  }
  void seal_taken(const Seal& seal) override {
    if (closed) env_.report.fail("seal of superblock %u taken before CTRL.HOLD was cleared", seal.sb);
  }
  bool closed = false;

 private:
  Env& env_;
};

// Recount one superblock and return RECOUNT_RESULT
uint32_t recount(Env& env, uint16_t sb) {
  if (env.apb_write(reg::kRecount, sb)) env.report.fail("RECOUNT of superblock %u answered PSLVERR", sb);
  uint64_t start = env.cycle;
  uint32_t value = 0;
  do {
    env.step(16);
    value = env.apb_read(reg::kRecountResult);
  } while (env.ok() && (value & reg::kRecountBusy) && env.cycle - start < 20000);
  if (value & reg::kRecountBusy) env.report.fail("recount of superblock %u still BUSY after 20000 cycles", sb);
  return value;
}

// Rebuild the table as firmware does at mount
// HOLD is set from the reset, so that no release meets an ABSENT entry.
// Returns true when the caller is to cut again at once.
bool rebuild(Env& env, RebuildBench& bench, HoldWatch& hold, const MountPlan& plan, bool quiet, bool cut_again) {
  env.apb_expect(reg::kCtrl, reg::kCtrlHold, ~0u, "CTRL during the sweep");
  if (env.apb_read(reg::kStatus) & reg::kStatusInitDone)
    env.report.fail("STATUS.INIT_DONE already set when CTRL was read, %" PRIu64 " cycles after reset", env.cycle);
  if (!env.wait_init_done()) return false;
  env.write_config(plan);
  env.apb_expect(reg::kStatus, 0, reg::kStatusFloorsOk, "STATUS.FLOORS_OK before the floor writes");

  // Write the FREE superblocks in the allocator's order, then the others
  size_t to_come = 0, holding = 0;
  for (uint16_t sb : bench.m.free_pool) {
    TableResult r = env.table_op(kWrite, sb, kFree, 0);
    if (r.slverr || r.refused || (r.state != kFree && r.state != kOpen) || r.count != 0)
      env.report.fail("writing superblock %u FREE gave state %u count %d%s", sb, r.state, r.count,
                      r.refused ? " refused" : "");
  }
  for (const auto& item : bench.table) {
    const RebuiltEntry& entry = item.second;
    if (entry.state == kFree) continue;
    TableResult r = env.table_op(kWrite, item.first, entry.state, entry.count);
    if (r.slverr || r.refused || r.state != entry.state || r.count != entry.count)
      env.report.fail("writing superblock %u state %u count %d (%u valid, %u releases to come) gave state %u count %d%s",
                      item.first, entry.state, entry.count, entry.valid, entry.to_come, r.state, r.count,
                      r.refused ? " refused" : "");
    to_come += entry.to_come;
    if (entry.to_come) holding++;
  }
  env.write_head_seqs();
  env.write_floors();
  env.step(4);
  env.apb_expect(reg::kStatus, reg::kStatusFloorsOk, reg::kStatusFloorsOk, "STATUS.FLOORS_OK after the floor writes");
  env.report.note("table rebuilt under HOLD: %zu superblocks, %zu releases still to come into %zu of them",
                  bench.table.size(), to_come, holding);

  // Start the host and collection at once on a busy mount
  // No head moves before the replays end, as HEAD_SEQ must not pass a record
  // whose releases the collector has not taken.
  if (!quiet) {
    bench.start(true);
    bench.hold_checkpoints(true);
    env.set_enable(true);
    hold.closed = false;
    if (cut_again) {
      env.step(env.rng.uniform(1, 300));
      env.report.note("cutting again with %s replayed releases left", bench.lanes_empty() ? "no" : "some");
      return true;
    }
    env.run_until([&] { return bench.lanes_empty(); }, 100000, "the replayed releases");
    bench.hold_checkpoints(false);
    env.report.note("replayed releases delivered under traffic");
    return false;
  }

  // Release HOLD, then recount every SEALED superblock
  if (env.apb_write(reg::kCtrl, 0)) env.report.fail("CTRL write clearing HOLD answered PSLVERR");
  hold.closed = false;
  int recounts = 0;
  for (const auto& item : bench.table) {
    if (item.second.state != kSealed || !env.ok()) continue;
    uint32_t value = recount(env, item.first);
    recounts++;
    if ((value & reg::kRecountFailed) || (value & 0x1FFFFF) != item.second.valid)
      env.report.fail("recount of superblock %u gave %u valid MUs%s, the replayed tables map %u", item.first,
                      value & 0x1FFFFF, (value & reg::kRecountFailed) ? " and FAILED" : "", item.second.valid);
  }

  // Let the replays deliver, then read back every entry
  env.run_until([&] { return bench.lanes_empty(); }, 100000, "the replayed releases");
  env.step(100);
  int checked = 0;
  for (const auto& item : bench.table) {
    if (!env.ok()) break;
    uint16_t sb = item.first;
    const Superblock& block = bench.m.sbs[sb];
    TableResult r = env.table_op(kRead, sb);
    checked++;
    bool state_ok = r.state == block.state || (block.state == kFree && r.state == kOpen);
    int32_t expected = block.state == kSealed ? (int32_t)item.second.valid : block.count;
    if (block.count != expected)
      env.report.fail("models hold count %d for SEALED superblock %u, whose replayed tables map %d", block.count, sb,
                      expected);
    if (!state_ok || r.count != expected)
      env.report.fail("superblock %u after the replayed releases: state %u count %d, expected state %u count %d (%u "
                      "valid, %u releases came after the write of %d)",
                      sb, r.state, r.count, block.state, expected, item.second.valid, item.second.to_come,
                      item.second.count);
  }
  env.report.note("%d recounts and %d entries checked after the replayed releases", recounts, checked);
  bench.start(true);
  env.set_enable(true);
  return false;
}

// Cut now and bring the drive back up
bool cut_and_rebuild(Env& env, RebuildBench& bench, HoldWatch& hold, const MountPlan& plan, int index, bool last,
                     int* corrupt) {
  bool warned = env.rng.chance(0.5);
  bool quiet = env.rng.chance(0.5);
  bool cut_again = !last && !quiet && env.rng.chance(0.3);
  uint64_t fell = env.cycle;
  if (warned) {
    env.set_host_traffic(false);
    env.set_power_fail_n(false);
    bench.freeze_shards();
    env.step(plan.debounce + env.rng.uniform(8, 2000));
  }
  CutImage image = bench.take_cut(warned);
  int found = env.check_cut(image);
  *corrupt += found;
  size_t records = 0;
  for (const auto& shard : image.shard) records += shard.journal.size();
  if (warned)
    env.report.note("cut %d at cycle %" PRIu64 ", power_fail_n low from cycle %" PRIu64
                    ": %zu records to replay, %zu PPAs rolled back, %d corruptions",
                    index, image.cycle, fell, records, bench.rolled_back, found);
  else
    env.report.note("cut %d at cycle %" PRIu64 " without warning: %zu records to replay, %d corruptions", index,
                    image.cycle, records, found);

  // Power returns with the collector held in reset
  env.set_power_fail_n(true);
  env.assert_reset();
  hold.closed = true;
  uint32_t spread = env.rng.chance(0.5) ? env.rng.uniform(1, quiet ? 40 : 400) : 0;
  if (cut_again) spread = env.rng.uniform(100, 400);
  bench.restart(image, spread);
  env.step(env.rng.uniform(2, 20));
  env.release_reset();
  env.report.note("restarted for a %s mount: %zu records replayed, %zu PPAs dropped by the cut", quiet ? "quiet" : "busy",
                  bench.replayed_records, bench.dropped);
  return rebuild(env, bench, hold, plan, quiet, cut_again);
}

void gc_rebuild(Env& env) {
  AttachedModel checked(env);
  EraseWatch erases;
  HoldWatch hold(env);
  RebuildBench bench(env);
  env.add_observer(&erases);
  env.add_observer(&hold);

  uint32_t checkpoint_interval = (uint32_t)env.plusarg_number("checkpoint_interval", 2500);
  Knobs& k = env.knobs;
  k.set_fast();
  k.set_backpressure(0.25);
  k.flash.erase_fail = 0.01;
  k.firmware.errlog_poll = 2000;
  for (auto& shard : k.shard) {
    shard.lpns = 128;
    shard.write_interval = 60;
    shard.durable_delay = 200;
    shard.checkpoint_interval = checkpoint_interval;
    shard.retire_probability = 0.01;
    shard.rollback_probability = 0.01;
  }
  MountPlan plan;
  plan.superblocks = 32;
  plan.sb_pages = 32;
  plan.prefill_sealed = 8;
  plan.prefill_valid = 0.4;
  plan.gc_low = 8;
  plan.gc_high = 12;
  int cuts = (int)env.plusarg_number("cuts", 5);
  uint64_t span = env.plusarg_number("span", 30000);
  power_up(env);
  if (!env.mount(plan)) return;

  // Collect, cut at a random cycle, rebuild, and check that collection goes on
  int corrupt = 0;
  bool again = false;
  for (int index = 0; index <= cuts && env.ok(); index++) {
    if (!again) {
      size_t before = erases.passed.size();
      uint64_t start = env.cycle;
      env.run_until([&] { return erases.passed.size() > before; }, 200000, "a passing erase after the rebuild");
      if (!env.ok()) break;
      uint32_t victims = env.apb_read(reg::kCntVictims);
      env.report.note("superblock %u erased %" PRIu64 " cycles after the %s, %u victims claimed", erases.passed.back(),
                      env.cycle - start, index ? "rebuild" : "mount", victims);
      if (index == cuts) break;

      // Check the state a cut would leave along the way
      uint64_t cut_at = env.cycle + env.rng.uniform(0, (uint32_t)span);
      while (env.ok() && env.cycle < cut_at) {
        env.step(std::min<uint64_t>(cut_at - env.cycle, env.rng.uniform(2000, 6000)));
        corrupt += env.check_cut(env.cut());
      }
      if (!env.ok()) break;
    }
    again = cut_and_rebuild(env, bench, hold, plan, index + 1, index + 1 == cuts, &corrupt);
  }
  env.report.note("%d cuts rebuilt, %d corruptions, %zu erases passed", cuts, corrupt, erases.passed.size());
  env.step(env.rng.uniform(0, (uint32_t)span));
  finish(env, checked);
  env.remove_observer(&hold);
  env.remove_observer(&erases);
}

TestRegistrar rebuild_test("gc_rebuild", gc_rebuild);

}  // namespace
}  // namespace gc
}  // namespace bza
