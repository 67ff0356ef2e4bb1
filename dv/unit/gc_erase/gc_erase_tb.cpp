// Victim and erase control unit test

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vbza_gc_erase.h"
#include "report.h"
#include "verilated.h"

#ifndef SBS
#define SBS 4096
#endif

namespace {

constexpr int kShards = 4;
constexpr int kSbs = SBS;
constexpr int kUsed = kSbs < 40 ? kSbs : 40;
constexpr int kSink = 0;
constexpr int kWaitDepth = 4;
constexpr int kEraseBound = 64;
constexpr int kReadGap = 64;

// Table states
enum State { kAbsent = 0, kFree, kOpen, kSealed, kVictim, kErasing, kStuck, kBad };
const char* kStateName[] = {"ABSENT", "FREE",    "OPEN",  "SEALED",
                            "VICTIM", "ERASING", "STUCK", "BAD"};

// Table operations, release reasons, flash status and error codes
constexpr int kOpRead = 0;
constexpr int kOpSet = 1;
constexpr int kOpWrite = 2;
constexpr int kRelOverwritten = 0;
constexpr int kRelGcSource = 3;
constexpr int kRelGcDropped = 4;
constexpr int kPass = 0;
constexpr int kEraseFail = 3;
constexpr int kErrFreeFifoFull = 6;
constexpr int kErrStuck = 14;
constexpr int kErrEraseFail = 15;
constexpr int kCountBits = 22;

int32_t count_of(uint32_t raw) {
  return int32_t(raw << (32 - kCountBits)) >> (32 - kCountBits);
}
uint32_t raw_count(int32_t count) { return uint32_t(count) & ((1u << kCountBits) - 1); }

// One mapping unit of a superblock
struct Mu {
  int shard = 0;
  bool mapped = true;  // the L2P entry still points here
};

// A superblock as the world and the table stub see it
struct Superblock {
  int state = kAbsent;
  int32_t count = 0;              // table count
  std::map<int, Mu> live;         // granted and not yet released
  int pending = 0;                // releases scheduled or on their way to the table
  int inflight = 0;               // copies whose source is here
  int next_offset = 0;
};

// A release on its way to a lane
struct Release {
  uint64_t due = 0;
  int lane = 0;
  int sb = 0;
  int offset = 0;
  int reason = 0;
  uint64_t seq = 0;
};

// A copy entry inside the mover model
struct Copy {
  uint64_t due = 0;
  int slot = 0;
  int sb = 0;
  int offset = 0;
  int outcome = 0;  // 0 lands, 1 dropped, 2 fails
  uint64_t epoch = 0;
  bool counted = true;
};

// A scan running in the scanner model
struct ScanJob {
  bool active = false;
  int slot = 0;
  int sb = 0;
  uint64_t next = 0;
  std::vector<int> offsets;
  size_t index = 0;
  bool fail = false;
  uint64_t done_at = 0;
};

// What the harness expects next from a victim
enum class Step { kScan, kDrain, kRead, kSettle, kZero, kStuckSet, kErasingSet, kEntry, kRetry };

struct Victim {
  int sb = 0;
  int slot = -1;
  int scans = 0;
  bool scan_ok = false;
  int inflight = 0;
  int balance = 0;
  Step step = Step::kScan;
  uint64_t since = 0;          // cycle the current step began
  uint64_t settle_start = 0;
  uint64_t last_read = 0;
  int32_t last_count = 0;
  uint64_t last_answer = 0;
};

// An erase-wait entry as the harness follows it
struct Entry {
  int sb = -1;
  std::vector<uint64_t> snap;
  uint64_t taken = 0;
  bool reread_zero = false;
  bool fence_raised = false;
  bool acked = false;
  uint64_t ack_at = 0;
  bool erased = false;
  std::vector<uint64_t> head_at_fence;
  bool injected = false;
};

struct TableRequest {
  bool open = false;
  uint64_t due = 0;
  int op = 0;
  int sb = 0;
  int state = 0;
  int expect = 0;
  uint32_t arg = 0;
};

struct Expected {
  int code;
  uint32_t info;
  uint64_t at;
};

class Bench {
 public:
  Bench(uint64_t seed, int argc, char** argv) : rng_(seed), seed_(seed) {
    context_ = std::make_unique<VerilatedContext>();
    context_->commandArgs(argc, argv);
    dut_ = std::make_unique<Vbza_gc_erase>(context_.get());
    report_.test = "gc_erase";
    report_.seed = seed;
    dut_->clk = 0;
    dut_->rst_n = 1;
    dut_->eval();
  }

  int run(uint64_t cycles) {
    world_init();
    reset_unit(5);
    report_.note("directed: erase held until HEAD_SEQ passes");
    directed_head_check();
    report_.note("directed: no erase-wait entry before the floors");
    directed_entry_before_floor();
    report_.note("directed: snapshot taken at the entry, not at the finish");
    directed_snapshot_at_finish();
    report_.note("directed: snapshot holds the releases of the take cycle");
    directed_take_cycle();
    report_.note("directed: a balance of -1 still finishes");
    directed_balance_exact();
    report_.note("directed: maxima restart from the floors after a reset");
    directed_no_floor();
    if (kSbs <= 64) {
      report_.note("directed: free FIFO full");
      directed_free_full();
    }
    report_.note("random traffic for %llu cycles", (unsigned long long)cycles);
    random_traffic(cycles);
    report_.note("draining");
    drain_all(60000);
    report_.note("%d victims, %d settles, %d failed scans, %d negative finishes, %d rescans, "
                 "%d stuck, %d erases (%d failed), %d freed, %d resets, %d freezes, %llu cycles",
                 victims_taken_, settles_, failed_scans_, negative_finishes_, rescans_, stucks_,
                 erases_, erase_fails_, freed_, resets_, freezes_, (unsigned long long)now_);
    if (context_->gotError()) report_.fail("an assertion failed");
    return report_.failed() ? 1 : 0;
  }

 private:
  std::mt19937_64 rng_;
  uint64_t seed_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vbza_gc_erase> dut_;
  bza::Reporter report_;
  uint64_t now_ = 0;

  // Configuration
  int settle_ = 200;
  int rescan_limit_ = 2;

  // World
  std::vector<Superblock> sb_;
  uint64_t jseq_[kShards] = {};
  uint64_t head_[kShards] = {};
  bool frozen_ = false;
  bool in_reset_ = false;
  uint64_t epoch_ = 1;

  // Traffic knobs
  int victim_pct_ = 20;
  int host_pct_ = 8;
  int sink_pct_ = 30;
  int ready_pct_ = 70;
  int fence_delay_max_ = 20;
  int erase_fail_pct_ = 10;
  int scan_fail_pct_ = 4;
  int copy_fail_pct_ = 5;
  int skip_pct_ = 8;
  int free_ready_pct_ = 50;
  bool hold_head_ = false;
  bool head_moves_ = true;
  bool offer_victims_ = true;
  int only_victim_ = -1;
  bool hold_sb_releases_ = false;
  int held_sb_ = -1;
  bool freeze_on_read_ = false;
  int inject_permille_ = 0;
  int boundary_pct_ = 0;
  uint64_t boundary_until_ = 0;
  std::set<int> injected_;
  std::map<int, int> erased_count_;

  // Ports driven this cycle
  std::vector<Release> releases_;
  std::deque<std::pair<uint64_t, int>> table_lag_;  // due, superblock
  std::vector<Copy> copies_;
  ScanJob scan_;
  TableRequest table_;
  std::deque<int> push_queue_;
  bool offer_valid_ = false;
  int offer_sb_ = 0;
  bool erase_open_ = false;
  uint64_t erase_due_ = 0;
  int erase_status_ = 0;
  int erase_sb_ = -1;
  uint64_t fence_due_ = 0;
  bool fence_pending_ = false;
  uint64_t floor_due_[kShards] = {};
  bool floor_written_[kShards] = {};
  uint64_t floor_value_[kShards] = {};
  std::deque<std::pair<uint64_t, int>> alloc_seal_;  // due, superblock

