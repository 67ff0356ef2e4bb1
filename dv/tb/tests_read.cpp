// Host reads that step aside

#include <algorithm>
#include <cinttypes>
#include <vector>

#include "regs.h"
#include "tests.h"

namespace bza {
namespace more {

// Defined with the GC tests
const Command* find_command(const Env& env, uint16_t tag);
void start(Env& env, size_t chunk_count, bool enable_intake);

}  // namespace more

namespace {

using more::find_command;

const uint64_t kReadBound = 300;
const uint32_t kRetryEntries = 4;

struct Range {
  uint32_t chunk;
  uint32_t offset;
  uint32_t count;
};

bool overlap(const Range& a, const Range& b) {
  return a.chunk == b.chunk && a.offset < b.offset + b.count && b.offset < a.offset + a.count;
}

bool completed(const Env& env, uint16_t tag) {
  const Command* command = find_command(env, tag);
  return command && command->completed;
}

bool wait_all(Env& env, const std::vector<uint16_t>& tags, uint64_t timeout, const char* what) {
  return env.run_until(
      [&] {
        for (uint16_t tag : tags)
          if (!completed(env, tag)) return false;
        return true;
      },
      timeout, what);
}

void set_pause(Env& env, bool pause) {
  env.apb_write(reg::kCtrl, reg::kCtrlIntakeEn | (pause ? BZA_CTRL_APPLY_PAUSE_MASK : 0));
}

// Make writes durable with APPLY_PAUSE holding their L2P applies
bool hold_writes(Env& env, const std::vector<Range>& ranges, std::vector<uint16_t>* tags) {
  set_pause(env, true);
  env.run_until([&] { return (env.apb_read(reg::kStatus) & BZA_STATUS_APPLY_PAUSED_MASK) != 0; }, 5000,
                "STATUS.APPLY_PAUSED");
  for (const Range& range : ranges) {
    Desc write = env.range_desc(false, range.chunk, range.offset, range.count);
    env.host.push(write);
    tags->push_back(write.tag);
  }
  if (!wait_all(env, *tags, 40000, "the held writes to complete")) return false;
  for (uint16_t tag : *tags) {
    const Command* write = find_command(env, tag);
    if (!write->committed || write->l2p_aw_cycle != 0) {
      env.report.fail("write tag 0x%04x is not durable and unapplied under APPLY_PAUSE", tag);
      return false;
    }
  }
  uint32_t backlog = reg::status_backlog(env.apb_read(reg::kStatus));
  if (backlog != tags->size())
    env.report.fail("STATUS.BACKLOG %u with %zu durable writes held", backlog, tags->size());
  return env.ok();
}

// Check a read that waited for held writes against their new PPAs
void check_new_mapping(Env& env, uint16_t read_tag, const std::vector<uint16_t>& write_tags) {
  const Command* read = find_command(env, read_tag);
  for (uint32_t i = 0; i < read->desc.count; i++) {
    uint32_t lpn = read->desc.lpn + i;
    uint32_t expected = env.model->initial(lpn);
    uint64_t applied = 0;
    for (uint16_t tag : write_tags) {
      const Command* write = find_command(env, tag);
      if (lpn >= write->desc.lpn && lpn < write->desc.lpn + write->desc.count) {
        expected = write->ppa[lpn - write->desc.lpn];
        applied = write->l2p_done_cycle;
      }
    }
    if (read->got[i] != expected) {
      env.report.fail("held read tag 0x%04x LPN 0x%08x returned 0x%08x, expected 0x%08x", read_tag, lpn, read->got[i],
                      expected);
      return;
    }
    if (applied && read->cpl_cycle < applied)
      env.report.fail("held read tag 0x%04x completed at %" PRIu64 " before the L2P write of LPN 0x%08x returned at "
                      "%" PRIu64,
                      read_tag, read->cpl_cycle, lpn, applied);
  }
}

// A held read, reads of other ranges going past it, and a full retry buffer

void test_read_step_aside(Env& env) {
  more::start(env, 24, true);
  env.dram.latency = 100;
  env.dram.backpressure = 0.25;
  env.host.cpl_backpressure = 0.25;
  env.watchdog_enabled = false;

  // Hold one write of MUs 10 to 17 of chunk 0
  const uint32_t held_chunk = env.chunks[0];
  std::vector<uint16_t> writes;
  if (!hold_writes(env, {{held_chunk, 10, 8}}, &writes)) return;
  env.report.note("write tag 0x%04x durable, its apply held", writes[0]);

  // Pick ranges clear of the held write, some in its own chunk and groups
  std::vector<Range> free_ranges = {{held_chunk, 0, 10}, {held_chunk, 18, 14}, {held_chunk, 8, 2},
                                    {held_chunk, 6, 4},  {held_chunk, 20, 1}};
  for (uint32_t i = 1; i < 16; i++) {
    uint32_t count = env.rng.uniform(1, 32);
    free_ranges.push_back({env.chunks[i], env.rng.uniform(0, 32 - count), count});
  }

  // Issue the held read with a free read right behind it
  Desc held = env.range_desc(true, held_chunk, 4, 16);
  env.host.push(held);
  std::vector<uint16_t> measured;
  uint64_t worst = 0;
  uint16_t worst_tag = 0;
  auto measure = [&](uint16_t tag) {
    const Command* read = find_command(env, tag);
    uint64_t latency = read->cpl_cycle - read->accept_cycle;
    if (latency > worst) {
      worst = latency;
      worst_tag = tag;
    }
  };
  for (size_t i = 0; i < free_ranges.size() && env.ok(); i++) {
    const Range& range = free_ranges[i];
    Desc read = env.range_desc(true, range.chunk, range.offset, range.count);
    env.host.push(read, i == 0 ? 0 : env.cycle + env.rng.uniform(0, 60));
    if (!env.run_until([&] { return completed(env, read.tag); }, 5000, "a free read past the held read")) return;
    measure(read.tag);
    measured.push_back(read.tag);
    if (completed(env, held.tag)) {
      env.report.fail("read tag 0x%04x of a range with a durable unapplied write completed under APPLY_PAUSE",
                      held.tag);
      return;
    }
  }
  env.report.note("%zu reads went past the held read, worst %" PRIu64 " cycles (tag 0x%04x)", measured.size(), worst,
                  worst_tag);

  // Send a burst of free reads past it
  std::vector<uint16_t> burst;
  uint64_t burst_worst = 0;
  for (int i = 0; i < 8; i++) {
    const Range& range = free_ranges[env.rng.uniform(0, (uint32_t)free_ranges.size() - 1)];
    Desc read = env.range_desc(true, range.chunk, range.offset, range.count);
    env.host.push(read);
    burst.push_back(read.tag);
  }
  if (!wait_all(env, burst, 5000, "a burst of free reads past the held read")) return;
  for (uint16_t tag : burst) {
    const Command* read = find_command(env, tag);
    burst_worst = std::max(burst_worst, read->cpl_cycle - read->accept_cycle);
  }
  if (completed(env, held.tag)) env.report.fail("held read tag 0x%04x completed under APPLY_PAUSE", held.tag);
  env.report.note("a burst of %zu free reads went past the held read, worst %" PRIu64 " cycles from handshake",
                  burst.size(), burst_worst);

  // Release the write and check the held read
  set_pause(env, false);
  if (!env.run_until([&] { return completed(env, held.tag); }, 5000, "the held read after the pause")) return;
  check_new_mapping(env, held.tag, writes);
  env.report.note("held read tag 0x%04x completed with the new mapping", held.tag);

  bool pass = worst <= kReadBound;
  printf("TARGET read past a stepped-aside read: at most %" PRIu64 " cycles from descriptor handshake to last "
         "completion beat required; measured worst %" PRIu64 " cycles over %zu reads: %s\n",
         kReadBound, worst, measured.size(), pass ? "met" : "MISSED");
  if (!pass) env.report.fail("read past a stepped-aside read took %" PRIu64 " cycles (tag 0x%04x)", worst, worst_tag);
  if (!env.drain(40000)) return;

  // Hold four writes for a full retry buffer
  std::vector<uint16_t> held_writes;
  std::vector<Range> write_ranges;
  for (uint32_t i = 0; i < 4; i++) write_ranges.push_back({env.chunks[16 + i], 4 * i, 12});
  if (!hold_writes(env, write_ranges, &held_writes)) return;

  // Step three reads aside and check that a free read still goes past
  std::vector<Range> held_ranges = {{env.chunks[16], 0, 8}, {env.chunks[16], 6, 10}, {env.chunks[17], 4, 1},
                                    {env.chunks[18], 8, 24}, {env.chunks[19], 12, 12}};
  std::vector<uint16_t> held_reads;
  for (size_t i = 0; i < 3; i++) {
    Desc read = env.range_desc(true, held_ranges[i].chunk, held_ranges[i].offset, held_ranges[i].count);
    env.host.push(read);
    held_reads.push_back(read.tag);
  }
  env.run(300);
  Desc probe = env.range_desc(true, env.chunks[21], 0, 32);
  env.host.push(probe);
  if (!env.run_until([&] { return completed(env, probe.tag); }, 5000, "a free read past three held reads")) return;
  const Command* probe_read = find_command(env, probe.tag);
  env.report.note("free read tag 0x%04x went past three held reads in %" PRIu64 " cycles", probe.tag,
                  probe_read->cpl_cycle - probe_read->accept_cycle);

  // Fill the retry buffer and hold a fifth read and free reads behind it
  for (size_t i = 3; i < held_ranges.size(); i++) {
    Desc read = env.range_desc(true, held_ranges[i].chunk, held_ranges[i].offset, held_ranges[i].count);
    env.host.push(read);
    held_reads.push_back(read.tag);
  }
  std::vector<uint16_t> blocked;
  for (uint32_t i = 0; i < 3; i++) {
    Desc read = env.range_desc(true, env.chunks[21 + i], 8 * i, 8);
    env.host.push(read, env.cycle + 20 + 10 * i);
    blocked.push_back(read.tag);
  }
  env.run(3000);
  if (!env.ok()) return;
  for (uint16_t tag : held_reads)
    if (completed(env, tag)) env.report.fail("held read tag 0x%04x completed under APPLY_PAUSE", tag);
  for (uint16_t tag : blocked)
    if (completed(env, tag))
      env.report.fail("read tag 0x%04x behind %u stepped-aside reads and a fifth held read completed", tag,
                      kRetryEntries);
  env.report.note("retry buffer full: %zu held reads and %zu free reads wait", held_reads.size(), blocked.size());

  // Release the writes and check every waiting read
  set_pause(env, false);
  std::vector<uint16_t> waiting = held_reads;
  waiting.insert(waiting.end(), blocked.begin(), blocked.end());
  if (!wait_all(env, waiting, 10000, "the reads held by a full retry buffer")) return;
  for (uint16_t tag : held_reads) check_new_mapping(env, tag, held_writes);
  env.report.note("every held read completed with the new mapping");

  if (env.drain(40000)) env.final_checks();
}

// Random reads aimed at writes that are durable and not yet applied

void test_read_mix(Env& env) {
  static const size_t chunk_counts[3] = {3, 6, 12};
  size_t chunk_count = chunk_counts[env.report.seed % 3];
  more::start(env, chunk_count, true);
  env.flash.req_backpressure = 0.25;
  env.report.note("%zu chunks", chunk_count);

  // Follow write completions with reads of their ranges and of other ranges
  uint64_t follow_ups = 0;
  env.step_hook = [&] {
    if (!env.host.cpl_fire || env.host.cpl.read || env.host.cpl.status != kCplOk) return;
    const Command* write = find_command(env, env.host.cpl.tag);
    if (!write || !env.rng.chance(0.7)) return;
    uint32_t offset = write->desc.lpn & 31;
    uint32_t reads = env.rng.uniform(1, 3);
    for (uint32_t i = 0; i < reads; i++) {
      uint32_t first = env.rng.uniform(offset, offset + write->desc.count - 1);
      uint32_t low = env.rng.uniform(0, first);
      uint32_t high = env.rng.uniform(first, 31);
      env.host.push(env.range_desc(true, write->chunk, low, high - low + 1), env.cycle + env.rng.uniform(0, 20));
      env.host.push(env.random_desc(1.0, 0.0), env.cycle + env.rng.uniform(0, 60));
      follow_ups += 2;
    }
  };

  // Run random traffic with APPLY_PAUSE windows and checkpoints
  const int commands = 400;
  uint64_t when = env.cycle;
  for (int i = 0; i < commands; i++) {
    when += env.rng.uniform(0, 40);
    env.host.push(env.random_desc(0.4, 0.02), when);
  }
  uint64_t end = env.cycle + 1500000;
  int pauses = 0;
  while (env.ok() && !(env.host.queued() == 0 && env.model->drained())) {
    if (env.cycle > end) {
      env.report.fail("traffic did not finish within 1500000 cycles");
      return;
    }
    env.run(env.rng.uniform(1500, 4000));
    if (env.rng.chance(0.6)) {
      set_pause(env, true);
      env.run(env.rng.uniform(400, 2000));
      set_pause(env, false);
      pauses++;
    }
    if (env.ok()) env.checkpoint();
  }
  env.step_hook = nullptr;
  if (!env.drain(50000)) return;
  env.final_checks();
  if (!env.ok()) return;

  // Find the first completion among the reads accepted after each read
  std::vector<const Command*> reads, writes;
  for (const auto& command : env.model->commands()) {
    if (!command->valid || !command->completed) continue;
    if (command->desc.read)
      reads.push_back(command.get());
    else if (command->committed)
      writes.push_back(command.get());
  }
  std::vector<uint64_t> first_later(reads.size() + 1, UINT64_MAX);
  for (size_t i = reads.size(); i > 0; i--) first_later[i - 1] = std::min(first_later[i], reads[i - 1]->cpl_cycle);

  // Count reads that waited on a write, were passed before its apply and saw its new mapping
  //
  // A later read counts only if it completed before the write's L2P write
  // returned, because reads released together may also finish out of order.
  int held = 0, overtaken = 0, hits = 0;
  for (size_t i = 0; i < reads.size(); i++) {
    const Command* read = reads[i];
    Range read_range{read->chunk, read->desc.lpn & 31, read->desc.count};
    bool waited = false, passed = false, hit = false;
    for (const Command* write : writes) {
      Range write_range{write->chunk, write->desc.lpn & 31, write->desc.count};
      if (!overlap(read_range, write_range)) continue;
      if (read->accept_cycle <= write->durable_cycle || read->accept_cycle >= write->l2p_done_cycle) continue;
      waited = true;
      if (first_later[i + 1] >= write->l2p_done_cycle) continue;
      passed = true;
      bool fresh = read->cpl_cycle > write->l2p_done_cycle;
      for (uint32_t k = 0; k < read->desc.count && fresh; k++) {
        uint32_t lpn = read->desc.lpn + k;
        if (lpn >= write->desc.lpn && lpn < write->desc.lpn + write->desc.count)
          fresh = read->got[k] == write->ppa[lpn - write->desc.lpn];
      }
      hit |= fresh;
    }
    held += waited;
    overtaken += passed;
    hits += hit;
  }
  env.report.note("%zu reads (%" PRIu64 " follow-ups), %zu writes, %d APPLY_PAUSE windows", reads.size(), follow_ups,
                  writes.size(), pauses);
  env.report.note("%d reads accepted on a durable unapplied write, %d passed by a later read before the apply, %d "
                  "of those with the new mapping",
                  held, overtaken, hits);
  printf("COVER read_mix seed=%" PRIu64 ": %d overtaken reads returned the new mapping of a write they waited on\n",
         env.report.seed, hits);
  if (hits == 0) env.report.fail("no read overtaken by a later read returned the new mapping of a write it waited on");
}

}  // namespace

TestRegistrar read_step_aside("read_step_aside", test_read_step_aside);
TestRegistrar read_mix("read_mix", test_read_mix);

}  // namespace bza
