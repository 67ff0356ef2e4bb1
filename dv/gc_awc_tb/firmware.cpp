// Firmware, run control and end checks

#include <algorithm>
#include <cinttypes>

#include "bench.h"

namespace bza {
namespace gcawc {

namespace {

// Shard 0 registers
namespace awc {
constexpr uint16_t kCtrl = 0x004;
constexpr uint16_t kStatus = 0x008;
constexpr uint16_t kL2pBaseLo = 0x014;
constexpr uint16_t kL2pBaseHi = 0x018;
constexpr uint16_t kJnlBaseLo = 0x01C;
constexpr uint16_t kJnlBaseHi = 0x020;
constexpr uint16_t kHeadOff = 0x024;
constexpr uint16_t kHeadSeqLo = 0x028;
constexpr uint16_t kHeadSeqHi = 0x02C;
constexpr uint16_t kNextSeqLo = 0x034;
constexpr uint16_t kAppliedOff = 0x048;
constexpr uint16_t kAppliedSeqLo = 0x04C;
constexpr uint16_t kErrlogStatus = 0x068;
constexpr uint16_t kErrlogHead0 = 0x06C;
constexpr uint16_t kErrlogHead1 = 0x070;
constexpr uint16_t kErrlogPop = 0x074;
constexpr uint16_t kOutstanding = 0x078;
constexpr uint16_t kCntCommits = 0x08C;
constexpr uint16_t kCntGcLanded = 0x090;
constexpr uint16_t kCntGcDropped = 0x094;
constexpr uint16_t kCntProgFails = 0x098;
constexpr uint16_t kCntRetired = 0x09C;
constexpr uint32_t kIntakeEn = 1u << 0;
constexpr uint32_t kInit = 1u << 8;
constexpr uint32_t kFatal = 1u << 4;
}  // namespace awc

// Collector registers
namespace gc {
constexpr uint16_t kId = 0x000;
constexpr uint16_t kCtrl = 0x004;
constexpr uint16_t kStatus = 0x008;
constexpr uint16_t kGcLow = 0x00C;
constexpr uint16_t kGcHigh = 0x010;
constexpr uint16_t kSbPages = 0x018;
constexpr uint16_t kSettle = 0x028;
constexpr uint16_t kP2lBufLo = 0x030;
constexpr uint16_t kP2lBufHi = 0x034;
constexpr uint16_t kErrlogStatus = 0x0C8;
constexpr uint16_t kErrlogHead0 = 0x0CC;
constexpr uint16_t kErrlogHead1 = 0x0D0;
constexpr uint16_t kErrlogPop = 0x0D4;
constexpr uint16_t kTblArg = 0x0E0;
constexpr uint16_t kTblCmd = 0x0E4;
constexpr uint16_t kTblResult = 0x0E8;
constexpr uint16_t kOutstanding = 0x0F4;
constexpr uint16_t kCntReleases = 0x100;
constexpr uint16_t kCntSeals = 0x104;
constexpr uint16_t kCntPasses = 0x108;
constexpr uint16_t kCntVictims = 0x10C;
constexpr uint16_t kCntValidMus = 0x110;
constexpr uint16_t kCntCopies = 0x114;
constexpr uint16_t kCntLanded = 0x118;
constexpr uint16_t kCntDropped = 0x11C;
constexpr uint16_t kCntRemapErrors = 0x120;
constexpr uint16_t kCntProgramFails = 0x124;
constexpr uint16_t kCntReadFails = 0x128;
constexpr uint16_t kCntRescans = 0x12C;
constexpr uint16_t kCntStuck = 0x130;
constexpr uint16_t kCntErases = 0x134;
constexpr uint16_t kCntEraseFails = 0x138;
constexpr uint16_t kCntFreed = 0x13C;
constexpr uint16_t kCntGlitches = 0x140;
inline uint16_t l2p_base_lo(int shard) { return (uint16_t)(0x040 + 8 * shard); }
inline uint16_t head_seq_lo(int shard) { return (uint16_t)(0x060 + 8 * shard); }
inline uint16_t floor_lo(int shard) { return (uint16_t)(0x080 + 8 * shard); }
constexpr uint32_t kIdValue = 0xB2A76C01u;
constexpr uint32_t kEnable = 1u << 0;
constexpr uint32_t kHold = 1u << 2;
constexpr uint32_t kInitDone = 1u << 0;
constexpr uint32_t kIdle = 1u << 4;
constexpr uint32_t kFloorsOk = 1u << 5;
constexpr uint32_t kBusy = 1u << 31;
constexpr uint32_t kRefused = 1u << 30;
}  // namespace gc

const char* state_name(uint32_t state) {
  static const char* names[] = {"ABSENT", "FREE", "OPEN", "SEALED", "VICTIM", "ERASING", "STUCK", "BAD"};
  return names[state & 7];
}

}  // namespace

// Run APB accesses, stepping the clock until each ends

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

uint32_t Bench::awc_read_reg(uint16_t addr) { return apb_transfer(awc_apb_, false, addr, 0, nullptr); }

void Bench::awc_write_reg(uint16_t addr, uint32_t data) {
  bool slverr = false;
  apb_transfer(awc_apb_, true, addr, data, &slverr);
  if (slverr) report.fail("shard 0 APB write of 0x%08x to 0x%03x answered PSLVERR", data, addr);
}

uint64_t Bench::awc_read64(uint16_t lo) {
  uint64_t low = awc_read_reg(lo);
  return low | ((uint64_t)awc_read_reg(lo + 4) << 32);
}

uint32_t Bench::gc_read_reg(uint16_t addr, bool* slverr) { return apb_transfer(gc_apb_, false, addr, 0, slverr); }

void Bench::gc_write_reg(uint16_t addr, uint32_t data) {
  bool slverr = false;
  apb_transfer(gc_apb_, true, addr, data, &slverr);
  if (slverr) report.fail("collector APB write of 0x%08x to 0x%03x answered PSLVERR", data, addr);
}

void Bench::gc_write64(uint16_t lo, uint64_t value) {
  gc_write_reg(lo, (uint32_t)value);
  gc_write_reg(lo + 4, (uint32_t)(value >> 32));
}

uint32_t Bench::table_op(uint32_t op, uint32_t sb, uint32_t state, int32_t arg) {
  gc_write_reg(gc::kTblArg, (uint32_t)arg & 0x3FFFFF);
  gc_write_reg(gc::kTblCmd, (sb & 0xFFF) | ((state & 7) << 12) | ((op & 3) << 16));
  uint32_t result = gc::kBusy;
  uint64_t start = cycle;
  while (ok() && (result & gc::kBusy)) {
    result = gc_read_reg(gc::kTblResult);
    if ((result & gc::kBusy) && cycle - start > 80) {
      report.fail("TBL_RESULT still BUSY %" PRIu64 " cycles after TBL_CMD for superblock %u", cycle - start, sb);
      break;
    }
  }
  return result;
}

// Reset and mount

void Bench::power_up() {
  // Raise the resets first, so that their fall is an edge
  top->clk = 0;
  top->awc_rst_n = 1;
  top->gc_rst_n = 1;
  top->eval();
  top->awc_rst_n = 0;
  top->gc_rst_n = 0;
  top->eval();
  awc_reset_ = gc_reset_ = true;
  for (int i = 0; i < 8; i++) step();
  awc_reset_ = gc_reset_ = false;
  last_progress_ = cycle;
  report.note("both blocks out of reset");
}

void Bench::mount_awc() {
  // Place the working set and map every LPN into the prefilled superblocks
  std::set<uint32_t> picked;
  while (picked.size() < knobs.chunks) picked.insert(rng.uniform(0, 0xFFFFF));
  chunks_.assign(picked.begin(), picked.end());
  std::vector<uint32_t> lpns;
  for (uint32_t chunk : chunks_)
    for (uint32_t mu = 0; mu < 32; mu++) lpns.push_back((chunk << 5) | mu);
  for (size_t i = lpns.size(); i > 1; i--) std::swap(lpns[i - 1], lpns[rng.uniform(0, (uint32_t)i - 1)]);

  // Pick the superblock indices
  std::set<uint32_t> used;
  auto pick_sb = [&] {
    uint32_t sb;
    do {
      sb = rng.uniform(1, 4094);
    } while (used.count(sb));
    used.insert(sb);
    return sb;
  };
  size_t next = 0;
  for (uint32_t i = 0; i < knobs.prefill; i++) {
    uint32_t sb = pick_sb();
    Superblock& block = blocks_[sb];
    block.kind = Superblock::kHost;
    block.prefilled = true;
    block.declared = true;
    block.sealed = true;
    block.ever_used = true;
    block.state = 3;
    block.summary.assign(knobs.sb_pages, kNone);
    for (uint32_t offset = 0; offset < knobs.sb_pages && next < lpns.size(); offset++) {
      uint32_t lpn = lpns[next++];
      uint32_t ppa = make_ppa(sb, offset);
      memory.write_word(l2p_base + 4ull * lpn, ppa);
      model->set_initial(lpn, ppa);
      pages_[ppa] = Page{true, true, lpn, 0};
      latest_[lpn] = 0;
      block.summary[offset] = global_lpn(lpn);
      block.granted++;
    }
    block.count = block.granted;
    declared_.push_back(sb);
  }
  if (next < lpns.size()) report.fail("%zu LPNs do not fit the prefilled superblocks", lpns.size() - next);

  // The collector reserve goes first, so the allocator takes it first
  uint32_t free_total = knobs.gc_reserve + 3 + knobs.spare;
  for (uint32_t i = 0; i < free_total; i++) {
    uint32_t sb = pick_sb();
    blocks_[sb].declared = true;
    declared_.push_back(sb);
  }

  awc_write_reg(awc::kL2pBaseLo, (uint32_t)l2p_base & 0xFFFFF000u);
  awc_write_reg(awc::kL2pBaseHi, (uint32_t)(l2p_base >> 32) & 0xFF);
  awc_write_reg(awc::kJnlBaseLo, (uint32_t)jnl_base & 0xFFFFF000u);
  awc_write_reg(awc::kJnlBaseHi, (uint32_t)(jnl_base >> 32) & 0xFF);
  awc_write_reg(awc::kHeadOff, awc_head_off);
  awc_write_reg(awc::kHeadSeqLo, (uint32_t)awc_head_seq);
  awc_write_reg(awc::kHeadSeqHi, (uint32_t)(awc_head_seq >> 32));
  awc_write_reg(awc::kCtrl, awc::kInit);
  model->start(awc_head_seq, awc_head_off, 3);
  parse_off_ = awc_head_off;
  fw_head_off_ = awc_head_off;
  for (int i = 0; i < 4; i++) step();
  uint64_t next_seq = awc_read64(awc::kNextSeqLo);
  if (next_seq != awc_head_seq)
    report.fail("shard 0 NEXT_SEQ 0x%" PRIx64 " after INIT, expected 0x%" PRIx64, next_seq, awc_head_seq);
  report.note("shard 0 mounted: %u chunks, %zu LPNs in %u superblocks, head %u seq 0x%" PRIx64, knobs.chunks,
              lpns.size(), knobs.prefill, awc_head_off, awc_head_seq);
}

void Bench::mount_gc() {
  run_until([&] { return (gc_read_reg(gc::kStatus) & gc::kInitDone) != 0; }, 4000, "STATUS.INIT_DONE");
  uint32_t id = gc_read_reg(gc::kId);
  if (id != gc::kIdValue) report.fail("collector ID reads 0x%08x", id);
  uint32_t ctrl = gc_read_reg(gc::kCtrl);
  if (ctrl != gc::kHold) report.fail("collector CTRL reads 0x%08x after reset, expected HOLD alone", ctrl);

  // Configuration
  gc_write_reg(gc::kSbPages, knobs.sb_pages);
  gc_write_reg(gc::kGcLow, knobs.gc_low);
  gc_write_reg(gc::kGcHigh, knobs.gc_high);
  gc_write_reg(gc::kSettle, knobs.settle);
  gc_write_reg(gc::kP2lBufLo, (uint32_t)p2l_buf & 0xFFFFF000u);
  gc_write_reg(gc::kP2lBufHi, (uint32_t)(p2l_buf >> 32) & 0xFF);
  for (int s = 0; s < 4; s++) {
    uint64_t base = s == 0 ? l2p_base : other_l2p_base[s - 1];
    gc_write_reg(gc::l2p_base_lo(s), (uint32_t)base & 0xFFFFF000u);
    gc_write_reg(gc::l2p_base_lo(s) + 4, (uint32_t)(base >> 32) & 0xFF);
  }

  // Heads and floors, shard 0 from its next sequence number
  uint64_t next_seq = awc_read64(awc::kNextSeqLo);
  gc_write64(gc::head_seq_lo(0), next_seq);
  gc_write64(gc::floor_lo(0), next_seq - 1);
  gc_head_written_ = next_seq;
  head_history_.push_back({cycle, next_seq});
  for (int s = 1; s < 4; s++) {
    gc_write64(gc::head_seq_lo(s), other_floor[s - 1] + 1);
    gc_write64(gc::floor_lo(s), other_floor[s - 1]);
  }
  run_until([&] { return (gc_read_reg(gc::kStatus) & gc::kFloorsOk) != 0; }, 32, "STATUS.FLOORS_OK after all four floors");

  // Declare the superblocks
  for (uint32_t sb : declared_) {
    Superblock& block = blocks_[sb];
    uint32_t state = block.sealed ? 3 : 1;
    uint32_t result = table_op(1, sb, state, block.sealed ? (int32_t)block.count : 0);
    if ((result & gc::kRefused) || ((result >> 22) & 7) != state || (int32_t)((result & 0x3FFFFF) << 10) >> 10 != block.count)
      report.fail("declaring superblock %u %s gave TBL_RESULT 0x%08x", sb, state_name(state), result);
    if (!block.sealed) {
      block.state = 1;
      free_expected_.push_back(sb);
    }
  }
  // Clear HOLD, which opens the release and seal inputs, and start collecting
  gc_write_reg(gc::kCtrl, gc::kEnable);
  mounted_ = true;
  report.note("collector mounted: %zu superblocks declared, %u reserved for destinations, GC_LOW %u GC_HIGH %u",
              declared_.size(), knobs.gc_reserve, knobs.gc_low, knobs.gc_high);
  awc_write_reg(awc::kCtrl, awc::kIntakeEn);
}

// Checkpoint shard 0, then pass the head on to the collector
// The collector's head stops below any record whose releases have not all
// reached it, because a release lost at a cut after its record passed the
// head is never sent again.
void Bench::checkpoint() {
  uint32_t applied_off = awc_read_reg(awc::kAppliedOff) & 0x3FFF;
  uint64_t applied_seq = awc_read64(awc::kAppliedSeqLo);
  awc_write_reg(awc::kHeadOff, applied_off);
  awc_write_reg(awc::kHeadSeqLo, (uint32_t)applied_seq);
  awc_write_reg(awc::kHeadSeqHi, (uint32_t)(applied_seq >> 32));
  fw_head_off_ = applied_off;
  counts.checkpoints++;

  uint64_t head = applied_seq;
  if (!releases_left_.empty()) head = std::min(head, releases_left_.begin()->first);
  if (head > gc_head_written_) {
    gc_write64(gc::head_seq_lo(0), head);
    gc_head_written_ = head;
    head_history_.push_back({cycle, head});
  }

  // Forget records the head has passed
  record_ppas_.erase(record_ppas_.begin(), record_ppas_.lower_bound(std::min(head, head_at_rise_)));
}

// Run control

bool Bench::collect() {
  set_host(true);
  uint64_t next_checkpoint = cycle + knobs.checkpoint_interval;
  uint64_t next_note = cycle + 50000;
  while (ok() && erased_written_ < knobs.target_erases) {
    step();
    if (cycle >= next_checkpoint) {
      checkpoint();
      next_checkpoint = cycle + rng.uniform(knobs.checkpoint_interval / 2, knobs.checkpoint_interval * 3 / 2);
    }
    if (cycle >= next_note) {
      next_note = cycle + 50000;
      report.note("progress: %" PRIu64 " writes (%" PRIu64 " MUs), %" PRIu64 " reads, %" PRIu64 " copies, %" PRIu64
                  " landed, %" PRIu64 " dropped, %u erased",
                  host_writes_, host_mus_, host_reads_, counts.copies, counts.landed, counts.dropped, erased_total_);
    }
  }
  return ok();
}

bool Bench::drain() {
  set_host(false);
  report.note("host stopped after %" PRIu64 " writes and %" PRIu64 " reads, draining", host_writes_, host_reads_);

  // Keep checkpointing while the host commands finish
  // A write still in flight can wait for a PPA that only an erase frees, and
  // that erase waits for HEAD_SEQ to pass its superblock's releases.
  uint64_t next_checkpoint = cycle + knobs.checkpoint_interval;
  uint64_t host_deadline = cycle + 200000;
  while (ok() && !(commands_.empty() && !desc_hold_ && nand_reads_.empty())) {
    if (cycle >= host_deadline) {
      report.fail("timeout after 200000 cycles waiting for the host commands to complete");
      stop();
      return false;
    }
    step();
    if (cycle >= next_checkpoint) {
      checkpoint();
      next_checkpoint = cycle + knobs.checkpoint_interval;
    }
  }
  if (!ok()) return false;
  gc_write_reg(gc::kCtrl, 0);

  // Keep checkpointing until both blocks are idle
  uint64_t start = cycle;
  while (ok()) {
    for (int i = 0; i < 500 && ok(); i++) step();
    checkpoint();
    uint32_t status = gc_read_reg(gc::kStatus);
    bool entries = false;
    for (const CopyEntry& entry : entries_) entries = entries || entry.used;
    bool idle = (status & gc::kIdle) && !entries && flash_jobs_.empty() && !fcpl_hold_ && programs_.empty() &&
                model->drained() && !awc_read->busy() && !gc_read->busy() && responses_.empty() &&
                awaiting_w_.empty() && seal_queue_.empty() && !top->gc_fcmd_valid && !top->gc_fence_req;
    if (idle) break;
    if (cycle - start > 400000) {
      report.fail("no idle state within 400000 cycles of the host stop: STATUS 0x%08x, %zu flash jobs, "
                  "%zu programs, shard 0 drained %d",
                  status, flash_jobs_.size(), programs_.size(), model->drained());
      stop();
      return false;
    }
  }
  // Take every superblock still offered, so the table and CNT_FREED settle
  take_all_free_ = true;
  run_until([&] { return !top->gc_free_valid && free_expected_.empty(); }, 20000, "the free output to empty");
  report.note("both blocks idle");
  return ok();
}

// End checks

void Bench::final_checks() {
  if (!ok()) return;
  model->check_drained();
  model->check_table([&](uint32_t lpn) { return memory.read_word(l2p_base + 4ull * lpn); });

  // Every LPN maps to a page that holds its latest data
  int reported = 0;
  for (uint32_t chunk : chunks_) {
    for (uint32_t mu = 0; mu < 32; mu++) {
      uint32_t lpn = (chunk << 5) | mu;
      uint32_t ppa = memory.read_word(l2p_base + 4ull * lpn);
      auto page = pages_.find(ppa);
      uint64_t expected = latest_[lpn];
      bool good = ppa != kNone && page != pages_.end() && page->second.programmed && page->second.good &&
                  page->second.lpn == lpn && page->second.version == expected;
      if (!good && reported++ < 8)
        report.fail("LPN 0x%08x maps to 0x%08x, which holds LPN 0x%08x version %" PRIu64 ", expected version %" PRIu64,
                    lpn, ppa, page == pages_.end() ? kNone : page->second.lpn,
                    page == pages_.end() ? 0 : page->second.version, expected);
    }
  }

  // Every destination settled exactly once, every bad page seen once
  reported = 0;
  for (const auto& dest : dests_)
    if (!dest_terminal(dest.second) && reported++ < 8)
      report.fail("destination 0x%08x left in state %d", dest.first, (int)dest.second);
  if (!bad_retired_.empty() || !bad_copies_.empty())
    report.fail("%zu retired PPAs and %zu failed destinations never came out of the bad-page output",
                bad_retired_.size(), bad_copies_.size());
  if (!releases_left_.empty())
    report.fail("%zu records still owe releases, first seq 0x%" PRIx64, releases_left_.size(),
                releases_left_.begin()->first);

  // Table entries against the allocator's counts
  uint32_t stuck = 0;
  reported = 0;
  for (uint32_t sb : declared_) {
    const Superblock& block = blocks_[sb];
    uint32_t result = table_op(0, sb, 0, 0);
    uint32_t state = (result >> 22) & 7;
    int32_t count = (int32_t)((result & 0x3FFFFF) << 10) >> 10;
    uint32_t expected = state == 6 && stuck_allowed_.count(sb) ? 6 : block.state;
    if (state == 6) stuck++;
    if ((state != expected || count != block.count) && reported++ < 8)
      report.fail("superblock %u is %s with count %d, expected %s with count %" PRId64, sb, state_name(state), count,
                  state_name(expected), block.count);
  }

  // Counters against the transfers seen
  struct Counter {
    uint16_t addr;
    const char* name;
    uint64_t expected;
  } counters[] = {
      {gc::kCntReleases, "CNT_RELEASES", counts.releases},
      {gc::kCntSeals, "CNT_SEALS", counts.seals},
      {gc::kCntValidMus, "CNT_VALID_MUS", counts.first_copies},
      {gc::kCntCopies, "CNT_COPIES", counts.copies},
      {gc::kCntLanded, "CNT_LANDED", counts.landed},
      {gc::kCntDropped, "CNT_DROPPED", counts.dropped},
      {gc::kCntRemapErrors, "CNT_REMAP_ERRORS", counts.errors},
      {gc::kCntProgramFails, "CNT_PROGRAM_FAILS", counts.program_fails},
      {gc::kCntReadFails, "CNT_READ_FAILS", counts.read_fails},
      {gc::kCntStuck, "CNT_STUCK", stuck},
      {gc::kCntErases, "CNT_ERASES", counts.erases},
      {gc::kCntEraseFails, "CNT_ERASE_FAILS", 0},
      {gc::kCntFreed, "CNT_FREED", counts.freed},
      {gc::kCntGlitches, "CNT_GLITCHES", 0},
  };
  for (const Counter& counter : counters) {
    uint32_t seen = gc_read_reg(counter.addr);
    if (seen != (uint32_t)counter.expected)
      report.fail("collector %s reads %u, expected %" PRIu64, counter.name, seen, counter.expected);
  }
  uint32_t victims = gc_read_reg(gc::kCntVictims);
  uint32_t rescans = gc_read_reg(gc::kCntRescans);
  uint32_t passes = gc_read_reg(gc::kCntPasses);
  report.note("collector counters: %u passes, %u victims, %u rescans, %u STUCK", passes, victims, rescans, stuck);
  if (victims + rescans != counts.loads)
    report.fail("CNT_VICTIMS %u plus CNT_RESCANS %u, expected the %" PRIu64 " LOAD_P2L commands", victims, rescans,
                counts.loads);
  if (passes < victims) report.fail("CNT_PASSES %u below CNT_VICTIMS %u", passes, victims);
  uint32_t outstanding = gc_read_reg(gc::kOutstanding);
  if (outstanding & 0x01FF001F) report.fail("collector OUTSTANDING 0x%08x when idle", outstanding);

  // Shard 0 counters
  uint32_t landed = awc_read_reg(awc::kCntGcLanded);
  uint32_t dropped = awc_read_reg(awc::kCntGcDropped);
  uint32_t commits = awc_read_reg(awc::kCntCommits);
  uint32_t prog_fails = awc_read_reg(awc::kCntProgFails);
  uint32_t retired = awc_read_reg(awc::kCntRetired);
  if (landed != (uint32_t)model->counter_gc_landed || dropped != (uint32_t)model->counter_gc_dropped ||
      commits != (uint32_t)model->counter_commits || prog_fails != (uint32_t)model->counter_prog_fails ||
      retired != (uint32_t)model->counter_retired)
    report.fail("shard 0 landed/dropped/commits/program fails/retired %u/%u/%u/%u/%u, expected "
                "%" PRIu64 "/%" PRIu64 "/%" PRIu64 "/%" PRIu64 "/%" PRIu64,
                landed, dropped, commits, prog_fails, retired, model->counter_gc_landed, model->counter_gc_dropped,
                model->counter_commits, model->counter_prog_fails, model->counter_retired);
  uint32_t status = awc_read_reg(awc::kStatus);
  if (status & awc::kFatal) report.fail("shard 0 STATUS 0x%08x is FATAL", status);
  uint32_t awc_outstanding = awc_read_reg(awc::kOutstanding);
  if (awc_outstanding & 0x1F1F) report.fail("shard 0 OUTSTANDING 0x%08x when idle", awc_outstanding);

  // Both error logs hold only what the test caused
  uint32_t held = awc_read_reg(awc::kErrlogStatus);
  for (uint32_t i = 0; i < (held & 0x1F) && ok(); i++) {
    uint32_t head0 = awc_read_reg(awc::kErrlogHead0);
    uint32_t head1 = awc_read_reg(awc::kErrlogHead1);
    awc_write_reg(awc::kErrlogPop, 1);
    report.fail("shard 0 error log holds code %u tag 0x%04x detail 0x%08x", head0 & 0xFF, head0 >> 16, head1);
  }
  if (held & 0x100) report.fail("shard 0 error log overflowed");
  held = gc_read_reg(gc::kErrlogStatus);
  for (uint32_t i = 0; i < (held & 0x1F) && ok(); i++) {
    uint32_t code = gc_read_reg(gc::kErrlogHead0) & 0x1F;
    uint32_t detail = gc_read_reg(gc::kErrlogHead1);
    gc_write_reg(gc::kErrlogPop, 1);
    bool caused = (code == 11 && gave_up_.count(detail)) || (code == 14 && stuck_logged_.count(detail));
    if (caused)
      report.note("collector error log holds code %u detail 0x%08x, after a copy failed past COPY_RETRY", code, detail);
    else
      report.fail("collector error log holds code %u detail 0x%08x", code, detail);
  }
  if (held & 0x100) report.fail("collector error log overflowed");

  // The run did what it was meant to
  if (erased_written_ < knobs.target_erases)
    report.fail("only %u superblocks that shard 0 wrote were erased, expected %u", erased_written_,
                knobs.target_erases);
  if (reopened_ == 0) report.fail("no erased superblock was opened again for host writes");
  if (counts.landed == 0) report.fail("no remap landed in shard 0");
  if (landed_while_host_ == 0) report.fail("no remap landed while host writes were in flight");
  if (expect_starvation && read_stats.starved_episodes == 0) report.fail("the allocator never ran out of superblocks");
  if (expect_starvation && read_stats.starved == 0)
    report.fail("no host read overlapped a write waiting for a PPA while the allocator was empty");
  if (expect_starvation && read_stats.clear == 0) report.fail("no host read of a clear range was checked");
}

int Bench::finish() {
  report.note("collected %u superblocks (%u written by shard 0 during the run, %u prefilled, %u of copies), %u "
              "opened again, %" PRIu64 " MUs moved: %" PRIu64 " LANDED, %" PRIu64 " DROPPED, %" PRIu64
              " ERROR, %" PRIu64 " copies (%" PRIu64 " failed to program), %" PRIu64 " landed with host writes in "
              "flight",
              erased_total_, erased_written_, erased_prefill_, erased_copies_, reopened_, counts.landed,
              counts.landed, counts.dropped, counts.errors, counts.copies, counts.program_fails, landed_while_host_);
  report.note("host: %" PRIu64 " writes of %" PRIu64 " MUs, %" PRIu64 " reads (%" PRIu64 " NAND reads); %" PRIu64
              " releases (overwritten %" PRIu64 ", retired %" PRIu64 ", GC source %" PRIu64 ", GC dropped %" PRIu64
              "), %" PRIu64 " seals, %" PRIu64 " fences, %" PRIu64 " checkpoints",
              host_writes_, host_mus_, host_reads_, counts.nand_reads, counts.releases, counts.reason[0],
              counts.reason[1], counts.reason[3], counts.reason[4], counts.seals, counts.fences, counts.checkpoints);
  const ReadStats& stats = read_stats;
  report.note("host reads: %" PRIu64 " taken, longest wait %" PRIu64 " cycles (tag 0x%04" PRIx64
              " taken at cycle %" PRIu64 "), %" PRIu64 " of clear ranges with longest %" PRIu64 ", %" PRIu64
              " beside writes waiting for PPAs with longest %" PRIu64 ", longest after the range cleared %" PRIu64,
              stats.reads, stats.longest, stats.longest_tag, stats.longest_cycle, stats.clear, stats.longest_clear,
              stats.starved, stats.longest_starved, stats.longest_after_clear);
  report.note("host reads taken behind a write waiting for PPAs: %" PRIu64 " with longest %" PRIu64
              ", other reads of clear ranges: %" PRIu64 " with longest %" PRIu64,
              stats.behind, stats.longest_behind, stats.clear_free, stats.longest_clear_free);
  report.note("allocator empty for %" PRIu64 " cycles in %" PRIu64 " episodes, longest %" PRIu64
              "; longest fence wait %" PRIu64 " cycles, %" PRIu64 " fences acknowledged by the bound",
              stats.starved_cycles, stats.starved_episodes, stats.longest_episode, stats.longest_fence,
              stats.fences_by_bound);
  if (report.failed()) {
    printf("RESULT FAIL %s seed=%" PRIu64 " cycles=%" PRIu64 " errors=%d\n", report.test.c_str(), seed, cycle,
           report.errors);
    return 1;
  }
  printf("RESULT PASS %s seed=%" PRIu64 " cycles=%" PRIu64 "\n", report.test.c_str(), seed, cycle);
  return 0;
}

// Collector reads, checked against the layout

void Bench::on_gc_ar(const ReadBurst& burst) {
  if (burst.id < 4) {
    bool inside = burst.addr >= p2l_buf && burst.addr + 16ull * burst.beats <= p2l_buf + 4ull * knobs.sb_pages;
    if (burst.beats != 8 || !inside || (burst.addr - p2l_buf) % 128)
      report.fail("summary read ID %u at 0x%010" PRIx64 " of %u beats is outside the buffer or unaligned", burst.id,
                  burst.addr, burst.beats);
    if (!load_out_ && loaded_.empty()) report.fail("summary read with no LOAD_P2L done");
    return;
  }
  uint64_t local = (burst.addr - l2p_base) >> 2;
  bool known = burst.addr >= l2p_base && std::binary_search(chunks_.begin(), chunks_.end(), (uint32_t)(local >> 5));
  if (burst.beats != 1 || !known)
    report.fail("L2P read ID %u at 0x%010" PRIx64 " of %u beats is outside the chunks of shard 0", burst.id, burst.addr,
                burst.beats);
}

}  // namespace gcawc
}  // namespace bza