  // Harness bookkeeping
  std::map<int, Victim> victims_;
  std::multiset<int> erasing_ready_;  // SET ERASING answered, entry not yet named by the head
  int departed_ = 0;                  // entries taken whose victim the head has not named yet
  std::deque<Entry> entries_;
  std::deque<int> free_fifo_;
  bool free_set_open_ = false;
  int free_offer_expect_ = -1;
  uint64_t max_[kShards] = {};
  std::deque<std::vector<uint64_t>> max_history_;
  std::deque<bool> floors_history_;
  int wait_count_prev_ = 0;
  int pops_last_edge_ = 0;
  std::vector<Expected> errors_;
  int owed_stuck_ = 0;
  int owed_erase_ = 0;
  int owed_fail_ = 0;
  int owed_free_ = 0;
  uint64_t owed_since_ = 0;
  int rescan_events_ = 0;
  int rescan_starts_ = 0;
  bool prev_fence_ = false;
  bool prev_erase_ = false;
  bool prev_free_ = false;
  bool prev_scan_ = false;
  bool prev_frozen_ = false;
  uint64_t frozen_at_ = 0;
  uint64_t head_idle_ = 0;

  // Statistics
  int victims_taken_ = 0;
  int erases_ = 0;
  int erase_fails_ = 0;
  int stucks_ = 0;
  int rescans_ = 0;
  int freed_ = 0;
  int resets_ = 0;
  int freezes_ = 0;
  int settles_ = 0;
  int failed_scans_ = 0;
  int negative_finishes_ = 0;

  int pct() { return int(rng_() % 100); }
  int range(int lo, int hi) { return lo + int(rng_() % uint64_t(hi - lo + 1)); }

  // World model

  void world_init() {
    sb_.assign(kSbs, Superblock());
    sb_[kSink].state = kOpen;
    for (int s = 0; s < kShards; s++) jseq_[s] = 1000 + rng_() % 1000;
    for (int index = 1; index < kUsed; index++) {
      int pick = pct();
      if (pick < 60) {
        seal(index, range(1, 8));
      } else if (pick < 80) {
        sb_[index].state = kFree;
      }
    }
  }

  // Fill a superblock with live MUs and seal it
  void seal(int index, int mus) {
    Superblock& block = sb_[index];
    for (int i = 0; i < mus; i++) {
      Mu mu;
      mu.shard = range(0, kShards - 1);
      block.live[block.next_offset++] = mu;
    }
    block.count += mus;
    block.state = kSealed;
  }

  // Write a record on a shard and send its release later
  void release_later(int shard, int sb, int offset, int reason, int delay) {
    Release rel;
    rel.lane = shard;
    rel.sb = sb;
    rel.offset = offset;
    rel.reason = reason;
    rel.seq = ++jseq_[shard];
    rel.due = now_ + uint64_t(delay);
    if (sb != kSink) sb_[sb].pending++;
    releases_.push_back(rel);
  }

  // Overwrite a live MU by the host
  void host_overwrite(int sb, int offset, int delay) {
    Mu& mu = sb_[sb].live[offset];
    mu.mapped = false;
    release_later(mu.shard, sb, offset, kRelOverwritten, delay);
  }

  // Resets

  void reset_unit(int cycles) {
    in_reset_ = true;
    resets_++;
    for (int i = 0; i < cycles; i++) tick();
    in_reset_ = false;
    frozen_ = false;

    // The unit forgets its victims, queue and FIFO, and firmware rebuilds
    for (auto& v : victims_) {
      if (sb_[v.first].state == kVictim) sb_[v.first].state = kSealed;
    }
    for (auto& e : entries_) {
      if (e.sb >= 0 && sb_[e.sb].state == kErasing) sb_[e.sb].state = kSealed;
    }
    for (int sb : erasing_ready_) {
      if (sb_[sb].state == kErasing) sb_[sb].state = kSealed;
    }
    if (erase_sb_ >= 0 && sb_[erase_sb_].state == kErasing) sb_[erase_sb_].state = kSealed;
    victims_.clear();
    erasing_ready_.clear();
    departed_ = 0;
    entries_.clear();
    erase_open_ = false;
    erase_sb_ = -1;
    fence_pending_ = false;
    table_.open = false;
    scan_.active = false;
    epoch_++;
    for (auto& copy : copies_) {
      if (copy.counted) sb_[copy.sb].inflight--;
      copy.counted = false;
    }
    if (free_offer_expect_ >= 0 && sb_[free_offer_expect_].state == kOpen) {
      sb_[free_offer_expect_].state = kFree;
    }
    offer_valid_ = false;
    if (offer_sb_ > 0 && sb_[offer_sb_].state == kVictim) sb_[offer_sb_].state = kSealed;
    free_fifo_.clear();
    push_queue_.clear();
    free_set_open_ = false;
    free_offer_expect_ = -1;
    for (int index = 1; index < kSbs; index++) {
      if (sb_[index].state == kFree) push_queue_.push_back(index);
    }
    recycle();
    for (int s = 0; s < kShards; s++) {
      max_[s] = 0;
      floor_written_[s] = false;
      floor_due_[s] = now_ + uint64_t(range(1, 400));
      head_[s] = 0;
    }
    max_history_.clear();
    floors_history_.clear();
    wait_count_prev_ = 0;
    pops_last_edge_ = 0;
    errors_.clear();
    owed_stuck_ = owed_erase_ = owed_fail_ = owed_free_ = 0;
    rescan_events_ = rescan_starts_ = 0;
    prev_fence_ = prev_erase_ = prev_free_ = prev_scan_ = prev_frozen_ = false;
  }

  // Firmware hands STUCK and BAD superblocks back, so the pool never runs dry
  void recycle() {
    for (int index = 1; index < kSbs; index++) {
      Superblock& block = sb_[index];
      if (block.state != kStuck && block.state != kBad) continue;
      int32_t lagging = 0;
      for (auto& lag : table_lag_) lagging += lag.second == index ? 1 : 0;
      block.count = int32_t(block.live.size()) + lagging;
      injected_.erase(index);
      if (block.live.empty() && block.pending == 0 && block.inflight == 0) {
        block.state = kFree;
        block.count = lagging;
        push_queue_.push_back(index);
      } else {
        block.state = kSealed;
      }
    }
  }

  // Port drive

  void set64(VlWide<8>& wide, int index, uint64_t value) {
    wide[2 * index] = uint32_t(value);
    wide[2 * index + 1] = uint32_t(value >> 32);
  }
  uint64_t get64(const VlWide<8>& wide, int index) {
    return uint64_t(wide[2 * index]) | (uint64_t(wide[2 * index + 1]) << 32);
  }

  std::vector<Release> taking_;
  bool fl_cpl_ = false;
  bool rsp_now_ = false;

