// Host reads that step aside or pass waiting writes

#include <algorithm>
#include <cinttypes>
#include <vector>

#include "regs.h"
#include "tests.h"
#include "tests_more.h"

namespace bza {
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

// Reads and writes taken while older writes wait for PPAs

void test_read_behind_grant_wait(Env& env) {
  const uint32_t write_count = 12;
  const uint32_t clear_chunks = 4;
  more::start(env, write_count + clear_chunks, true);
  env.dram.latency = 100;
  env.dram.backpressure = 0.25;
  env.host.cpl_backpressure = 0.25;
  env.flash.fail_rate = 0.0;

  // Follow the first programs of the writes
  // No program fails in this test, so every request is a first program.
  std::vector<uint16_t> writes;
  size_t programming = 0;
  env.step_hook = [&] {
    if (!env.flash.req_fire) return;
    auto found = std::find(writes.begin(), writes.end(), env.flash.request.htag);
    if (found == writes.end()) return;
    size_t index = (size_t)(found - writes.begin());
    if (index < programming)
      env.report.fail("write tag 0x%04x took a PPA after the younger write tag 0x%04x had started", writes[index],
                      writes[programming]);
    programming = std::max(programming, index);
  };

  // Stop the grant stream
  // A PPA already offered stays offered, so the first write can take one and
  // then waits for the rest.
  env.flash.grant_gap = 1.0;

  // Read one range and measure it
  uint64_t worst = 0;
  uint16_t worst_tag = 0;
  auto read_alone = [&](uint32_t chunk, uint32_t offset, uint32_t count) -> const Command* {
    Desc read = env.range_desc(true, chunk, offset, count);
    env.host.push(read);
    if (!env.run_until([&] { return completed(env, read.tag); }, 5000, "a read behind writes waiting for PPAs"))
      return nullptr;
    const Command* command = find_command(env, read.tag);
    uint64_t latency = command->cpl_cycle - command->accept_cycle;
    env.report.note("read tag 0x%04x of chunk 0x%07x MUs %u to %u: %" PRIu64 " cycles", read.tag, chunk, offset,
                    offset + count - 1, latency);
    if (latency > worst) {
      worst = latency;
      worst_tag = read.tag;
    }
    return command;
  };

  // Queue three writes and a read of a clear range behind them
  std::vector<Range> ranges;
  for (uint32_t i = 0; i < write_count; i++) {
    uint32_t count = env.rng.uniform(2, 32);
    ranges.push_back({env.chunks[i], env.rng.uniform(0, 32 - count), count});
  }
  auto push_write = [&](uint32_t i) {
    Desc write = env.range_desc(false, ranges[i].chunk, ranges[i].offset, ranges[i].count);
    env.host.push(write);
    writes.push_back(write.tag);
  };
  for (uint32_t i = 0; i < 3; i++) push_write(i);
  if (!read_alone(env.chunks[write_count], 0, 32)) return;

  // Queue the other writes and let their prefetches finish
  // The read bound assumes a free read lock, which the prefetches of nine
  // new writes could all hold at once.
  for (uint32_t i = 3; i < write_count; i++) push_write(i);
  auto all_taken = [&] {
    for (uint16_t tag : writes)
      if (!find_command(env, tag)) return false;
    return true;
  };
  if (!env.run_until(all_taken, 2000, "every write taken while older writes wait for PPAs")) return;
  env.run(600);

  // Read clear ranges and the ranges of waiting writes
  for (uint32_t i = 1; i < clear_chunks && env.ok(); i++) {
    uint32_t count = env.rng.uniform(1, 32);
    if (!read_alone(env.chunks[write_count + i], env.rng.uniform(0, 32 - count), count)) return;
  }
  std::vector<const Command*> overlapping;
  for (uint32_t i : {0u, write_count / 2, write_count - 1}) {
    const Command* read = read_alone(ranges[i].chunk, 0, 32);
    if (!read) return;
    overlapping.push_back(read);
  }

  // Check that every write still waits
  for (size_t i = 0; i < writes.size(); i++) {
    const Command* write = find_command(env, writes[i]);
    if (write->next_first >= write->desc.count || write->completed) {
      env.report.fail("write tag 0x%04x has all its PPAs with the grant stream stopped, so the case was not reached",
                      writes[i]);
      return;
    }
  }
  uint32_t slots = reg::status_slots(env.apb_read(reg::kStatus));
  if (slots != write_count)
    env.report.fail("STATUS.SLOTS_USED %u with %u writes waiting for PPAs", slots, write_count);
  env.report.note("%u writes taken and waiting for PPAs, STATUS.SLOTS_USED %u", write_count, slots);

  // Check that reads of waiting writes saw the old mapping
  for (const Command* read : overlapping) {
    for (uint32_t k = 0; k < read->desc.count; k++) {
      uint32_t lpn = read->desc.lpn + k;
      if (read->got[k] != env.model->initial(lpn)) {
        env.report.fail("read tag 0x%04x LPN 0x%08x returned 0x%08x, expected the old mapping 0x%08x",
                        read->desc.tag, lpn, read->got[k], env.model->initial(lpn));
        return;
      }
    }
  }

  bool pass = worst <= kReadBound;
  printf("TARGET read behind writes waiting for PPAs: at most %" PRIu64 " cycles from descriptor handshake to last "
         "completion beat required; measured worst %" PRIu64 " cycles (tag 0x%04x): %s\n",
         kReadBound, worst, worst_tag, pass ? "met" : "MISSED");
  if (!pass)
    env.report.fail("read behind writes waiting for PPAs took %" PRIu64 " cycles (tag 0x%04x)", worst, worst_tag);

  // Start the grant stream and let the writes finish
  env.flash.grant_gap = 0.1;
  if (!wait_all(env, writes, 60000, "the writes after the grant stream started")) return;
  if (programming != writes.size() - 1)
    env.report.fail("only %zu of %zu writes were programmed", programming + 1, writes.size());
  env.step_hook = nullptr;
  if (env.drain(40000)) env.final_checks();
}

}  // namespace

TestRegistrar read_step_aside("read_step_aside", test_read_step_aside);
TestRegistrar read_mix("read_mix", test_read_mix);
TestRegistrar read_behind_grant_wait("read_behind_grant_wait", test_read_behind_grant_wait);

}  // namespace bza
