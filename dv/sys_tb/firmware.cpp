// Firmware, power cuts, collector resets and end checks

#include <algorithm>
#include <cinttypes>

#include "bench.h"
#include "bza_awc_regs.h"
#include "bza_gc_regs.h"
#include "crc32c.h"

namespace bza {
namespace sys {

namespace {

constexpr uint32_t kStateFree = 1;
constexpr uint32_t kStateOpen = 2;
constexpr uint32_t kStateSealed = 3;
constexpr uint32_t kStateBad = 7;
constexpr uint32_t kOpRead = 0;
constexpr uint32_t kOpSet = 1;
constexpr uint32_t kOpWrite = 2;

const char* state_name(uint32_t state) {
  static const char* names[] = {"ABSENT", "FREE", "OPEN", "SEALED", "VICTIM", "ERASING", "STUCK", "BAD"};
  return names[state & 7];
}

uint32_t beats_crc(const std::vector<Beat>& beats, size_t count) {
  std::vector<uint8_t> bytes;
  bytes.reserve(16 * count);
  for (size_t i = 0; i < count; i++)
    for (int word = 0; word < 4; word++)
      for (int byte = 0; byte < 4; byte++) bytes.push_back((beats[i].w[word] >> (8 * byte)) & 0xFF);
  return crc32c(bytes.data(), bytes.size());
}

uint32_t table_at(const Table& table, uint32_t lpn) {
  auto it = table.find(lpn);
  return it == table.end() ? kNone : it->second;
}

}  // namespace

// Journal records as firmware reads them

uint32_t implied_length(const Beat& header) {
  uint32_t type = (header.w[0] >> 8) & 3;
  uint32_t count = (header.w[0] >> 24) & 0x3F;
  uint32_t aux = header.w[1];
  if (type == kRecCommit) {
    uint32_t offset = aux & 31;
    if (count < 1 || count > 32 || offset + count > 32) return 0;
    return 2 + ((offset + count - 1) >> 2) - (offset >> 2) + 1;
  }
  if (type == kRecGc) return 3;
  if (type == kRecRelease) {
    uint32_t length = 2 + (aux & 0xF) + ((aux >> 4) & 0xFFF) + ((aux >> 16) & 0xF);
    return length <= kSummaryReserve ? length : 0;
  }
  return 0;
}

// Read the record at an offset with the checks of replay, in their order
bool read_record(const Memory& memory, uint64_t jnl_base, uint32_t offset, uint64_t seq, RingRecord* record,
                 uint32_t* reason) {
  Beat header = memory.read_beat(jnl_base + 16ull * offset);
  uint32_t type = (header.w[0] >> 8) & 3;
  uint32_t length = (header.w[0] >> 12) & 0xFFF;
  uint64_t found = header.w[2] | ((uint64_t)header.w[3] << 32);
  *reason = 0;
  if ((header.w[0] & 0xFF) != 0xA7)
    *reason = 1;
  else if (type == 0)
    *reason = 2;
  else if (length != implied_length(header))
    *reason = 3;
  else if (found != seq)
    *reason = 4;
  if (*reason) return false;
  record->beats.clear();
  for (uint32_t i = 0; i < length; i++)
    record->beats.push_back(memory.read_beat(jnl_base + 16ull * ((offset + i) % kRingBeats)));
  const Beat& last = record->beats.back();
  if (last.w[0] != beats_crc(record->beats, length - 1) || last.w[1] || last.w[2] || last.w[3]) {
    *reason = 5;
    return false;
  }
  record->offset = offset;
  record->length = length;
  record->seq = seq;
  record->type = type;
  record->flags = (header.w[0] >> 10) & 3;
  record->count = (header.w[0] >> 24) & 0x3F;
  record->aux = header.w[1];
  return true;
}

Walk walk_ring(const Memory& memory, uint64_t jnl_base, uint32_t head_off, uint64_t head_seq) {
  Walk walk;
  uint32_t offset = head_off;
  uint64_t seq = head_seq;
  uint32_t distance = 0;
  while (true) {
    RingRecord record;
    uint32_t reason = 0;
    if (distance >= kRingBeats) {
      reason = 3;
    } else if (read_record(memory, jnl_base, offset, seq, &record, &reason) && distance + record.length > kRingBeats) {
      reason = 3;
    }
    if (reason) {
      walk.reason = reason;
      break;
    }
    distance += record.length;
    offset = (offset + record.length) % kRingBeats;
    seq++;
    walk.records.push_back(std::move(record));
  }
  walk.stop_off = offset;
  walk.stop_seq = seq;
  return walk;
}

// Apply one record to a table as replay does, with its releases
void apply_record(Table& table, const RingRecord& record, std::vector<Release>* releases) {
  if (record.type == kRecCommit) {
    uint32_t offset = record.aux & 31;
    for (uint32_t i = 0; i < record.count; i++) {
      uint32_t mu = offset + i;
      uint32_t ppa = record.beats[1 + (mu >> 2) - (offset >> 2)].w[mu & 3];
      uint32_t lpn = record.aux + i;
      uint32_t old = table_at(table, lpn);
      if (releases && old != kNone && old != ppa) releases->push_back(Release{old, kRelOverwritten, record.seq});
      table[lpn] = ppa;
    }
  } else if (record.type == kRecGc) {
    uint32_t src = record.beats[1].w[0];
    uint32_t dst = record.beats[1].w[1];
    if (table_at(table, record.aux) == src) {
      table[record.aux] = dst;
      if (releases) releases->push_back(Release{src, kRelGcSource, record.seq});
    } else if (releases) {
      releases->push_back(Release{dst, kRelGcDropped, record.seq});
    }
  } else if (releases) {
    static const uint32_t reasons[3] = {kRelRetired, kRelRolledBack, kRelGcDropped};
    uint32_t sections[3] = {record.aux & 0xF, (record.aux >> 4) & 0xFFF, (record.aux >> 16) & 0xF};
    uint32_t index = 1;
    for (int section = 0; section < 3; section++)
      for (uint32_t beat = 0; beat < sections[section]; beat++, index++)
        for (uint32_t lane = 0; lane < 4; lane++)
          if (record.beats[index].w[lane] != kNone)
            releases->push_back(Release{record.beats[index].w[lane], reasons[section], record.seq});
  }
}

// APB accesses, stepping the clock until each ends

uint32_t Bench::apb_transfer(ApbMaster& master, bool write, uint16_t addr, uint32_t data, bool* slverr) {
  master = ApbMaster{};
  master.phase = 1;
  master.write = write;
  master.addr = addr;
  master.data = data;
  run_until([&] { return master.done; }, 100, "an APB access");
  if (slverr) *slverr = master.slverr;
  return master.rdata;
}

uint32_t Bench::awc_read(int shard, uint16_t addr) {
  return apb_transfer(shards[shard]->apb, false, addr, 0, nullptr);
}

void Bench::awc_write(int shard, uint16_t addr, uint32_t data) {
  bool slverr = false;
  apb_transfer(shards[shard]->apb, true, addr, data, &slverr);
  if (slverr) report.fail("shard %d APB write of 0x%08x to 0x%03x answered PSLVERR", shard, data, addr);
}

uint64_t Bench::awc_read64(int shard, uint16_t lo) {
  uint64_t low = awc_read(shard, lo);
  return low | ((uint64_t)awc_read(shard, lo + 4) << 32);
}

uint32_t Bench::gc_read(uint16_t addr) { return apb_transfer(gc_apb_, false, addr, 0, nullptr); }

void Bench::gc_write(uint16_t addr, uint32_t data) {
  bool slverr = false;
  apb_transfer(gc_apb_, true, addr, data, &slverr);
  if (slverr) report.fail("collector APB write of 0x%08x to 0x%03x answered PSLVERR", data, addr);
}

void Bench::gc_write64(uint16_t lo, uint64_t value) {
  gc_write(lo, (uint32_t)value);
  gc_write(lo + 4, (uint32_t)(value >> 32));
}

uint32_t Bench::table_op(uint32_t op, uint32_t sb, uint32_t state, int32_t arg) {
  gc_write(BZA_GC_REG_TBL_ARG, (uint32_t)arg & 0x3FFFFF);
  gc_write(BZA_GC_REG_TBL_CMD, (sb & 0xFFF) | ((state & 7) << 12) | ((op & 3) << 16));
  uint32_t result = BZA_GC_TBL_RESULT_BUSY_MASK;
  uint64_t start = cycle;
  while (ok() && (result & BZA_GC_TBL_RESULT_BUSY_MASK)) {
    result = gc_read(BZA_GC_REG_TBL_RESULT);
    if ((result & BZA_GC_TBL_RESULT_BUSY_MASK) && cycle - start > 80) {
      report.fail("TBL_RESULT still BUSY %" PRIu64 " cycles after TBL_CMD for superblock %u", cycle - start, sb);
      break;
    }
  }
  return result;
}

// Reset both blocks, and hold the collector's inputs from its sweep on

void Bench::power_up() {
  top->clk = 0;
  top->awc_rst_n = 1;
  top->gc_rst_n = 1;
  top->eval();
  top->awc_rst_n = 0;
  top->gc_rst_n = 0;
  top->eval();
  resetting_awc = resetting_gc = true;
  uint32_t cycles = rng.uniform(4, 20);
  for (uint32_t i = 0; i < cycles; i++) step();
  resetting_awc = resetting_gc = false;
  last_progress_mark();
  gc_write(BZA_GC_REG_CTRL, BZA_GC_CTRL_HOLD_MASK);
}

// Place the working sets and map every LPN into prefilled superblocks

void Bench::mount() {
  std::set<uint32_t> used;
  auto pick_sb = [&] {
    uint32_t sb;
    do {
      sb = rng.uniform(1, kBlocks - 2);
    } while (used.count(sb));
    used.insert(sb);
    return sb;
  };
  std::vector<uint32_t> globals;
  for (auto& shard : shards) {
    std::set<uint32_t> picked;
    while (picked.size() < knobs.chunks) picked.insert(rng.uniform(0, 0xFFFFF));
    shard->chunks.assign(picked.begin(), picked.end());
    for (uint32_t chunk : shard->chunks)
      for (uint32_t mu = 0; mu < 32; mu++) {
        uint32_t lpn = (chunk << 5) | mu;
        shard->lpns.push_back(lpn);
        globals.push_back(global_lpn(shard->index, lpn));
      }
  }
  for (size_t i = globals.size(); i > 1; i--) std::swap(globals[i - 1], globals[rng.uniform(0, (uint32_t)i - 1)]);

  // Prefilled superblocks, mixing the shards
  size_t next = 0;
  while (next < globals.size()) {
    uint32_t sb = pick_sb();
    Superblock& block = blocks_[sb];
    block.kind = Superblock::kHost;
    block.declared = true;
    block.sealed = true;
    block.summary.assign(knobs.sb_pages, kNone);
    for (uint32_t offset = 0; offset < knobs.sb_pages && next < globals.size(); offset++) {
      uint32_t global = globals[next++];
      uint32_t ppa = make_ppa(sb, offset);
      pages[ppa] = Page{true, true, global, 0};
      latest[global] = 0;
      block.summary[offset] = global;
      block.granted++;
      block.next_offset = offset + 1;
      Shard& shard = *shards[shard_of(global)];
      shard.copy[local_lpn(global)] = ppa;
    }
    block.owed = block.granted;
    block.programmed = block.granted;
    declared_.push_back(sb);
  }
  for (uint32_t i = 0; i < knobs.spare; i++) {
    uint32_t sb = pick_sb();
    blocks_[sb].declared = true;
    blocks_[sb].free_queued = true;
    free_expected_.push_back(sb);
    declared_.push_back(sb);
  }

  // Start a fresh journal on every shard
  for (auto& owned : shards) {
    Shard& shard = *owned;
    int s = shard.index;
    shard.model.reset(new RefModel(report));
    for (uint32_t lpn : shard.lpns) {
      memory->write_word(shard.l2p_base + 4ull * lpn, shard.copy[lpn]);
      shard.model->set_initial(lpn, shard.copy[lpn]);
    }
    awc_write(s, BZA_REG_L2P_BASE_LO, (uint32_t)shard.l2p_base & 0xFFFFF000u);
    awc_write(s, BZA_REG_L2P_BASE_HI, (uint32_t)(shard.l2p_base >> 32) & 0xFF);
    awc_write(s, BZA_REG_JNL_BASE_LO, (uint32_t)shard.jnl_base & 0xFFFFF000u);
    awc_write(s, BZA_REG_JNL_BASE_HI, (uint32_t)(shard.jnl_base >> 32) & 0xFF);
    awc_write(s, BZA_REG_HEAD_OFF, shard.head_off);
    awc_write(s, BZA_REG_HEAD_SEQ_LO, (uint32_t)shard.head_seq);
    awc_write(s, BZA_REG_HEAD_SEQ_HI, (uint32_t)(shard.head_seq >> 32));
    awc_write(s, BZA_REG_CTRL, BZA_CTRL_INIT_MASK);
    shard.model->start(shard.head_seq, shard.head_off, BZA_RETRY_LIMIT_RESET);
    shard.parse_off = shard.head_off;
  }
  for (int i = 0; i < 4; i++) step();
  std::vector<uint64_t> floors;
  for (auto& shard : shards) {
    uint64_t next_seq = awc_read64(shard->index, BZA_REG_NEXT_SEQ_LO);
    if (next_seq != shard->head_seq)
      report.fail("shard %d NEXT_SEQ 0x%" PRIx64 " after INIT, expected 0x%" PRIx64, shard->index, next_seq,
                  shard->head_seq);
    floors.push_back(next_seq - 1);
  }
  report.note("shards mounted: %zu LPNs in %zu prefilled superblocks, %u spare", globals.size(),
              declared_.size() - knobs.spare, knobs.spare);
  rebuild_gc_floors_ = floors;
  rebuild_gc("mount", true);
  for (auto& shard : shards) awc_write(shard->index, BZA_REG_CTRL, BZA_CTRL_INTAKE_EN_MASK);
  mounted = true;
}

// Expected count of a table entry: what is owed, less what the seal will add
int64_t Bench::expected_count(uint32_t sb) const {
  const Superblock& block = blocks_[sb];
  if (block.bad || block.free_queued || block.kind == Superblock::kUnused) return 0;
  return block.sealed ? block.owed : block.owed - (int64_t)block.granted;
}

// Write the whole table under HOLD, then the heads and the floors
//
// HOLD was written during the reset sweep, so no release or seal reaches the
// table before firmware has written it.
void Bench::rebuild_gc(const char* why, bool enable) {
  run_until([&] { return (gc_read(BZA_GC_REG_STATUS) & BZA_GC_STATUS_INIT_DONE_MASK) != 0; }, 4000,
            "STATUS.INIT_DONE");
  uint32_t id = gc_read(BZA_GC_REG_ID);
  if (id != BZA_GC_ID_VALUE) report.fail("collector ID reads 0x%08x", id);
  gc_write(BZA_GC_REG_CTRL, BZA_GC_CTRL_HOLD_MASK);
  gc_write(BZA_GC_REG_SB_PAGES, knobs.sb_pages);
  gc_write(BZA_GC_REG_GC_LOW, knobs.gc_low);
  gc_write(BZA_GC_REG_GC_HIGH, knobs.gc_high);
  gc_write(BZA_GC_REG_SETTLE, knobs.settle);
  gc_write(BZA_GC_REG_P2L_BUF_LO, (uint32_t)p2l_buf & 0xFFFFF000u);
  gc_write(BZA_GC_REG_P2L_BUF_HI, (uint32_t)(p2l_buf >> 32) & 0xFF);
  for (auto& shard : shards) {
    gc_write(BZA_GC_REG_L2P_BASE_LO(shard->index), (uint32_t)shard->l2p_base & 0xFFFFF000u);
    gc_write(BZA_GC_REG_L2P_BASE_LO(shard->index) + 4, (uint32_t)(shard->l2p_base >> 32) & 0xFF);
  }

  // FREE entries first, in the order their FIFO had
  std::deque<uint32_t> order = free_expected_;
  for (uint32_t sb : declared_)
    if (blocks_[sb].free_queued && std::find(order.begin(), order.end(), sb) == order.end()) order.push_back(sb);
  free_expected_ = order;
  std::vector<uint32_t> writes(order.begin(), order.end());
  for (uint32_t sb : declared_)
    if (!blocks_[sb].free_queued) writes.push_back(sb);
  int reported = 0;
  for (uint32_t sb : writes) {
    const Superblock& block = blocks_[sb];
    uint32_t state = block.bad ? kStateBad : block.free_queued ? kStateFree : block.sealed ? kStateSealed : kStateOpen;
    if (block.kind == Superblock::kUnused && !block.free_queued && !block.bad) state = kStateOpen;
    int64_t count = expected_count(sb);
    uint32_t result = table_op(kOpWrite, sb, state, (int32_t)count);
    int32_t seen = (int32_t)((result & 0x3FFFFF) << 10) >> 10;
    if (((result & BZA_GC_TBL_RESULT_REFUSED_MASK) || BZA_GC_FIELD_GET(result, BZA_GC_TBL_RESULT_STATE) != state ||
         seen != count) &&
        reported++ < 4)
      report.fail("writing superblock %u %s count %" PRId64 " gave TBL_RESULT 0x%08x", sb, state_name(state), count,
                  result);
  }

  // Heads and floors, then release the inputs
  for (auto& shard : shards) {
    gc_write64(BZA_GC_REG_HEAD_SEQ_LO(shard->index), shard->head_seq);
    gc_write64(BZA_GC_REG_FLOOR_LO(shard->index), rebuild_gc_floors_[shard->index]);
  }
  run_until([&] { return (gc_read(BZA_GC_REG_STATUS) & BZA_GC_STATUS_FLOORS_OK_MASK) != 0; }, 64,
            "STATUS.FLOORS_OK after all four floors");
  gc_write(BZA_GC_REG_CTRL, enable ? BZA_GC_CTRL_ENABLE_MASK : 0);
  report.note("collector table written after the %s: %zu superblocks, %zu FREE", why, writes.size(), order.size());
}

// Checkpoint one shard and pass its head on to the collector
//
// The head moves only over records whose releases have all reached the
// collector, because a release lost at a cut after its record passed the head
// is never sent again.
void Bench::checkpoint(Shard& shard) {
  if (shard.replaying || !power_good) return;
  uint64_t applied = awc_read64(shard.index, BZA_REG_APPLIED_SEQ_LO);
  Table updated = shard.copy;
  uint32_t offset = shard.head_off;
  uint64_t seq = shard.head_seq;
  while (seq < applied && ok()) {
    RingRecord record;
    uint32_t reason = 0;
    if (!read_record(*memory, shard.jnl_base, offset, seq, &record, &reason)) {
      report.fail("shard %d checkpoint: no valid record seq 0x%" PRIx64 " at offset %u below APPLIED_SEQ 0x%" PRIx64
                  " (reason %u)",
                  shard.index, seq, offset, applied, reason);
      return;
    }
    Table scratch = updated;
    std::vector<Release> releases;
    apply_record(scratch, record, &releases);
    bool taken = true;
    for (const Release& release : releases) taken = taken && shard.delivered.count({release.seq, release.ppa});
    if (!taken) break;
    updated.swap(scratch);
    offset = (offset + record.length) % kRingBeats;
    seq++;
  }
  if (seq == shard.head_seq) return;
  shard.copy.swap(updated);
  shard.head_off = offset;
  shard.head_seq = seq;
  awc_write(shard.index, BZA_REG_HEAD_SEQ_LO, (uint32_t)seq);
  awc_write(shard.index, BZA_REG_HEAD_SEQ_HI, (uint32_t)(seq >> 32));
  awc_write(shard.index, BZA_REG_HEAD_OFF, offset);
  if (!resetting_gc) gc_write64(BZA_GC_REG_HEAD_SEQ_LO(shard.index), seq);
  counts.checkpoints++;

  // Forget what the head has passed
  uint64_t keep = fence_seen_ ? std::min(seq, head_at_rise_[shard.index]) : seq;
  shard.record_ppas.erase(shard.record_ppas.begin(), shard.record_ppas.lower_bound(keep));
  shard.delivered.erase(shard.delivered.begin(), shard.delivered.lower_bound({seq, 0}));
}

void Bench::checkpoint_all() {
  for (auto& shard : shards) checkpoint(*shard);
  poll_gc_log();
}

// Take the collector's error log entries, which only failures the test
// injected may cause
void Bench::poll_gc_log() {
  uint32_t held = gc_read(BZA_GC_REG_ERRLOG_STATUS);

  // Clear an overflow that completions and answers of the old collector's
  // commands cause while firmware rebuilds the table.
  if ((held & 0x100) && stale_since_poll_ > 0) {
    counts.log_overflowed = true;
    gc_write(BZA_GC_REG_ERRLOG_POP, 2);
    report.note("collector error log overflowed with %" PRIu64 " old completions and answers since the last poll",
                stale_since_poll_);
  } else if (held & 0x100) {
    report.fail("collector error log overflowed");
  }
  stale_since_poll_ = 0;
  for (uint32_t i = 0; i < (held & 0x1F) && ok(); i++) {
    uint32_t code = gc_read(BZA_GC_REG_ERRLOG_HEAD0) & 0x1F;
    uint32_t detail = gc_read(BZA_GC_REG_ERRLOG_HEAD1);
    gc_write(BZA_GC_REG_ERRLOG_POP, 1);
    // Give a STUCK victim back to the selector
    // A victim ends STUCK while it holds PPAs of writes not yet committed, or a
    // source whose copy failed. A count below 0 means a release too many.
    if (code == BZA_GC_ERR_STUCK) {
      uint32_t sb = detail & 0xFFF;
      counts.stuck++;
      uint32_t entry = table_op(kOpRead, sb, 0, 0);
      int32_t count = (int32_t)((entry & 0x3FFFFF) << 10) >> 10;
      if (count < 0) {
        report.fail("superblock %u went STUCK with count %d", sb, count);
        continue;
      }
      uint32_t result = table_op(kOpSet, sb, kStateSealed, 0);
      report.note("superblock %u went STUCK with count %d, set SEALED again (TBL_RESULT 0x%08x)", sb, count, result);
      continue;
    }
    if (code == BZA_GC_ERR_UNKNOWN_FTAG && counts.gc_resets > 0) counts.old_ftags_logged++;
    bool old = (code == BZA_GC_ERR_UNKNOWN_RTAG || code == BZA_GC_ERR_UNKNOWN_FTAG) && counts.gc_resets > 0;
    bool caused = code == BZA_GC_ERR_COPY_READ_FAIL || code == BZA_GC_ERR_COPY_RETRY ||
                  code == BZA_GC_ERR_ERASE_FAIL || old;
    if (!caused) report.fail("collector error log holds code %u detail 0x%08x", code, detail);
  }
}

// Run until the collector has erased a number of superblocks

bool Bench::segment(uint32_t erases) {
  host_on = true;
  segment_erased_ = 0;
  uint64_t start = cycle;
  uint64_t next_checkpoint = cycle + knobs.checkpoint_interval;
  while (ok() && segment_erased_ < erases) {
    step();
    if (cycle >= next_checkpoint) {
      checkpoint_all();
      next_checkpoint = cycle + rng.uniform(knobs.checkpoint_interval / 2, knobs.checkpoint_interval * 3 / 2);
    }
    if (cycle - start > knobs.segment_limit) {
      report.fail("only %u of %u erases within %" PRIu64 " cycles", segment_erased_, erases, knobs.segment_limit);
      describe();
      stop();
    }
  }
  report.note("segment: %u erases in %" PRIu64 " cycles, %" PRIu64 " host writes so far", segment_erased_,
              cycle - start, counts.host_writes);
  return ok();
}

// Check every shard's table: data of its own LPN, programmed after the last
// erase of its superblock, mapped once, and no older than the last completed write
void Bench::check_mapping(const char* when) {
  std::unordered_map<uint32_t, uint32_t> owners;
  int reported = 0;
  for (auto& shard : shards) {
    for (uint32_t lpn : shard->lpns) {
      uint32_t ppa = memory->read_word(shard->l2p_base + 4ull * lpn);
      uint32_t global = global_lpn(shard->index, lpn);
      auto owner = owners.emplace(ppa, global);
      if (!owner.second && reported++ < 8)
        report.fail("data corruption %s: PPA 0x%08x mapped by global LPN 0x%08x and 0x%08x", when, ppa,
                    owner.first->second, global);
      auto page = pages.find(ppa);
      if (page == pages.end() || !page->second.programmed) {
        if (reported++ < 8)
          report.fail("data corruption %s: shard %d LPN 0x%08x maps to 0x%08x, whose superblock was erased since it "
                      "was written",
                      when, shard->index, lpn, ppa);
        continue;
      }
      if ((!page->second.good || page->second.lpn != global) && reported++ < 8)
        report.fail("data corruption %s: shard %d LPN 0x%08x maps to 0x%08x, which holds global LPN 0x%08x (good %d)",
                    when, shard->index, lpn, ppa, page->second.lpn, page->second.good);
      else if (page->second.version < latest[global] && reported++ < 8)
        report.fail("data corruption %s: shard %d LPN 0x%08x maps to version %" PRIu64
                    ", older than the completed write of version %" PRIu64,
                    when, shard->index, lpn, page->second.version, latest[global]);
    }
  }
}

// Power cut at a random cycle, replay of the four shards and table rebuild

void Bench::power_cut() {
  bool hard = rng.chance(knobs.hard_share);
  uint64_t delay = rng.uniform(0, 10000);
  uint64_t next_checkpoint = cycle + knobs.checkpoint_interval;
  for (uint64_t i = 0; i < delay && ok(); i++) {
    step();
    if (cycle >= next_checkpoint) {
      checkpoint_all();
      next_checkpoint = cycle + knobs.checkpoint_interval;
    }
  }
  if (!ok()) return;
  uint64_t cut_cycle = cycle;
  counts.cuts++;
  if (!hard) {
    counts.warned++;
    power_good = false;
    uint64_t fall = cycle;
    run_until(
        [&] {
          for (auto& shard : shards)
            if (!*shard->pins.quiesce_done) return false;
          return true;
        },
        4096 + 64, "quiesce_done of all four shards");
    counts.worst_quiesce = std::max(counts.worst_quiesce, cycle - fall);
  } else {
    counts.hard++;
  }
  if (!ok()) return;
  report.note("cut %" PRIu64 " at cycle %" PRIu64 " (%s, fell at %" PRIu64 ")", counts.cuts, cycle,
              hard ? "hard" : "after quiesce_done", cut_cycle);

  // Walk each persistent ring from the checkpointed head, and compare with the model
  std::vector<Walk> walks;
  std::vector<Table> expected(kShards);
  std::vector<std::vector<Release>> releases(kShards);
  for (auto& shard : shards) {
    int s = shard->index;
    walks.push_back(walk_ring(*memory, shard->jnl_base, shard->head_off, shard->head_seq));
    expected[s] = shard->copy;
    for (const RingRecord& record : walks.back().records) apply_record(expected[s], record, &releases[s]);
    int reported = 0;
    for (uint32_t lpn : shard->lpns) {
      uint32_t want = table_at(expected[s], lpn);
      uint32_t model = shard->model->current(lpn);
      if (want != model && reported++ < 4)
        report.fail("data corruption at the cut (seed %" PRIu64 ", cycle %" PRIu64 "): shard %d LPN 0x%08x replays "
                    "to 0x%08x, but the model's durable mapping is 0x%08x",
                    seed, cut_cycle, s, lpn, want, model);
    }
  }

  // Drop everything in flight, whose pages may hold anything
  for (auto& shard : shards) {
    for (const auto& program : shard->programs) {
      Page& page = pages[program.second.ppa];
      page.programmed = true;
      page.good = false;
      bad_ppas.insert(program.second.ppa);
    }
    shard->programs.clear();
    shard->commands.clear();
    shard->writes_inflight = 0;
    shard->desc_hold = false;
    shard->grant_hold = false;
    shard->prog_cpl_hold = false;
    shard->awaiting_w.clear();
    shard->responses.clear();
    shard->early_w.clear();
    shard->b_hold = nullptr;
    shard->acked.assign(kRingBeats, 0);
  }
  for (CopyEntry& entry : entries_) {
    if (entry.used && entry.copying) {
      Page& page = pages[entry.dst];
      page.programmed = true;
      page.good = false;
      bad_ppas.insert(entry.dst);
    }
    entry = CopyEntry{};
  }
  reset_collector_side(true);
  stale_tags_.clear();
  nand_reads.clear();

  // Host PPAs granted before the cut that no program will use
  for (uint32_t sb : declared_) {
    Superblock& block = blocks_[sb];
    if (!block.sealed && block.kind == Superblock::kHost) {
      block.programmed = block.granted;
      try_seal(sb);
    }
  }

  // Recount from the replayed tables and the releases replay will send
  for (uint32_t sb : declared_) blocks_[sb].owed = 0;
  for (auto& shard : shards)
    for (uint32_t lpn : shard->lpns) {
      uint32_t ppa = table_at(expected[shard->index], lpn);
      if (ppa != kNone) blocks_[sb_of(ppa)].owed++;
    }
  for (int s = 0; s < kShards; s++)
    for (const Release& release : releases[s]) blocks_[sb_of(release.ppa)].owed++;

  // Keep the rings, lose the rest of the memory
  std::unique_ptr<Memory> kept(new Memory);
  for (auto& shard : shards)
    for (uint32_t offset = 0; offset < kRingBeats; offset++) {
      uint64_t addr = shard->jnl_base + 16ull * offset;
      kept->write_beat(addr, memory->read_beat(addr));
    }
  for (uint32_t offset = 0; offset < knobs.sb_pages; offset += 4) {
    Beat junk{{(uint32_t)rng.uniform(0, 0xFFFFFFFE), (uint32_t)rng.uniform(0, 0xFFFFFFFE),
               (uint32_t)rng.uniform(0, 0xFFFFFFFE), (uint32_t)rng.uniform(0, 0xFFFFFFFE)}};
    kept->write_beat(p2l_buf + 4ull * offset, junk);
  }
  memory.swap(kept);
  new_top(rng.uniform(1, 0x7FFFFFFE));
  power_good = true;
  power_up();

  // Restore each checkpoint and start replay, then rebuild the collector's table
  for (auto& shard : shards) {
    int s = shard->index;
    for (uint32_t lpn : shard->lpns) memory->write_word(shard->l2p_base + 4ull * lpn, table_at(shard->copy, lpn));
    awc_write(s, BZA_REG_L2P_BASE_LO, (uint32_t)shard->l2p_base & 0xFFFFF000u);
    awc_write(s, BZA_REG_L2P_BASE_HI, (uint32_t)(shard->l2p_base >> 32) & 0xFF);
    awc_write(s, BZA_REG_JNL_BASE_LO, (uint32_t)shard->jnl_base & 0xFFFFF000u);
    awc_write(s, BZA_REG_JNL_BASE_HI, (uint32_t)(shard->jnl_base >> 32) & 0xFF);
    awc_write(s, BZA_REG_HEAD_OFF, shard->head_off);
    awc_write(s, BZA_REG_HEAD_SEQ_LO, (uint32_t)shard->head_seq);
    awc_write(s, BZA_REG_HEAD_SEQ_HI, (uint32_t)(shard->head_seq >> 32));
    shard->replay_releases.clear();
    for (const Release& release : releases[s]) shard->replay_releases[{release.seq, release.ppa}]++;
    shard->replay_left = releases[s].size();
    shard->walk = walks[s];
    shard->walked = expected[s];
    shard->cut_cycle = cut_cycle;
    shard->replay_done = false;
    shard->early_remaps.clear();
    shard->replaying = true;
    awc_write(s, BZA_REG_IRQ_ENABLE, BZA_IRQ_REPLAY_DONE_MASK);
    awc_write(s, BZA_REG_CTRL, BZA_CTRL_REPLAY_START_MASK);
  }

  // Keep collection off until the replays end, because a shard takes remap
  // requests while it replays
  rebuild_gc_floors_.clear();
  for (int s = 0; s < kShards; s++) rebuild_gc_floors_.push_back(walks[s].stop_seq - 1);
  rebuild_gc("cut", knobs.enable_in_replay != 0);

  // Wait for every replay and its releases
  // Each shard checks its table and takes a new model in the cycle its replay ends.
  uint64_t records = 0;
  for (const Walk& walk : walks) records += walk.records.size();
  run_until(
      [&] {
        for (auto& shard : shards)
          if (shard->replaying || shard->replay_left) return false;
        return true;
      },
      100000 + 600 * records, "the four replays and their releases");
  if (!ok()) return;

  // Check the stop points and the error logs
  for (auto& shard : shards) {
    int s = shard->index;
    const Walk& walk = walks[s];
    uint32_t status = awc_read(s, BZA_REG_STATUS);
    uint32_t stop_off = awc_read(s, BZA_REG_REPLAY_STOP_OFF) & 0x3FFF;
    uint64_t stop_seq = awc_read64(s, BZA_REG_REPLAY_STOP_SEQ_LO);
    uint32_t reason = BZA_FIELD_GET(status, BZA_STATUS_REPLAY_STOP);
    if (stop_off != walk.stop_off || stop_seq != walk.stop_seq || reason != walk.reason)
      report.fail("data corruption (seed %" PRIu64 ", cut at cycle %" PRIu64 "): shard %d replay stopped at offset %u "
                  "seq 0x%" PRIx64 " reason %u, expected offset %u seq 0x%" PRIx64 " reason %u",
                  seed, cut_cycle, s, stop_off, stop_seq, reason, walk.stop_off, walk.stop_seq, walk.reason);
    uint32_t held = awc_read(s, BZA_REG_ERRLOG_STATUS);
    for (uint32_t i = 0; i < (held & 0x1F) && ok(); i++) {
      uint32_t head0 = awc_read(s, BZA_REG_ERRLOG_HEAD0);
      uint32_t head1 = awc_read(s, BZA_REG_ERRLOG_HEAD1);
      awc_write(s, BZA_REG_ERRLOG_POP, 1);
      if ((head0 & 0xFF) != 6) report.fail("shard %d error log holds code %u detail 0x%08x after replay", s, head0 & 0xFF, head1);
    }
    counts.replayed_records += walk.records.size();
  }
  char when[96];
  snprintf(when, sizeof(when), "after the cut at cycle %" PRIu64 " (seed %" PRIu64 ")", cut_cycle, seed);
  check_mapping(when);
  gc_write(BZA_GC_REG_CTRL, BZA_GC_CTRL_ENABLE_MASK);

  // Open the intakes on the replayed state
  for (auto& shard : shards) {
    awc_write(shard->index, BZA_REG_IRQ_ENABLE, 0);
    checkpoint(*shard);
    awc_write(shard->index, BZA_REG_CTRL, BZA_CTRL_INTAKE_EN_MASK);
  }
  report.note("cut %" PRIu64 " replayed %" PRIu64 " records, %zu + %zu + %zu + %zu releases, tables checked",
              counts.cuts, records, releases[0].size(), releases[1].size(), releases[2].size(), releases[3].size());
}

// Collector state that a reset or a cut drops
//
// A cut loses the sequencer's commands. After a reset of the collector alone
// the sequencer finishes them and delivers their completions, which firmware
// waits for before it enables collection.
void Bench::reset_collector_side(bool sequencer_too) {
  for (FlashJob& job : flash_jobs_) {
    if (job.op == 1) {
      Page& page = pages[job.dst];
      page.programmed = true;
      page.good = false;
      bad_ppas.insert(job.dst);
    }
    job.due += knobs.old_cpl_delay;
  }
  if (fcpl_hold_ && fcpl_job_.op == 1) {
    Page& page = pages[fcpl_job_.dst];
    page.programmed = true;
    page.good = false;
    bad_ppas.insert(fcpl_job_.dst);
  }
  if (sequencer_too) {
    flash_jobs_.clear();
    fcpl_hold_ = false;
  }
  load_out_ = false;
  erase_out_ = false;
  seal_hold_ = false;
  gc_grant_hold_ = false;
  fence_seen_ = false;
  fence_low_expected_ = false;
  fence_since_erase_ = false;
  for (uint32_t sb : declared_) {
    Superblock& block = blocks_[sb];
    // An erase that never completed leaves a superblock to collect again
    if (block.erasing) {
      block.erasing = false;
      block.sealed = true;
      block.kind = Superblock::kHost;
      block.owed = 0;
    }
    // Destinations granted to the old collector that no COPY will use
    if (!block.sealed && block.kind == Superblock::kCollector) {
      block.programmed = block.granted;
      try_seal(sb);
    }
  }
}

// Reset the collector alone under traffic, then rebuild its table

size_t Bench::old_flash_commands() const {
  size_t held = 0;
  for (const FlashJob& job : flash_jobs_)
    if (job.generation != generation_) held++;
  if (fcpl_hold_ && fcpl_job_.generation != generation_) held++;
  return held;
}

size_t Bench::remaps_in_shards() const {
  size_t held = 0;
  for (const CopyEntry& entry : entries_)
    if (entry.used && entry.requested) held++;
  return held;
}

bool Bench::wait_with_checkpoints(const std::function<bool()>& done, uint64_t limit) {
  uint64_t end = cycle + limit;
  uint64_t next_checkpoint = cycle + knobs.checkpoint_interval;
  while (ok() && !done()) {
    if (cycle >= end) return false;
    step();
    if (cycle >= next_checkpoint) {
      checkpoint_all();
      next_checkpoint = cycle + knobs.checkpoint_interval;
    }
  }
  return ok();
}

void Bench::gc_reset() {
  uint64_t delay = rng.uniform(0, 10000);
  for (uint64_t i = 0; i < delay && ok(); i++) step();

  // Assert the reset while copies and remaps are outstanding
  wait_with_checkpoints([&] { return (!flash_jobs_.empty() || fcpl_hold_) && remaps_in_shards() > 0; },
                        knobs.reset_hunt);
  uint32_t paused = BZA_CTRL_INTAKE_EN_MASK | BZA_CTRL_APPLY_PAUSE_MASK;
  if (knobs.answer_hold)
    for (auto& shard : shards) awc_write(shard->index, BZA_REG_CTRL, paused);
  if (!ok()) return;
  size_t commands = flash_jobs_.size() + (fcpl_hold_ ? 1 : 0);
  size_t remaps = remaps_in_shards();
  counts.gc_resets++;
  if (commands) counts.resets_with_commands++;
  if (remaps) counts.resets_with_remaps++;
  if (commands && remaps) counts.resets_with_both++;
  report.note("collector reset %" PRIu64 " at cycle %" PRIu64 " with %zu flash commands and %zu remaps outstanding",
              counts.gc_resets, cycle, commands, remaps);
  generation_++;
  copies_at_reset_ = counts.copies;
  resetting_gc = true;
  top->gc_rst_n = 0;
  uint32_t cycles = rng.uniform(2, 20);
  for (uint32_t i = 0; i < cycles; i++) step();

  // Copies whose remap was not sent are lost, their destinations with them
  int orphans = 0;
  for (int tag = 0; tag < 256; tag++) {
    CopyEntry& entry = entries_[tag];
    if (!entry.used) continue;
    if (entry.requested) {
      for (auto& shard : shards)
        if (shard->model->gc_tag_in_flight((uint8_t)tag)) stale_tags_.insert({shard->index, (uint8_t)tag});
    } else if (!entry.copying) {
      blocks_[sb_of(entry.dst)].owed--;
      orphans++;
    }
    if (entry.copying) {
      blocks_[sb_of(entry.dst)].owed--;
      orphans++;
    }
    entry = CopyEntry{};
  }
  reset_collector_side(false);

  // Offer an old completion in the first cycle after the reset
  if (!fcpl_hold_ && !flash_jobs_.empty()) {
    size_t first = 0;
    for (size_t i = 1; i < flash_jobs_.size(); i++)
      if (flash_jobs_[i].due < flash_jobs_[first].due) first = i;
    hold_completion(first);
  }
  resetting_gc = false;
  uint64_t reset_end = cycle;
  last_progress_mark();
  gc_write(BZA_GC_REG_CTRL, BZA_GC_CTRL_HOLD_MASK);

  // Floors from each shard's next sequence number
  rebuild_gc_floors_.clear();
  for (auto& shard : shards) rebuild_gc_floors_.push_back(awc_read64(shard->index, BZA_REG_NEXT_SEQ_LO) - 1);
  bool wait = knobs.reset_wait != 0;
  rebuild_gc("collector reset", !wait);
  report.note("collector reset dropped %d copies whose remap was not sent, %zu remaps still in the shards, %zu old "
              "flash commands left after the rebuild",
              orphans, stale_tags_.size(), old_flash_commands());

  // Enable collection once the sequencer holds no command of the old collector
  if (wait) {
    if (!wait_with_checkpoints([&] { return old_flash_commands() == 0; }, 400000)) {
      if (ok()) report.fail("the sequencer still holds %zu commands of the old collector", old_flash_commands());
      return;
    }
    counts.longest_reset_wait = std::max(counts.longest_reset_wait, cycle - reset_end);
    gc_write(BZA_GC_REG_CTRL, BZA_GC_CTRL_ENABLE_MASK);
    report.note("collection enabled %" PRIu64 " cycles after the reset", cycle - reset_end);
  }

  // Hold the shards' answers past the new collector's first remaps
  if (knobs.answer_hold) {
    uint64_t end = cycle + knobs.answer_hold;
    wait_with_checkpoints([&] { return cycle >= end; }, knobs.answer_hold + 1);
    for (auto& shard : shards) awc_write(shard->index, BZA_REG_CTRL, BZA_CTRL_INTAKE_EN_MASK);
  }
}

// Stop the host, let both blocks go idle, take every free superblock

bool Bench::drain() {
  host_on = false;
  uint64_t next_checkpoint = cycle + knobs.checkpoint_interval;
  uint64_t deadline = cycle + 400000;
  while (ok()) {
    bool busy = !nand_reads.empty();
    for (auto& shard : shards) busy = busy || !shard->commands.empty() || shard->desc_hold;
    if (!busy) break;
    if (cycle >= deadline) {
      report.fail("timeout waiting for the host commands to complete");
      describe();
      stop();
      return false;
    }
    step();
    if (cycle >= next_checkpoint) {
      checkpoint_all();
      next_checkpoint = cycle + knobs.checkpoint_interval;
    }
  }
  gc_write(BZA_GC_REG_CTRL, 0);
  uint64_t start = cycle;
  while (ok()) {
    for (int i = 0; i < 500 && ok(); i++) step();
    checkpoint_all();
    uint32_t status = gc_read(BZA_GC_REG_STATUS);
    bool idle = (status & BZA_GC_STATUS_IDLE_MASK) && flash_jobs_.empty() && !fcpl_hold_ && seal_queue_.empty() &&
                !top->gc_fcmd_valid && !top->gc_fence_req && !gc_port->busy();
    for (const CopyEntry& entry : entries_) idle = idle && !entry.used;
    for (auto& shard : shards) idle = idle && shard->idle();
    if (idle) break;
    if (cycle - start > 400000) {
      report.fail("no idle state within 400000 cycles of the host stop: STATUS 0x%08x", status);
      describe();
      stop();
      return false;
    }
  }
  take_all_free_ = true;
  run_until([&] { return !top->gc_free_valid && free_expected_.empty(); }, 20000, "the free output to empty");
  report.note("both blocks idle");
  return ok();
}

// End checks

void Bench::final_checks() {
  if (!ok()) return;
  for (auto& shard : shards) {
    shard->model->check_drained();
    shard->model->check_table([&](uint32_t lpn) { return memory->read_word(shard->l2p_base + 4ull * lpn); });
  }
  check_mapping("at the end");

  // Table entries against the allocator's counts
  poll_gc_log();
  int reported = 0;
  for (uint32_t sb : declared_) {
    const Superblock& block = blocks_[sb];
    uint32_t result = table_op(kOpRead, sb, 0, 0);
    uint32_t state = BZA_GC_FIELD_GET(result, BZA_GC_TBL_RESULT_STATE);
    int32_t count = (int32_t)((result & 0x3FFFFF) << 10) >> 10;
    uint32_t expected = block.bad ? kStateBad : block.kind == Superblock::kUnused ? kStateOpen
                                            : block.sealed                        ? kStateSealed
                                                                                  : kStateOpen;
    if ((state != expected || count != expected_count(sb)) && reported++ < 8)
      report.fail("superblock %u is %s with count %d, expected %s with count %" PRId64, sb, state_name(state), count,
                  state_name(expected), expected_count(sb));
  }

  // Error logs hold only what the test caused
  for (auto& shard : shards) {
    uint32_t held = awc_read(shard->index, BZA_REG_ERRLOG_STATUS);
    for (uint32_t i = 0; i < (held & 0x1F) && ok(); i++) {
      uint32_t head0 = awc_read(shard->index, BZA_REG_ERRLOG_HEAD0);
      uint32_t head1 = awc_read(shard->index, BZA_REG_ERRLOG_HEAD1);
      awc_write(shard->index, BZA_REG_ERRLOG_POP, 1);
      report.fail("shard %d error log holds code %u detail 0x%08x", shard->index, head0 & 0xFF, head1);
    }
    uint32_t status = awc_read(shard->index, BZA_REG_STATUS);
    if (status & BZA_STATUS_FATAL_MASK) report.fail("shard %d STATUS 0x%08x is FATAL", shard->index, status);
  }

  // The run did what it was meant to
  if (erased_ == 0) report.fail("no superblock was collected");
  if (reopened_host_ == 0) report.fail("no erased superblock was opened again for host writes");
  if (reopened_gc_ == 0) report.fail("no erased superblock was opened again for collector destinations");
  if (counts.landed == 0) report.fail("no remap landed");
  if (counts.cuts != knobs.cuts) report.fail("%" PRIu64 " cuts made, %u planned", counts.cuts, knobs.cuts);
  if (counts.gc_resets != knobs.gc_resets)
    report.fail("%" PRIu64 " collector resets made, %u planned", counts.gc_resets, knobs.gc_resets);
  if (!counts.log_overflowed && counts.old_ftags_logged != counts.old_completions)
    report.fail("%" PRIu64 " old flash completions delivered, but %" PRIu64 " logged as UNKNOWN_FTAG",
                counts.old_completions, counts.old_ftags_logged);
  for (auto& shard : shards)
    if (shard->model->counter_commits == 0 && counts.cuts == 0) report.fail("shard %d committed nothing", shard->index);
}

int Bench::finish() {
  report.note("collected %u superblocks, %u opened again for host writes and %u for collector destinations; %" PRIu64
              " host PPAs and %" PRIu64 " destinations granted from reused superblocks",
              erased_, reopened_host_, reopened_gc_, counts.reused_host, counts.reused_gc);
  report.note("%" PRIu64 " cuts (%" PRIu64 " after quiesce_done, longest quiesce %" PRIu64 " cycles, %" PRIu64
              " hard), %" PRIu64 " records and %" PRIu64 " releases replayed, %" PRIu64 " collector resets",
              counts.cuts, counts.warned, counts.worst_quiesce, counts.hard, counts.replayed_records,
              counts.replay_releases, counts.gc_resets);
  report.note("collector resets: %" PRIu64 " with flash commands outstanding, %" PRIu64 " with remaps in the shards, %"
              PRIu64 " with both; %" PRIu64 " old completions and %" PRIu64 " old answers taken after them, longest "
              "wait for the sequencer %" PRIu64 " cycles",
              counts.resets_with_commands, counts.resets_with_remaps, counts.resets_with_both, counts.old_completions,
              counts.old_answers, counts.longest_reset_wait);
  report.note("host: %" PRIu64 " writes of %" PRIu64 " MUs, %" PRIu64 " reads (%" PRIu64 " NAND reads), %" PRIu64
              " program failures; %" PRIu64 " copies, %" PRIu64 " landed, %" PRIu64 " dropped, %" PRIu64
              " copy program failures, %" PRIu64 " copy read failures, %" PRIu64 " erases, %" PRIu64
              " erase failures, %" PRIu64 " STUCK, %" PRIu64 " checkpoints",
              counts.host_writes, counts.host_mus, counts.host_reads, counts.nand_reads, counts.prog_fails,
              counts.copies, counts.landed, counts.dropped, counts.copy_program_fails, counts.copy_read_fails,
              counts.erases, counts.erase_fails, counts.stuck, counts.checkpoints);
  if (report.failed()) {
    printf("RESULT FAIL %s seed=%" PRIu64 " cycles=%" PRIu64 " errors=%d\n", report.test.c_str(), seed, cycle,
           report.errors);
    return 1;
  }
  printf("RESULT PASS %s seed=%" PRIu64 " cycles=%" PRIu64 "\n", report.test.c_str(), seed, cycle);
  return 0;
}

}  // namespace sys
}  // namespace bza