  void drive() {
    auto* d = dut_.get();
    d->rst_n = in_reset_ ? 0 : 1;
    d->cr_frozen = frozen_;
    d->cr_settle = uint32_t(settle_);
    d->cr_rescan_limit = uint32_t(rescan_limit_);

    // Firmware registers
    d->cr_floor_write = 0;
    for (int s = 0; s < kShards; s++) {
      set64(d->cr_head_seq, s, head_[s]);
      if (!in_reset_ && !floor_written_[s] && floor_due_[s] != 0 && now_ >= floor_due_[s]) {
        floor_value_[s] = jseq_[s];
        set64(d->cr_floor, s, floor_value_[s]);
        d->cr_floor_write |= 1u << s;
      }
    }

    // Releases, one per lane
    taking_.clear();
    d->rel_take = 0;
    d->rel_reason = 0;
    if (!in_reset_) {
      bool used[kShards] = {};
      for (size_t i = 0; i < releases_.size(); i++) {
        Release& rel = releases_[i];
        if (rel.due > now_ || used[rel.lane]) continue;
        if (hold_sb_releases_ && rel.sb == held_sb_) continue;
        if (pct() >= ready_pct_ + 20) continue;
        used[rel.lane] = true;
        taking_.push_back(rel);
        releases_.erase(releases_.begin() + long(i));
        i--;
      }
      for (auto& rel : taking_) {
        d->rel_take |= 1u << rel.lane;
        d->rel_ppa[rel.lane] = (uint32_t(rel.sb) << 20) | uint32_t(rel.offset);
        d->rel_reason |= uint32_t(rel.reason) << (3 * rel.lane);
        set64(d->rel_seq, rel.lane, rel.seq);
      }
    }

    // Victim offer
    d->se_victim_valid = offer_valid_;
    d->se_victim_sb = uint32_t(offer_sb_);

    // Scanner and mover events
    d->sc_er_ready = pct() < ready_pct_;
    d->sc_done_valid = 0;
    d->sc_done_slot = 0;
    d->sc_done_ok = 0;
    d->mv_alloc_valid = 0;
    d->mv_alloc_slot = 0;
    d->mv_free_valid = 0;
    d->mv_free_slot = 0;
    d->mv_landed_valid = 0;
    d->mv_landed_slot = 0;
    if (!in_reset_) drive_scan_and_moves();

    // Table stub
    d->tb_er_ready = !in_reset_ && !table_.open && pct() < ready_pct_;
    rsp_now_ = !in_reset_ && table_.open && table_.due <= now_;
    d->tb_er_rsp_valid = rsp_now_;
    d->tb_free_push_valid = 0;
    if (!in_reset_ && !push_queue_.empty() && pct() < 80) {
      d->tb_free_push_valid = 1;
      d->tb_free_push_sb = uint32_t(push_queue_.front());
    }

    // Flash, fence and allocator
    d->fl_er_ready = pct() < ready_pct_;
    // Drop ERASE completions after the freeze, as the flash port does
    fl_cpl_ = !in_reset_ && !frozen_ && erase_open_ && erase_due_ <= now_;
    d->fl_er_cpl_valid = fl_cpl_;
    d->fl_er_cpl_status = uint32_t(erase_status_);
    d->fence_ack = !in_reset_ && fence_pending_ && fence_due_ <= now_;
    if (!d->fence_ack && pct() < 5) d->fence_ack = 1;  // ignored while no request
    d->free_ready = pct() < free_ready_pct_;
  }

  void drive_scan_and_moves() {
    auto* d = dut_.get();

    // Scanner: one MU a cycle at most, then the end of the scan
    if (scan_.active && now_ >= scan_.next) {
      if (scan_.index < scan_.offsets.size()) {
        int offset = scan_.offsets[scan_.index++];
        d->mv_alloc_valid = 1;
        d->mv_alloc_slot = uint32_t(scan_.slot);
        Copy copy;
        copy.slot = scan_.slot;
        copy.sb = scan_.sb;
        copy.offset = offset;
        copy.due = now_ + uint64_t(range(4, 80));
        int pick = pct();
        copy.outcome = pick < copy_fail_pct_ ? 2 : pick < 20 ? 1 : 0;
        copy.epoch = epoch_;
        copies_.push_back(copy);
        sb_[scan_.sb].inflight++;
        auto vit = victims_.find(scan_.sb);
        if (vit != victims_.end()) vit->second.inflight++;
        scan_.next = now_ + uint64_t(range(1, 5));
        if (scan_.index == scan_.offsets.size()) scan_.done_at = now_ + uint64_t(range(3, 12));
      } else if (now_ >= scan_.done_at) {
        d->sc_done_valid = 1;
        d->sc_done_slot = uint32_t(scan_.slot);
        d->sc_done_ok = !scan_.fail;
        scan_.active = false;
        auto vit = victims_.find(scan_.sb);
        if (vit != victims_.end()) {
          Victim& v = vit->second;
          if (v.step != Step::kScan) report_.fail("scan of %d ended while not scanning", v.sb);
          v.scan_ok = !scan_.fail;
          if (scan_.fail) failed_scans_++;
          v.step = Step::kDrain;
          v.since = now_;
        }
      }
    }

    // Mover: one answer a cycle
    for (size_t i = 0; i < copies_.size(); i++) {
      Copy& copy = copies_[i];
      if (copy.due > now_) continue;
      Superblock& block = sb_[copy.sb];
      if (copy.counted) block.inflight--;
      auto mit = block.live.find(copy.offset);
      bool present = mit != block.live.end() && mit->second.mapped;
      if (copy.outcome == 0 && present) {
        // Lands: the shard maps the copy and releases the source
        mit->second.mapped = false;
        release_later(mit->second.shard, copy.sb, copy.offset, kRelGcSource, range(0, 60));
        release_later(mit->second.shard, kSink, 0, kRelOverwritten, range(0, 40));
      } else if (copy.outcome == 1 && present) {
        // Dropped: the host overwrote it, and the destination goes back
        host_overwrite(copy.sb, copy.offset, range(0, 60));
        release_later(mit->second.shard, kSink, 1, kRelGcDropped, range(0, 40));
      }
      if (copy.epoch == epoch_) {
        d->mv_free_valid = 1;
        d->mv_free_slot = uint32_t(copy.slot);
        if (copy.outcome == 0 && present) {
          d->mv_landed_valid = 1;
          d->mv_landed_slot = uint32_t(copy.slot);
        }
        auto vit = victims_.find(copy.sb);
        if (vit != victims_.end() && vit->second.slot == copy.slot) {
          vit->second.inflight--;
          if (d->mv_landed_valid) vit->second.balance++;
        }
      }
      copies_.erase(copies_.begin() + long(i));
      break;
    }
  }

  // Clock

  void tick() {
    drive();
    dut_->clk = 0;
    dut_->eval();
    report_.cycle = now_;
    if (!in_reset_) observe();
    dut_->clk = 1;
    dut_->eval();
    dut_->clk = 0;
    dut_->eval();
    now_++;
    if (!in_reset_) background();
  }

  // Port checks

  void observe() {
    auto* d = dut_.get();

    // Count the erase-wait takes of the last edge
    int wait_count = int(d->er_wait_count);
    int takes = wait_count - wait_count_prev_ + pops_last_edge_;
    if (takes < 0 || takes > 1) {
      report_.fail("erase-wait count went from %d to %d with %d pops", wait_count_prev_,
                   wait_count, pops_last_edge_);
    } else if (takes == 1) {
      entry_taken();
    }
    if (wait_count > kWaitDepth) report_.fail("erase-wait count %d", wait_count);
    wait_count_prev_ = wait_count;
    pops_last_edge_ = 0;

    // Idle means no victim in a slot
    int in_slots = in_slots_now();
    if (bool(d->er_idle) != (in_slots == 0)) {
      report_.fail("idle is %d with %d victims in slots", d->er_idle, in_slots);
    }

    observe_victim_take();

    // Maxima and floors as the spec defines them
    std::vector<uint64_t> before(max_, max_ + kShards);
    bool floors_before = floors_all();
    for (auto& rel : taking_) {
      max_[rel.lane] = std::max(max_[rel.lane], rel.seq);
      if (rel.sb != kSink) {
        table_lag_.push_back({now_ + uint64_t(range(1, 6)), rel.sb});
      }
      apply_release_world(rel);
    }
    for (int s = 0; s < kShards; s++) {
      if (d->cr_floor_write & (1u << s)) {
        max_[s] = std::max(max_[s], floor_value_[s]);
        floor_written_[s] = true;
      }
    }
    max_history_.push_back(before);
    floors_history_.push_back(floors_before);
    if (max_history_.size() > 2) {
      max_history_.pop_front();
      floors_history_.pop_front();
      for (int s = 0; s < kShards; s++) {
        if (get64(d->er_rel_seq_max, s) != max_history_.front()[s]) {
          report_.fail("REL_SEQ_MAX[%d] is %llu, expected %llu", s,
                       (unsigned long long)get64(d->er_rel_seq_max, s),
                       (unsigned long long)max_history_.front()[s]);
        }
      }
      if (bool(d->er_floors_ok) != floors_history_.front()) {
        report_.fail("FLOORS_OK is %d, expected %d", d->er_floors_ok, floors_history_.front());
      }
    }

    // Nothing rises after a frozen cycle
    if (prev_frozen_) {
      if (d->fence_req && !prev_fence_) report_.fail("fence requested while frozen");
      if (d->er_fl_valid && !prev_erase_) report_.fail("ERASE raised while frozen");
      if (d->free_valid && !prev_free_) report_.fail("free offer raised while frozen");
      if (d->er_sc_valid && !prev_scan_) report_.fail("scan start raised while frozen");
    }
    if (frozen_ && d->er_victim_ready) report_.fail("victim ready while frozen");
    if (frozen_ && !prev_frozen_) frozen_at_ = now_;
    prev_frozen_ = frozen_;
    prev_fence_ = d->fence_req;
    prev_erase_ = d->er_fl_valid;
    prev_free_ = d->free_valid;
    prev_scan_ = d->er_sc_valid;

    observe_scan_start();
    observe_table();
    observe_fence_and_erase();
    observe_free();
    observe_errors_and_events();
    check_liveness();
  }

