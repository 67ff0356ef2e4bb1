// Pointer, error, quiesce and intake checks at the ports

#include <algorithm>
#include <cinttypes>
#include <cstdlib>
#include <map>
#include <set>
#include <string>
#include <unordered_map>
#include <vector>

#include "regs.h"
#include "tests.h"
#include "tests_more.h"

namespace bza {
namespace {

using namespace more;

const uint64_t kReadBound = 300;
const uint64_t kQuiesceBound = 4096;
const uint32_t kSlots = 64;
const uint32_t kRows = 512;
const char* kTypeNames[4] = {"unknown", "COMMIT", "GC", "RELEASE"};

uint64_t chunk_addr(const Env& env, uint32_t chunk) { return env.l2p_base + 128ull * chunk; }

// Give every MU of a chunk a known entry, unmapped past the list
void map_chunk(Env& env, uint32_t chunk, const std::vector<uint32_t>& ppas) {
  for (uint32_t mu = 0; mu < kChunkMus; mu++) {
    uint32_t lpn = (chunk << 5) | mu;
    uint32_t ppa = mu < ppas.size() ? ppas[mu] : kPpaNone;
    env.dram.write_word(env.l2p_base + 4ull * lpn, ppa);
    env.model->set_initial(lpn, ppa);
  }
}

// Start the block again after a reset, with a fresh table and ring position
void restart(Env& env) {
  env.assert_reset();
  env.run(env.rng.uniform(2, 12));
  env.dram.clear_all();
  env.head_off = env.rng.uniform(0, kRingBeats - 1);
  env.reset_models();
  env.init_table();
  env.power_good = true;
  env.quiesce_allowed = false;
  env.summary_may_use_reserve = false;
  env.expect_write_error = false;
  env.release_reset();
  env.bring_up();
}

// Applied pointer against the releases still waiting at the port
//
// Every durable record must have left all its releases at the port before
// the pointer passes it, so a head written from the pointer never drops one.

struct PointerSample {
  uint64_t applied = 0;
  uint64_t limit = UINT64_MAX;
  uint64_t cycle = 0;
  ExpectedRelease missing{0, 0, 0};
  uint32_t type = 0;
};

// Read APPLIED_SEQ and note the releases taken before its sampling edge
uint64_t read_applied(Env& env, size_t* taken, uint64_t* cycle) {
  env.run_until([&] { return !env.apb.busy(); }, 100, "APB idle");
  env.apb.start(false, BZA_REG_APPLIED_SEQ_LO, 0, 0);
  size_t before = env.release_log.size();
  env.run_until(
      [&] {
        if (!env.apb.done) before = env.release_log.size();
        return env.apb.done;
      },
      100, "APPLIED_SEQ_LO");
  *taken = before;
  *cycle = env.cycle - 1;
  uint64_t low = env.apb.rdata;
  uint64_t high = env.apb_read(BZA_REG_APPLIED_SEQ_HI);
  return low | (high << 32);
}

PointerSample sample_pointer(Env& env) {
  PointerSample sample;
  size_t taken_count = 0;
  sample.applied = read_applied(env, &taken_count, &sample.cycle);
  std::set<std::pair<uint64_t, uint32_t>> taken;
  for (size_t i = 0; i < taken_count; i++) taken.insert({env.release_log[i].seq, env.release_log[i].ppa});

  // Find the oldest record with a release not yet taken
  std::vector<RecordView> records = read_records(env);
  Table table = initial_table(env);
  std::map<uint64_t, ReleaseList> expected;
  fold_records(records, UINT64_MAX, &table, &expected);
  for (const RecordView& record : records) {
    for (const auto& release : expected[record.seq]) {
      if (taken.count({record.seq, release.first})) continue;
      sample.limit = record.seq;
      sample.missing = ExpectedRelease{release.first, release.second, record.seq};
      sample.type = record.type;
      return sample;
    }
  }
  return sample;
}

bool check_pointer(Env& env, const char* when) {
  PointerSample sample = sample_pointer(env);
  if (sample.applied <= sample.limit) return true;
  env.report.fail("%s: APPLIED_SEQ at cycle %" PRIu64 " reads 0x%" PRIx64 ", expected at most 0x%" PRIx64
                  ", because the %s record seq 0x%" PRIx64 " still has PPA 0x%08x (reason %u) waiting at the "
                  "release port",
                  when, sample.cycle, sample.applied, sample.limit, kTypeNames[sample.type & 3], sample.limit,
                  sample.missing.ppa, sample.missing.reason);
  return false;
}

// Run while polling the applied pointer
void watch_pointer(Env& env, uint64_t cycles, const char* when) {
  uint64_t end = env.cycle + cycles;
  while (env.ok() && env.cycle < end) {
    env.run(env.rng.uniform(10, 40));
    if (!check_pointer(env, when)) return;
  }
}

uint32_t record_type(Env& env, uint64_t seq) {
  for (const Env::RecordInfo& info : env.record_log)
    if (info.seq == seq) return (env.dram.read_beat(env.jnl_base + 16ull * info.offset).w[0] >> 8) & 3;
  return 0;
}

// Check a held release of the named record type, then the pointer
void check_held_case(Env& env, const char* name, uint32_t type) {
  watch_pointer(env, 300, name);
  if (!env.ok()) return;
  uint64_t held_seq = env.top->rel_seq;
  if (!env.top->rel_valid || record_type(env, held_seq) != type) {
    env.report.fail("%s: no release of a %s record waits at the port (rel_valid %d, rel_seq 0x%" PRIx64 ")", name,
                    kTypeNames[type], env.top->rel_valid, held_seq);
    return;
  }
  PointerSample sample = sample_pointer(env);
  env.report.note("%s: PPA 0x%08x of seq 0x%" PRIx64 " held at the port, APPLIED_SEQ 0x%" PRIx64, name,
                  (uint32_t)env.top->rel_ppa, held_seq, sample.applied);
}

// Let the held releases go and check that the pointer reaches the tail
void open_release_port(Env& env, const char* name) {
  env.host.rel_backpressure = 0.25;
  if (!env.run_until([&] { return env.model->pending_releases() == 0; }, 20000, "the held releases")) return;
  uint64_t applied = 0, next = 0;
  env.run_until(
      [&] {
        applied = env.apb_read64(BZA_REG_APPLIED_SEQ_LO);
        next = env.apb_read64(BZA_REG_NEXT_SEQ_LO);
        return applied == next;
      },
      2000, "the applied pointer to reach the tail");
  if (env.ok()) env.report.note("%s: releases taken, APPLIED_SEQ 0x%" PRIx64 " at the tail", name, applied);
  env.host.rel_backpressure = 1.0;
}

bool wait_applied(Env& env, uint16_t tag, const char* what) {
  return env.run_until(
      [&] {
        const Command* command = find_command(env, tag);
        return command && command->l2p_done_cycle != 0;
      },
      30000, what);
}

bool wait_gc(Env& env, uint8_t tag, uint32_t* result) {
  return env.run_until(
      [&] {
        if (env.host.gc_rsp_fire && env.host.gc_rsp_tag == tag) *result = env.host.gc_rsp_result;
        return *result <= kGcError;
      },
      30000, "the GC response");
}

void test_ports_applied_pointer(Env& env) {
  start(env, 16, true);
  env.apb_write(BZA_REG_RETRY_LIMIT, 0);
  env.model->start(env.head_seq, env.head_off, 0);
  env.flash.latency_min = 200;
  env.flash.latency_max = 600;
  env.host.rel_backpressure = 1.0;
  uint32_t next_ppa = 0x30000000u;

  // COMMIT records with one, two and three overwritten PPAs held
  for (uint32_t mapped = 1; mapped <= 3 && env.ok(); mapped++) {
    uint32_t chunk = env.chunks[mapped - 1];
    std::vector<uint32_t> old;
    for (uint32_t i = 0; i < mapped; i++) old.push_back(next_ppa++);
    map_chunk(env, chunk, old);
    Desc write = env.range_desc(false, chunk, 0, 32);
    env.host.push(write);
    if (!wait_applied(env, write.tag, "the 32-MU write to be applied")) return;
    char name[64];
    snprintf(name, sizeof(name), "COMMIT with %u release%s held", mapped, mapped > 1 ? "s" : "");
    check_held_case(env, name, kRecCommit);
    open_release_port(env, name);
  }

  // GC records, landed and dropped
  for (int landed = 1; landed >= 0 && env.ok(); landed--) {
    uint32_t chunk = env.chunks[4 + landed];
    uint32_t source = next_ppa++;
    map_chunk(env, chunk, {kPpaNone, kPpaNone, kPpaNone, kPpaNone, kPpaNone, source});
    GcReq req{env.next_gc_tag(), (chunk << 5) | 5, landed ? source : source + 0x100, env.next_gc_ppa++};
    env.host.push_gc(req);
    uint32_t result = 9;
    if (!wait_gc(env, req.tag, &result)) return;
    if (result != (landed ? kGcLanded : kGcDropped))
      env.report.fail("GC tag %u answered %u, expected %s", req.tag, result, landed ? "LANDED" : "DROPPED");
    const char* name = landed ? "GC landed with its GC_SOURCE release held" : "GC dropped with its GC_DROPPED release held";
    check_held_case(env, name, kRecGc);
    open_release_port(env, name);
  }

  // RELEASE record of an aborted write, alone and then behind an applied COMMIT
  if (env.ok()) {
    uint32_t chunk = env.chunks[6];
    map_chunk(env, chunk, {});
    Desc doomed = env.range_desc(false, chunk, 3, 1);
    uint16_t doomed_tag = doomed.tag;
    env.flash.fail_if = [doomed_tag](const ProgRequest& request) { return request.htag == doomed_tag; };
    env.host.push(doomed);
    if (!env.run_until(
            [&] {
              const Command* command = find_command(env, doomed.tag);
              return command && command->completed;
            },
            30000, "the aborted write's completion"))
      return;
    env.flash.fail_if = nullptr;
    check_held_case(env, "RELEASE record alone with its RETIRED release held", kRecRelease);

    uint32_t clear_chunk = env.chunks[7];
    map_chunk(env, clear_chunk, {});
    Desc later = env.range_desc(false, clear_chunk, 0, 8);
    env.host.push(later);
    if (!wait_applied(env, later.tag, "the COMMIT after the RELEASE record")) return;
    check_held_case(env, "RELEASE record with a later COMMIT applied", kRecRelease);
    open_release_port(env, "RELEASE record");
  }

  // Poll the pointer through random traffic with GC, aborts and a slow release port
  if (!env.ok()) return;
  env.report.note("random traffic with the pointer polled");
  env.host.rel_backpressure = 0.7;
  env.flash.fail_rate = 0.01;
  uint64_t when = env.cycle;
  for (int i = 0; i < 160; i++) env.host.push(env.random_desc(0.2, 0.02), when += env.rng.uniform(0, 40));
  uint64_t end = env.cycle + 200000;
  int polls = 0;
  while (env.ok() && !(env.host.queued() == 0 && env.model->drained())) {
    if (env.cycle > end) {
      env.report.fail("random traffic did not drain within 200,000 cycles");
      return;
    }
    if (env.rng.chance(0.02) && env.host.gc_queued() == 0) {
      GcReq req;
      if (env.random_gc(&req, 0.0)) env.host.push_gc(req);
    }
    env.run(env.rng.uniform(10, 40));
    check_pointer(env, "random traffic");
    polls++;
  }
  env.report.note("%d polls of the applied pointer", polls);
  if (env.drain(100000)) env.final_checks();
}

// The head written from the applied pointer, a power failure and a replay:
// every release of the journal must leave the port in one of the two lives

void test_ports_applied_pointer_cut(Env& env) {
  start(env, 4, true);
  const uint32_t old_ppa = 0x30000000u;
  uint32_t chunk = env.chunks[0];
  map_chunk(env, chunk, {old_ppa});
  env.host.rel_backpressure = 1.0;
  Desc write = env.range_desc(false, chunk, 0, 32);
  env.host.push(write);
  if (!wait_applied(env, write.tag, "the 32-MU write to be applied")) return;
  env.run(200);
  uint64_t commit_seq = find_command(env, write.tag)->seq;

  // Take a checkpoint as firmware does, from the applied pointer
  uint32_t head_off = env.apb_read(BZA_REG_APPLIED_OFF) & BZA_RING_OFF_MASK;
  uint64_t head_seq = env.apb_read64(BZA_REG_APPLIED_SEQ_LO);
  std::vector<RecordView> records = read_records(env);
  Table copy = initial_table(env);
  fold_records(records, head_seq, &copy, nullptr);
  env.apb_write(BZA_REG_HEAD_OFF, head_off);
  env.apb_write(BZA_REG_HEAD_SEQ_LO, (uint32_t)head_seq);
  env.apb_write(BZA_REG_HEAD_SEQ_HI, (uint32_t)(head_seq >> 32));
  env.fw_head_off = head_off;
  env.report.note("COMMIT seq 0x%" PRIx64 ", head written at offset %u seq 0x%" PRIx64 " with the release port held",
                  commit_seq, head_off, head_seq);

  // Fail power with the release port still held
  env.power_good = false;
  env.quiesce_allowed = true;
  env.summary_may_use_reserve = true;
  env.model->on_power_fail(env.cycle);
  env.watchdog_enabled = false;
  if (!env.run_until([&] { return env.top->quiesce_done != 0; }, kQuiesceBound, "quiesce_done")) return;
  size_t first_life = env.release_log.size();
  env.report.note("quiesce_done, %zu releases taken before the cut", first_life);

  // Power up with only the ring, restore the copy and replay from the head
  env.power_on(env.report.seed * 7 + 3);
  env.dispatch_hook = [] {};
  for (const auto& entry : copy) env.dram.write_word(env.l2p_base + 4ull * entry.first, entry.second);
  env.host.rel_backpressure = 0.25;
  env.apb_write(BZA_REG_L2P_BASE_LO, (uint32_t)env.l2p_base & BZA_BASE_LO_MASK);
  env.apb_write(BZA_REG_L2P_BASE_HI, (uint32_t)(env.l2p_base >> 32) & BZA_BASE_HI_MASK);
  env.apb_write(BZA_REG_JNL_BASE_LO, (uint32_t)env.jnl_base & BZA_BASE_LO_MASK);
  env.apb_write(BZA_REG_JNL_BASE_HI, (uint32_t)(env.jnl_base >> 32) & BZA_BASE_HI_MASK);
  env.apb_write(BZA_REG_HEAD_OFF, head_off);
  env.apb_write(BZA_REG_HEAD_SEQ_LO, (uint32_t)head_seq);
  env.apb_write(BZA_REG_HEAD_SEQ_HI, (uint32_t)(head_seq >> 32));
  env.apb_write(BZA_REG_CTRL, BZA_CTRL_REPLAY_START_MASK);
  if (!env.run_until([&] { return (env.apb_read(BZA_REG_STATUS) & BZA_STATUS_REPLAY_DONE_MASK) != 0; }, 100000,
                     "STATUS.REPLAY_DONE"))
    return;
  uint64_t quiet = env.cycle;
  env.run_until(
      [&] {
        if (env.top->rel_valid) quiet = env.cycle;
        return env.cycle > quiet + 200;
      },
      20000, "the replay's releases");
  env.report.note("replay done, %zu releases taken after it", env.release_log.size() - first_life);

  // Compare both lives with the releases the journal names
  Table table = initial_table(env);
  std::map<uint64_t, ReleaseList> expected;
  fold_records(records, UINT64_MAX, &table, &expected);
  std::set<std::pair<uint64_t, uint32_t>> seen;
  for (const ExpectedRelease& release : env.release_log) seen.insert({release.seq, release.ppa});
  size_t total = 0;
  for (const auto& entry : expected)
    for (const auto& release : entry.second) {
      total++;
      if (!seen.count({entry.first, release.first}))
        env.report.fail("PPA 0x%08x (reason %u, record seq 0x%" PRIx64 ") was never released: not before the cut, "
                        "and not by the replay from head seq 0x%" PRIx64,
                        release.first, release.second, entry.first, head_seq);
    }
  bool old_seen = seen.count({commit_seq, old_ppa}) != 0;
  if (!old_seen) env.report.fail("PPA 0x%08x overwritten by seq 0x%" PRIx64 " is lost", old_ppa, commit_seq);
  env.report.note("%zu releases named by the journal checked over both lives", total);
}

// A fatal read error on a prefetch and on the apply engine's own table read
//
// Nothing taken from the failed beat may be used, and no record is sequenced,
// completed or applied after it, as after a journal write error.

struct AfterError {
  uint64_t error_cycle = 0;
  uint64_t first_aw = 0;
  uint32_t aw_id = 0;
  uint64_t aw_addr = 0;
  std::vector<CplBeat> completions;
  std::vector<std::pair<uint32_t, uint32_t>> gc_answers;
};

bool wait_read_error(Env& env, AfterError* after) {
  return env.run_until(
      [&] {
        for (const ReadBurst& burst : env.dram.done_reads)
          if (burst.error) after->error_cycle = burst.last_cycle;
        return after->error_cycle != 0;
      },
      20000, "the failed table read");
}

// Note every AW, completion and GC answer after the error
void watch_after_error(Env& env, AfterError* after, uint64_t cycles) {
  env.step_hook = [&env, after] {
    if (env.top->axi_awvalid && after->first_aw == 0) {
      after->first_aw = env.cycle;
      after->aw_id = env.top->axi_awid;
      after->aw_addr = env.top->axi_awaddr;
    }
    if (env.host.cpl_fire) after->completions.push_back(env.host.cpl);
    if (env.host.gc_rsp_fire) after->gc_answers.push_back({env.host.gc_rsp_tag, env.host.gc_rsp_result});
  };
  env.run(cycles);
  env.step_hook = nullptr;
}

void check_fatal_read(Env& env, const AfterError& after, size_t releases_before, const char* name) {
  if (after.first_aw)
    env.report.fail("%s: AW ID %u at 0x%010" PRIx64 " issued at cycle %" PRIu64 ", %" PRIu64
                    " cycles after the fatal read error at %" PRIu64 ", expected no record sequenced or applied",
                    name, after.aw_id, after.aw_addr, after.first_aw, after.first_aw - after.error_cycle,
                    after.error_cycle);
  for (size_t i = releases_before; i < env.release_log.size(); i++)
    env.report.fail("%s: PPA 0x%08x released (reason %u, seq 0x%" PRIx64 ") after the fatal read error at %" PRIu64
                    ", expected no release",
                    name, env.release_log[i].ppa, env.release_log[i].reason, env.release_log[i].seq,
                    after.error_cycle);
  for (const CplBeat& beat : after.completions)
    env.report.fail("%s: tag 0x%04x completed with status %u after the fatal read error, expected no completion",
                    name, beat.tag, beat.status);
  uint32_t status = env.apb_read(BZA_REG_STATUS);
  if (!(status & BZA_STATUS_FATAL_MASK) || (status & BZA_STATUS_INTAKE_OPEN_MASK))
    env.report.fail("%s: STATUS 0x%08x, expected FATAL set and INTAKE_OPEN clear", name, status);
  bool logged = false;
  for (const ErrlogEntry& entry : env.read_errlog())
    logged |= entry.code == BZA_ERR_AXI_READ_ERROR && entry.tag == 0;
  if (!logged) env.report.fail("%s: no AXI_READ_ERROR entry with host tag 0", name);
}

void test_ports_prefetch_read_error(Env& env) {
  start(env, 4, true);
  env.watchdog_enabled = false;
  env.flash.latency_min = 300;
  env.flash.latency_max = 300;
  env.dram.error_beat = Beat{{0x36f5ce03u, 0x9b05688cu, 0x1f83d9abu, 0x5be0cd19u}};

  // Fail the prefetch of group 0 of a chunk that maps MU 0
  uint32_t chunk = env.chunks[0];
  map_chunk(env, chunk, {0x30000000u});
  uint64_t group = chunk_addr(env, chunk);
  env.dram.fail_read = [group](const ReadBurst& burst) { return burst.addr == group; };
  Desc write = env.range_desc(false, chunk, 0, 4);
  env.host.push(write);
  AfterError prefetch;
  size_t releases = env.release_log.size();
  if (!wait_read_error(env, &prefetch)) return;
  env.report.note("prefetch read of tag 0x%04x answered SLVERR at cycle %" PRIu64, write.tag, prefetch.error_cycle);
  watch_after_error(env, &prefetch, 6000);
  const Command* command = find_command(env, write.tag);
  if (command && command->committed)
    env.report.fail("prefetch: tag 0x%04x sequenced and made durable as seq 0x%" PRIx64 " after its failed prefetch",
                    write.tag, command->seq);
  check_fatal_read(env, prefetch, releases, "prefetch");
  if (!env.ok()) return;

  // Fail the apply engine's read of a GC record's entry
  restart(env);
  env.watchdog_enabled = false;
  env.dram.error_beat = Beat{{0x36f5ce03u, 0x9b05688cu, 0x1f83d9abu, 0x5be0cd19u}};
  chunk = env.chunks[1];
  uint32_t source = 0x30000100u;
  map_chunk(env, chunk, {kPpaNone, kPpaNone, kPpaNone, kPpaNone, kPpaNone, source});
  GcReq req{env.next_gc_tag(), (chunk << 5) | 5, source, env.next_gc_ppa++};
  group = chunk_addr(env, chunk) + 16;
  size_t records = env.record_log.size();
  env.dram.fail_read = [&env, group, records](const ReadBurst& burst) {
    return env.record_log.size() > records && burst.addr == group;
  };
  env.host.push_gc(req);
  AfterError apply;
  releases = env.release_log.size();
  if (!wait_read_error(env, &apply)) return;
  env.report.note("apply read of GC tag %u answered SLVERR at cycle %" PRIu64, req.tag, apply.error_cycle);
  watch_after_error(env, &apply, 3000);
  for (const auto& answer : apply.gc_answers)
    if (answer.second != kGcError)
      env.report.fail("apply: GC tag %u answered %u after the fatal read of its entry, expected ERROR or no answer",
                      answer.first, answer.second);
  check_fatal_read(env, apply, releases, "apply");
}

// Power failure after a fatal AXI error: no AXI request once quiesce_done is up

struct QuiesceWatch {
  uint64_t fall = 0;
  uint64_t done = 0;
  int late_requests = 0;
};

void watch_quiesce(Env& env, QuiesceWatch* watch) {
  env.step_hook = [&env, watch] {
    if (!env.top->quiesce_done) return;
    if (watch->done == 0) {
      watch->done = env.cycle;
      if (!env.dram.idle())
        env.report.fail("quiesce_done at cycle %" PRIu64 " with AXI transactions outstanding (OUTSTANDING not 0)",
                        env.cycle);
    }
    struct Channel {
      const char* name;
      bool valid;
      uint32_t id;
    } channels[] = {{"AW", env.top->axi_awvalid != 0, env.top->axi_awid},
                    {"W", env.top->axi_wvalid != 0, 0},
                    {"AR", env.top->axi_arvalid != 0, env.top->axi_arid}};
    for (const Channel& channel : channels)
      if (channel.valid && watch->late_requests++ < 3)
        env.report.fail("%s request (ID %u) at cycle %" PRIu64 ", %" PRIu64 " cycles after quiesce_done rose at %" PRIu64
                        ", expected none",
                        channel.name, channel.id, env.cycle, env.cycle - watch->done, watch->done);
  };
}

int plus_value(const Env& env, const std::string& name, int fallback) {
  std::string prefix = "+" + name + "=";
  for (const std::string& arg : env.plusargs)
    if (arg.compare(0, prefix.size(), prefix) == 0) return atoi(arg.c_str() + prefix.size());
  return fallback;
}

void run_quiesce_rounds(Env& env, bool read_error) {
  const int rounds = plus_value(env, "rounds", 40);
  start(env, 64, true);
  env.flash.latency_min = 100;
  env.flash.latency_max = 600;

  // Crowd eight chunks in the write error rounds, so the block is busy when power fails
  const uint32_t spread = 8;
  int late_rounds = 0;
  uint64_t worst = 0;
  for (int round = 0; round < rounds && env.ok(); round++) {
    if (round > 0) restart(env);
    env.watchdog_enabled = false;

    // Fill the block with commands and arm one error response
    // In the read error rounds every write has its own chunk, and the failed
    // prefetch belongs to a short write with fast programs, so that it could
    // be sequenced before the power failure is taken.
    uint64_t when = env.cycle;
    int writes = read_error ? 60 : 120;
    int victim_index = read_error ? (int)env.rng.uniform(0, 20) : -1;
    Desc victim;
    for (int i = 0; i < writes; i++) {
      uint32_t count = i == victim_index ? env.rng.uniform(1, 4) : env.rng.uniform(1, 32);
      uint32_t chunk = read_error ? env.chunks[i] : env.chunks[env.rng.uniform(0, spread - 1)];
      Desc desc = env.range_desc(!read_error && env.rng.chance(0.2), chunk, env.rng.uniform(0, 32 - count), count);
      if (i == victim_index) {
        victim = desc;
        env.flash.latency_by_htag[desc.tag] = {100, 100};
      }
      env.host.push(desc, when += env.rng.uniform(0, 5));
    }
    if (read_error) {
      uint64_t victim_chunk = chunk_addr(env, victim.lpn >> 5) >> 7;
      env.dram.fail_read = [victim_chunk](const ReadBurst& burst) { return (burst.addr >> 7) == victim_chunk; };
      bool failed_read = false;
      if (!env.run_until(
              [&] {
                for (const ReadBurst& burst : env.dram.done_reads) failed_read |= burst.error;
                return failed_read;
              },
              40000, "the failed prefetch"))
        return;
    } else {
      uint32_t nth = env.rng.uniform(0, 20), seen = 0;
      env.expect_write_error = true;
      env.dram.fail_write = [nth, seen](const WriteBurst& burst) mutable { return burst.id == 0 && seen++ == nth; };
      if (!env.run_until([&] { return env.journal_dead; }, 40000, "the failed journal write")) return;
    }

    // Fail power a random time later and watch the AXI port after quiesce_done
    uint32_t delay = env.rng.uniform(0, 300);
    env.run(delay);
    QuiesceWatch watch;
    watch.fall = env.cycle;
    env.power_good = false;
    env.quiesce_allowed = true;
    env.summary_may_use_reserve = true;
    env.model->on_power_fail(env.cycle);
    watch_quiesce(env, &watch);
    env.run_until([&] { return watch.done != 0; }, kQuiesceBound, "quiesce_done after the fatal error");
    env.run(64);
    env.step_hook = nullptr;
    if (watch.late_requests) late_rounds++;
    if (watch.done) worst = std::max(worst, watch.done - watch.fall);
    env.report.note("round %d: %s error, power_fail_n fell %u cycles later at %" PRIu64 ", quiesce_done after %" PRIu64
                    " cycles, %d late requests",
                    round, read_error ? "table read" : "journal write", delay, watch.fall, watch.done - watch.fall,
                    watch.late_requests);

    // Look in the ring for a COMMIT of the write whose prefetch failed
    for (uint32_t offset = 0; read_error && offset < kRingBeats; offset++) {
      Beat header = env.dram.read_beat(env.jnl_base + 16ull * offset);
      uint64_t seq = header.w[2] | ((uint64_t)header.w[3] << 32);
      if ((header.w[0] & 0x3FF) == (0xA7u | (kRecCommit << 8)) && header.w[1] == victim.lpn &&
          seq >= env.journal_start_seq)
        env.report.fail("round %d: write tag 0x%04x sequenced as seq 0x%" PRIx64 " at ring offset %u after the "
                        "fatal error on its prefetch, expected it never to be sequenced",
                        round, victim.tag, seq, offset);
    }
  }
  env.report.note("%d of %d rounds had an AXI request after quiesce_done, slowest quiesce %" PRIu64 " cycles",
                  late_rounds, rounds, worst);
}

void test_ports_quiesce_write_error(Env& env) { run_quiesce_rounds(env, false); }
void test_ports_quiesce_read_error(Env& env) { run_quiesce_rounds(env, true); }

// Intake with the slot table or the shadow rows full
//
// A write is taken only while a slot and its rows are free, and a read of a
// clear range completes within the bound from its own handshake.

uint32_t rows_of(const Desc& desc) {
  uint32_t offset = desc.lpn & 31;
  return ((offset + desc.count - 1) >> 2) - (offset >> 2) + 1;
}

struct IntakeWatch {
  std::set<uint16_t> clear_reads;
  uint32_t full_events = 0;
  uint64_t slow_reads = 0;
  uint64_t worst_read = 0;
  size_t reads_checked = 0;
};

// Count the slots and rows that the model's writes in flight hold
void held_by_writes(const Env& env, uint64_t before_id, uint32_t* slots, uint32_t* rows) {
  *slots = 0;
  *rows = 0;
  for (const auto& command : env.model->commands()) {
    if (command->id >= before_id) break;
    if (command->desc.read || !command->valid || command->l2p_done_cycle != 0) continue;
    if (command->aborting && command->completed) continue;
    (*slots)++;
    *rows += rows_of(command->desc);
  }
}

void watch_intake(Env& env, IntakeWatch* watch) {
  env.step_hook = [&env, watch] {
    if (env.in_reset() || env.model->commands().empty()) return;
    uint64_t at = env.cycle - 1;
    const Command* last = env.model->commands().back().get();
    if (env.host.desc_fire && last->accept_cycle == at && !last->desc.read && last->valid) {
      uint32_t slots = 0, rows = 0;
      held_by_writes(env, last->id, &slots, &rows);
      if (slots >= kSlots || rows + rows_of(last->desc) > kRows)
        env.report.fail("write tag 0x%04x taken at cycle %" PRIu64 " with %u slots and %u shadow rows held, expected "
                        "desc_ready low until a slot and %u rows are free",
                        last->desc.tag, at, slots, rows, rows_of(last->desc));
      if (slots + 1 == kSlots) watch->full_events++;
    }
    if (env.host.cpl_fire && env.host.cpl.last && watch->clear_reads.count(env.host.cpl.tag)) {
      const Command* read = find_command(env, env.host.cpl.tag);
      uint64_t took = at - read->accept_cycle;
      watch->clear_reads.erase(env.host.cpl.tag);
      watch->reads_checked++;
      watch->worst_read = std::max(watch->worst_read, took);
      if (took > kReadBound && watch->slow_reads++ < 4)
        env.report.fail("read tag 0x%04x of a clear range taken at cycle %" PRIu64 " completed %" PRIu64
                        " cycles after its handshake, expected at most %" PRIu64,
                        read->desc.tag, read->accept_cycle, took, kReadBound);
    }
  };
}

// Fill every slot behind a write whose L2P response is held, then offer more
void intake_full_case(Env& env, IntakeWatch* watch, size_t base, uint32_t count, const char* name) {
  uint32_t first = env.chunks[base];
  uint64_t held_chunk = chunk_addr(env, first) >> 7;
  env.dram.hold_write = [held_chunk](const WriteBurst& burst) { return burst.id == 1 && (burst.addr >> 7) == held_chunk; };
  Desc w0 = env.range_desc(false, first, 0, count);
  env.host.push(w0);
  if (!env.run_until([&] { return env.dram.held_writes() != 0; }, 20000, "the held L2P write")) return;
  env.host.push(env.range_desc(true, first, 0, count));
  for (uint32_t i = 1; i < kSlots; i++) {
    Desc write = env.range_desc(false, env.chunks[base + i], 0, count);
    env.flash.latency_by_htag[write.tag] = {3000, 3000};
    env.host.push(write);
  }
  uint32_t status = 0;
  if (!env.run_until(
          [&] {
            status = env.apb_read(BZA_REG_STATUS);
            return reg::status_slots(status) == kSlots;
          },
          4000, "STATUS.SLOTS_USED to read 64"))
    return;
  uint32_t rows_free = env.apb_read(BZA_REG_ROWS_FREE) & 0x3FF;
  uint32_t expected_rows = kRows - kSlots * rows_of(w0);
  if (rows_free != expected_rows)
    env.report.fail("%s: ROWS_FREE reads %u with 64 writes of %u rows, expected %u", name, rows_free, rows_of(w0),
                    expected_rows);

  // Offer a 65th write and a read of an untouched chunk behind it
  Desc extra = env.range_desc(false, env.chunks[base + kSlots], 0, count);
  Desc clear = env.range_desc(true, env.chunks[base + kSlots + 1], 0, 32);
  watch->clear_reads.insert(clear.tag);
  uint64_t offered = env.cycle;
  env.host.push(extra);
  env.host.push(clear);
  env.report.note("%s: SLOTS_USED 64, ROWS_FREE %u, 65th write and a clear read offered", name, rows_free);
  env.run(5000);
  const Command* taken = find_command(env, extra.tag);
  if (taken)
    env.report.fail("%s: 65th write taken at cycle %" PRIu64 ", %" PRIu64 " cycles after it was offered with every "
                    "slot held, expected it to wait",
                    name, taken->accept_cycle, taken->accept_cycle - offered);

  // Let the held write go and check that the read meets its bound
  env.dram.hold_write = nullptr;
  env.dram.release_writes();
  env.run_until(
      [&] {
        const Command* read = find_command(env, clear.tag);
        return read && read->completed;
      },
      40000, "the clear read");
  if (!env.drain(100000)) return;
  env.final_checks();
  env.report.note("%s: done, worst clear read %" PRIu64 " cycles", name, watch->worst_read);
}

void test_ports_intake_full(Env& env) {
  start(env, 2 * (kSlots + 2), true);
  env.flash.latency_min = 200;
  env.flash.latency_max = 400;
  env.host.cpl_backpressure = 0;
  IntakeWatch watch;
  watch_intake(env, &watch);
  intake_full_case(env, &watch, 0, 4, "slots full");
  if (env.ok()) intake_full_case(env, &watch, kSlots + 2, 32, "slots and shadow rows full");
  env.step_hook = nullptr;
  if (watch.reads_checked != 2) env.report.fail("%zu clear reads completed, expected 2", watch.reads_checked);
}

// Writes streaming into 64 chunks with one read of an untouched chunk at a time

void test_ports_intake_stream(Env& env) {
  const uint32_t write_chunks = 64, read_chunks = 32;
  const uint64_t length = 60000;
  start(env, write_chunks + read_chunks, true);
  env.host.cpl_backpressure = 0;
  IntakeWatch watch;
  watch_intake(env, &watch);
  uint64_t end = env.cycle + length;
  uint16_t open_read = 0;
  size_t reads = 0;
  while (env.ok() && env.cycle < end) {
    if (open_read && watch.clear_reads.count(open_read) == 0) open_read = 0;
    if (env.host.queued() < 3) {
      if (!open_read && env.rng.chance(0.6)) {
        uint32_t count = env.rng.uniform(1, 32);
        Desc read = env.range_desc(true, env.chunks[write_chunks + env.rng.uniform(0, read_chunks - 1)],
                                   env.rng.uniform(0, 32 - count), count);
        watch.clear_reads.insert(read.tag);
        open_read = read.tag;
        env.host.push(read, env.cycle + env.rng.uniform(0, 30));
        reads++;
      } else {
        uint32_t count = env.rng.uniform(1, 32);
        env.host.push(env.range_desc(false, env.chunks[env.rng.uniform(0, write_chunks - 1)],
                                     env.rng.uniform(0, 32 - count), count),
                      env.cycle + env.rng.uniform(0, 6));
      }
    }
    env.run(4);
  }
  env.report.note("stream stopped: %zu reads offered, %zu checked, %" PRIu64 " over the bound, worst %" PRIu64
                  " cycles, intake full %u times",
                  reads, watch.reads_checked, watch.slow_reads, watch.worst_read, watch.full_events);
  if (env.drain(200000)) env.final_checks();
  env.step_hook = nullptr;
  if (watch.full_events < 10 || watch.reads_checked < 100)
    env.report.fail("the stream filled the slot table %u times and checked %zu clear reads, expected at least 10 "
                    "and 100",
                    watch.full_events, watch.reads_checked);
}

TestRegistrar ports_applied_pointer("ports_applied_pointer", test_ports_applied_pointer);
TestRegistrar ports_applied_pointer_cut("ports_applied_pointer_cut", test_ports_applied_pointer_cut);
TestRegistrar ports_prefetch_read_error("ports_prefetch_read_error", test_ports_prefetch_read_error);
TestRegistrar ports_quiesce_write_error("ports_quiesce_write_error", test_ports_quiesce_write_error);
TestRegistrar ports_quiesce_read_error("ports_quiesce_read_error", test_ports_quiesce_read_error);
TestRegistrar ports_intake_full("ports_intake_full", test_ports_intake_full);
TestRegistrar ports_intake_stream("ports_intake_stream", test_ports_intake_stream);

}  // namespace
}  // namespace bza
