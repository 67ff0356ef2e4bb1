// Behavioral models around the collector

#include "models.h"

#include <algorithm>
#include <cinttypes>
#include <cstdarg>
#include <cstdio>

#include "Vbza_gc_top.h"
#include "gc_regs.h"
#include "verilated.h"

namespace bza {
namespace gc {
namespace bench {

namespace {

const char* state_name(uint8_t state) {
  static const char* names[] = {"ABSENT", "FREE", "OPEN", "SEALED", "VICTIM", "ERASING", "STUCK", "BAD"};
  return state < 8 ? names[state] : "?";
}

std::string describe(const MuData& data) {
  char text[64];
  if (data.lpn == kNone)
    snprintf(text, sizeof(text), "no data");
  else
    snprintf(text, sizeof(text), "LPN 0x%08x version %" PRIu64, data.lpn, data.version);
  return text;
}

}  // namespace

Models::Models(Env& env_) : env(env_), top(env_.top.get()), rng(env_.rng), sbs(kSuperblocks) {
  for (int s = 0; s < kShards; s++) {
    Shard& shard = shards[s];
    shard.next_seq = ((uint64_t)rng.uniform(0, 0xFF) << 32) | (0xFFFFFFFFu - rng.uniform(0, 3000));
    shard.head = shard.next_seq;
    shard.applied = shard.next_seq;
    shard.release_scan = shard.next_seq;
  }
}

void Models::fail(const char* fmt, ...) {
  char text[4096];
  va_list args;
  va_start(args, fmt);
  vsnprintf(text, sizeof(text), fmt, args);
  va_end(args);
  env.report.fail("%s", text);
}

// Memory

uint32_t Models::dram_read(uint64_t addr) const {
  auto it = memory.find(addr >> 2);
  if (it != memory.end()) return it->second;
  uint64_t hash = (addr >> 2) * 0x9E3779B97F4A7C15ull;
  return (uint32_t)(hash >> 32);
}

void Models::dram_write(uint64_t addr, uint32_t value) { memory[addr >> 2] = value; }

void Models::set_l2p(int s, uint32_t local, uint32_t ppa, uint64_t version) {
  Shard& shard = shards[s];
  shard.l2p[local] = ppa;
  shard.version[local] = version;
  dram_write(env.l2p_base[s] + 4ull * local, ppa);
}

// Ledger

void Models::ppa_state(uint32_t ppa, uint8_t state) {
  PpaInfo& info = ppas[ppa];
  info.state = state;
  info.epoch = epoch;
}

void Models::ppa_released(uint32_t ppa) {
  auto it = ppas.find(ppa);
  Superblock& block = sbs[sb_of(ppa)];
  if (it == ppas.end() || it->second.state == kReleased || it->second.state == kLeaked) {
    fail("PPA 0x%08x released twice or never granted", ppa);
    return;
  }
  it->second.state = kReleased;
  if (block.unreleased == 0)
    fail("superblock %u has more releases than grants", sb_of(ppa));
  else
    block.unreleased--;
  block.count--;
}

void Models::release(int s, uint32_t ppa, uint8_t reason, uint64_t seq, uint64_t due) {
  QueuedRelease queued;
  queued.release.ppa = ppa;
  queued.release.reason = reason;
  queued.release.seq = seq;
  queued.due = due;
  shards[s].releases.push_back(queued);
  ppa_state(ppa, kReleaseQueued);
  Shard& shard = shards[s];
  if (!shard.journal.empty() && seq >= shard.journal.front().seq) {
    uint64_t index = seq - shard.journal.front().seq;
    if (index < shard.journal.size()) shard.journal[index].pending_releases++;
  }
}

void Models::expect_logged(uint8_t code, uint32_t detail) { errlog_expected.insert({code, detail}); }

// Expect an entry that names any LPN of one L2P beat
// The read of a beat serves four LPNs, and the model sees only its address,
// so the two low bits of the logged LPN are free.
void Models::expect_logged_beat(uint8_t code, uint32_t detail) {
  errlog_expected_beat.insert({code, detail & ~3u});
}

// Allocator

void Models::choose_superblocks(const MountPlan& chosen) {
  plan = chosen;
  declared.clear();
  if (!plan.indices.empty()) {
    declared = plan.indices;
  } else {
    std::vector<uint16_t> all(kSuperblocks);
    for (int i = 0; i < kSuperblocks; i++) all[i] = (uint16_t)i;
    for (uint32_t i = 0; i < plan.superblocks && i < all.size(); i++) {
      uint32_t j = rng.uniform(i, kSuperblocks - 1);
      std::swap(all[i], all[j]);
      declared.push_back(all[i]);
    }
  }
  for (uint16_t sb : declared) {
    Superblock& block = sbs[sb];
    block = Superblock();
    block.declared = true;
    block.state = kFree;
    block.summary.assign(plan.sb_pages, kNone);
  }
}

void Models::prefill() {
  std::vector<std::pair<int, uint32_t>> unmapped;
  for (int s = 0; s < kShards; s++)
    for (uint32_t l = 0; l < env.knobs.shard[s].lpns; l++)
      if (shards[s].l2p[l] == kNone) unmapped.push_back({s, l});
  for (size_t i = 0; i < unmapped.size(); i++) std::swap(unmapped[i], unmapped[rng.uniform(i, unmapped.size() - 1)]);
  size_t next = 0;

  // Fill each superblock with live and stale MUs
  for (uint32_t i = 0; i < plan.prefill_sealed && i < declared.size(); i++) {
    Superblock& block = sbs[declared[i]];
    for (uint32_t offset = 0; offset < plan.sb_pages; offset++) {
      uint32_t ppa = make_ppa(declared[i], offset);
      if (next < unmapped.size() && rng.chance(plan.prefill_valid)) {
        int s = unmapped[next].first;
        uint32_t local = unmapped[next].second;
        next++;
        uint32_t lpn = global_lpn(s, local);
        uint64_t version = ++shards[s].writes[local];
        content[ppa] = MuData{lpn, version};
        block.summary[offset] = lpn;
        set_l2p(s, local, ppa, version);
        ppa_state(ppa, kMapped);
        block.unreleased++;
        block.count++;
      } else if (rng.chance(0.7)) {
        int s = rng.uniform(0, kShards - 1);
        uint32_t local = rng.uniform(0, env.knobs.shard[s].lpns - 1);
        uint32_t lpn = global_lpn(s, local);
        content[ppa] = MuData{lpn, 0};
        block.summary[offset] = lpn;
      }
    }
    block.granted = plan.sb_pages;
    block.state = kSealed;
  }
  for (int s = 0; s < kShards; s++) {
    shards[s].checkpoint = shards[s].l2p;
    shards[s].checkpoint_versions = shards[s].version;
  }
}

void Models::seal(uint32_t sb) {
  Superblock& block = sbs[sb];
  block.state = kSealed;
  Seal item;
  item.sb = (uint16_t)sb;
  item.count = block.granted;
  seals.push_back(item);
  if ((int64_t)sb == gc_open) gc_open = -1;
  for (size_t i = 0; i < host_open.size(); i++)
    if (host_open[i] == sb) {
      host_open.erase(host_open.begin() + i);
      host_next.erase(host_next.begin() + i);
      break;
    }
}

bool Models::host_take(uint32_t* ppa) {
  for (size_t i = 0; i < host_open.size(); i++) {
    uint32_t sb = host_open[i];
    if (host_next[i] >= plan.sb_pages) continue;
    *ppa = make_ppa(sb, host_next[i]++);
    Superblock& block = sbs[sb];
    block.granted++;
    block.unreleased++;
    ppa_state(*ppa, kHostPending);
    if (host_next[i] >= plan.sb_pages || rng.chance(env.knobs.allocator.early_seal)) seal(sb);
    return true;
  }
  return false;
}

// Shard host traffic and journal

void Models::host_write(int s) {
  const ShardKnobs& knobs = env.knobs.shard[s];
  Shard& shard = shards[s];
  uint32_t room = 0;
  for (size_t i = 0; i < host_open.size(); i++) room += plan.sb_pages - host_next[i];
  uint32_t mus = rng.uniform(1, std::max(1u, knobs.max_mus));
  bool retire = rng.chance(knobs.retire_probability);
  if (room < mus + (retire ? 1 : 0) + 1) return;
  uint64_t now = env.cycle;

  // Pick distinct LPNs
  std::vector<uint32_t> lpns;
  while (lpns.size() < mus) {
    uint32_t local = rng.uniform(0, knobs.lpns - 1);
    if (std::find(lpns.begin(), lpns.end(), local) == lpns.end()) lpns.push_back(local);
  }

  // Journal one record in sequence order
  auto add_record = [&](Record record) {
    record.seq = shard.next_seq++;
    record.cycle = now;
    record.durable = std::max(shard.last_durable, now + rng.uniform(1, std::max(1u, knobs.durable_delay)));
    shard.last_durable = record.durable;
    record.apply = record.durable + rng.uniform(0, knobs.apply_delay_max);
    shard.journal.push_back(record);
  };

  // Fail one program now and then
  if (retire) {
    uint32_t ppa = 0;
    host_take(&ppa);
    content[ppa] = MuData{kNone, 0};
    ppa_state(ppa, kRetiring);
    Record record;
    record.type = 2;
    record.reason = kRetired;
    record.ppas.push_back(ppa);
    add_record(record);
  }

  // Program the new data
  Record record;
  for (uint32_t local : lpns) {
    uint32_t ppa = 0;
    host_take(&ppa);
    uint32_t lpn = global_lpn(s, local);
    uint64_t version = ++shard.writes[local];
    content[ppa] = MuData{lpn, version};
    sbs[sb_of(ppa)].summary[offset_of(ppa)] = lpn;
    record.lpns.push_back(local);
    record.ppas.push_back(ppa);
    record.versions.push_back(version);
  }
  if (rng.chance(knobs.rollback_probability)) {
    record.type = 2;
    record.reason = kRolledBack;
    record.lpns.clear();
    record.versions.clear();
    for (uint32_t ppa : record.ppas) ppa_state(ppa, kRetiring);
  } else {
    record.type = 0;
  }
  add_record(record);
  stats.commits++;
}

void Models::apply_due(int s) {
  Shard& shard = shards[s];
  uint64_t now = env.cycle;
  if (shard.journal.empty()) return;
  uint64_t first = shard.journal.front().seq;

  // Send the entries of durable RELEASE records
  while (shard.release_scan < shard.next_seq) {
    Record& record = shard.journal[shard.release_scan - first];
    if (record.durable > now) break;
    if (record.type == 2) {
      for (uint32_t ppa : record.ppas) release(s, ppa, record.reason, record.seq, now);
      record.applied = true;
    }
    shard.release_scan++;
  }

  // Pass records in order
  while (shard.applied < shard.next_seq) {
    Record& record = shard.journal[shard.applied - first];
    if (record.durable > now) break;
    if (record.type == 2) {
      if (!record.applied || record.pending_releases > 0) break;
      shard.applied++;
      continue;
    }
    if (record.apply > now) break;
    record.applied = true;
    if (record.type == 0) {
      for (size_t i = 0; i < record.lpns.size(); i++) {
        uint32_t local = record.lpns[i];
        uint32_t old = shard.l2p[local];
        set_l2p(s, local, record.ppas[i], record.versions[i]);
        ppa_state(record.ppas[i], kMapped);
        if (old != kNone && old != record.ppas[i]) {
          auto it = ppas.find(old);
          if (it == ppas.end() || it->second.state != kMapped)
            fail("shard %d LPN 0x%x held PPA 0x%08x that the ledger does not hold as mapped", s, local, old);
          release(s, old, kOverwritten, record.seq, now);
        }
      }
    } else {
      // Land a remap only while the entry still holds the source
      uint32_t local = record.lpns[0];
      uint32_t src = record.ppas[0];
      uint32_t dst = record.ppas[1];
      QueuedAnswer answer;
      answer.answer.tag = record.tag;
      answer.src = src;
      answer.dst = dst;
      answer.epoch = record.epoch;
      uint64_t skew = rng.uniform(0, env.knobs.shard[s].answer_release_skew);
      bool release_first = rng.chance(env.knobs.shard[s].release_first);
      uint64_t release_due = release_first ? now : now + skew;
      answer.due = release_first ? now + skew : now;
      if (!record.forced_drop && shard.l2p[local] == src) {
        MuData expected{global_lpn(s, local), shard.version[local]};
        const MuData& held = content[dst];
        if (held.lpn != expected.lpn || held.version != expected.version)
          fail("relocated MU at PPA 0x%08x holds %s where shard %d LPN 0x%x has %s", dst, describe(held).c_str(), s,
               local, describe(expected).c_str());
        set_l2p(s, local, dst, shard.version[local]);
        ppa_state(dst, kMapped);
        release(s, src, kGcSource, record.seq, release_due);
        answer.answer.result = kLanded;
      } else {
        release(s, dst, kGcDropped, record.seq, release_due);
        answer.answer.result = kDropped;
      }
      shard.answers.push_back(answer);
      std::stable_sort(shard.answers.begin() + (shard.rsp_offer ? 1 : 0), shard.answers.end(),
                       [](const QueuedAnswer& a, const QueuedAnswer& b) { return a.due < b.due; });
    }
    shard.applied++;
  }
}

void Models::do_checkpoint(int s) {
  Shard& shard = shards[s];
  shard.head = shard.applied;
  shard.checkpoint = shard.l2p;
  shard.checkpoint_versions = shard.version;
  while (!shard.journal.empty() && shard.journal.front().seq < shard.head) shard.journal.pop_front();
  stats.checkpoints++;
  if (env.knobs.firmware.write_heads) schedule_head_write(s, shard.head);
}

void Models::schedule_head_write(int s, uint64_t head) {
  uint64_t due = env.cycle + rng.uniform(0, env.knobs.shard[s].head_write_delay);
  head_writes.push_back({due, {s, head}});
}

// Flash effects at the end of each latency

void Models::flash_due(FlashJob& job) {
  job.done = true;
  if (job.injected) return;
  const FlashCommand& command = job.command;
  uint8_t status = kPass;
  const FlashKnobs& knobs = env.knobs.flash;
  auto& forced = forced_status[command.op];
  if (!forced.empty()) {
    status = forced.front();
    forced.pop_front();
  } else if (command.op == kLoadP2l) {
    if (rng.chance(knobs.load_fail)) status = kReadFail;
  } else if (command.op == kCopy) {
    if (rng.chance(knobs.copy_read_fail))
      status = kReadFail;
    else if (rng.chance(knobs.copy_program_fail))
      status = kProgramFail;
    else if (rng.chance(knobs.copy_erase_status))
      status = kEraseFail;
  } else if (command.op == kErase) {
    if (rng.chance(knobs.erase_fail)) status = kEraseFail;
  }
  job.status = status;

  if (command.op == kLoadP2l && status == kPass) {
    const Superblock& block = sbs[sb_of(command.src)];
    for (uint32_t offset = 0; offset < plan.sb_pages; offset++)
      dram_write(env.p2l_buf + 4ull * offset, offset < block.summary.size() ? block.summary[offset] : kNone);
  } else if (command.op == kCopy) {
    uint32_t dst = command.dst;
    Superblock& block = sbs[sb_of(dst)];
    if (status == kPass) {
      auto it = content.find(command.src);
      content[dst] = it == content.end() ? MuData{kNone, 0} : it->second;
      if (offset_of(dst) < block.summary.size()) block.summary[offset_of(dst)] = content[dst].lpn;
    } else if (status != kReadFail) {
      content[dst] = MuData{kNone, 0};
    }
  }
}

// Erase safety
// Nothing may map into the superblock now, and no record that replay could
// still apply may name it.
void Models::erase_safety(uint32_t sb) {
  Superblock& block = sbs[sb];
  if (!block.declared || block.state != kSealed)
    fail("ERASE of superblock %u, which the allocator holds %s", sb, state_name(block.state));
  if (block.unreleased)
    fail("ERASE of superblock %u with %u granted PPAs not released", sb, block.unreleased);
  if (!erase_fenced) fail("ERASE of superblock %u with no fence acknowledged since the last erase", sb);
  if (floors_written != 0xF) fail("ERASE of superblock %u before all four floors were written", sb);
  erase_fenced = false;
  for (int s = 0; s < kShards; s++) {
    const Shard& shard = shards[s];
    for (uint32_t l = 0; l < shard.l2p.size(); l++) {
      if (shard.l2p[l] != kNone && sb_of(shard.l2p[l]) == sb)
        fail("ERASE of superblock %u while shard %d LPN 0x%x maps to PPA 0x%08x", sb, s, l, shard.l2p[l]);
      if (shard.checkpoint[l] != kNone && sb_of(shard.checkpoint[l]) == sb)
        fail("ERASE of superblock %u while the checkpoint of shard %d maps LPN 0x%x to PPA 0x%08x", sb, s, l,
             shard.checkpoint[l]);
    }
    for (const Record& record : shard.journal)
      for (size_t i = 0; i < record.ppas.size(); i++) {
        uint32_t ppa = record.ppas[i];

        // Skip the source of a remap that cannot land
        // Replay applies the records in order, so a GC record whose LPN no
        // longer maps to its source drops again and names nothing in the
        // victim. A source still mapped fails the L2P check above.
        if (record.type == 1 && i == 0 && shard.l2p[record.lpns[0]] != ppa) continue;
        if (sb_of(ppa) == sb)
          fail("ERASE of superblock %u while shard %d record 0x%" PRIx64 " (%s, head 0x%" PRIx64
               ") names PPA 0x%08x",
               sb, s, record.seq, record.applied ? "applied" : "not applied", shard.head, ppa);
      }
  }
  for (const FlashJob& job : flash_jobs)
    if (job.command.op == kCopy && (sb_of(job.command.src) == sb || sb_of(job.command.dst) == sb))
      fail("ERASE of superblock %u while COPY tag 0x%x (0x%08x to 0x%08x) is outstanding", sb, job.command.tag,
           job.command.src, job.command.dst);

  // Destroy the data
  block.erasing = true;
  block.erase_cycle = env.cycle;
  block.erased_once = true;
  for (uint32_t offset = 0; offset < plan.sb_pages; offset++) content.erase(make_ppa(sb, offset));
}

// Collector reset

void Models::freeze() {
  frozen = true;
  counts_exact = false;
  leak_pending = true;
}

// Leak the destinations the frozen collector can no longer use
// A COPY may still start in the first cycles after the take, so the unused
// grants are given up only once no new request can start. A remap request
// already shown stays until its transfer, so its destination is kept.
void Models::leak_frozen_grants() {
  leak_pending = false;
  std::set<uint32_t> shown;
  for (int s = 0; s < kShards; s++)
    if (env.top->remap_req_valid >> s & 1) shown.insert(env.top->remap_req_dst_ppa[s]);
  for (auto& entry : ppas) {
    uint8_t state = entry.second.state;
    if (state == kGcGranted || (state == kGcCopied && !shown.count(entry.first))) entry.second.state = kLeaked;
  }
}

void Models::collector_reset(bool asserted) {
  for (Observer* observer : observers) observer->reset_changed(asserted, env.cycle);
  if (!asserted) {
    in_reset = false;
    reset_release_cycle = env.cycle;
    return;
  }
  in_reset = true;
  epoch++;
  floors_written = 0;
  erase_fenced = false;

  // Drop what the collector held
  for (auto& entry : ppas) {
    uint8_t state = entry.second.state;
    if (state == kGcGranted || state == kGcCopying || state == kGcCopied) entry.second.state = kLeaked;
  }
  reads.clear();
  read_ids.clear();
  beat_job = -1;
  r_offer = false;
  fence_pending = false;
  fence_prev = false;
  fence_ack_prev = false;
  for (auto& queue : bad_expected) queue.clear();
  apb_phase = 0;
  watch_free.held = watch_bad.held = watch_fcmd.held = watch_ar.held = false;
  for (auto& w : watch_remap) w.held = false;
  free_prev = false;

  // Stale completions come back soon
  for (FlashJob& job : flash_jobs)
    if (!job.done) job.due = std::min(job.due, env.cycle + rng.uniform(20, 400));
}

// Output stability

void Models::watch(StreamWatch& w, bool valid, bool ready, const std::vector<uint64_t>& payload) {
  if (w.held) {
    if (!valid)
      fail("%s valid fell before its transfer", w.name);
    else if (payload != w.payload)
      fail("%s payload changed before its transfer", w.name);
  }
  w.held = valid && !ready;
  w.payload = payload;
}

// Drive the inputs before the clock edge

void Models::drive() {
  uint64_t now = env.cycle;
  Knobs& knobs = env.knobs;

  // Release lanes
  uint32_t rel_valid = 0;
  uint32_t reasons = 0;
  for (int s = 0; s < kShards; s++) {
    Shard& shard = shards[s];
    const ShardKnobs& k = knobs.shard[s];
    if (!shard.rel_offer && !shard.releases.empty() && !k.hold_releases && shard.releases.front().due <= now &&
        !rng.chance(k.rel_gap))
      shard.rel_offer = true;
    if (shard.rel_offer) {
      const Release& r = shard.releases.front().release;
      rel_valid |= 1u << s;
      top->rel_ppa[s] = r.ppa;
      reasons |= (uint32_t)(r.reason & 7) << (3 * s);
      top->rel_seq[2 * s] = (uint32_t)r.seq;
      top->rel_seq[2 * s + 1] = (uint32_t)(r.seq >> 32);
    } else {
      top->rel_ppa[s] = (uint32_t)rng.next();
      reasons |= (uint32_t)rng.uniform(0, 7) << (3 * s);
      top->rel_seq[2 * s] = (uint32_t)rng.next();
      top->rel_seq[2 * s + 1] = (uint32_t)rng.next();
    }
  }
  top->rel_valid = rel_valid;
  top->rel_reason = reasons;

  // Seal input
  if (!seal_offer && !seals.empty() && !rng.chance(knobs.allocator.seal_gap)) seal_offer = true;
  top->seal_valid = seal_offer;
  top->seal_sb = seal_offer ? seals.front().sb : rng.uniform(0, 4095);
  top->seal_count = seal_offer ? seals.front().count : rng.uniform(0, 0x1FFFFF);

  // Free output
  bool need_gc = gc_open < 0;
  bool need_host = host_open.size() < knobs.allocator.host_open && free_pool.size() > knobs.allocator.gc_reserve;
  free_ready = mounted && knobs.allocator.take_free && (need_gc || need_host) &&
               !rng.chance(knobs.allocator.free_backpressure);
  top->free_ready = free_ready;

  // GC PPA grant
  if (!grant_offer && gc_open >= 0 && gc_next < plan.sb_pages && !rng.chance(knobs.allocator.grant_gap)) {
    grant_offer = true;
    grant_ppa = make_ppa((uint32_t)gc_open, gc_next);
  }
  top->grant_valid = grant_offer;
  top->grant_ppa = grant_offer ? grant_ppa : (uint32_t)rng.next();

  // Bad-page output
  bad_ready = !rng.chance(knobs.firmware.bad_backpressure);
  top->bad_ready = bad_ready;

  // Flash command and completion
  fcmd_ready = !rng.chance(knobs.flash.cmd_backpressure);
  if (top->fcmd_valid && ((knobs.flash.hold_ops >> (top->fcmd_op & 3)) & 1)) fcmd_ready = false;
  top->fcmd_ready = fcmd_ready;
  if (cpl_job < 0 && !rng.chance(knobs.flash.cpl_gap)) {
    std::vector<int> candidates;
    for (size_t i = 0; i < flash_jobs.size(); i++) {
      if (flash_jobs[i].done) candidates.push_back((int)i);
      if (knobs.flash.in_order) break;
    }
    if (!candidates.empty()) cpl_job = candidates[rng.uniform(0, candidates.size() - 1)];
  }
  top->fcpl_valid = cpl_job >= 0;
  top->fcpl_tag = cpl_job >= 0 ? flash_jobs[cpl_job].command.tag : rng.uniform(0, 511);
  top->fcpl_status = cpl_job >= 0 ? flash_jobs[cpl_job].status : rng.uniform(0, 3);

  // Remap ports
  uint32_t req_ready = 0, rsp_valid = 0, rsp_tag = 0, rsp_result = 0;
  for (int s = 0; s < kShards; s++) {
    Shard& shard = shards[s];
    const ShardKnobs& k = knobs.shard[s];
    shard.req_ready = !rng.chance(k.req_backpressure);
    if (shard.req_ready) req_ready |= 1u << s;
    if (!shard.rsp_offer && !shard.answers.empty() && !k.hold_answers && shard.answers.front().due <= now &&
        !rng.chance(k.rsp_gap))
      shard.rsp_offer = true;
    uint32_t tag = rng.uniform(0, 255), result = rng.uniform(0, 3);
    if (shard.rsp_offer) {
      rsp_valid |= 1u << s;
      tag = shard.answers.front().answer.tag;
      result = shard.answers.front().answer.result;
    }
    rsp_tag |= tag << (8 * s);
    rsp_result |= (result & 3) << (2 * s);
  }
  top->remap_req_ready = req_ready;
  top->remap_rsp_valid = rsp_valid;
  top->remap_rsp_tag = rsp_tag;
  top->remap_rsp_result = rsp_result;

  // Read fence
  fence_ack = fence_pending && now >= fence_due && !fence_hold;
  top->fence_ack = fence_ack;

  // AXI read slave
  ar_ready = !in_reset && !rng.chance(knobs.dram.ar_backpressure);
  top->axi_arready = ar_ready;
  if (!r_offer && !in_reset && !rng.chance(knobs.dram.r_backpressure)) {
    std::vector<int> candidates;
    for (size_t i = 0; i < reads.size(); i++) {
      if (reads[i].due > now) continue;
      if (!knobs.dram.interleave && reads[i].beat > 0) {
        candidates.assign(1, (int)i);
        break;
      }
      candidates.push_back((int)i);
    }
    if (!knobs.dram.interleave && candidates.size() > 1) candidates.resize(1);
    if (!candidates.empty()) {
      beat_job = candidates[rng.uniform(0, candidates.size() - 1)];
      ReadJob& job = reads[beat_job];
      r_offer = true;
      beat = AxiBeat();
      beat.id = job.read.id;
      beat.resp = job.resp;
      beat.last = job.beat == job.read.len;
      uint64_t addr = job.read.addr + 16ull * job.beat;
      for (int w = 0; w < 4; w++) beat.words[w] = dram_read(addr + 4 * w);
    }
  }
  top->axi_rvalid = r_offer;
  top->axi_rid = r_offer ? beat.id : rng.uniform(0, 15);
  top->axi_rresp = r_offer ? beat.resp : rng.uniform(0, 3);
  top->axi_rlast = r_offer ? beat.last : rng.uniform(0, 1);
  for (int w = 0; w < 4; w++) top->axi_rdata[w] = r_offer ? beat.words[w] : (uint32_t)rng.next();

  // APB master
  top->pprot = rng.uniform(0, 7);
  if (in_reset) {
    top->psel = 1;
    top->penable = 1;
    top->pwrite = 1;
    top->paddr = reg::kCtrl;
    top->pwdata = 0xFFFFFFFFu;
    top->pstrb = 0xF;
  } else {
    if (apb_phase == 0 && !apb_queue.empty()) apb_phase = 1;
    if (apb_phase) {
      const ApbOp& op = apb_queue.front();
      top->psel = 1;
      top->penable = apb_phase == 2;
      top->pwrite = op.write;
      top->paddr = op.addr;
      top->pwdata = op.write ? op.data : (uint32_t)rng.next();
      top->pstrb = op.write ? op.strobe : 0;
    } else {
      top->psel = 0;
      top->penable = 0;
      top->pwrite = rng.uniform(0, 1);
      top->paddr = rng.uniform(0, 0xFFF);
      top->pwdata = (uint32_t)rng.next();
      top->pstrb = rng.uniform(0, 15);
    }
  }

  top->power_fail_n = power_n;
  top->rst_n = !in_reset;
}

// Sample the outputs before the clock edge

void Models::sample() {
  t = Transfers();
  uint64_t now = env.cycle;
  if (in_reset) {
    if (top->rel_ready || top->seal_ready || top->grant_ready || top->fcpl_ready || top->remap_rsp_ready ||
        top->pready)
      fail("ready high in reset (rel %x seal %d grant %d fcpl %d rsp %x pready %d)", top->rel_ready, top->seal_ready,
           top->grant_ready, top->fcpl_ready, top->remap_rsp_ready, top->pready);
    if (top->free_valid || top->bad_valid || top->fcmd_valid || top->remap_req_valid || top->fence_req ||
        top->axi_arvalid)
      fail("valid high in reset (free %d bad %d fcmd %d remap %x fence %d ar %d)", top->free_valid, top->bad_valid,
           top->fcmd_valid, top->remap_req_valid, top->fence_req, top->axi_arvalid);
    return;
  }

  // Transfers
  for (int s = 0; s < kShards; s++) {
    t.rel[s] = shards[s].rel_offer && ((top->rel_ready >> s) & 1);
    t.req[s] = ((top->remap_req_valid >> s) & 1) && shards[s].req_ready;
    t.rsp[s] = shards[s].rsp_offer && ((top->remap_rsp_ready >> s) & 1);
    if (t.req[s]) {
      t.request[s].tag = (uint8_t)(top->remap_req_tag >> (8 * s));
      t.request[s].lpn = top->remap_req_lpn[s];
      t.request[s].src = top->remap_req_src_ppa[s];
      t.request[s].dst = top->remap_req_dst_ppa[s];
      t.request[s].cycle = now;
    }
  }
  t.seal = seal_offer && top->seal_ready;
  t.grant = grant_offer && top->grant_ready;
  t.free = top->free_valid && free_ready;
  t.free_sb = top->free_sb;
  t.bad = top->bad_valid && bad_ready;
  t.bad_ppa = top->bad_ppa;
  t.fcmd = top->fcmd_valid && fcmd_ready;
  t.command = FlashCommand{top->fcmd_op, top->fcmd_tag, top->fcmd_src, top->fcmd_dst, now};
  t.fcpl = cpl_job >= 0 && top->fcpl_ready;
  t.fence_req = top->fence_req;
  t.fence_ack = top->fence_req && fence_ack;
  t.fence_rise = top->fence_req && !fence_prev;
  t.ar = top->axi_arvalid && ar_ready;
  t.read = AxiRead{top->axi_arid, (uint64_t)top->axi_araddr, top->axi_arlen, now};
  t.r = r_offer && top->axi_rready;
  t.apb = apb_phase == 2 && top->pready;
  t.prdata = top->prdata;
  t.pslverr = top->pslverr;

  // No new request once a power failure is taken
  if (now >= no_new_requests_from) {
    bool fresh = (top->fcmd_valid && !watch_fcmd.held) || (top->axi_arvalid && !watch_ar.held) ||
                 (top->free_valid && !watch_free.held) || t.fence_rise;
    for (int s = 0; s < kShards; s++) fresh = fresh || (((top->remap_req_valid >> s) & 1) && !watch_remap[s].held);
    if (fresh)
      fail("new request after the power failure was taken (fcmd %d ar %d free %d remap %x fence rise %d)",
           top->fcmd_valid, top->axi_arvalid, top->free_valid, top->remap_req_valid, t.fence_rise);
  }

  // Output stability
  watch(watch_free, top->free_valid, free_ready, {top->free_sb});
  watch(watch_bad, top->bad_valid, bad_ready, {top->bad_ppa});
  watch(watch_fcmd, top->fcmd_valid, fcmd_ready,
        {top->fcmd_op, top->fcmd_tag, top->fcmd_src, top->fcmd_dst});
  watch(watch_ar, top->axi_arvalid, ar_ready,
        {top->axi_arid, (uint64_t)top->axi_araddr, top->axi_arlen, top->axi_arsize, top->axi_arburst, top->axi_arlock,
         top->axi_arcache, top->axi_arprot});
  for (int s = 0; s < kShards; s++)
    watch(watch_remap[s], (top->remap_req_valid >> s) & 1, shards[s].req_ready,
          {(top->remap_req_tag >> (8 * s)) & 0xFF, top->remap_req_lpn[s], top->remap_req_src_ppa[s],
           top->remap_req_dst_ppa[s]});

  // Master rules of the read channel and the fence
  if (now > reset_release_cycle + 1 && !top->axi_rready) fail("axi_rready low out of reset");
  if (fence_prev && fence_ack_prev && top->fence_req) fail("fence_req still high in the cycle after its acknowledge");
  if (fence_prev && !fence_ack_prev && !top->fence_req) fail("fence_req fell before its acknowledge");
}

// Take the transfers after the clock edge

void Models::update() {
  uint64_t now = env.cycle;
  bool moved = false;
  if (leak_pending && now >= no_new_requests_from) leak_frozen_grants();

  // APB
  if (apb_phase == 1) {
    apb_phase = 2;
  } else if (t.apb) {
    ApbOp op = apb_queue.front();
    apb_queue.pop_front();
    apb_phase = 0;
    apb_last = ApbAccess{op.write, op.addr, op.data, op.strobe, t.prdata, t.pslverr, now};
    if (op.write && !t.pslverr && op.addr >= reg::kFloorLo && op.addr < reg::kFloorLo + 32 && (op.addr & 7) == 4)
      floors_written |= 1u << ((op.addr - reg::kFloorLo) / 8);
    for (Observer* observer : observers) observer->apb_access(apb_last);
    if (op.done) op.done(apb_last);
    moved = true;
  }

  // Releases
  for (int s = 0; s < kShards; s++) {
    if (!t.rel[s]) continue;
    Shard& shard = shards[s];
    QueuedRelease queued = shard.releases.front();
    shard.releases.pop_front();
    shard.rel_offer = false;
    queued.release.cycle = now;
    if (!queued.injected) {
      ppa_released(queued.release.ppa);
      if (!shard.journal.empty() && queued.release.seq >= shard.journal.front().seq) {
        uint64_t index = queued.release.seq - shard.journal.front().seq;
        if (index < shard.journal.size()) shard.journal[index].pending_releases--;
      }
    }
    if (queued.release.reason == kRetired) bad_expected[s].push_back(queued.release.ppa);
    shard.max_rel_seq = std::max(shard.max_rel_seq, queued.release.seq);
    stats.releases++;
    for (Observer* observer : observers) observer->release_taken(s, queued.release);
    moved = true;
  }

  // Seal
  if (t.seal) {
    Seal item = seals.front();
    seals.pop_front();
    seal_offer = false;
    item.cycle = now;
    sbs[item.sb].count += (int32_t)item.count;
    stats.seals++;
    for (Observer* observer : observers) observer->seal_taken(item);
    moved = true;
  }

  // Free output
  if (top->free_valid && (!free_prev || free_prev_sb != t.free_sb))
    for (Observer* observer : observers) observer->free_offered((uint16_t)t.free_sb, now);
  free_prev = top->free_valid && !t.free;
  free_prev_sb = t.free_sb;
  if (t.free) {
    uint32_t sb = t.free_sb;
    auto it = std::find(free_pool.begin(), free_pool.end(), (uint16_t)sb);
    if (it == free_pool.end()) {
      fail("free output offered superblock %u, which is not FREE (allocator holds %s)", sb,
           state_name(sbs[sb].state));
    } else {
      if (it != free_pool.begin())
        fail("free output offered superblock %u ahead of superblock %u, out of FIFO order", sb, free_pool.front());
      free_pool.erase(it);
    }
    Superblock& block = sbs[sb];
    block.state = kOpen;
    block.granted = 0;
    block.unreleased = 0;
    block.summary.assign(plan.sb_pages, kNone);
    if (gc_open < 0) {
      gc_open = sb;
      gc_next = 0;
    } else {
      host_open.push_back(sb);
      host_next.push_back(0);
    }
    stats.frees++;
    for (Observer* observer : observers) observer->free_taken((uint16_t)sb, now);
    moved = true;
  }

  // GC PPA grant
  if (t.grant) {
    grant_offer = false;
    Superblock& block = sbs[sb_of(grant_ppa)];
    block.granted++;
    block.unreleased++;
    ppa_state(grant_ppa, frozen && !leak_pending ? kLeaked : kGcGranted);
    gc_next++;
    if (gc_next >= plan.sb_pages) seal((uint32_t)gc_open);
    stats.grants++;
    for (Observer* observer : observers) observer->grant_taken(grant_ppa, now);
    moved = true;
  }

  // Bad-page output
  if (t.bad) {
    bool found = false;
    for (auto& queue : bad_expected)
      if (!queue.empty() && queue.front() == t.bad_ppa) {
        queue.pop_front();
        found = true;
        break;
      }
    if (!found) fail("bad-page output gave PPA 0x%08x, which no lane or failed copy put there next", t.bad_ppa);
    stats.bad++;
    for (Observer* observer : observers) observer->bad_taken(t.bad_ppa, now);
    moved = true;
  }

  // Flash command
  if (t.fcmd) {
    const FlashCommand& command = t.command;
    for (const FlashJob& job : flash_jobs)
      if (!job.injected && job.epoch == epoch && job.command.tag == command.tag)
        fail("flash tag 0x%x used again while outstanding", command.tag);
    uint32_t latency = 0;
    if (command.op == kLoadP2l) {
      if (command.tag != kTagLoadP2l || offset_of(command.src) || command.dst)
        fail("LOAD_P2L with tag 0x%x src 0x%08x dst 0x%08x", command.tag, command.src, command.dst);
      latency = env.knobs.flash.load_latency;
      stats.loads++;
    } else if (command.op == kErase) {
      if (command.tag != kTagErase || offset_of(command.src) || command.dst)
        fail("ERASE with tag 0x%x src 0x%08x dst 0x%08x", command.tag, command.src, command.dst);
      erase_safety(sb_of(command.src));
      latency = env.knobs.flash.erase_latency;
      stats.erases++;
    } else if (command.op == kCopy) {
      // Count the entries known to be in use, a lower bound of the collector's own
      std::set<uint16_t> used = {command.tag};
      for (const FlashJob& job : flash_jobs)
        if (!job.injected && job.epoch == epoch && job.command.op == kCopy) used.insert(job.command.tag);
      for (int s = 0; s < kShards; s++)
        for (const auto& pending : shards[s].pending_tags)
          if (pending.second == epoch) used.insert(pending.first);
      if (command.tag >= 0x100) fail("COPY tag 0x%x outside the in-flight entries", command.tag);
      if (used.size() > max_inflight)
        fail("COPY tag 0x%x makes %zu in-flight entries with MAX_INFLIGHT %u", command.tag, used.size(), max_inflight);
      auto it = ppas.find(command.dst);
      if (it == ppas.end() || it->second.state != kGcGranted || it->second.epoch != epoch)
        fail("COPY to 0x%08x, which is not a granted and unused destination", command.dst);
      else
        it->second.state = kGcCopying;
      const Superblock& source = sbs[sb_of(command.src)];
      if (source.state != kSealed || source.erasing || offset_of(command.src) >= plan.sb_pages)
        fail("COPY from 0x%08x, in superblock %u held %s", command.src, sb_of(command.src), state_name(source.state));
      latency = env.knobs.flash.copy_latency + rng.uniform(0, env.knobs.flash.copy_spread);
      stats.copies++;
    } else {
      fail("flash op %u is not defined", command.op);
    }
    FlashJob job;
    job.command = command;
    job.due = now + std::max(1u, latency);
    job.epoch = epoch;
    flash_jobs.push_back(job);
    for (Observer* observer : observers) observer->flash_command(command);
    moved = true;
  }

  // Flash completion
  if (t.fcpl) {
    FlashJob job = flash_jobs[cpl_job];
    flash_jobs.erase(flash_jobs.begin() + cpl_job);
    cpl_job = -1;
    FlashCompletion completion{job.command.tag, job.status, now};
    bool live = !job.injected && job.epoch == epoch && !frozen;
    if (!job.injected && job.epoch != epoch) {
      bool reused = false;
      for (const FlashJob& other : flash_jobs)
        if (!other.injected && other.epoch == epoch && other.command.tag == job.command.tag) reused = true;
      if (!reused) expect_logged(kUnknownFtag, job.command.tag);
    }
    if (!job.injected) {
      const FlashCommand& command = job.command;
      if (command.op == kCopy) {
        auto it = ppas.find(command.dst);
        if (!live) {
          if (it != ppas.end() && it->second.state == kGcCopying) it->second.state = kLeaked;
        } else if (job.status == kPass) {
          if (it != ppas.end()) it->second.state = kGcCopied;
        } else {
          ppa_released(command.dst);
          if (job.status == kReadFail)
            expect_logged(kCopyReadFail, command.src);
          else
            bad_expected[kShards].push_back(command.dst);
        }
      } else if (command.op == kLoadP2l) {
        if (live && job.status != kPass) expect_logged(kP2lFail, sb_of(command.src));
      } else if (command.op == kErase) {
        Superblock& block = sbs[sb_of(command.src)];
        block.erasing = false;
        if (!live) {
          block.state = kAbsent;
          block.declared = false;
        } else if (job.status == kPass) {
          block.state = kFree;
          block.count = 0;
          block.granted = 0;
          block.unreleased = 0;
          block.summary.assign(plan.sb_pages, kNone);
          free_pool.push_back((uint16_t)sb_of(command.src));
        } else {
          block.state = kBad;
          stats.erase_fails++;
          expect_logged(kEraseFailError, sb_of(command.src));
        }
      }
    }
    for (Observer* observer : observers) observer->flash_completion(completion);
    moved = true;
  }

  // Remap requests
  for (int s = 0; s < kShards; s++) {
    if (!t.req[s]) continue;
    Shard& shard = shards[s];
    const RemapRequest& request = t.request[s];
    const ShardKnobs& k = env.knobs.shard[s];
    if (shard.pending_tags.count(request.tag) && shard.pending_tags[request.tag] == epoch)
      fail("remap tag 0x%02x on shard %d used again before its answer", request.tag, s);
    shard.pending_tags[request.tag] = epoch;
    uint32_t lpn = global_lpn(s, request.lpn);
    auto it = ppas.find(request.dst);
    bool bad_args = request.src == request.dst || request.src == kNone || request.dst == kNone;
    if (request.lpn >= shard.l2p.size()) fail("remap of shard %d LPN 0x%x outside the table", s, request.lpn);
    if (!bad_args) {
      if (it == ppas.end() || it->second.state != kGcCopied || it->second.epoch != epoch)
        fail("remap to PPA 0x%08x, which holds no passed copy", request.dst);
      auto held = content.find(request.dst);
      if (held == content.end() || held->second.lpn != lpn)
        fail("remap of LPN 0x%08x to PPA 0x%08x, which holds %s", lpn, request.dst,
             held == content.end() ? "no data" : describe(held->second).c_str());
    }
    if (bad_args || k.force_result == kError) {
      QueuedAnswer answer;
      answer.answer.tag = request.tag;
      answer.answer.result = kError;
      answer.src = request.src;
      answer.dst = request.dst;
      answer.epoch = epoch;
      answer.due = now + rng.uniform(1, std::max(1u, k.answer_delay_max));
      shard.answers.push_back(answer);
      if (it != ppas.end() && it->second.state == kGcCopied) it->second.state = kGcRemapping;
    } else if (request.lpn < shard.l2p.size()) {
      Record record;
      record.seq = shard.next_seq++;
      record.type = 1;
      record.cycle = now;
      record.lpns.push_back(request.lpn);
      record.ppas = {request.src, request.dst};
      record.forced_drop = k.force_result == kDropped;
      record.tag = request.tag;
      record.epoch = epoch;
      record.durable = std::max(shard.last_durable, now + 1);
      shard.last_durable = record.durable;
      record.apply = now + rng.uniform(1, std::max(1u, k.answer_delay_max));
      shard.journal.push_back(record);
      if (it != ppas.end()) it->second.state = kGcRemapping;
    }
    stats.remaps++;
    for (Observer* observer : observers) observer->remap_request(s, request);
    moved = true;
  }

  // Remap answers
  for (int s = 0; s < kShards; s++) {
    if (!t.rsp[s]) continue;
    Shard& shard = shards[s];
    QueuedAnswer answer = shard.answers.front();
    shard.answers.pop_front();
    shard.rsp_offer = false;
    answer.answer.cycle = now;
    if (!answer.injected) {
      auto pending = shard.pending_tags.find(answer.answer.tag);
      bool reused = pending != shard.pending_tags.end() && pending->second == epoch && answer.epoch != epoch;
      if (pending != shard.pending_tags.end() && pending->second == answer.epoch) shard.pending_tags.erase(pending);
      bool live = answer.epoch == epoch && !frozen;
      if (answer.epoch != epoch && !reused) expect_logged(kUnknownRtag, ((uint32_t)s << 8) | answer.answer.tag);
      if (answer.answer.result == kLanded) stats.landed++;
      if (answer.answer.result == kDropped) stats.dropped++;
      if (answer.answer.result == kError) {
        stats.errors++;
        auto it = ppas.find(answer.dst);
        bool owned = it != ppas.end() && it->second.state == kGcRemapping;
        if (live && owned) {
          ppa_released(answer.dst);
          expect_logged(kRemapError, answer.src);
        } else if (owned) {
          it->second.state = kLeaked;
        }
      }
    }
    for (Observer* observer : observers) observer->remap_answer(s, answer.answer);
    moved = true;
  }

  // Read fence
  if (t.fence_rise) {
    fence_pending = true;
    fence_due = now + rng.uniform(env.knobs.fence.delay_min, env.knobs.fence.delay_max);
    stats.fences++;
    for (Observer* observer : observers) observer->fence_request(now);
  }
  if (t.fence_ack) {
    fence_pending = false;
    erase_fenced = true;
    for (Observer* observer : observers) observer->fence_ack(now);
    moved = true;
  }
  // Keep the value sampled before the edge, as the rise is judged on it
  fence_prev = t.fence_req;
  fence_ack_prev = t.fence_ack;

  // AXI read address
  if (t.ar) {
    const AxiRead& read = t.read;
    const DramKnobs& k = env.knobs.dram;
    if (top->axi_arsize != 4 || top->axi_arburst != 1 || top->axi_arcache != 3 || top->axi_arprot != 0 ||
        top->axi_arlock != 0)
      fail("AR id %u with size %u burst %u cache %u prot %u lock %u", read.id, top->axi_arsize, top->axi_arburst,
           top->axi_arcache, top->axi_arprot, top->axi_arlock);
    if (read.addr & 15) fail("AR id %u address 0x%010" PRIx64 " not aligned to 16 bytes", read.id, read.addr);
    if ((read.addr & 0xFFF) + 16ull * (read.len + 1) > 4096)
      fail("AR id %u address 0x%010" PRIx64 " length %u crosses 4 KiB", read.id, read.addr, read.len + 1);
    if (read_ids.count(read.id)) fail("AR id %u used again before its last beat", read.id);
    if (reads.size() >= 16) fail("AR id %u with 16 reads outstanding", read.id);
    if (read.id < 4) {
      if (read.len != 7 || read.addr < env.p2l_buf || read.addr + 128 > env.p2l_buf + 4ull * plan.sb_pages)
        fail("summary read id %u at 0x%010" PRIx64 " length %u outside the summary buffer", read.id, read.addr,
             read.len + 1);
    } else {
      bool inside = false;
      for (int s = 0; s < kShards; s++)
        if (read.addr >= env.l2p_base[s] && read.addr < env.l2p_base[s] + 4ull * shards[s].l2p.size()) inside = true;
      if (read.len != 0 || !inside)
        fail("L2P read id %u at 0x%010" PRIx64 " length %u outside every table", read.id, read.addr, read.len + 1);
    }
    ReadJob job;
    job.read = read;
    job.due = now + k.latency + rng.uniform(0, k.latency_spread);
    bool error = rng.chance(k.error_probability);
    for (const auto& range : k.error_ranges)
      if (read.addr <= range.second && read.addr + 16ull * (read.len + 1) - 1 >= range.first) error = true;
    job.resp = error ? 2 : 0;
    if (error) {
      if (read.id < 4)
        expect_logged(kAxiRead, (uint32_t)read.addr);
      else
        for (int s = 0; s < kShards; s++)
          if (read.addr >= env.l2p_base[s] && read.addr < env.l2p_base[s] + 4ull * shards[s].l2p.size())
            expect_logged_beat(kAxiRead, global_lpn(s, (uint32_t)((read.addr - env.l2p_base[s]) / 4)));
    }
    reads.push_back(job);
    read_ids.insert(read.id);
    stats.ar++;
    for (Observer* observer : observers) observer->axi_read(read);
    moved = true;
  }

  // AXI read data
  if (t.r) {
    ReadJob& job = reads[beat_job];
    beat.cycle = now;
    job.beat++;
    if (beat.last) {
      read_ids.erase(job.read.id);
      reads.erase(reads.begin() + beat_job);
    }
    beat_job = -1;
    r_offer = false;
    stats.beats++;
    for (Observer* observer : observers) observer->axi_beat(beat);
    moved = true;
  }

  // Background work of the shards, flash and firmware
  for (int s = 0; s < kShards; s++) {
    Shard& shard = shards[s];
    const ShardKnobs& k = env.knobs.shard[s];
    if (traffic && k.write_interval && now >= shard.next_write) {
      host_write(s);
      shard.next_write = now + rng.uniform(1, 2 * k.write_interval);
    }
    apply_due(s);
    if (mounted && k.checkpoint_interval && now >= shard.next_checkpoint) {
      if (shard.next_checkpoint) do_checkpoint(s);
      shard.next_checkpoint = now + rng.uniform(k.checkpoint_interval / 2, k.checkpoint_interval * 3 / 2);
    }
  }
  for (FlashJob& job : flash_jobs)
    if (!job.done && job.due <= now) flash_due(job);
  for (size_t i = 0; i < head_writes.size();) {
    if (head_writes[i].first > now || in_reset) {
      i++;
      continue;
    }
    int s = head_writes[i].second.first;
    uint64_t head = head_writes[i].second.second;
    apb_queue.push_back(ApbOp{true, reg::head_seq_lo(s), (uint32_t)head, 0xF, nullptr});
    apb_queue.push_back(ApbOp{true, (uint16_t)(reg::head_seq_lo(s) + 4), (uint32_t)(head >> 32), 0xF, nullptr});
    head_writes.erase(head_writes.begin() + i);
  }

  // Poll the error log
  const FirmwareKnobs& firmware = env.knobs.firmware;
  if (mounted && !in_reset && firmware.errlog_poll && now >= next_errlog_poll && !errlog_polling) {
    errlog_polling = true;
    next_errlog_poll = now + firmware.errlog_poll;
    apb_queue.push_back(ApbOp{false, reg::kErrlogStatus, 0, 0, [this](const ApbAccess& status) {
                                uint32_t held = status.rdata & 0x1F;
                                if (status.rdata & 0x100) errlog_overflow = true;
                                for (uint32_t i = 0; i < held; i++) {
                                  auto entry = std::make_shared<ErrlogEntry>();
                                  apb_queue.push_back(ApbOp{false, reg::kErrlogHead0, 0, 0,
                                                            [entry](const ApbAccess& a) { entry->code = a.rdata & 0x1F; }});
                                  apb_queue.push_back(ApbOp{false, reg::kErrlogHead1, 0, 0,
                                                            [this, entry](const ApbAccess& a) {
                                                              entry->detail = a.rdata;
                                                              errlog_seen.push_back(*entry);
                                                            }});
                                  apb_queue.push_back(ApbOp{true, reg::kErrlogPop, 1, 0xF, nullptr});
                                }
                                apb_queue.push_back(
                                    ApbOp{true, reg::kErrlogPop, 2, 0xF, [this](const ApbAccess&) { errlog_polling = false; }});
                              }});
  }

  if (moved) last_progress = now;
  for (Observer* observer : observers) observer->cycle_end(now);
  if (now >= next_report) {
    progress();
    next_report = now + 50000;
  }
}

void Models::progress() {
  env.report.note("commits %" PRIu64 " releases %" PRIu64 " seals %" PRIu64 " frees %" PRIu64 " copies %" PRIu64
                  " landed %" PRIu64 " dropped %" PRIu64 " erases %" PRIu64 " free pool %zu",
                  stats.commits, stats.releases, stats.seals, stats.frees, stats.copies, stats.landed, stats.dropped,
                  stats.erases, free_pool.size());
}

void Models::cycle() {
  drive();
  top->clk = 0;
  top->eval();
  env.report.cycle = env.cycle;
  sample();
  top->clk = 1;
  top->eval();
  update();
}

void Models::start_traffic(bool on) {
  traffic = on;
  for (int s = 0; s < kShards; s++) shards[s].next_write = env.cycle + rng.uniform(1, 50);
}

// Cut and replay

CutImage Models::cut() const {
  CutImage image;
  image.cycle = env.cycle;
  for (int s = 0; s < kShards; s++) {
    const Shard& shard = shards[s];
    image.shard[s].head_seq = shard.head;
    image.shard[s].checkpoint = shard.checkpoint;
    image.shard[s].versions = shard.checkpoint_versions;
    for (const Record& record : shard.journal) {
      if (record.durable > env.cycle) break;
      CutImage::Record copy;
      copy.seq = record.seq;
      copy.type = record.type;
      copy.lpns = record.lpns;
      copy.ppas = record.ppas;
      copy.versions = record.versions;
      copy.reason = record.reason;
      copy.forced_drop = record.forced_drop;
      copy.cycle = record.cycle;
      image.shard[s].journal.push_back(copy);
    }
  }
  for (uint16_t sb : declared) {
    const Superblock& block = sbs[sb];
    if (block.erased_once) {
      image.erased.insert(sb);
      image.erase_cycle[sb] = block.erase_cycle;
    }
  }
  for (int sb = 0; sb < kSuperblocks; sb++)
    if (sbs[sb].erased_once && !sbs[sb].declared) {
      image.erased.insert(sb);
      image.erase_cycle[sb] = sbs[sb].erase_cycle;
    }
  return image;
}

ReplayResult Models::replay(const CutImage& image, int s) const {
  ReplayResult result;
  const CutImage::Shard& shard = image.shard[s];
  result.l2p = shard.checkpoint;
  result.versions = shard.versions;
  auto out = [&](uint32_t ppa, uint8_t reason, const CutImage::Record& record) {
    Release r;
    r.ppa = ppa;
    r.reason = reason;
    r.seq = record.seq;
    r.cycle = record.cycle;
    result.releases.push_back(r);
  };
  for (const CutImage::Record& record : shard.journal) {
    if (record.type == 0) {
      for (size_t i = 0; i < record.lpns.size(); i++) {
        uint32_t local = record.lpns[i];
        uint32_t old = result.l2p[local];
        result.l2p[local] = record.ppas[i];
        result.versions[local] = record.versions[i];
        if (old != kNone && old != record.ppas[i]) out(old, kOverwritten, record);
      }
    } else if (record.type == 1) {
      uint32_t local = record.lpns[0];
      if (!record.forced_drop && result.l2p[local] == record.ppas[0]) {
        result.l2p[local] = record.ppas[1];
        out(record.ppas[0], kGcSource, record);
      } else {
        out(record.ppas[1], kGcDropped, record);
      }
    } else {
      for (uint32_t ppa : record.ppas) out(ppa, record.reason, record);
    }
  }
  return result;
}

int Models::check_cut(const CutImage& image) {
  int found = 0;
  Reporter& report = env.report;
  auto corruption = [&](const char* fmt, ...) __attribute__((format(printf, 2, 3))) {
    found++;
    report.errors++;
    if (report.errors > report.max_errors || report.halted) return;
    char text[1024];
    va_list args;
    va_start(args, fmt);
    vsnprintf(text, sizeof(text), fmt, args);
    va_end(args);
    printf("FAIL data corruption seed=%" PRIu64 " cycle=%" PRIu64 " %s\n", env.seed, image.cycle, text);
    fflush(stdout);
  };
  std::unordered_map<uint32_t, uint32_t> owner;
  for (int s = 0; s < kShards; s++) {
    ReplayResult result = replay(image, s);
    for (uint32_t local = 0; local < result.l2p.size(); local++) {
      uint32_t ppa = result.l2p[local];
      if (ppa == kNone) continue;
      uint32_t lpn = global_lpn(s, local);
      uint32_t sb = sb_of(ppa);
      auto held = content.find(ppa);
      MuData data = held == content.end() ? MuData{kNone, 0} : held->second;
      if (data.lpn != lpn || data.version != result.versions[local]) {
        auto erased = image.erase_cycle.find(sb);
        if (erased != image.erase_cycle.end())
          corruption("shard %d LPN 0x%08x maps to PPA 0x%08x in superblock %u, erased at cycle %" PRIu64
                     ", which holds %s",
                     s, lpn, ppa, sb, erased->second, describe(data).c_str());
        else
          corruption("shard %d LPN 0x%08x maps to PPA 0x%08x, which holds %s where version %" PRIu64 " is due", s, lpn,
                     ppa, describe(data).c_str(), result.versions[local]);
      }
      auto previous = owner.find(ppa);
      if (previous != owner.end())
        corruption("PPA 0x%08x mapped twice, by LPN 0x%08x and LPN 0x%08x", ppa, previous->second, lpn);
      owner[ppa] = lpn;
    }
    for (const Release& r : result.releases) {
      auto erased = image.erase_cycle.find(sb_of(r.ppa));
      if (erased != image.erase_cycle.end() && r.cycle < erased->second)
        corruption("shard %d replay releases PPA 0x%08x (record 0x%" PRIx64 " of cycle %" PRIu64
                   ") of superblock %u, erased at cycle %" PRIu64,
                   s, r.ppa, r.seq, r.cycle, sb_of(r.ppa), erased->second);
    }
  }
  return found;
}

// End-of-test checks on the models

void Models::final_checks() {
  // Every mapped PPA is mapped by exactly one LPN and holds its data
  std::unordered_map<uint32_t, uint32_t> owner;
  size_t mapped_entries = 0;
  for (int s = 0; s < kShards; s++) {
    const Shard& shard = shards[s];
    for (uint32_t local = 0; local < shard.l2p.size(); local++) {
      uint32_t ppa = shard.l2p[local];
      if (ppa == kNone) continue;
      mapped_entries++;
      uint32_t lpn = global_lpn(s, local);
      auto info = ppas.find(ppa);
      if (info == ppas.end() || info->second.state != kMapped)
        fail("shard %d LPN 0x%08x maps to PPA 0x%08x, which the ledger holds in state %d", s, lpn, ppa,
             info == ppas.end() ? -1 : info->second.state);
      auto held = content.find(ppa);
      if (held == content.end() || held->second.lpn != lpn || held->second.version != shard.version[local])
        fail("shard %d LPN 0x%08x maps to PPA 0x%08x, which holds %s where version %" PRIu64 " is due", s, lpn, ppa,
             held == content.end() ? "no data" : describe(held->second).c_str(), shard.version[local]);
      if (owner.count(ppa)) fail("PPA 0x%08x mapped by LPN 0x%08x and LPN 0x%08x", ppa, owner[ppa], lpn);
      owner[ppa] = lpn;
    }
  }

  // Every granted PPA is in exactly one final state
  std::map<uint32_t, uint32_t> live;
  size_t mapped_ledger = 0;
  for (const auto& entry : ppas) {
    uint8_t state = entry.second.state;
    if (state == kMapped) mapped_ledger++;
    if (state != kReleased) live[sb_of(entry.first)]++;
    if (state != kMapped && state != kReleased && state != kLeaked)
      fail("PPA 0x%08x left in state %u after the drain", entry.first, state);
  }
  if (mapped_ledger != mapped_entries)
    fail("ledger holds %zu mapped PPAs, the L2P tables %zu entries", mapped_ledger, mapped_entries);
  for (uint16_t sb : declared) {
    const Superblock& block = sbs[sb];
    if (block.erasing) continue;
    if (block.unreleased != live[sb])
      fail("superblock %u: %u unreleased PPAs counted, %u in the ledger", sb, block.unreleased, live[sb]);
  }
  for (int i = 0; i <= kShards; i++)
    if (!bad_expected[i].empty())
      fail("%zu PPAs never left the bad-page output, first 0x%08x", bad_expected[i].size(), bad_expected[i].front());
}

}  // namespace bench
}  // namespace gc
}  // namespace bza