  bool floors_all() const {
    for (int s = 0; s < kShards; s++) {
      if (!floor_written_[s]) return false;
    }
    return true;
  }

  void apply_release_world(const Release& rel) {
    if (rel.sb == kSink) return;
    Superblock& block = sb_[rel.sb];
    block.pending--;
    block.live.erase(rel.offset);
    if (rel.reason == kRelGcSource) {
      auto vit = victims_.find(rel.sb);
      if (vit != victims_.end()) vit->second.balance--;
    }
  }

  // A victim taken into a slot
  void observe_victim_take() {
    auto* d = dut_.get();
    if (!(d->se_victim_valid && d->er_victim_ready)) return;
    if (in_slots_now() >= 2) report_.fail("third victim taken");
    if (victims_.count(offer_sb_)) report_.fail("victim %d taken twice", offer_sb_);
    for (auto& v : victims_) {
      if (v.second.step == Step::kScan) report_.fail("victim taken while %d scans", v.first);
    }
    Victim v;
    v.sb = offer_sb_;
    v.since = now_;
    victims_[offer_sb_] = v;
    if (int(rng_() % 1000) < inject_permille_) {
      // Firmware takes one too many from the count, so it ends below 0
      sb_[offer_sb_].count -= int32_t(sb_[offer_sb_].live.size()) + 1;
      injected_.insert(offer_sb_);
    }
    offer_valid_ = false;
    victims_taken_++;
  }

  void observe_scan_start() {
    auto* d = dut_.get();
    if (!(d->er_sc_valid && d->sc_er_ready)) return;
    int sb = int(d->er_sc_sb);
    int slot = int(d->er_sc_slot);
    auto vit = victims_.find(sb);
    if (vit == victims_.end()) {
      report_.fail("scan started on %d, which is no victim", sb);
      return;
    }
    Victim& v = vit->second;
    if (v.slot >= 0 && v.slot != slot) report_.fail("rescan of %d moved to another slot", sb);
    for (auto& other : victims_) {
      if (other.first != sb && other.second.slot == slot && other.second.step != Step::kEntry) {
        report_.fail("slot %d given to %d while %d holds it", slot, sb, other.first);
      }
    }
    if (scan_.active) report_.fail("scan started on %d while another scans", sb);
    if (v.scans > 0) {
      if (!retry_due(v)) {
        report_.fail("rescan of %d without a reason (step %d, count %d at %llu, settled from %llu)",
                     sb, int(v.step), v.last_count, (unsigned long long)v.last_answer,
                     (unsigned long long)v.settle_start);
      }
      if (v.scans > rescan_limit_) report_.fail("rescan of %d past the limit", sb);
      rescan_starts_++;
      rescans_++;
      if (rescan_events_ < rescan_starts_) report_.fail("rescan of %d without its event", sb);
    }
    v.slot = slot;
    v.scans++;
    v.step = Step::kScan;
    v.since = now_;

    // Scan the mapped MUs, missing some whose overwrite is not yet applied
    scan_ = ScanJob();
    scan_.active = true;
    scan_.slot = slot;
    scan_.sb = sb;
    scan_.next = now_ + uint64_t(range(5, 40));
    for (auto& mu : sb_[sb].live) {
      if (!mu.second.mapped) continue;
      if (pct() < skip_pct_) {
        host_overwrite(sb, mu.first, range(20, 400));
        continue;
      }
      scan_.offsets.push_back(mu.first);
    }
    scan_.fail = pct() < scan_fail_pct_;
    if (scan_.fail && !scan_.offsets.empty()) {
      scan_.offsets.resize(size_t(range(0, int(scan_.offsets.size()) - 1)));
    }
    scan_.done_at = scan_.next + uint64_t(range(3, 12));
  }

  // Table stub

  void observe_table() {
    auto* d = dut_.get();
    if (rsp_now_) answer_table();
    if (d->er_tb_valid && d->tb_er_ready) {
      if (int(d->er_tb_sb) >= kSbs) {
        report_.fail("table request for superblock %d", int(d->er_tb_sb));
        return;
      }
      table_.open = true;
      table_.due = now_ + uint64_t(range(2, 9));
      table_.op = int(d->er_tb_op);
      table_.sb = int(d->er_tb_sb);
      table_.state = int(d->er_tb_state);
      table_.expect = int(d->er_tb_expect);
      table_.arg = d->er_tb_arg;
      check_request();
    }
  }

  // Judge each request against the harness's own view
  void check_request() {
    int sb = table_.sb;
    int state = sb_[sb].state;
    bool head_request = table_.expect == (1 << kErasing);
    if (table_.arg != 0) report_.fail("table request with arg %u", table_.arg);
    if (table_.expect == (1 << kFree)) {
      // Free output opens the head of the free FIFO
      if (table_.op != kOpSet || table_.state != kOpen) {
        report_.fail("free request is not SET OPEN");
      }
      if (free_fifo_.empty()) {
        report_.fail("SET OPEN of %d with the free FIFO empty", sb);
      } else if (free_fifo_.front() != sb) {
        report_.fail("SET OPEN of %d, expected %d", sb, free_fifo_.front());
      } else {
        free_fifo_.pop_front();
      }
      if (free_set_open_ || free_offer_expect_ >= 0) {
        report_.fail("SET OPEN while an offer is open");
      }
      free_set_open_ = true;
      // A pop just before the freeze can still wait for the table port
      if (frozen_ && now_ - frozen_at_ > 100) report_.fail("free FIFO popped while frozen");
      return;
    }
    if (head_request) {
      check_head_request();
      return;
    }
    if (table_.expect != (1 << kVictim)) {
      report_.fail("request with expect mask %02x", table_.expect);
      return;
    }
    auto vit = victims_.find(sb);
    if (vit == victims_.end()) {
      report_.fail("slot request for %d, which is no victim (state %s)", sb, kStateName[state]);
      return;
    }
    Victim& v = vit->second;
    if (table_.op == kOpRead) {
      if (v.step == Step::kDrain) {
        if (!v.scan_ok) report_.fail("finish of %d after a failed scan", sb);
        if (v.inflight != 0) report_.fail("finish of %d with %d copies in flight", sb, v.inflight);
        if (v.balance > 0) report_.fail("finish of %d with balance %d", sb, v.balance);
        if (v.balance < 0) negative_finishes_++;
        v.step = Step::kRead;
      } else if (v.step == Step::kSettle) {
        uint64_t gap = now_ - v.last_read;
        if (gap > kReadGap + 60) {
          report_.fail("settle reads of %d %llu cycles apart", sb, (unsigned long long)gap);
        }
      } else {
        report_.fail("READ of %d in the wrong step", sb);
      }
      v.last_read = now_;
    } else if (table_.op == kOpSet && table_.state == kErasing) {
      if (v.step != Step::kZero) report_.fail("SET ERASING of %d without a count of 0", sb);
      if (!floors_all()) report_.fail("SET ERASING of %d before the floors", sb);
      v.step = Step::kErasingSet;
    } else if (table_.op == kOpSet && table_.state == kStuck) {
      bool settle_over = retry_due(v) && v.scans > rescan_limit_;
      if (v.step != Step::kStuckSet && !settle_over) {
        report_.fail("SET STUCK of %d without a reason (step %d, scans %d, count %d at %llu)", sb,
                     int(v.step), v.scans, v.last_count, (unsigned long long)v.last_answer);
      }
      v.step = Step::kStuckSet;
    } else {
      report_.fail("slot request op %d state %d", table_.op, table_.state);
    }
  }

