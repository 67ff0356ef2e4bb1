// Reset and design review tests

#include <algorithm>
#include <cinttypes>
#include <functional>
#include <map>
#include <set>
#include <unordered_map>
#include <vector>

#include "regs.h"
#include "tests.h"
#include "tests_more.h"

namespace bza {
namespace {

using namespace more;

void push_random(Env& env, int count, double reads, double invalid, uint32_t max_gap) {
  uint64_t when = env.cycle;
  for (int i = 0; i < count; i++) env.host.push(env.random_desc(reads, invalid), when += env.rng.uniform(0, max_gap));
}

// Restart the models after a reset with a fresh table and ring position
void restart_models(Env& env) {
  env.dram.clear_all();
  env.head_off = env.rng.uniform(0, kRingBeats - 1);
  env.reset_models();
  env.init_table();
}

// rst_n alone in each phase of the traffic, then an access on every port in
// the first cycle after reset

void test_reset_mid_traffic(Env& env) {
  static const char* phases[] = {"intake", "programming", "journal write", "L2P apply"};
  more::start(env, 16, true);
  for (int round = 0; round < 8 && env.ok(); round++) {
    int phase = round % 4;
    push_random(env, 200, 0.3, 0.05, 30);
    for (int i = 0; i < 6; i++) {
      GcReq req;
      if (env.random_gc(&req, 0.1)) env.host.push_gc(req);
    }

    // Wait for the phase after some traffic has built up
    uint64_t earliest = env.cycle + env.rng.uniform(300, 3000);
    Vbza_awc_top* top = env.top.get();
    bool found = env.run_until(
        [&] {
          if (env.cycle < earliest) return false;
          switch (phase) {
            case 0: return env.host.desc_fire;
            case 1: return env.flash.req_fire && env.flash.outstanding() > 8;
            case 2: return top->axi_awvalid && top->axi_awid == 0;
            default: return top->axi_awvalid && top->axi_awid == 1;
          }
        },
        100000, phases[phase]);
    if (!found) return;
    env.run(phase == 3 ? env.rng.uniform(0, 100) : env.rng.uniform(0, 3));
    env.report.note("reset during %s with %zu commands in flight, %zu programs and AXI %s", phases[phase],
                    env.model->inflight(), env.flash.outstanding(), env.dram.idle() ? "idle" : "busy");

    env.assert_reset();
    env.run(env.rng.uniform(1, 12));
    restart_models(env);
    env.release_reset();

    // Offer a transfer on every input port in the first cycle
    Desc early = env.range_desc(false, env.chunks[0], 0, 1);
    env.host.push(early);
    uint16_t stray_tag = (uint16_t)env.rng.uniform(0, 0x7FE);
    env.flash.stray.push_back(ProgRequest{0x0D000000u + stray_tag, 0, 0, 0, stray_tag});
    GcReq bad{(uint8_t)env.rng.uniform(0, 255), env.chunks[0] << 5, 0x0BADBADBu, 0x0BADBADBu};
    env.host.push_gc(bad);
    env.apb.start(true, BZA_REG_IRQ_ENABLE, BZA_IRQ_ERRLOG_MASK, 0xF);
    env.step();
    if (env.host.desc_fire) env.report.fail("descriptor accepted in the first cycle after reset");
    env.run_until([&] { return env.apb.done; }, 10, "the first APB write after reset");
    if (env.apb.slverr) env.report.fail("first APB write after reset answered PSLVERR");
    env.run_until([&] { return env.flash.stray.empty(); }, 200, "the stray completion");
    env.run(200);
    if (env.host.gc_queued() != 1) env.report.fail("GC request taken after reset before INIT");

    // Check that nothing from the reset cycles reached a register, the log or a port
    uint32_t ctrl = env.apb_read(BZA_REG_CTRL);
    uint32_t status = env.apb_read(BZA_REG_STATUS);
    uint32_t rows = env.apb_read(BZA_REG_ROWS_FREE);
    uint32_t outstanding = env.apb_read(BZA_REG_OUTSTANDING);
    if (ctrl != 0 || status != 0 || rows != 512 || outstanding != 0)
      env.report.fail("after reset CTRL 0x%08x STATUS 0x%08x ROWS_FREE %u OUTSTANDING 0x%08x", ctrl, status, rows,
                      outstanding);
    for (uint16_t addr = BZA_REG_CNT_WRITES; addr <= BZA_REG_CNT_REPLAYED; addr += 4) {
      uint32_t value = env.apb_read(addr);
      if (value != 0) env.report.fail("counter 0x%03x reads %u after reset", addr, value);
    }
    if (!env.model->commands().empty()) env.report.fail("descriptor accepted after reset before INIT");
    if (!env.top->irq) env.report.fail("irq low with the ERRLOG bit enabled in the first cycle and set after it");
    std::vector<ErrlogEntry> log = env.read_errlog();
    bool unknown = false, gc_error = false;
    for (const ErrlogEntry& entry : log) {
      if (entry.code == BZA_ERR_UNKNOWN_PROG_TAG && entry.detail == stray_tag)
        unknown = true;
      else
        env.report.fail("unexpected error log entry after reset: code %u tag 0x%04x detail 0x%08x", entry.code,
                        entry.tag, entry.detail);
    }
    if (!unknown) env.report.fail("first-cycle stray completion not logged");
    env.apb_write(BZA_REG_IRQ_STATUS, BZA_IRQ_ALL_MASK);
    env.apb_write(BZA_REG_IRQ_ENABLE, 0);

    // Start again, which lets the waiting GC request in, and check the restart with traffic
    env.bring_up();
    env.run_until([&] { return env.host.gc_queued() == 0 && !env.model->gc_tag_in_flight(bad.tag); }, 200,
                  "the GC error response after INIT");
    for (const ErrlogEntry& entry : env.read_errlog())
      gc_error |= entry.code == BZA_ERR_GC_ERROR && entry.detail == bad.tag;
    if (!gc_error) env.report.fail("malformed GC request offered before INIT not logged after it");
    push_random(env, 60, 0.3, 0.0, 30);
    if (!env.drain(200000)) return;
    env.final_checks();
  }
}

// Two journal records in flight, the first answered SLVERR and the second
// OKAY (review case R-4), then three with the error on the middle one

void test_journal_write_error(Env& env) {
  for (int variant = 0; variant < 2 && env.ok(); variant++) {
    // Keep the three 3-beat records inside one 4 KiB page of the ring
    env.head_off = 256 * env.rng.uniform(0, 63) + env.rng.uniform(0, 200);
    if (variant == 0) {
      more::start(env, 8, true);
    } else {
      env.assert_reset();
      env.run(4);
      env.expect_write_error = false;
      env.dram.clear_all();
      env.reset_models();
      env.init_table();
      env.release_reset();
      env.bring_up();
    }
    fixed_timing(env, 300);
    env.watchdog_enabled = true;
    uint64_t records_before = env.model->records();

    std::vector<Desc> writes;
    for (int i = 0; i < 3; i++) writes.push_back(env.range_desc(false, env.chunks[i], 4 * i, 1));
    uint64_t armed = env.cycle;
    int bursts = 0;
    int fail_at = variant == 0 ? 0 : 1;
    env.expect_write_error = true;
    env.dram.fail_write = [&bursts, fail_at](const WriteBurst& burst) { return burst.id == 0 && bursts++ == fail_at; };
    for (const Desc& write : writes) env.host.push(write);
    std::vector<std::pair<uint64_t, uint64_t>> releases;
    env.watchdog_enabled = false;
    if (!env.run_until([&] { return env.journal_dead; }, 20000, "the journal write error")) return;
    uint64_t until = env.cycle + 3000;
    while (env.ok() && env.cycle < until) {
      env.step();
      if (env.host.rel_fire) releases.push_back({env.host.rel_seq, env.cycle});
    }
    if (!env.ok()) return;

    // Find the failed burst and the ones behind it
    const WriteBurst* failed = nullptr;
    int later_in_flight = 0;
    for (const WriteBurst& burst : env.dram.write_log)
      if (burst.id == 0 && burst.aw_cycle >= armed && burst.error) failed = &burst;
    if (!failed) {
      env.report.fail("no journal burst was answered with SLVERR");
      return;
    }
    for (const WriteBurst& burst : env.dram.write_log)
      if (burst.id == 0 && burst.aw_cycle >= armed && !burst.error && burst.aw_cycle > failed->aw_cycle &&
          burst.aw_cycle < failed->b_cycle)
        later_in_flight++;
    if (later_in_flight == 0) env.report.fail("no later record was in flight when the error response returned");

    // Check that the records before the failed one complete and no later one does
    int completed = 0;
    for (int i = 0; i < 3; i++) {
      const Command* command = find_command(env, writes[i].tag);
      if (command && command->completed) completed++;
    }
    if (completed != fail_at)
      env.report.fail("%d of 3 writes completed with the error on record %d", completed, fail_at + 1);
    if (env.model->records() - records_before != (uint64_t)fail_at)
      env.report.fail("%" PRIu64 " records became durable, expected %d", env.model->records() - records_before,
                      fail_at);
    for (const WriteBurst& burst : env.dram.write_log)
      if (burst.id == 1 && burst.aw_cycle >= armed) {
        uint32_t chunk = (uint32_t)((burst.addr - env.l2p_base) >> 7);
        for (int i = fail_at; i < 3; i++)
          if (chunk == env.chunks[i]) env.report.fail("write %d was applied to the L2P table after the error", i);
      }
    uint64_t last_good = env.model->next_seq() - 1;
    for (const auto& release : releases)
      if (release.first > last_good)
        env.report.fail("release of seq 0x%" PRIx64 " after the journal write error", release.first);
    uint64_t durable = env.apb_read64(BZA_REG_DURABLE_SEQ_LO);
    uint32_t durable_off = env.apb_read(BZA_REG_DURABLE_OFF);
    if (durable != last_good || durable_off != env.model->tail_offset())
      env.report.fail("DURABLE_SEQ 0x%" PRIx64 " DURABLE_OFF %u, expected 0x%" PRIx64 " and the failed record's %u",
                      durable, durable_off, last_good, env.model->tail_offset());
    expect_register(env, "CNT_COMMITS", BZA_REG_CNT_COMMITS, (uint32_t)env.model->counter_commits);
    uint32_t status = env.apb_read(BZA_REG_STATUS);
    if (!(status & BZA_STATUS_FATAL_MASK) || (status & BZA_STATUS_INTAKE_OPEN_MASK))
      env.report.fail("STATUS 0x%08x after a journal write error", status);
    bool logged = false;
    for (const ErrlogEntry& entry : env.read_errlog())
      logged |= entry.code == BZA_ERR_AXI_WRITE_ERROR && entry.detail == 0;
    if (!logged) env.report.fail("no AXI_WRITE_ERROR entry with AXI ID 0 after the journal write error");
    env.report.note("error on record %d of 3: %d completed, %d later bursts in flight", fail_at + 1, completed,
                    later_in_flight);
  }
}

// APPLY_PAUSE holds applies at a record boundary, and the table then equals
// the records before the applied pointer (review case DR-10)

void test_checkpoint_pointer(Env& env) {
  more::start(env, 24, true);
  push_random(env, 900, 0.1, 0.0, 25);
  Table base_table = initial_table(env);
  for (int round = 0; round < 4 && env.ok(); round++) {
    env.run(env.rng.uniform(1500, 5000));
    env.apb_write(BZA_REG_CTRL, BZA_CTRL_INTAKE_EN_MASK | BZA_CTRL_APPLY_PAUSE_MASK);
    uint64_t asked = env.cycle;
    uint32_t status = 0;
    env.run_until(
        [&] {
          status = env.apb_read(BZA_REG_STATUS);
          return (status & BZA_STATUS_APPLY_PAUSED_MASK) != 0;
        },
        5000, "STATUS.APPLY_PAUSED");
    uint64_t paused = env.cycle;
    uint32_t applied_off = env.apb_read(BZA_REG_APPLIED_OFF);
    uint64_t applied_seq = env.apb_read64(BZA_REG_APPLIED_SEQ_LO);

    // Offer a read of a durable range that is waiting to be applied
    uint16_t read_tag = 0;
    for (const auto& command : env.model->commands())
      if (command->committed && command->l2p_done_cycle == 0 && command->seq >= applied_seq) {
        Desc read = env.range_desc(true, command->chunk, command->desc.lpn & 31, command->desc.count);
        env.host.push(read);
        read_tag = read.tag;
        break;
      }

    // Let traffic run while paused
    env.watchdog_enabled = false;
    uint64_t hold = env.rng.uniform(1000, 4000);
    uint32_t max_backlog = 0;
    uint64_t end = env.cycle + hold;
    while (env.ok() && env.cycle < end) {
      env.run(200);
      uint32_t now = env.apb_read(BZA_REG_STATUS);
      max_backlog = std::max(max_backlog, reg::status_backlog(now));
      uint64_t next = env.apb_read64(BZA_REG_NEXT_SEQ_LO);
      if (next - applied_seq > 16)
        env.report.fail("%" PRIu64 " records sequenced past the applied pointer while paused", next - applied_seq);
    }
    uint32_t off_after = env.apb_read(BZA_REG_APPLIED_OFF);
    uint64_t seq_after = env.apb_read64(BZA_REG_APPLIED_SEQ_LO);
    if (off_after != applied_off || seq_after != applied_seq)
      env.report.fail("applied pointer moved while paused: %u/0x%" PRIx64 " to %u/0x%" PRIx64, applied_off,
                      applied_seq, off_after, seq_after);
    if (read_tag) {
      const Command* read = find_command(env, read_tag);
      if (read && read->completed)
        env.report.fail("read tag 0x%04x of a durable range completed while paused", read_tag);
    }

    // Copy the table and compare it with the records before the applied pointer
    Table table = base_table;
    fold_records(read_records(env), applied_seq, &table, nullptr);
    int mismatches = 0;
    for (const auto& entry : table) {
      uint32_t copy = env.dram.read_word(env.l2p_base + 4ull * entry.first);
      if (copy != entry.second && mismatches++ < 4)
        env.report.fail("table copy LPN 0x%08x holds 0x%08x, the records before seq 0x%" PRIx64 " give 0x%08x",
                        entry.first, copy, applied_seq, entry.second);
    }

    // Check that no L2P write was outstanding at the pause or started during it
    uint64_t resume = env.cycle;
    env.checkpoint();
    env.apb_write(BZA_REG_CTRL, BZA_CTRL_INTAKE_EN_MASK);
    env.watchdog_enabled = true;
    env.run(600);
    for (const WriteBurst& burst : env.dram.write_log)
      if (burst.id == 1 && burst.b_cycle >= paused && burst.aw_cycle < resume)
        env.report.fail("L2P write AW %" PRIu64 " B %" PRIu64 " overlaps the pause from %" PRIu64 " to %" PRIu64,
                        burst.aw_cycle, burst.b_cycle, paused, resume);
    env.report.note("paused %" PRIu64 " cycles after the request at seq 0x%" PRIx64 ", backlog up to %u, copy of %zu "
                    "entries checked",
                    paused - asked, applied_seq, max_backlog, table.size());
  }
  if (env.drain(400000)) env.final_checks();
}

// The completion queue with cpl_ready held low: nothing is lost and the
// intake stops

void test_cpl_queue_full(Env& env) {
  const int writes = 300;
  more::start(env, writes, true);
  env.host.cpl_backpressure = 1.0;
  env.watchdog_enabled = false;
  uint64_t when = env.cycle;
  for (int i = 0; i < writes; i++) {
    bool read = i % 10 == 9;
    bool invalid = i % 23 == 7;
    uint32_t count = invalid ? 33 : env.rng.uniform(1, 8);
    Desc desc = env.range_desc(read, env.chunks[i], invalid ? 0 : env.rng.uniform(0, 32 - count), count);
    env.host.push(desc, when += env.rng.uniform(2, 20));
  }

  // Wait until the intake has taken nothing for a long time
  uint64_t last_accept = env.cycle;
  size_t accepted = 0;
  env.run_until(
      [&] {
        if (env.host.desc_fire) {
          last_accept = env.cycle;
          accepted++;
        }
        return env.cycle > last_accept + 4000 && env.host.queued() != 0;
      },
      200000, "the intake to stop");
  if (!env.ok()) return;
  if (!env.top->cpl_valid) env.report.fail("cpl_valid low with completions held back");
  if (env.top->desc_ready) env.report.fail("desc_ready high after 4,000 cycles without a transfer");
  uint32_t status = env.apb_read(BZA_REG_STATUS);
  env.report.note("intake stopped after %zu descriptors, %zu in flight, %u slots used, %zu still queued", accepted,
                  env.model->inflight(), reg::status_slots(status), env.host.queued());
  env.run(5000);
  if (env.host.desc_fire || env.model->commands().size() != accepted)
    env.report.fail("descriptors taken while completions were held back");

  // Release the completions and check that every command completes once
  env.host.cpl_backpressure = 0.25;
  env.watchdog_enabled = true;
  if (env.drain(400000)) env.final_checks();
}

// Review case R-8: the prefetch of a write held back in the DRAM while the
// write aborts, with an overlapping younger write and a read of the range

void test_abort_prefetch_held(Env& env) {
  more::start(env, 8, true);
  relax_release_order(env);
  env.flash.latency_min = 100;
  env.flash.latency_max = 400;
  uint32_t chunk = env.chunks[0];
  for (uint32_t mu = 0; mu < 16; mu++) ensure_mapped(env, (chunk << 5) | mu);
  Table old_table = initial_table(env);

  // Fail every program of the older write's last MU, so it passes the retry limit
  Desc older = env.range_desc(false, chunk, 4, 8);
  Desc younger = env.range_desc(false, chunk, 8, 8);
  Desc read = env.range_desc(true, chunk, 4, 8);
  uint32_t failing = older.lpn + 7;
  env.flash.fail_if = [&](const ProgRequest& request) { return request.htag == older.tag && request.lpn == failing; };
  env.flash.latency_by_htag[younger.tag] = {6000, 6000};

  // Hold the first read of the older write's groups, which is its prefetch
  uint64_t prefetch_addr = env.l2p_base + 128ull * chunk + 16;
  int holds = 0;
  env.dram.hold_read = [&](const ReadBurst& burst) {
    return burst.addr == prefetch_addr && burst.beats == 2 && holds++ == 0;
  };

  // Note completions and releases with their cycles
  struct Event {
    uint64_t cycle;
    uint32_t ppa;
    uint32_t reason;
    uint64_t seq;
  };
  std::vector<Event> releases;
  uint32_t older_status = 9, younger_status = 9;
  uint64_t read_done = 0;
  env.step_hook = [&] {
    uint64_t at = env.cycle - 1;
    if (env.host.rel_fire) releases.push_back(Event{at, env.host.rel_ppa, env.host.rel_reason, env.host.rel_seq});
    if (!env.host.cpl_fire) return;
    if (env.host.cpl.tag == older.tag) older_status = env.host.cpl.status;
    if (env.host.cpl.tag == younger.tag) younger_status = env.host.cpl.status;
    if (env.host.cpl.tag == read.tag && env.host.cpl.last) read_done = at;
  };

  env.host.push(older);
  if (!env.run_until([&] { return env.dram.held_reads() == 1; }, 5000, "the prefetch of the older write")) return;
  uint64_t held_at = env.cycle;
  env.host.push(read);
  env.host.push(younger);

  // Wait for the abort with every program done, then hold the prefetch a while longer
  if (!env.run_until([&] {
        const Command* command = find_command(env, older.tag);
        return command && command->aborting && command->outstanding == 0;
      }, 40000, "the abort of the older write"))
    return;
  uint64_t abort_done = env.cycle;
  if (env.dram.held_reads() != 1) env.report.fail("the prefetch was not held when the aborted write's programs ended");
  env.run(3000);
  const Command* aborted = find_command(env, older.tag);
  const Command* after = find_command(env, younger.tag);
  if (aborted->rollback_durable) env.report.fail("the rollback record is durable while the prefetch is held");
  for (const Event& event : releases)
    if (event.reason == kRelRolledBack)
      env.report.fail("PPA 0x%08x rolled back at cycle %" PRIu64 " while the prefetch is held", event.ppa,
                      event.cycle);
  if (!read_done) env.report.fail("the read of the range did not complete while the prefetch was held");
  uint32_t slots = reg::status_slots(env.apb_read(BZA_REG_STATUS));
  if (after && !after->completed && slots != 2)
    env.report.fail("%u slots used while the prefetch is held, expected the aborted and the younger write", slots);
  env.report.note("prefetch held from %" PRIu64 ", abort done at %" PRIu64 ", read done at %" PRIu64
                  ", data released at %" PRIu64 " with %u slots used",
                  held_at, abort_done, read_done, env.cycle, slots);

  // Release the prefetch data and let everything finish
  uint64_t released_at = env.cycle;
  env.dram.release_reads();
  if (!env.drain(200000)) return;
  env.final_checks();
  env.step_hook = nullptr;
  if (!env.ok()) return;
  aborted = find_command(env, older.tag);
  after = find_command(env, younger.tag);
  const Command* reader = find_command(env, read.tag);

  // Check that the rollback record started after the prefetch's last beat
  const ReadBurst* prefetch = nullptr;
  for (const ReadBurst& burst : env.dram.read_log)
    if (burst.addr == prefetch_addr && burst.ar_cycle < held_at && burst.ar_cycle >= aborted->accept_cycle)
      prefetch = &burst;
  if (!prefetch || prefetch->last_cycle < released_at) {
    env.report.fail("no prefetch burst of the older write ended after its data was released");
    return;
  }
  std::set<uint32_t> passed(aborted->ppa.begin(), aborted->ppa.end() - 1);
  uint64_t rollback_aw = 0;
  for (const RecordView& record : read_records(env)) {
    if (record.type != kRecRelease) continue;
    uint32_t aux = record.beats[0].w[1];
    uint32_t first = 1 + (aux & 0xF), rolled = (aux >> 4) & 0xFFF;
    bool names = false;
    for (uint32_t beat = first; beat < first + rolled; beat++)
      for (uint32_t lane = 0; lane < 4; lane++) names |= passed.count(record.beats[beat].w[lane]) != 0;
    if (!names) continue;
    uint64_t addr = env.jnl_base + 16ull * record.offset;
    for (const WriteBurst& burst : env.dram.write_log)
      if (burst.id == 0 && addr >= burst.addr && addr < burst.addr + 16ull * burst.beats) rollback_aw = burst.aw_cycle;
  }
  if (rollback_aw == 0)
    env.report.fail("no RELEASE record rolls back the aborted write");
  else if (rollback_aw <= prefetch->last_cycle)
    env.report.fail("rollback record written at %" PRIu64 ", before the prefetch's last beat at %" PRIu64, rollback_aw,
                    prefetch->last_cycle);

  // Check that every PPA of the aborted slot left exactly once with its reason
  for (uint32_t ppa : aborted->all_ppas) {
    uint32_t want = passed.count(ppa) ? kRelRolledBack : kRelRetired;
    int count = 0;
    for (const ExpectedRelease& release : env.release_log)
      if (release.ppa == ppa) {
        count++;
        if (release.reason != want)
          env.report.fail("PPA 0x%08x of the aborted write released with reason %u, expected %u", ppa, release.reason,
                          want);
      }
    if (count != 1) env.report.fail("PPA 0x%08x of the aborted write released %d times", ppa, count);
  }
  if (aborted->all_ppas.size() != 11 || passed.size() != 7)
    env.report.fail("aborted write used %zu PPAs, %zu passed, expected 11 and 7", aborted->all_ppas.size(),
                    passed.size());
  if (older_status != kCplProgramFail || younger_status != kCplOk)
    env.report.fail("older write completed with status %u and younger with %u, expected PROGRAM_FAIL and OK",
                    older_status, younger_status);

  // Check that the read saw the old mapping
  for (uint32_t i = 0; i < read.count; i++) {
    uint32_t lpn = read.lpn + i;
    if (reader->got[i] != old_table[lpn])
      env.report.fail("read of LPN 0x%08x returned 0x%08x, expected the old mapping 0x%08x", lpn, reader->got[i],
                      old_table[lpn]);
  }

  // Check that the younger write applied over the old mapping and released it
  std::vector<std::pair<uint32_t, uint32_t>> expected, seen;
  for (uint32_t i = 0; i < younger.count; i++) expected.push_back({old_table[younger.lpn + i], kRelOverwritten});
  for (const ExpectedRelease& release : env.release_log)
    if (release.seq == after->seq) seen.push_back({release.ppa, release.reason});
  if (seen != expected)
    env.report.fail("younger write released %zu PPAs, expected the %zu old PPAs of its range in MU order", seen.size(),
                    expected.size());
  for (uint32_t mu = 4; mu < 16; mu++) {
    uint32_t lpn = (chunk << 5) | mu;
    uint32_t want = mu < 8 ? old_table[lpn] : after->ppa[mu - 8];
    uint32_t entry = env.dram.read_word(env.l2p_base + 4ull * lpn);
    if (entry != want) env.report.fail("L2P entry of LPN 0x%08x is 0x%08x, expected 0x%08x", lpn, entry, want);
  }
  expect_register(env, "CNT_ABORTS", BZA_REG_CNT_ABORTS, 1);
  expect_register(env, "CNT_RETIRED", BZA_REG_CNT_RETIRED, 4);
  expect_register(env, "CNT_ROLLED_BACK", BZA_REG_CNT_ROLLED_BACK, 7);
  env.report.note("prefetch's last beat at %" PRIu64 ", rollback record written at %" PRIu64, prefetch->last_cycle,
                  rollback_aw);
}

TestRegistrar reset_mid_traffic("reset_mid_traffic", test_reset_mid_traffic);
TestRegistrar journal_write_error("journal_write_error", test_journal_write_error);
TestRegistrar checkpoint_pointer("checkpoint_pointer", test_checkpoint_pointer);
TestRegistrar cpl_queue_full("cpl_queue_full", test_cpl_queue_full);
TestRegistrar abort_prefetch_held("abort_prefetch_held", test_abort_prefetch_held);

}  // namespace
}  // namespace bza
