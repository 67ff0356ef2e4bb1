// Self-test of the erase-safety checks

#include <cinttypes>

#include "env.h"
#include "models.h"

namespace bza {
namespace gc {

using namespace bench;

// Plant unsafe erases in the models alone and check that each is reported.
// The collector is never clocked here.
struct EnvSelfTest {
  Env& env;
  Models& m;
  explicit EnvSelfTest(Env& e) : env(e), m(*e.models_) {}

  // Count the failures of one planted case without printing them
  template <typename F>
  int quiet_failures(F body) {
    int before = env.report.errors;
    env.report.halted = true;
    body();
    env.report.halted = false;
    int found = env.report.errors - before;
    env.report.errors = before;
    return found;
  }

  void expect(const char* what, int found, bool should_fail) {
    env.report.note("%s: %d failures reported", what, found);
    if ((found > 0) != should_fail)
      env.report.fail("%s: the check %s", what, should_fail ? "missed the planted fault" : "failed a safe case");
  }

  void run() {
    MountPlan plan;
    plan.superblocks = 4;
    plan.sb_pages = 32;
    plan.indices = {10, 11, 12, 13};
    for (auto& k : env.knobs.shard) {
      k.lpns = 64;
      k.durable_delay = 1;
      k.apply_delay_max = 0;
      k.retire_probability = 0;
      k.rollback_probability = 0;
      k.max_mus = 1;
    }
    m.choose_superblocks(plan);
    for (int s = 0; s < kShards; s++) {
      m.shards[s].l2p.assign(64, kNone);
      m.shards[s].version.assign(64, 0);
      m.shards[s].writes.assign(64, 0);
    }
    m.floors_written = 0xF;

    // Superblock 10 holds shard 0 LPN 0, superblock 11 holds shard 1 LPN 7
    auto place = [&](uint32_t sb, int shard, uint32_t local) {
      uint32_t ppa = make_ppa(sb, 0);
      uint64_t version = ++m.shards[shard].writes[local];
      m.content[ppa] = MuData{global_lpn(shard, local), version};
      m.set_l2p(shard, local, ppa, version);
      m.ppa_state(ppa, kMapped);
      Superblock& block = m.sbs[sb];
      block.state = kSealed;
      block.granted = 1;
      block.unreleased = 1;
      block.count = 1;
      return ppa;
    };
    uint32_t old0 = place(10, 0, 0);
    place(11, 1, 7);
    for (int s = 0; s < kShards; s++) {
      m.shards[s].checkpoint = m.shards[s].l2p;
      m.shards[s].checkpoint_versions = m.shards[s].version;
    }
    m.sbs[12].state = kOpen;
    m.host_open = {12};
    m.host_next = {0};

    // Overwrite shard 0 LPN 0 and take the release of its old PPA
    env.knobs.shard[0].lpns = 1;
    m.host_write(0);
    env.cycle += 10;
    m.apply_due(0);
    if (m.shards[0].l2p[0] == old0 || m.shards[0].releases.empty())
      env.report.fail("the shard model did not apply the overwrite");
    while (!m.shards[0].releases.empty()) {
      m.ppa_released(m.shards[0].releases.front().release.ppa);
      m.shards[0].releases.pop_front();
    }

    // Unsafe: the checkpoint and a replayable record still name superblock 10
    m.erase_fenced = true;
    expect("erase before the checkpoint passes the overwrite", quiet_failures([&] { m.erase_safety(10); }), true);
    CutImage image = m.cut();
    expect("cut after that erase", quiet_failures([&] { m.check_cut(image); }), true);

    // Unsafe: superblock 11 is still mapped
    m.erase_fenced = true;
    expect("erase of a mapped superblock", quiet_failures([&] { m.erase_safety(11); }), true);
    image = m.cut();
    expect("cut with a mapped LPN in an erased superblock", quiet_failures([&] { m.check_cut(image); }), true);

    // Unsafe: no fence since the last erase
    m.sbs[13].state = kSealed;
    expect("erase with no fence", quiet_failures([&] { m.erase_safety(13); }), true);

    // Safe: a fresh model state after the checkpoint passed the overwrite
    m.sbs[10].erasing = false;
    m.sbs[10].erased_once = false;
    m.sbs[11].erased_once = false;
    m.sbs[13].erased_once = false;
    m.shards[1].l2p[7] = kNone;
    m.ppas[make_ppa(11, 0)].state = kReleased;
    m.sbs[11].unreleased = 0;
    for (int s = 0; s < kShards; s++) m.do_checkpoint(s);
    m.head_writes.clear();
    m.erase_fenced = true;
    expect("erase after the checkpoint", quiet_failures([&] { m.erase_safety(10); }), false);
    image = m.cut();
    expect("cut after the safe erase", quiet_failures([&] { m.check_cut(image); }), false);
  }
};

namespace {

void gc_env_checks(Env& env) { EnvSelfTest(env).run(); }

TestRegistrar env_checks("gc_env_checks", gc_env_checks);

}  // namespace
}  // namespace gc
}  // namespace bza