  void check_head_request() {
    int sb = table_.sb;
    Entry* head = entries_.empty() ? nullptr : &entries_.front();
    if (!head) {
      report_.fail("erase-wait request for %d with no entry", sb);
      return;
    }
    if (head->sb < 0) {
      // The first request of an entry names its superblock
      auto it = erasing_ready_.find(sb);
      auto vit = victims_.find(sb);
      if (it == erasing_ready_.end() || vit == victims_.end() || departed_ == 0) {
        report_.fail("erase-wait head is %d, which never became ERASING", sb);
      } else {
        erasing_ready_.erase(it);
        victims_.erase(vit);
        departed_--;
      }
      head->sb = sb;
    } else if (head->sb != sb) {
      report_.fail("erase-wait request for %d, head is %d", sb, head->sb);
    }
    if (table_.op == kOpRead) {
      if (freeze_on_read_) {
        frozen_ = true;
        freeze_on_read_ = false;
      }
      if (!floors_all()) report_.fail("head of %d read before the floors", sb);
      for (int s = 0; s < kShards; s++) {
        if (head_[s] <= head->snap[s]) {
          report_.fail("head of %d read while HEAD_SEQ[%d] %llu <= %llu", sb, s,
                       (unsigned long long)head_[s], (unsigned long long)head->snap[s]);
        }
      }
    } else if (table_.op == kOpWrite) {
      if (table_.state != kFree || !head->erased || erase_open_ || erase_status_ != kPass) {
        report_.fail("WRITE of %d state %d without a passing erase", sb, table_.state);
      }
    } else if (table_.op == kOpSet && table_.state == kBad) {
      if (!head->erased || erase_open_ || erase_status_ == kPass) {
        report_.fail("SET BAD of %d without a failing erase", sb);
      }
    } else if (table_.op == kOpSet && table_.state == kStuck) {
      if (head->reread_zero) report_.fail("SET STUCK of %d after a clean re-read", sb);
    } else {
      report_.fail("head request op %d state %d", table_.op, table_.state);
    }
  }

  // Answer the open request and follow up
  void answer_table() {
    auto* d = dut_.get();
    Superblock& block = sb_[table_.sb];
    int before = block.state;
    bool ok = true;
    if (table_.op == kOpSet || table_.op == kOpWrite) {
      ok = (table_.expect >> before) & 1;
      if (table_.state == kFree && (before == kFree || before == kOpen)) ok = false;
      if (ok) {
        block.state = table_.state;
        if (table_.op == kOpWrite) block.count = count_of(table_.arg);
        if (table_.op == kOpSet) block.count += count_of(table_.arg);
        if (table_.state == kFree) {
          push_queue_.push_back(table_.sb);
          injected_.erase(table_.sb);
        }
      }
    }
    d->tb_er_rsp_ok = ok;
    d->tb_er_rsp_state = uint32_t(before);
    d->tb_er_rsp_count = raw_count(block.count);
    table_.open = false;
    follow_response(before, ok, block.count);
  }

  void follow_response(int before, bool ok, int32_t count) {
    int sb = table_.sb;
    if (table_.expect == (1 << kFree)) {
      free_set_open_ = false;
      if (ok) free_offer_expect_ = sb;
      return;
    }
    if (table_.expect == (1 << kErasing)) {
      if (entries_.empty()) return;
      Entry& head = entries_.front();
      if (table_.op == kOpRead) {
        if (count == 0 && before == kErasing) {
          head.reread_zero = true;
        }
        return;
      }
      if (table_.op == kOpSet && table_.state == kStuck && ok) {
        errors_.push_back({kErrStuck, uint32_t(sb), now_});
        owed_stuck_++;
        stucks_++;
      }
      if (table_.op == kOpSet && table_.state == kBad && ok) {
        // logged at the completion
      }
      entries_.pop_front();
      pops_last_edge_++;
      return;
    }
    auto vit = victims_.find(sb);
    if (vit == victims_.end()) return;
    Victim& v = vit->second;
    if (table_.op == kOpRead) {
      v.last_count = count;
      v.last_answer = now_;
      if (before != kVictim) {
        victims_.erase(vit);
      } else if (count < 0) {
        v.step = Step::kStuckSet;
        v.since = now_;
      } else if (count == 0) {
        v.step = Step::kZero;
        v.since = now_;
      } else if (v.step == Step::kRead) {
        settles_++;
        v.step = Step::kSettle;
        v.settle_start = now_;
        v.since = now_;
      }
    } else if (table_.state == kErasing) {
      if (ok) {
        erasing_ready_.insert(sb);
        v.step = Step::kEntry;
        v.since = now_;
      } else {
        victims_.erase(vit);
      }
    } else if (table_.state == kStuck) {
      if (ok) {
        errors_.push_back({kErrStuck, uint32_t(sb), now_});
        owed_stuck_++;
        stucks_++;
      }
      victims_.erase(vit);
    }
  }

  // Victims in slots, without those whose entry was taken
  int in_slots_now() const { return int(victims_.size()) - departed_; }

  // The slot of a victim whose entry was just taken leaves
  void entry_taken() {
    Entry entry;
    entry.taken = now_ - 1;
    entry.snap.assign(max_, max_ + kShards);
    if (!floors_all()) report_.fail("erase-wait entry taken before the floors");
    entries_.push_back(entry);
    if (entries_.size() > size_t(kWaitDepth)) report_.fail("more than %d entries", kWaitDepth);

    // One victim waiting for its entry left its slot, and the head names it later
    int waiting = 0;
    for (auto& v : victims_) waiting += v.second.step == Step::kEntry ? 1 : 0;
    if (waiting <= departed_) {
      report_.fail("erase-wait entry taken with no victim waiting for one");
    } else {
      departed_++;
    }
  }

  // Fence and ERASE

  void observe_fence_and_erase() {
    auto* d = dut_.get();
    Entry* head = entries_.empty() ? nullptr : &entries_.front();

    if (d->fence_req && !fence_pending_ && !(head && head->fence_raised)) {
      if (!head || !head->reread_zero) {
        report_.fail("fence requested before the head's count was read as 0");
      } else {
        head->fence_raised = true;
        head->head_at_fence.assign(head_, head_ + kShards);
        fence_pending_ = true;
        fence_due_ = now_ + uint64_t(range(0, fence_delay_max_));
      }
    }
    if (d->fence_req && d->fence_ack) {
      fence_pending_ = false;
      if (head) {
        head->acked = true;
        head->ack_at = now_;
      }
    }
    if (head && head->acked && !head->erased && !frozen_ && now_ - head->ack_at > kEraseBound &&
        !d->er_fl_valid) {
      report_.fail("no ERASE of %d within %d cycles of the fence acknowledge", head->sb,
                   kEraseBound);
      head->ack_at = now_;
    }

    if (d->er_fl_valid && d->fl_er_ready) {
      int sb = int(d->er_fl_sb);
      erases_++;
      owed_erase_++;
      if (!head) {
        report_.fail("ERASE of %d with no erase-wait entry", sb);
        return;
      }
      check_erase(*head, sb);
      head->erased = true;
      erase_open_ = true;
      erase_sb_ = sb;
      erased_count_[sb]++;
      erase_due_ = now_ + uint64_t(range(5, 120));
      erase_status_ = pct() < erase_fail_pct_ ? kEraseFail : kPass;
    }
    if (fl_cpl_) {
      erase_open_ = false;
      if (erase_status_ != kPass) {
        errors_.push_back({kErrEraseFail, uint32_t(erase_sb_), now_});
        owed_fail_++;
        erase_fails_++;
      }
    }
  }

  // The erase rule, from the harness's own bookkeeping
  void check_erase(const Entry& entry, int sb) {
    if (sb >= kSbs) {
      report_.fail("ERASE of superblock %d", sb);
      return;
    }
    Superblock& block = sb_[sb];
    if (entry.sb != sb) report_.fail("ERASE of %d, head is %d", sb, entry.sb);
    if (entry.erased) report_.fail("second ERASE of %d", sb);
    if (!floors_all()) report_.fail("ERASE of %d before the floors", sb);
    if (!entry.reread_zero) report_.fail("ERASE of %d without a re-read of 0", sb);
    if (!entry.acked) report_.fail("ERASE of %d without a fence acknowledge", sb);
    for (int s = 0; s < kShards; s++) {
      uint64_t head_seq = entry.head_at_fence.empty() ? 0 : entry.head_at_fence[s];
      if (head_seq <= entry.snap[s]) {
        report_.fail("ERASE of %d with HEAD_SEQ[%d] %llu not above %llu", sb, s,
                     (unsigned long long)head_seq, (unsigned long long)entry.snap[s]);
      }
    }
    if (entry.injected || injected_.count(sb)) return;
    if (!block.live.empty() || block.pending != 0 || block.inflight != 0) {
      report_.fail("ERASE of %d with %zu live MUs, %d releases and %d copies pending", sb,
                   block.live.size(), block.pending, block.inflight);
    }
    if (block.count != 0) report_.fail("ERASE of %d with count %d", sb, block.count);
  }

