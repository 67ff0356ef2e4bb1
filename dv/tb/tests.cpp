// Top-level tests

#include "tests.h"

#include <algorithm>
#include <cinttypes>
#include <map>

#include "regs.h"

namespace bza {

namespace {

const Command* find_command(const Env& env, uint16_t tag) {
  const auto& commands = env.model->commands();
  for (auto it = commands.rbegin(); it != commands.rend(); ++it)
    if ((*it)->desc.tag == tag) return it->get();
  return nullptr;
}

bool wait_completed(Env& env, uint16_t tag, uint64_t timeout, const char* what) {
  return env.run_until(
      [&] {
        const Command* command = find_command(env, tag);
        return command && command->completed;
      },
      timeout, what);
}

void start(Env& env, size_t chunk_count, bool enable_intake = true) {
  env.power_up();
  env.pick_chunks(chunk_count);
  env.init_table();
  env.bring_up(enable_intake);
}

// Remove randomness from every port so that sweeps place events exactly
void fixed_timing(Env& env, int program_latency) {
  env.dram.backpressure = 0;
  env.flash.latency_min = program_latency;
  env.flash.latency_max = program_latency;
  env.flash.req_backpressure = 0;
  env.flash.grant_gap = 0;
  env.host.cpl_backpressure = 0;
  env.host.rel_backpressure = 0;
  env.host.gc_rsp_backpressure = 0;
}

void finish_drained(Env& env, uint64_t timeout) {
  if (env.drain(timeout)) env.final_checks();
}

uint64_t chunk_addr(const Env& env, uint32_t chunk) { return env.l2p_base + 128ull * chunk; }

// Run random traffic with a firmware checkpoint now and then
void run_traffic(Env& env, uint64_t timeout, uint64_t checkpoint_period) {
  uint64_t end = env.cycle + timeout;
  while (env.ok() && !(env.host.queued() == 0 && env.model->drained())) {
    if (env.cycle > end) {
      env.report.fail("traffic did not finish within %" PRIu64 " cycles", timeout);
      return;
    }
    env.run(checkpoint_period);
    if (env.ok()) env.checkpoint();
  }
}

void push_random(Env& env, int count, double reads, double invalid, uint32_t max_gap) {
  uint64_t when = env.cycle;
  for (int i = 0; i < count; i++) {
    when += env.rng.uniform(0, max_gap);
    env.host.push(env.random_desc(reads, invalid), when);
  }
}

}  // namespace

// One write, its completion and a read of it

void test_smoke(Env& env) {
  start(env, 4);
  Desc write = env.range_desc(false, env.chunks[0], 5, 6);
  env.host.push(write);
  if (!wait_completed(env, write.tag, 20000, "the write completion")) return;
  env.report.note("write tag 0x%04x completed", write.tag);

  Desc read = env.range_desc(true, env.chunks[0], 3, 10);
  env.host.push(read);
  if (!wait_completed(env, read.tag, 20000, "the read completion")) return;
  const Command* w = find_command(env, write.tag);
  const Command* r = find_command(env, read.tag);
  for (uint32_t i = 0; i < 6; i++)
    if (r->got[2 + i] != w->ppa[i])
      env.report.fail("read LPN 0x%08x returned 0x%08x, expected the written PPA 0x%08x", write.lpn + i, r->got[2 + i],
                      w->ppa[i]);
  for (uint32_t i : {0u, 1u, 8u, 9u})
    if (r->got[i] != env.model->initial(read.lpn + i))
      env.report.fail("read LPN 0x%08x returned 0x%08x, expected the old PPA 0x%08x", read.lpn + i, r->got[i],
                      env.model->initial(read.lpn + i));
  env.report.note("read tag 0x%04x returned the new mapping", read.tag);
  finish_drained(env, 20000);
}

// Overlapping writes whose programs finish in reverse order

void test_reverse_order(Env& env) {
  start(env, 48);
  struct Group {
    std::vector<uint16_t> tags;
  };
  std::vector<Group> groups;
  uint64_t when = env.cycle;
  for (int i = 0; i < 40; i++) {
    uint32_t chunk = env.chunks[i];
    Group group;
    int writes = 2 + (i & 1);
    static const std::pair<int, int> latency[3] = {{1500, 1900}, {200, 300}, {700, 900}};
    for (int k = 0; k < writes; k++) {
      uint32_t count = k == 0 ? 32 : env.rng.uniform(1, 32);
      uint32_t offset = k == 0 ? 0 : env.rng.uniform(0, 32 - count);
      Desc desc = env.range_desc(false, chunk, offset, count);
      env.flash.latency_by_htag[desc.tag] = latency[k];
      env.host.push(desc, when++);
      group.tags.push_back(desc.tag);
    }
    env.host.push(env.range_desc(true, chunk, 0, 32), when++);
    groups.push_back(group);
    when += env.rng.uniform(10, 120);
  }
  finish_drained(env, 400000);

  int reversed = 0;
  for (const Group& group : groups) {
    const Command* first = find_command(env, group.tags[0]);
    const Command* second = find_command(env, group.tags[1]);
    if (first && second && second->last_prog_cycle < first->last_prog_cycle) reversed++;
  }
  env.report.note("%d of %zu groups finished their programs in reverse order", reversed, groups.size());
  if (reversed == 0) env.report.fail("no group finished its programs in reverse order");
}

// A read against an overlapping write in every state
//
// A read accepted after the write became durable must see the new mapping. One
// accepted earlier may see either mapping, but all of it.

void run_read_states(Env& env, uint64_t spacing, bool need_every_state) {
  const int iterations = 300;
  start(env, iterations);
  fixed_timing(env, 300);
  std::vector<std::pair<uint16_t, uint16_t>> pairs;
  std::vector<uint64_t> offered;
  uint64_t base = env.cycle + 50;
  for (int i = 0; i < iterations; i++) {
    Desc write = env.range_desc(false, env.chunks[i], 4, 8);
    Desc read = env.range_desc(true, env.chunks[i], 2, 12);
    uint64_t when = base + spacing * i;
    env.host.push(write, when);
    env.host.push(read, when + 3ull * i + env.rng.uniform(0, 2));
    pairs.push_back({write.tag, read.tag});
    offered.push_back(when + 3ull * i);
  }
  finish_drained(env, 200000);
  if (!env.ok()) return;

  static const char* names[6] = {"pending", "ready", "sequenced", "durable", "applying", "freed"};
  int hits[6] = {0, 0, 0, 0, 0, 0};
  int early_new = 0;
  uint64_t max_lag = 0, late_new = 0;
  for (size_t k = 0; k < pairs.size(); k++) {
    const Command* w = find_command(env, pairs[k].first);
    const Command* r = find_command(env, pairs[k].second);
    if (!w || !r || !w->committed) continue;
    uint64_t at = r->accept_cycle;
    max_lag = std::max(max_lag, at - offered[k]);
    int state = at < w->last_prog_cycle  ? 0
                : at < w->jnl_aw_cycle   ? 1
                : at < w->durable_cycle  ? 2
                : at < w->l2p_aw_cycle   ? 3
                : at < w->l2p_done_cycle ? 4
                                         : 5;
    hits[state]++;

    // Check the whole range old or new, and new once durable
    bool saw_new = r->got[2] == w->ppa[0];
    if (saw_new && at <= w->durable_cycle) {
      early_new++;
      late_new = std::max(late_new, w->durable_cycle - at);
    }
    bool need_new = at > w->durable_cycle;
    for (uint32_t i = 0; i < 8; i++) {
      uint32_t seen = r->got[2 + i];
      uint32_t expected = saw_new || need_new ? w->ppa[i] : env.model->initial(w->desc.lpn + i);
      if (seen != expected) {
        uint64_t table = chunk_addr(env, w->chunk);
        uint64_t read_ar = 0;
        for (const ReadBurst& burst : env.dram.read_log)
          if (burst.addr >= table && burst.addr < table + 128 && burst.ar_cycle >= r->accept_cycle) {
            read_ar = burst.ar_cycle;
            break;
          }
        env.report.fail("read tag 0x%04x accepted at %" PRIu64 " in state %s saw 0x%08x at LPN 0x%08x, expected the %s "
                        "PPA 0x%08x (write: programs done %" PRIu64 ", record AW %" PRIu64 ", durable %" PRIu64
                        ", L2P AW %" PRIu64 ", L2P B %" PRIu64 "; next table read AR %" PRIu64 ")",
                        r->desc.tag, at, names[state], seen, w->desc.lpn + i, expected == w->ppa[i] ? "new" : "old",
                        expected, w->last_prog_cycle, w->jnl_aw_cycle, w->durable_cycle, w->l2p_aw_cycle,
                        w->l2p_done_cycle, read_ar);
        break;
      }
    }
  }
  env.report.note("%d reads accepted before the write was durable saw the new mapping, the earliest %" PRIu64
                  " cycles before", early_new, late_new);
  env.report.note("reads waited up to %" PRIu64 " cycles at the intake", max_lag);
  for (int state = 0; state < 6; state++) {
    env.report.note("reads accepted while the write was %-9s: %d", names[state], hits[state]);
    if (hits[state] == 0 && need_every_state)
      env.report.fail("no read was accepted while the write was %s", names[state]);
  }
}

void test_read_states(Env& env) { run_read_states(env, 60, true); }

// Pile reads up behind applies, so that some translate after the write became durable
void test_read_states_dense(Env& env) { run_read_states(env, 20, false); }

// A younger overlapping write offered around the cycle the older one is sequenced

void test_intake_at_sequence(Env& env) {
  const int iterations = 48;
  start(env, iterations);
  fixed_timing(env, 300);
  std::vector<uint16_t> older, younger(iterations, 0);
  uint64_t base = env.cycle + 20;
  for (int i = 0; i < iterations; i++) {
    Desc desc = env.range_desc(false, env.chunks[i], 0, 8);
    env.host.push(desc, base + 60ull * i);
    older.push_back(desc.tag);
  }

  // Offer each younger write d cycles after the older one's last program
  int scheduled = 0;
  uint64_t end = env.cycle + 100000;
  while (env.ok() && scheduled < iterations && env.cycle < end) {
    env.step();
    for (int i = 0; i < iterations; i++) {
      if (younger[i]) continue;
      const Command* a = find_command(env, older[i]);
      if (!a || a->last_prog_cycle == 0) continue;
      Desc desc = env.range_desc(false, env.chunks[i], 4, 8);
      env.host.push(desc, a->last_prog_cycle + i);
      younger[i] = desc.tag;
      scheduled++;
    }
  }
  finish_drained(env, 100000);
  if (!env.ok()) return;

  int hits = 0;
  int64_t low = INT64_MAX, high = INT64_MIN;
  for (int i = 0; i < iterations; i++) {
    const Command* a = find_command(env, older[i]);
    const Command* b = find_command(env, younger[i]);
    if (!a || !b) continue;
    int64_t delta = (int64_t)b->accept_cycle - (int64_t)a->jnl_aw_cycle;
    low = std::min(low, delta);
    high = std::max(high, delta);
    if (b->accept_cycle >= a->last_prog_cycle && b->accept_cycle <= a->jnl_aw_cycle) hits++;
  }
  env.report.note("younger intake from %" PRId64 " to %" PRId64 " cycles around the older record's AW, %d inside "
                  "the sequencing window",
                  low, high, hits);
  if (hits == 0 || low >= 0 || high <= 0)
    env.report.fail("the sweep did not cover the sequencing of the older write (%d hits)", hits);
}

// A prefetch finishing while an overlapping apply waits

void test_prefetch_vs_apply(Env& env) {
  const int iterations = 100;
  start(env, iterations);
  fixed_timing(env, 300);
  std::vector<uint16_t> first, second(iterations, 0);
  uint64_t base = env.cycle + 20;
  for (int i = 0; i < iterations; i++) {
    Desc desc = env.range_desc(false, env.chunks[i], 0, 16);
    env.host.push(desc, base + 60ull * i);
    first.push_back(desc.tag);
  }
  int scheduled = 0;
  uint64_t end = env.cycle + 100000;
  while (env.ok() && scheduled < iterations && env.cycle < end) {
    env.step();
    for (int i = 0; i < iterations; i++) {
      if (second[i]) continue;
      const Command* a = find_command(env, first[i]);
      if (!a || a->last_prog_cycle == 0) continue;
      Desc desc = env.range_desc(false, env.chunks[i], 8, 16);
      env.host.push(desc, a->last_prog_cycle + 2ull * i);
      second[i] = desc.tag;
      scheduled++;
    }
  }
  finish_drained(env, 100000);
  if (!env.ok()) return;

  int hits = 0;
  for (int i = 0; i < iterations; i++) {
    const Command* a = find_command(env, first[i]);
    const Command* b = find_command(env, second[i]);
    if (!a || !b) continue;
    uint64_t table = chunk_addr(env, env.chunks[i]);
    uint64_t prefetch_end = 0;
    for (const ReadBurst& burst : env.dram.read_log)
      if (burst.addr >= table && burst.addr < table + 128 && burst.ar_cycle >= b->accept_cycle) {
        prefetch_end = burst.last_cycle;
        break;
      }
    if (prefetch_end && a->durable_cycle <= prefetch_end && a->l2p_aw_cycle > prefetch_end) hits++;
  }
  env.report.note("%d of %d prefetches finished while the overlapping apply waited", hits, iterations);
  if (hits == 0) env.report.fail("no prefetch finished while the overlapping apply waited");
}

// Ring full at the summary reserve, then freed by moving the head

void test_ring_full(Env& env) {
  env.head_off = kRingBeats - 100;
  start(env, 40, false);
  uint32_t fake_head = (env.head_off + 560) % kRingBeats;
  env.apb_write(reg::kHeadOff, fake_head);
  env.fw_head_off = fake_head;
  env.apb_write(reg::kCtrl, reg::kCtrlIntakeEn);

  uint64_t when = env.cycle;
  for (int i = 0; i < 40; i++) env.host.push(env.range_desc(false, env.chunks[i], env.rng.uniform(0, 31), 1), when += 20);

  // Let the ring fill, then hold
  env.watchdog_enabled = false;
  const uint32_t room = 14;
  env.run_until([&] { return env.model->records() >= room; }, 40000, "the ring to fill");
  env.run(6000);
  if (!env.ok()) return;
  if (env.model->records() != room)
    env.report.fail("%u records became durable with %u beats used at the start, expected %u", env.model->records(),
                    kRingBeats - 560, room);
  uint32_t irq = env.apb_read(reg::kIrqStatus);
  uint32_t stalls = env.apb_read(reg::kCntRingStalls);
  if (!(irq & reg::kIrqRingStall) || stalls == 0)
    env.report.fail("IRQ_STATUS 0x%08x CNT_RING_STALLS %u while records wait for ring space", irq, stalls);
  env.report.note("%u records durable, ring stalled, moving the head", env.model->records());

  env.checkpoint();
  env.watchdog_enabled = true;
  finish_drained(env, 200000);
}

// AXI read and write error responses

void test_axi_errors(Env& env) {
  start(env, 8);
  Desc write = env.range_desc(false, env.chunks[0], 0, 16);
  env.host.push(write);
  if (!env.drain(40000)) return;

  // Fail the read of a host read
  uint64_t table = chunk_addr(env, env.chunks[0]);
  env.dram.fail_read = [table](const ReadBurst& burst) { return burst.addr >= table && burst.addr < table + 128; };
  env.model->on_read_error_injected();
  Desc read = env.range_desc(true, env.chunks[0], 2, 12);
  env.host.push(read);
  if (!wait_completed(env, read.tag, 20000, "the failed read")) return;
  if (!find_command(env, read.tag)->read_error)
    env.report.fail("read tag 0x%04x with an AXI read error completed without READ_ERROR", read.tag);
  bool logged = false;
  for (const ErrlogEntry& entry : env.read_errlog())
    logged |= entry.code == reg::kErrAxiRead && entry.tag == read.tag;
  if (!logged) env.report.fail("no AXI_READ_ERROR entry with tag 0x%04x in the error log", read.tag);
  env.report.note("read error gave READ_ERROR");

  // Check that the block still works
  env.host.push(env.range_desc(false, env.chunks[1], 3, 9));
  env.host.push(env.range_desc(true, env.chunks[1], 0, 32));
  if (!env.drain(40000)) return;

  // Fail the first of two journal records in flight
  Desc a = env.range_desc(false, env.chunks[2], 0, 4);
  Desc b = env.range_desc(false, env.chunks[3], 0, 4);
  env.flash.latency_by_htag[a.tag] = {300, 300};
  env.flash.latency_by_htag[b.tag] = {300, 300};
  env.expect_write_error = true;
  uint64_t armed = env.cycle;
  env.dram.fail_write = [](const WriteBurst& burst) { return burst.id == 0; };
  env.host.push(a);
  env.host.push(b);
  env.watchdog_enabled = false;
  if (!env.run_until([&] { return env.journal_dead; }, 20000, "the journal write error")) return;
  env.run(3000);
  if (!env.ok()) return;

  const WriteBurst* failed = nullptr;
  const WriteBurst* later = nullptr;
  for (const WriteBurst& burst : env.dram.write_log) {
    if (burst.id != 0 || burst.aw_cycle < armed) continue;
    if (!failed)
      failed = &burst;
    else if (!later)
      later = &burst;
  }
  if (!failed || !later || later->aw_cycle > failed->b_cycle)
    env.report.fail("the test did not place two journal records in flight before the error response");
  if (!env.model->by_tag(a.tag) || !env.model->by_tag(b.tag))
    env.report.fail("a write completed although its record or an earlier one failed");

  uint32_t status = env.apb_read(reg::kStatus);
  uint32_t irq = env.apb_read(reg::kIrqStatus);
  if (!(status & reg::kStatusFatal) || (status & reg::kStatusIntakeOpen) || !(irq & reg::kIrqFatal))
    env.report.fail("after a journal write error STATUS 0x%08x IRQ_STATUS 0x%08x, expected FATAL set and intake closed",
                    status, irq);
  bool write_logged = false;
  for (const ErrlogEntry& entry : env.read_errlog())
    write_logged |= entry.code == reg::kErrAxiWrite && entry.detail == 0;
  if (!write_logged) env.report.fail("no AXI_WRITE_ERROR entry for ID 0 in the error log");

  // Check that the intake stays closed
  Desc late = env.range_desc(false, env.chunks[4], 0, 1);
  env.host.push(late);
  env.run(500);
  if (find_command(env, late.tag)) env.report.fail("descriptor accepted after a fatal write error");
  env.report.note("journal write error is fatal, the later record never completed");
}

// Reset in mid-traffic, then an access on every port in the first cycle

void test_reset_traffic(Env& env) {
  start(env, 16);
  push_random(env, 300, 0.3, 0.05, 30);
  uint32_t target = env.rng.uniform(60, 180);
  env.run_until([&] { return env.model->commands().size() >= target; }, 200000, "traffic before the reset");
  env.run(env.rng.uniform(0, 300));
  if (!env.ok()) return;
  env.report.note("reset with %zu commands in flight", env.model->inflight());

  env.assert_reset();
  env.run(env.rng.uniform(2, 20));

  // Start over with a fresh table and journal
  env.dram.clear_all();
  env.head_off = env.rng.uniform(0, kRingBeats - 1);
  env.reset_models();
  env.init_table();
  env.release_reset();

  Desc early = env.range_desc(false, env.chunks[0], 0, 1);
  env.host.push(early);
  env.flash.stray.push_back(ProgRequest{0x12345678u, 0, 0, 0, 5});
  GcReq bad{0x42, env.chunks[0] << 5, 0x0BADBADBu, 0x0BADBADBu};
  env.host.push_gc(bad);
  env.apb.start(false, reg::kId, 0, 0);
  env.step();
  if (env.host.desc_fire) env.report.fail("descriptor accepted in the first cycle after reset, before INIT");
  env.run_until([&] { return env.apb.done; }, 10, "the first APB read after reset");
  if (env.apb.rdata != reg::kIdValue || env.apb.slverr)
    env.report.fail("first APB read after reset returned 0x%08x slverr %d", env.apb.rdata, env.apb.slverr);
  uint64_t until = env.cycle + 200;
  env.run_until([&] { return env.flash.stray.empty() || env.cycle >= until; }, 300, "the stray completion");
  if (!env.flash.stray.empty()) env.report.fail("stray program completion not taken within 200 cycles");
  env.run_until([&] { return env.cycle >= until; }, 300, "200 cycles after reset");
  if (env.host.gc_queued() != 1) env.report.fail("GC request taken after reset before INIT");
  if (!env.model->commands().empty()) env.report.fail("descriptor accepted after reset before INIT");

  bool unknown = false, gc_error = false;
  for (const ErrlogEntry& entry : env.read_errlog()) {
    env.report.note("error log: code %u slot 0x%02x tag 0x%04x detail 0x%08x", entry.code, entry.slot, entry.tag,
                    entry.detail);
    unknown |= entry.code == reg::kErrUnknownProgTag && entry.detail == 5;
    gc_error |= entry.code == reg::kErrGc && entry.detail == bad.tag;
  }
  if (!unknown) env.report.fail("no UNKNOWN_PROG_TAG entry for program tag 5 after reset");
  if (gc_error) env.report.fail("GC_ERROR entry for GC tag 0x%02x before INIT", bad.tag);

  // Answer the waiting GC request once INIT has started the journal
  env.bring_up();
  env.run_until([&] { return env.host.gc_queued() == 0 && !env.model->gc_tag_in_flight(bad.tag); }, 200,
                "the GC error response after INIT");
  gc_error = false;
  for (const ErrlogEntry& entry : env.read_errlog()) gc_error |= entry.code == reg::kErrGc && entry.detail == bad.tag;
  if (!gc_error) env.report.fail("no GC_ERROR entry for GC tag 0x%02x after INIT", bad.tag);
  push_random(env, 200, 0.3, 0.05, 30);
  finish_drained(env, 400000);
}

// Random traffic with backpressure on every output

void run_random(Env& env, bool with_gc) {
  static const size_t chunk_counts[4] = {1, 4, 32, 256};
  size_t chunk_count = chunk_counts[env.report.seed % 4];
  start(env, chunk_count);
  env.report.note("%zu chunks, GC %s", chunk_count, with_gc ? "on" : "off");
  env.flash.req_backpressure = 0.25;
  const int commands = 500;
  push_random(env, commands, 0.3, 0.05, env.rng.uniform(5, 40));
  if (with_gc) {
    uint64_t end = env.cycle + 30000;
    while (env.ok() && env.cycle < end) {
      env.run(env.rng.uniform(20, 120));
      GcReq req;
      if (env.random_gc(&req, 0.1)) env.host.push_gc(req);
    }
  }
  run_traffic(env, 1500000, 5000);
  if (!env.ok()) return;
  finish_drained(env, 50000);
  if (!env.ok()) return;

  uint32_t invalid = (uint32_t)env.model->counter_invalid;
  uint32_t status = env.apb_read(reg::kErrlogStatus);
  uint32_t expected = std::min<uint32_t>(invalid, 16);
  if (!with_gc && ((status & 0x1F) != expected || ((status >> 8) & 1) != (invalid > 16)))
    env.report.fail("ERRLOG_STATUS 0x%08x after %u invalid descriptors", status, invalid);
  env.report.note("%zu commands, %u records, %" PRIu64 " GC landed, %" PRIu64 " GC dropped",
                  env.model->commands().size(), env.model->records(), env.model->counter_gc_landed,
                  env.model->counter_gc_dropped);
}

void test_random_mix(Env& env) { run_random(env, false); }

void test_random_gc(Env& env) { run_random(env, true); }

// Sustained rate on non-overlapping ranges

void run_rate(Env& env, const char* name, uint32_t count, uint32_t interval, int commands) {
  env.power_up();
  env.pick_chunks(commands);
  env.init_table();
  env.bring_up();
  std::vector<uint16_t> tags;
  std::vector<uint64_t> offered;
  uint64_t base = env.cycle + 10;
  for (int i = 0; i < commands; i++) {
    uint32_t offset = env.rng.uniform(0, 32 - count);
    Desc desc = env.range_desc(false, env.chunks[i], offset, count);
    env.host.push(desc, base + (uint64_t)interval * i);
    tags.push_back(desc.tag);
    offered.push_back(base + (uint64_t)interval * i);
  }
  uint32_t max_slots = 0, max_backlog = 0;
  uint64_t end = env.cycle + (uint64_t)interval * commands + 200000;
  while (env.ok() && !(env.host.queued() == 0 && env.model->drained()) && env.cycle < end) {
    env.run(1000);
    uint32_t status = env.apb_read(reg::kStatus);
    max_slots = std::max(max_slots, reg::status_slots(status));
    max_backlog = std::max(max_backlog, reg::status_backlog(status));
  }
  finish_drained(env, 50000);
  if (!env.ok()) return;

  uint64_t max_lag = 0, first_cpl = UINT64_MAX, last_cpl = 0;
  const Command* first = find_command(env, tags.front());
  const Command* last = find_command(env, tags.back());
  for (int i = 0; i < commands; i++) {
    const Command* command = find_command(env, tags[i]);
    max_lag = std::max(max_lag, command->accept_cycle - offered[i]);
    first_cpl = std::min(first_cpl, command->cpl_cycle);
    last_cpl = std::max(last_cpl, command->cpl_cycle);
  }
  double accept_interval = (double)(last->accept_cycle - first->accept_cycle) / (commands - 1);
  double cpl_interval = (double)(last_cpl - first_cpl) / (commands - 1);
  bool pass = max_lag < interval;
  printf("TARGET %s: one %u-entry command every %u cycles required; measured %.2f cycles per command at intake, "
         "%.2f between completions, max intake lag %" PRIu64 " cycles, max slots %u, max backlog %u: %s\n",
         name, count, interval, accept_interval, cpl_interval, max_lag, max_slots, max_backlog,
         pass ? "met" : "MISSED");
  if (!pass)
    env.report.fail("%s rate target missed: intake fell %" PRIu64 " cycles behind a %u-cycle schedule", name, max_lag,
                    interval);
}

void test_target_single(Env& env) { run_rate(env, "single-entry rate", 1, 64, 1500); }

void test_target_32(Env& env) { run_rate(env, "32-entry rate", 32, 160, 600); }

// Last program completion to completion posted, uncontended

void test_target_latency(Env& env) {
  start(env, 40);
  uint64_t worst = 0;
  uint64_t worst_size = 0;
  for (int i = 0; i < 40 && env.ok(); i++) {
    uint32_t count = (i & 1) ? 32 : 1;
    Desc desc = env.range_desc(false, env.chunks[i], count == 32 ? 0 : env.rng.uniform(0, 31), count);
    env.host.push(desc);
    if (!env.drain(40000)) return;
    const Command* command = find_command(env, desc.tag);
    uint64_t latency = command->cpl_presented - command->last_prog_cycle;
    if (latency > worst) {
      worst = latency;
      worst_size = count;
    }
  }
  if (!env.ok()) return;
  env.final_checks();
  bool pass = worst <= 300;
  printf("TARGET completion latency: at most 300 cycles from the last program completion to the completion "
         "required; measured worst %" PRIu64 " cycles (%" PRIu64 "-entry command): %s\n",
         worst, worst_size, pass ? "met" : "MISSED");
  if (!pass) env.report.fail("completion latency target missed: %" PRIu64 " cycles", worst);
}

// Stream of writes to one range, reported on its own

void test_target_same_range(Env& env) {
  start(env, 1);
  const int commands = 150;
  std::vector<uint16_t> tags;
  for (int i = 0; i < commands; i++) {
    Desc desc = env.range_desc(false, env.chunks[0], 0, 32);
    env.host.push(desc);
    tags.push_back(desc.tag);
  }
  finish_drained(env, 600000);
  if (!env.ok()) return;
  std::vector<uint64_t> done;
  for (uint16_t tag : tags) done.push_back(find_command(env, tag)->l2p_done_cycle);
  std::sort(done.begin(), done.end());
  uint64_t skip = commands / 5;
  double rate = (double)(done[commands - 1] - done[skip]) / (commands - 1 - skip);
  printf("TARGET same-range stream (reported only): %.1f cycles per 32-entry command between L2P write responses\n",
         rate);
}

// Program failures: reissue, a failure on the last entry, and an abort

void test_program_fail(Env& env) {
  start(env, 24);
  std::map<std::pair<uint16_t, uint32_t>, int> attempts;
  uint16_t last_fails = 0, always_fails = 0;
  env.flash.fail_if = [&](const ProgRequest& request) {
    int attempt = attempts[{request.htag, request.lpn}]++;
    if (request.htag == always_fails && (request.lpn & 31) == 3) return true;
    if (request.htag == last_fails && (request.lpn & 31) == 7) return attempt == 0;
    return env.rng.chance(0.03);
  };

  // Fail the last entry after all others have passed
  Desc last = env.range_desc(false, env.chunks[0], 0, 8);
  last_fails = last.tag;
  env.flash.latency_by_htag[last.tag] = {200, 600};
  env.host.push(last);
  if (!env.drain(40000)) return;
  const Command* command = find_command(env, last.tag);
  if (command->fails != 1) env.report.fail("tag 0x%04x saw %u failures, expected 1", last.tag, command->fails);

  // Abort a command whose entry keeps failing
  Desc doomed = env.range_desc(false, env.chunks[1], 0, 12);
  always_fails = doomed.tag;
  env.host.push(doomed);
  if (!env.drain(60000)) return;
  if (!find_command(env, doomed.tag)->aborting)
    env.report.fail("tag 0x%04x completed without being aborted", doomed.tag);
  env.report.note("last-entry failure reissued, repeated failure aborted");

  // Mix random failures into random traffic
  push_random(env, 300, 0.3, 0.02, 30);
  run_traffic(env, 1000000, 5000);
  finish_drained(env, 50000);
  env.report.note("%" PRIu64 " program failures, %" PRIu64 " aborts, %" PRIu64 " PPAs retired, %" PRIu64
                  " rolled back",
                  env.model->counter_prog_fails, env.model->counter_aborts, env.model->counter_retired,
                  env.model->counter_rolled_back);
}

// Tests registered from other files
static std::map<std::string, TestFunction>& registered_tests() {
  static std::map<std::string, TestFunction> tests;
  return tests;
}

TestRegistrar::TestRegistrar(const char* name, TestFunction function) {
  registered_tests()[name] = function;
}

const std::map<std::string, TestFunction>& test_table() {
  static std::map<std::string, TestFunction> table = {
      {"smoke", test_smoke},
      {"reverse_order", test_reverse_order},
      {"read_states", test_read_states},
      {"read_states_dense", test_read_states_dense},
      {"intake_at_sequence", test_intake_at_sequence},
      {"prefetch_vs_apply", test_prefetch_vs_apply},
      {"ring_full", test_ring_full},
      {"axi_errors", test_axi_errors},
      {"program_fail", test_program_fail},
      {"reset_traffic", test_reset_traffic},
      {"random_mix", test_random_mix},
      {"random_gc", test_random_gc},
      {"target_single", test_target_single},
      {"target_32", test_target_32},
      {"target_latency", test_target_latency},
      {"target_same_range", test_target_same_range},
  };
  for (const auto& entry : registered_tests()) table.insert(entry);
  return table;
}

}  // namespace bza