  // Free output

  void observe_free() {
    auto* d = dut_.get();
    if (d->tb_free_push_valid) {
      int sb = int(d->tb_free_push_sb);
      push_queue_.pop_front();
      if (free_fifo_.size() >= size_t(kSbs)) {
        errors_.push_back({kErrFreeFifoFull, uint32_t(sb), now_});
      } else {
        free_fifo_.push_back(sb);
      }
    }
    if (d->free_valid) {
      if (free_offer_expect_ < 0) {
        report_.fail("free offer of %d without an open", int(d->free_sb));
      } else if (int(d->free_sb) != free_offer_expect_) {
        report_.fail("free offer of %d, expected %d", int(d->free_sb), free_offer_expect_);
      }
      if (d->free_ready) {
        int sb = int(d->free_sb);
        free_offer_expect_ = -1;
        owed_free_++;
        freed_++;
        alloc_seal_.push_back({now_ + uint64_t(range(20, 400)), sb});
      }
    }
  }

  // Errors and events

  void observe_errors_and_events() {
    auto* d = dut_.get();
    if (d->er_err_valid) {
      int code = int(d->er_err_code);
      uint32_t info = d->er_err_info;
      auto it = std::find_if(errors_.begin(), errors_.end(), [&](const Expected& e) {
        return e.code == code && e.info == info;
      });
      if (it == errors_.end()) {
        report_.fail("unexpected error code %d detail %u", code, info);
      } else {
        errors_.erase(it);
      }
    }
    for (auto& e : errors_) {
      if (now_ - e.at > 40) {
        report_.fail("error code %d detail %u not logged", e.code, e.info);
        e.at = now_;
      }
    }
    if (d->er_evt_stuck && --owed_stuck_ < 0) report_.fail("STUCK event without a cause");
    if (d->er_evt_erase && --owed_erase_ < 0) report_.fail("erase event without an ERASE");
    if (d->er_evt_erase_fail && --owed_fail_ < 0) report_.fail("erase-fail event without a cause");
    if (d->er_evt_free && --owed_free_ < 0) report_.fail("free event without a take");
    if (d->er_evt_rescan) rescan_events_++;
    if (rescan_events_ > rescan_starts_ + 2) report_.fail("rescan events without rescans");
    bool owed = owed_stuck_ > 0 || owed_erase_ > 0 || owed_fail_ > 0 || owed_free_ > 0;
    if (!owed) owed_since_ = now_;
    if (owed && now_ - owed_since_ > 4) {
      report_.fail("event counters lag (%d %d %d %d)", owed_stuck_, owed_erase_, owed_fail_,
                   owed_free_);
      owed_stuck_ = owed_erase_ = owed_fail_ = owed_free_ = 0;
    }
  }

  // A rescan or a STUCK after settling needs a count above 0 read at the end
  bool retry_due(const Victim& v) const {
    if (v.step == Step::kRetry) return true;
    if (v.step == Step::kDrain && !v.scan_ok && v.inflight == 0) return true;
    return v.step == Step::kSettle && v.last_count > 0 &&
           v.last_answer >= v.settle_start + uint64_t(settle_);
  }

  // Progress checks

  void check_liveness() {
    if (frozen_) return;
    for (auto& item : victims_) {
      Victim& v = item.second;
      uint64_t waited = now_ - v.since;
      switch (v.step) {
        case Step::kDrain:
          if (v.inflight != 0) {
            v.since = now_;
          } else if (!v.scan_ok) {
            v.step = Step::kRetry;
            v.since = now_;
          } else if (v.balance > 0) {
            v.since = now_;
          } else if (waited > 80) {
            report_.fail("victim %d drained but not finished", v.sb);
            v.since = now_;
          }
          break;
        case Step::kSettle:
          if (retry_due(v)) {
            // Decided, and waiting for the scanner or the STUCK request
            if (scan_.active || dut_->er_sc_valid) v.since = now_;
            if (now_ - std::max(v.since, v.last_answer) > 600) {
              report_.fail("victim %d neither rescanned nor STUCK after settling", v.sb);
              v.since = now_;
            }
          } else if (now_ > v.settle_start + uint64_t(settle_) + kReadGap + 200 &&
                     now_ > v.since + 200) {
            report_.fail("victim %d settled past SETTLE", v.sb);
            v.since = now_;
          }
          break;
        case Step::kZero:
          if (floors_all() && waited > 200) {
            report_.fail("victim %d with count 0 not made ERASING", v.sb);
            v.since = now_;
          }
          if (!floors_all()) v.since = now_;
          break;
        case Step::kRetry:
          if (waited > 600 && !scan_.active && !dut_->er_sc_valid) {
            report_.fail("victim %d neither rescanned nor STUCK", v.sb);
            v.since = now_;
          }
          if (scan_.active || dut_->er_sc_valid) v.since = now_;
          break;
        default:
          break;
      }
    }

    // The head must move once its conditions hold
    if (!entries_.empty()) {
      Entry& head = entries_.front();
      bool passed = floors_all();
      for (int s = 0; s < kShards; s++) passed = passed && head_[s] > head.snap[s];
      if (!passed || head.fence_raised) head_idle_ = now_;
      if (now_ - head_idle_ > 300 && !table_.open) {
        report_.fail("erase-wait head held although its conditions hold");
        head_idle_ = now_;
      }
    } else {
      head_idle_ = now_;
    }
  }

  // Background traffic

  void background() {
    // Release reaches the table count
    while (!table_lag_.empty() && table_lag_.front().first <= now_) {
      sb_[table_lag_.front().second].count--;
      table_lag_.pop_front();
    }

    // Victim offers from the selector model
    if (offer_victims_ && !offer_valid_ && pct() < victim_pct_) {
      std::vector<int> sealed;
      for (int index = 1; index < kSbs; index++) {
        if (sb_[index].state == kSealed && (only_victim_ < 0 || index == only_victim_)) {
          sealed.push_back(index);
        }
      }
      if (!sealed.empty()) {
        offer_sb_ = sealed[rng_() % sealed.size()];
        sb_[offer_sb_].state = kVictim;
        offer_valid_ = true;
      }
    }

    // Host overwrites of sealed and victim superblocks
    if (pct() < host_pct_) {
      int index = range(1, kUsed - 1);
      Superblock& block = sb_[index];
      if ((block.state == kSealed || block.state == kVictim) && !block.live.empty()) {
        auto it = block.live.begin();
        std::advance(it, long(rng_() % block.live.size()));
        if (it->second.mapped) host_overwrite(index, it->first, range(0, 100));
      }
    }
    if (pct() < sink_pct_) {
      release_later(range(0, kShards - 1), kSink, 2, kRelOverwritten, range(0, 20));
    }

    // Firmware changes an entry waiting to be erased
    if (!entries_.empty() && int(rng_() % 1000) < inject_permille_) {
      Entry& head = entries_.front();
      if (head.sb >= 0 && !head.reread_zero && !head.injected) {
        if (pct() < 70) {
          sb_[head.sb].count += 1;
        } else {
          sb_[head.sb].state = kSealed;
        }
        head.injected = true;
        injected_.insert(head.sb);
      }
    }

    // Allocator opens, fills and seals
    while (!alloc_seal_.empty() && alloc_seal_.front().first <= now_) {
      int index = alloc_seal_.front().second;
      alloc_seal_.pop_front();
      if (sb_[index].state == kOpen) seal(index, range(0, 8));
    }

    // Firmware parks HEAD_SEQ exactly on the head entry's snapshot
    if (!entries_.empty() && now_ >= boundary_until_ && pct() < boundary_pct_) {
      for (int s = 0; s < kShards; s++) head_[s] = std::max(head_[s], entries_.front().snap[s]);
      boundary_until_ = now_ + uint64_t(range(50, 400));
    }

    // Firmware moves the checkpoint
    if (head_moves_ && !hold_head_ && now_ >= boundary_until_ && pct() < 3) {
      for (int s = 0; s < kShards; s++) {
        uint64_t lowest = jseq_[s] + 1;
        for (auto& rel : releases_) {
          if (rel.lane == s) lowest = std::min(lowest, rel.seq);
        }
        head_[s] = std::max(head_[s], lowest);
      }
    }
  }

  // Scenarios

  void run_for(uint64_t cycles) {
    for (uint64_t i = 0; i < cycles && !report_.stopped(); i++) tick();
  }

  bool run_until(uint64_t limit, const std::function<bool()>& done) {
    for (uint64_t i = 0; i < limit && !report_.stopped(); i++) {
      if (done()) return true;
      tick();
    }
    return done();
  }

  void write_floors_now() {
    for (int s = 0; s < kShards; s++) {
      if (!floor_written_[s]) floor_due_[s] = now_;
    }
  }

  void quiet_knobs() {
    victim_pct_ = 0;
    host_pct_ = 0;
    skip_pct_ = 0;
    scan_fail_pct_ = 0;
    copy_fail_pct_ = 0;
    erase_fail_pct_ = 0;
    sink_pct_ = 0;
    inject_permille_ = 0;
    boundary_pct_ = 0;
    offer_victims_ = true;
  }

  void random_knobs() {
    victim_pct_ = range(5, 40);
    host_pct_ = range(2, 15);
    sink_pct_ = range(10, 60);
    ready_pct_ = range(40, 95);
    fence_delay_max_ = range(0, 40);
    erase_fail_pct_ = range(0, 20);
    scan_fail_pct_ = range(0, 8);
    copy_fail_pct_ = range(0, 8);
    skip_pct_ = range(0, 15);
    free_ready_pct_ = range(10, 90);
    inject_permille_ = pct() < 50 ? 0 : range(5, 40);
    boundary_pct_ = pct() < 50 ? 0 : range(1, 5);
    settle_ = pct() < 20 ? range(0, 10) : range(50, 600);
    rescan_limit_ = range(0, 3);
    hold_head_ = false;
    head_moves_ = true;
    offer_victims_ = true;
    only_victim_ = -1;
    hold_sb_releases_ = false;
  }

  // Make one superblock the next victim and wait until it is erased
  bool wait_erased(int sb, uint64_t limit) {
    int before = erased_count_[sb];
    return run_until(limit, [&]() { return erased_count_[sb] > before; });
  }

  int pick_sealed() {
    for (int index = 1; index < kSbs; index++) {
      if (sb_[index].state == kSealed && !injected_.count(index) && !sb_[index].live.empty()) {
        return index;
      }
    }
    for (int index = 1; index < kSbs; index++) {
      if (sb_[index].state == kAbsent) {
        seal(index, 2);
        return index;
      }
    }
    report_.fail("no superblock left to seal");
    return 1;
  }

  // Drain traffic and bring every victim home
  void settle_world(uint64_t limit) {
    offer_victims_ = false;
    hold_head_ = false;
    head_moves_ = true;
    write_floors_now();
    run_until(limit, [&]() {
      return victims_.empty() && entries_.empty() && !offer_valid_ && !erase_open_ &&
             int(dut_->er_wait_count) == 0;
    });
  }

  // Overwrite one LPN and move the other, with the head held
  void directed_head_check() {
    quiet_knobs();
    settle_ = 100;
    rescan_limit_ = 1;
    write_floors_now();
    run_for(10);
    int sb = pick_sealed();
    while (sb_[sb].live.size() > 2) {
      sb_[sb].live.erase(sb_[sb].live.begin());
      sb_[sb].count--;
    }
    while (sb_[sb].live.size() < 2) {
      sb_[sb].live[sb_[sb].next_offset++] = Mu();
      sb_[sb].count++;
    }
    for (int s = 0; s < kShards; s++) head_[s] = std::max(head_[s], jseq_[s] + 1);
    hold_head_ = true;
    host_overwrite(sb, sb_[sb].live.begin()->first, 5);
    only_victim_ = sb;
    victim_pct_ = 100;
    bool queued = run_until(20000, [&]() {
      return !entries_.empty() || (victims_.count(sb) == 0 && sb_[sb].state != kSealed &&
                                   sb_[sb].state != kVictim);
    });
    if (!queued || entries_.empty()) {
      report_.fail("head check: victim %d never took an erase-wait entry (state %s)", sb,
                   kStateName[sb_[sb].state]);
      hold_head_ = false;
      return;
    }
    uint64_t erases = uint64_t(erases_);
    run_for(3000);
    if (uint64_t(erases_) != erases || dut_->fence_req) {
      report_.fail("head check: erase or fence started with HEAD_SEQ behind the records");
    }
    hold_head_ = false;
    if (!wait_erased(sb, 5000)) report_.fail("head check: %d not erased once HEAD_SEQ passed", sb);
    only_victim_ = -1;
    settle_world(20000);
  }

  // Reset, hold the floors back until the victim has finished
  void directed_entry_before_floor() {
    reset_unit(3);
    quiet_knobs();
    for (int s = 0; s < kShards; s++) floor_due_[s] = 0;
    int sb = pick_sealed();
    only_victim_ = sb;
    victim_pct_ = 100;
    head_moves_ = true;
    bool zero = run_until(20000, [&]() {
      auto it = victims_.find(sb);
      return it != victims_.end() && it->second.step == Step::kZero;
    });
    if (!zero) {
      report_.fail("entry before floor: victim %d never reached a count of 0", sb);
    } else {
      run_for(2000);
      if (dut_->er_wait_count != 0 || !erasing_ready_.empty()) {
        report_.fail("entry before floor: entry taken with no floor written");
      }
    }
    for (int s = 0; s < kShards; s++) floor_due_[s] = now_ + uint64_t(200 * s);
    if (!wait_erased(sb, 20000)) report_.fail("entry before floor: %d not erased", sb);
    only_victim_ = -1;
    settle_world(20000);
  }

  // Hold the releases of a victim's overwritten LPNs past its finish
  void directed_snapshot_at_finish() {
    quiet_knobs();
    settle_ = 3000;
    rescan_limit_ = 0;
    write_floors_now();
    run_until(2000, [&]() { return releases_.empty(); });
    int sb = pick_sealed();
    for (int s = 0; s < kShards; s++) head_[s] = std::max(head_[s], jseq_[s] + 1);
    hold_head_ = true;
    uint64_t old_head[kShards];
    std::copy(head_, head_ + kShards, old_head);
    hold_sb_releases_ = true;
    held_sb_ = sb;
    std::vector<int> offsets;
    for (auto& mu : sb_[sb].live) offsets.push_back(mu.first);
    for (int offset : offsets) host_overwrite(sb, offset, 1);
    only_victim_ = sb;
    victim_pct_ = 100;
    bool settling = run_until(20000, [&]() {
      auto it = victims_.find(sb);
      return it != victims_.end() && it->second.step == Step::kSettle;
    });
    if (!settling) report_.fail("snapshot: victim %d never settled", sb);
    for (int s = 0; s < kShards; s++) {
      if (get64(dut_->er_rel_seq_max, s) >= old_head[s]) {
        report_.fail("snapshot: maximum already past the head at the finish");
      }
    }

    // Free the port, the count reaches 0 and the entry must cover the releases
    hold_sb_releases_ = false;
    bool queued = run_until(20000, [&]() { return !entries_.empty(); });
    if (!queued) report_.fail("snapshot: victim %d took no entry", sb);
    int before = erased_count_[sb];
    run_for(2000);
    if (erased_count_[sb] != before || dut_->fence_req) {
      report_.fail("snapshot: %d erased with HEAD_SEQ behind its releases", sb);
    }
    hold_head_ = false;
    if (!wait_erased(sb, 10000)) report_.fail("snapshot: %d not erased", sb);
    only_victim_ = -1;
    settle_ = 200;
    settle_world(20000);
  }

  // Releases on every lane in every cycle while the entry is taken
  void directed_take_cycle() {
    quiet_knobs();
    write_floors_now();
    int sb = pick_sealed();
    only_victim_ = sb;
    victim_pct_ = 100;
    hold_head_ = true;
    bool zero = run_until(20000, [&]() {
      auto it = victims_.find(sb);
      if (it != victims_.end() && it->second.step == Step::kZero) return true;
      for (int s = 0; s < kShards; s++) head_[s] = std::max(head_[s], jseq_[s] + 1);
      return false;
    });
    if (!zero) report_.fail("take cycle: victim %d never reached a count of 0", sb);

    // Flood the lanes with rising sequence numbers until the entry is taken
    bool queued = run_until(20000, [&]() {
      for (int s = 0; s < kShards; s++) release_later(s, kSink, 3, kRelOverwritten, 0);
      return !entries_.empty();
    });
    if (!queued) {
      report_.fail("take cycle: victim %d took no entry", sb);
      return;
    }
    run_until(200, [&]() { return releases_.empty(); });
    for (int s = 0; s < kShards; s++) head_[s] = std::max(head_[s], entries_.front().snap[s]);
    int before = erased_count_[sb];
    run_for(1000);
    if (erased_count_[sb] != before || dut_->fence_req) {
      report_.fail("take cycle: %d erased with HEAD_SEQ on its snapshot", sb);
    }
    hold_head_ = false;
    if (!wait_erased(sb, 10000)) report_.fail("take cycle: %d not erased", sb);
    only_victim_ = -1;
    settle_world(20000);
  }

  // A GC_SOURCE release from an older remap reaches a new victim
  void directed_balance_exact() {
    quiet_knobs();
    write_floors_now();
    int sb = pick_sealed();
    int offset = sb_[sb].live.begin()->first;
    only_victim_ = sb;
    victim_pct_ = 100;
    bool taken = run_until(5000, [&]() { return victims_.count(sb) != 0; });
    if (!taken) report_.fail("balance: victim %d not taken", sb);
    Mu& mu = sb_[sb].live[offset];
    mu.mapped = false;
    release_later(mu.shard, sb, offset, kRelGcSource, 0);
    bool negative = run_until(5000, [&]() {
      auto it = victims_.find(sb);
      return it == victims_.end() || it->second.balance < 0;
    });
    if (!negative) report_.fail("balance: victim %d never went below 0", sb);
    if (!wait_erased(sb, 20000)) report_.fail("balance: %d with balance -1 not erased", sb);
    only_victim_ = -1;
    settle_world(20000);
  }

  // Reset with the releases taken, claim the same superblock again
  void directed_no_floor() {
    quiet_knobs();
    write_floors_now();
    int sb = pick_sealed();
    std::vector<int> offsets;
    for (auto& mu : sb_[sb].live) offsets.push_back(mu.first);
    for (int offset : offsets) host_overwrite(sb, offset, 1);
    run_until(2000, [&]() { return sb_[sb].pending == 0; });
    uint64_t last[kShards];
    std::copy(jseq_, jseq_ + kShards, last);
    reset_unit(4);
    quiet_knobs();
    head_moves_ = false;
    for (int s = 0; s < kShards; s++) {
      head_[s] = 1;
      floor_due_[s] = now_ + 50;
    }
    only_victim_ = sb;
    victim_pct_ = 100;
    bool queued = run_until(20000, [&]() { return !entries_.empty(); });
    if (!queued) report_.fail("no floor: victim %d took no entry", sb);
    for (int s = 0; s < kShards; s++) {
      if (!entries_.empty() && entries_.front().snap[s] < last[s]) {
        report_.fail("no floor: snapshot[%d] %llu below the floor %llu", s,
                     (unsigned long long)entries_.front().snap[s], (unsigned long long)last[s]);
      }
    }
    run_for(2000);
    if (dut_->fence_req || erase_open_) report_.fail("no floor: erase began below the floor");
    head_moves_ = true;
    if (!wait_erased(sb, 10000)) report_.fail("no floor: %d not erased", sb);
    only_victim_ = -1;
    settle_world(20000);
  }

  // Queue one superblock many times while the allocator waits
  void directed_free_full() {
    quiet_knobs();
    free_ready_pct_ = 0;

    // Park one offer so that the FIFO moves only by pushes
    if (free_offer_expect_ < 0) {
      for (int index = 1; index < kUsed && free_fifo_.empty() && push_queue_.empty(); index++) {
        if (sb_[index].state == kAbsent) {
          sb_[index].state = kFree;
          push_queue_.push_back(index);
        }
      }
      run_until(2000, [&]() { return free_offer_expect_ >= 0; });
    }
    if (free_offer_expect_ < 0) report_.fail("free full: no offer parked");
    int before = int(free_fifo_.size());
    int pushes = kSbs + 3 - before;
    for (int tries = 0; pushes > 0 && tries < 100000; tries++) {
      int index = range(1, kUsed - 1);
      int state = sb_[index].state;
      if (state == kAbsent || state == kFree || state == kStuck || state == kBad) {
        sb_[index].state = kFree;
        push_queue_.push_back(index);
        pushes--;
      }
    }
    if (pushes > 0) report_.fail("free full: no superblock to queue");
    run_until(4000, [&]() { return push_queue_.empty(); });
    run_for(100);
    if (int(free_fifo_.size()) != kSbs) {
      report_.fail("free full: FIFO model holds %zu", free_fifo_.size());
    }
    free_ready_pct_ = 60;
    run_until(20000, [&]() { return free_fifo_.empty() && free_offer_expect_ < 0; });
    if (!free_fifo_.empty()) report_.fail("free full: FIFO not drained");
  }

  void random_traffic(uint64_t cycles) {
    uint64_t end = now_ + cycles;
    while (now_ < end && !report_.stopped()) {
      random_knobs();
      uint64_t length = uint64_t(range(2000, 30000));
      if (now_ + length > end) length = end - now_;
      int plan = pct();
      const char* ending = plan < 15 ? "freeze" : plan < 70 ? "reset" : "quiet end";
      report_.note("segment of %llu cycles, settle %d, rescans %d, %s", (unsigned long long)length,
                   settle_, rescan_limit_, ending);
      if (plan < 15) {
        run_for(length / 2);
        if (pct() < 50) {
          // Freeze while the head waits for its count
          freeze_on_read_ = true;
          run_until(length / 2, [&]() { return frozen_; });
          freeze_on_read_ = false;
        }
        frozen_ = true;
        freezes_++;
        run_for(length / 2);
        reset_unit(range(1, 6));
      } else if (plan < 70) {
        run_for(length);
        reset_unit(range(1, 6));
      } else {
        run_for(length);
        settle_world(30000);
        run_for(50);
        check_quiet("segment end");
        recycle();
      }
    }
  }

  void drain_all(uint64_t limit) {
    random_knobs();
    victim_pct_ = 0;
    settle_world(limit);
    run_for(200);
    check_quiet("end of test");
  }

  void check_quiet(const char* where) {
    auto* d = dut_.get();
    if (!victims_.empty()) report_.fail("%s: %zu victims still in slots", where, victims_.size());
    if (!entries_.empty()) report_.fail("%s: %zu erase-wait entries left", where, entries_.size());
    if (!d->er_idle) report_.fail("%s: not idle", where);
    if (d->er_wait_count != 0) report_.fail("%s: erase-wait count %d", where, d->er_wait_count);
    if (!errors_.empty()) report_.fail("%s: %zu errors not logged", where, errors_.size());
  }
};

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 1;
  uint64_t cycles = 200000;
  int plain = 0;
  for (int i = 1; i < argc; i++) {
    if (argv[i][0] == '+') continue;
    if (plain++ == 0) {
      seed = strtoull(argv[i], nullptr, 0);
    } else {
      cycles = strtoull(argv[i], nullptr, 0);
    }
  }
  Bench bench(seed, argc, argv);
  int status = bench.run(cycles);
  printf("gc_erase seed %llu: %s\n", (unsigned long long)seed, status ? "FAILED" : "passed");
  return status;
}
