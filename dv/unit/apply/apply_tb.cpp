// Apply engine unit testbench

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vbza_apply.h"
#include "verilated.h"

namespace {

constexpr uint32_t kNone = 0xFFFFFFFFu;
constexpr int kSlots = 64;
constexpr int kRows = 512;
constexpr int kWindows = 8;
constexpr int kBacklog = 16;
constexpr uint64_t kL2pBase = 0x8C00004000ull;

struct Options {
  std::string name;
  uint32_t seed = 1;
  int records = 300;
  int chunks = 4;           // distinct chunks drawn from, 0 = a new chunk per record
  int min_count = 1;
  int max_count = 32;
  int ready_percent = 75;   // AXI, release and shadow-map port readiness
  int deny_percent = 10;    // spurious window denials
  int latency = 100;        // DRAM latency in cycles
  int error_at = -1;        // write response index that returns SLVERR
  int pause_at = -1;        // record count at which APPLY_PAUSE is set
  int reset_at = -1;        // cycle at which reset is pulsed
  bool premapped = true;    // every LPN starts mapped
  int gc_percent = 0;       // share of records that are GC remaps
  int gc_hit_percent = 70;  // GC sources drawn from the expected map
  int gc_error_percent = 0; // per-cycle chance of a refused GC request answer
  int gc_ready_percent = 100;  // GC response port readiness
  int freeze_at = -1;       // applied record count at which the power fail is taken
  int freeze_extra = 6;     // records still made durable after the freeze
  bool freeze_in_log_wait = false;  // take the power fail while an ERROR answer waits for the log
  int read_error_at = -1;   // AXI read index that returns SLVERR
  double max_cycles_per_record = 0.0;  // throughput target, 0 = not measured
};

struct Release {
  uint32_t ppa;
  unsigned reason;
  bool operator<(const Release& other) const {
    return ppa != other.ppa ? ppa < other.ppa : reason < other.reason;
  }
  bool operator==(const Release& other) const { return ppa == other.ppa && reason == other.reason; }
};

struct GcAnswer {
  unsigned tag;
  unsigned result;
};

constexpr unsigned kRelOverwritten = 0;
constexpr unsigned kRelGcSource = 3;
constexpr unsigned kRelGcDropped = 4;
constexpr unsigned kGcLanded = 0;
constexpr unsigned kGcDropped = 1;
constexpr unsigned kGcError = 2;

struct Record {
  uint64_t seq = 0;
  uint32_t end_off = 0;
  unsigned slot = 0;
  uint32_t lpn = 0;
  unsigned count = 0;
  uint32_t mask = 0;
  unsigned rows[8] = {};
  uint32_t new_ppa[32] = {};
  uint32_t stale = 0;
  bool granted = false;
  uint64_t grant_cycle = 0;
  int window = -1;
  std::vector<Release> released;
  std::vector<unsigned> freed_rows;
  bool slot_freed = false;
  bool gc = false;
  bool answered = false;
  uint32_t src = 0;
  uint32_t dst = 0;
  unsigned tag = 0;

  uint32_t chunk() const { return lpn >> 5; }
  unsigned first_group() const { return (lpn & 31) >> 2; }
  unsigned last_group() const { return ((lpn & 31) + count - 1) >> 2; }
};

struct Window {
  bool held = false;
  uint32_t chunk = 0;
  uint32_t mask = 0;
  unsigned slot = 0;
};

struct Beat {
  uint64_t due = 0;
  bool last = false;
  uint64_t addr = 0;
  bool error = false;
};

class Bench {
 public:
  Bench(const Options& opt, int argc, char** argv) : opt_(opt), rng_(opt.seed) {
    ctx_ = std::make_unique<VerilatedContext>();
    // Start every run from a random register state
    const char* args[] = {"apply_tb", "+verilator+rand+reset+2"};
    ctx_->commandArgs(2, args);
    ctx_->commandArgsAdd(argc, const_cast<const char**>(argv));
    ctx_->randSeed(static_cast<int>(opt.seed));
    dut_ = std::make_unique<Vbza_apply>(ctx_.get());
  }

  int Run();

 private:
  bool Chance(int percent) { return static_cast<int>(rng_() % 100) < percent; }
  unsigned Draw(unsigned n) { return static_cast<unsigned>(rng_() % n); }
  void Fail(const char* what, uint64_t value = 0);
  void ResetModels();
  void Cycle();
  void DriveInputs();
  void SampleBeforeEdge();
  void CreateRecord();
  void CreateGcRecord();
  void PushRecord(const Record& rec);
  void CheckGcAnswers();
  uint32_t Projected(uint32_t lpn) const;
  void Grant(Record& rec, int window);
  void CheckApplied(Record& rec);
  uint32_t Table(uint32_t lpn) const;
  uint32_t Initial(uint32_t lpn) const { return opt_.premapped ? (0x70000000u | (lpn & 0xFFFFFFu)) : kNone; }

  Options opt_;
  std::mt19937 rng_;
  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vbza_apply> dut_;

  uint64_t cycle_ = 0;
  int errors_ = 0;
  bool in_reset_ = false;

  // Reference L2P map in record order, the map after every record created,
  // and the DRAM image
  std::map<uint32_t, uint32_t> reference_;
  std::map<uint32_t, uint32_t> projected_;
  std::map<uint32_t, uint32_t> dram_;

  // GC answers: record answers expected in record order, refused requests in
  // the order offered, and what the response port showed
  std::deque<GcAnswer> gc_expected_;
  std::deque<GcAnswer> gc_seen_;
  std::deque<unsigned> gc_errors_;
  bool gc_error_offered_ = false;
  unsigned gc_error_tag_ = 0;
  bool gc_err_pulse_due_ = false;
  unsigned gc_err_pulse_tag_ = 0;
  // Error log stand-in: it reports each GC error settled a few cycles after
  // its pulse, and the ERROR answer may follow only that report
  bool log_pending_ = false;
  uint64_t log_cycle_ = 0;
  bool log_reported_ = false;
  int gc_discarded_ = 0;
  int gc_landed_ = 0;
  int gc_dropped_ = 0;
  int gc_refused_ = 0;
  int gc_count_pulses_[2] = {};

  // Power fail and read error state
  bool frozen_ = false;
  uint64_t freeze_cycle_ = 0;
  int created_at_freeze_ = 0;
  bool prev_rel_valid_ = false;
  bool prev_rel_taken_ = false;

  // Release arbiter output stage, by record sequence number
  std::deque<uint64_t> rel_stage_;
  bool rel_out_take_ = false;
  bool prev_rsp_valid_ = false;
  bool prev_rsp_taken_ = false;
  int ar_count_ = 0;
  bool read_error_sent_ = false;
  uint64_t read_error_cycle_ = 0;
  int fatal_pulses_ = 0;
  bool fatal_seen_ = false;
  int quiesce_rereads_ = 0;
  uint64_t idle_cycles_ = 0;

  // Records pushed and not yet applied, oldest first
  std::deque<Record> records_;
  int created_ = 0;
  int applied_ = 0;
  uint64_t next_seq_ = 100;
  uint32_t next_ppa_ = 0x00100000u;
  uint32_t next_off_ = 0;
  bool slot_busy_[kSlots] = {};
  std::vector<unsigned> free_rows_;
  uint32_t shadow_new_[kRows][4] = {};
  uint32_t shadow_old_[kRows][4] = {};

  // Range lock model
  Window window_[kWindows];
  bool lock_pending_ = false;
  int lock_due_ = 0;
  bool lock_grant_ = false;
  int lock_window_ = 0;
  uint32_t lock_stale_ = 0;

  // Shadow-map read responses
  bool rows_due_ = false;
  unsigned rows_slot_ = 0;
  bool new_due_ = false;
  unsigned new_row_ = 0;
  bool old_due_ = false;
  unsigned old_row_ = 0;

  // Memory model
  std::deque<std::pair<uint64_t, unsigned>> aw_queue_;  // address, beats left
  std::deque<uint64_t> b_due_;
  std::deque<Beat> r_beats_;
  uint64_t last_b_due_ = 0;
  uint64_t last_r_due_ = 0;
  int b_count_ = 0;
  bool write_error_sent_ = false;
  uint64_t error_seq_ = 0;

  // Readies drawn for this cycle
  bool rl_ready_ = false;
  bool new_ready_ = false;
  bool aw_ready_ = false;
  bool w_ready_ = false;
  bool ar_ready_ = false;
  bool rel_ready_ = false;
  bool gc_ready_ = false;

  // Measurements
  uint64_t fwd_pulses_ = 0;
  uint64_t reread_pulses_ = 0;
  uint64_t first_applied_cycle_ = 0;
  uint64_t last_applied_cycle_ = 0;
  bool paused_seen_ = false;
  uint64_t pause_cycles_ = 0;
};

void Bench::Fail(const char* what, uint64_t value) {
  ++errors_;
  if (errors_ <= 10) {
    std::printf("  ERROR [%s seed %u cycle %llu] %s (0x%llx)\n", opt_.name.c_str(), opt_.seed,
                static_cast<unsigned long long>(cycle_), what,
                static_cast<unsigned long long>(value));
  }
}

uint32_t Bench::Projected(uint32_t lpn) const {
  auto it = projected_.find(lpn);
  return it == projected_.end() ? Initial(lpn) : it->second;
}

uint32_t Bench::Table(uint32_t lpn) const {
  auto it = dram_.find(lpn);
  return it == dram_.end() ? Initial(lpn) : it->second;
}

void Bench::ResetModels() {
  records_.clear();
  for (auto& s : slot_busy_) s = false;
  free_rows_.clear();
  for (unsigned r = 0; r < kRows; ++r) free_rows_.push_back(r);
  std::shuffle(free_rows_.begin(), free_rows_.end(), rng_);
  for (auto& w : window_) w = Window{};
  lock_pending_ = false;
  rows_due_ = new_due_ = old_due_ = false;
  aw_queue_.clear();
  b_due_.clear();
  r_beats_.clear();
  // Writes that reached DRAM before the reset stay, so the reference restarts from it
  reference_ = dram_;
  projected_ = dram_;
  gc_expected_.clear();
  gc_seen_.clear();
  gc_errors_.clear();
  gc_error_offered_ = false;
  gc_err_pulse_due_ = false;
  log_pending_ = false;
  log_reported_ = false;
  rel_stage_.clear();
}

void Bench::CreateRecord() {
  Record rec;
  unsigned slot = Draw(kSlots);
  while (slot_busy_[slot]) slot = (slot + 1) % kSlots;
  slot_busy_[slot] = true;
  rec.slot = slot;
  rec.seq = next_seq_;
  next_seq_ += 1 + Draw(3);  // RELEASE records take numbers without applying
  rec.count = opt_.min_count + Draw(opt_.max_count - opt_.min_count + 1);
  unsigned offset = Draw(33 - rec.count);
  uint32_t chunk = opt_.chunks ? 0x1234 + Draw(opt_.chunks) : 0x40000 + created_;
  rec.lpn = (chunk << 5) | offset;
  rec.mask = (rec.count == 32) ? 0xFFFFFFFFu : (((1u << rec.count) - 1) << offset);
  next_off_ = (next_off_ + 2 + rec.last_group() - rec.first_group() + 1) & 0x3FFF;
  rec.end_off = next_off_;

  // Rows, new PPAs and the prefetched old PPAs
  for (unsigned g = rec.first_group(); g <= rec.last_group(); ++g) {
    rec.rows[g] = free_rows_.back();
    free_rows_.pop_back();
    for (unsigned lane = 0; lane < 4; ++lane) {
      unsigned mu = 4 * g + lane;
      uint32_t lpn = (chunk << 5) | mu;
      shadow_new_[rec.rows[g]][lane] = static_cast<uint32_t>(rng_());
      shadow_old_[rec.rows[g]][lane] = static_cast<uint32_t>(rng_());
      if (rec.mask >> mu & 1) {
        rec.new_ppa[mu] = next_ppa_++;
        shadow_new_[rec.rows[g]][lane] = rec.new_ppa[mu];
        shadow_old_[rec.rows[g]][lane] = Table(lpn);
      }
    }
  }

  for (unsigned mu = 0; mu < 32; ++mu) {
    if (rec.mask >> mu & 1) projected_[(chunk << 5) | mu] = rec.new_ppa[mu];
  }
  PushRecord(rec);
}

// A GC remap of one MU, whose source is usually what the map will hold when
// the record applies
void Bench::CreateGcRecord() {
  Record rec;
  rec.gc = true;
  rec.slot = Draw(kSlots);
  rec.seq = next_seq_;
  next_seq_ += 1 + Draw(2);
  rec.count = 1;
  uint32_t chunk = opt_.chunks ? 0x1234 + Draw(opt_.chunks) : 0x40000 + created_;
  unsigned offset = Draw(32);
  rec.lpn = (chunk << 5) | offset;
  rec.mask = 1u << offset;
  next_off_ = (next_off_ + 3) & 0x3FFF;
  rec.end_off = next_off_;
  rec.tag = Draw(256);
  rec.dst = next_ppa_++;
  uint32_t expected = Projected(rec.lpn);
  if (Chance(opt_.gc_hit_percent) && expected != kNone) {
    rec.src = expected;
  } else {
    rec.src = Chance(50) ? (0x70000000u | Draw(1u << 20)) : (expected ^ (1u << Draw(32)));
    if (rec.src == kNone || rec.src == rec.dst) rec.src = 0x60000000u | Draw(1u << 20);
  }
  if (rec.src == expected) projected_[rec.lpn] = rec.dst;
  PushRecord(rec);
}

void Bench::PushRecord(const Record& pushed) {
  Record rec = pushed;
  // MUs that a held window may still change are stale from the start
  for (const auto& w : window_) {
    if (w.held && w.chunk == rec.chunk()) rec.stale |= w.mask & rec.mask;
  }
  records_.push_back(rec);
  ++created_;

  dut_->jw_ap_valid = 1;
  dut_->jw_ap_type = rec.gc ? 2 : 1;
  dut_->jw_ap_slot = rec.slot;
  dut_->jw_ap_lpn = rec.lpn;
  dut_->jw_ap_count = rec.count;
  dut_->jw_ap_mask = rec.mask;
  dut_->jw_ap_seq = rec.seq;
  dut_->jw_ap_end_off = rec.end_off;
  dut_->jw_ap_gc_src = rec.gc ? rec.src : static_cast<uint32_t>(rng_());
  dut_->jw_ap_gc_dst = rec.gc ? rec.dst : static_cast<uint32_t>(rng_());
  dut_->jw_ap_gc_tag = rec.gc ? rec.tag : Draw(256);
}

void Bench::Grant(Record& rec, int window) {
  rec.granted = true;
  rec.window = window;
  window_[window] = Window{true, rec.chunk(), rec.mask, rec.slot};
  // A grant makes the overlapping MUs of every later record stale
  for (auto& other : records_) {
    if (&other != &rec && !other.granted && other.chunk() == rec.chunk()) {
      other.stale |= other.mask & rec.mask;
    }
  }
}

void Bench::CheckApplied(Record& rec) {
  std::vector<Release> expected;
  std::sort(rec.released.begin(), rec.released.end());

  // A GC remap lands only on its source and frees nothing of a slot
  if (rec.gc) {
    auto it = reference_.find(rec.lpn);
    uint32_t now = it == reference_.end() ? Initial(rec.lpn) : it->second;
    bool landed = now == rec.src;
    if (landed) {
      reference_[rec.lpn] = rec.dst;
      expected.push_back({rec.src, kRelGcSource});
      ++gc_landed_;
    } else {
      expected.push_back({rec.dst, kRelGcDropped});
      ++gc_dropped_;
    }
    if (!rec.freed_rows.empty() || rec.slot_freed) Fail("GC record freed a row or a slot", rec.seq);
    if (rec.answered) gc_expected_.push_back({rec.tag, landed ? kGcLanded : kGcDropped});
    if (!frozen_) {
      if (!rec.answered) Fail("GC record applied before its answer", rec.seq);
      if (rec.released != expected) Fail("GC release differs from the model", rec.seq);
    } else if (!rec.released.empty() && rec.released != expected) {
      Fail("GC release under quiesce differs from the model", rec.seq);
    }
    CheckGcAnswers();
    return;
  }

  for (unsigned mu = 0; mu < 32; ++mu) {
    if (!(rec.mask >> mu & 1)) continue;
    uint32_t lpn = (rec.chunk() << 5) | mu;
    auto it = reference_.find(lpn);
    uint32_t old = it == reference_.end() ? Initial(lpn) : it->second;
    if (old != kNone) expected.push_back({old, kRelOverwritten});
    reference_[lpn] = rec.new_ppa[mu];
  }
  std::sort(expected.begin(), expected.end());
  std::vector<unsigned> rows;
  for (unsigned g = rec.first_group(); g <= rec.last_group(); ++g) rows.push_back(rec.rows[g]);
  std::sort(rows.begin(), rows.end());
  std::sort(rec.freed_rows.begin(), rec.freed_rows.end());
  if (!frozen_) {
    if (expected != rec.released) Fail("released PPAs differ from the model", rec.seq);
    if (rows != rec.freed_rows) Fail("freed rows differ from the record's rows", rec.seq);
    if (!rec.slot_freed) Fail("applied before the slot was freed", rec.seq);
  } else {
    // Quiesce may stop releases and frees at any point, but what it does
    // release must be right
    if (!std::includes(expected.begin(), expected.end(), rec.released.begin(), rec.released.end())) {
      Fail("release under quiesce is not one of the record's old PPAs", rec.seq);
    }
    if (!std::includes(rows.begin(), rows.end(), rec.freed_rows.begin(), rec.freed_rows.end())) {
      Fail("row freed under quiesce is not the record's", rec.seq);
    }
  }
  for (unsigned r : rec.freed_rows) free_rows_.push_back(r);
  slot_busy_[rec.slot] = false;
}

void Bench::CheckGcAnswers() {
  while (!gc_seen_.empty()) {
    const GcAnswer& seen = gc_seen_.front();
    if (seen.result == kGcError) {
      if (gc_errors_.empty()) {
        Fail("GC error answer with no refused request", seen.tag);
      } else {
        if (gc_errors_.front() != seen.tag) Fail("GC error answer out of order", seen.tag);
        gc_errors_.pop_front();
      }
    } else {
      if (gc_expected_.empty()) return;
      const GcAnswer& want = gc_expected_.front();
      if (seen.tag != want.tag || seen.result != want.result) {
        Fail("GC answer differs from the model", (uint64_t(seen.tag) << 8) | seen.result);
      }
      gc_expected_.pop_front();
    }
    gc_seen_.pop_front();
  }
}

void Bench::DriveInputs() {
  Vbza_apply& d = *dut_;
  d.jw_ap_valid = 0;
  d.rl_ap_rsp_valid = 0;
  d.sm_ap_new_rd_data_valid = 0;
  d.sm_ap_old_rd_data_valid = 0;
  d.ax_ap_b_valid = 0;
  d.ax_ap_b_resp = 0;
  d.ax_ap_r_valid = 0;
  d.ax_ap_r_last = 0;
  d.ax_ap_r_resp = 0;
  d.ax_ap_r_rtag = 0;

  rl_ready_ = Chance(opt_.ready_percent);
  new_ready_ = Chance(opt_.ready_percent);
  aw_ready_ = Chance(opt_.ready_percent);
  w_ready_ = Chance(opt_.ready_percent);
  ar_ready_ = Chance(opt_.ready_percent);
  // The arbiter's output stage holds two releases and drains at the port
  rel_out_take_ = !rel_stage_.empty() && Chance(opt_.ready_percent);
  rel_ready_ = Chance(opt_.ready_percent) && rel_stage_.size() < 2;
  d.rl_ap_ready = rl_ready_;
  d.sm_ap_new_rd_ready = new_ready_;
  d.ax_ap_aw_ready = aw_ready_;
  // The memory port takes W beats only behind an accepted AW
  w_ready_ = w_ready_ && !aw_queue_.empty();
  d.ax_ap_w_ready = w_ready_;
  d.ax_ap_ar_ready = ar_ready_;
  d.ra_ap_rel_ready = rel_ready_;
  d.ra_ap_rel_held = !rel_stage_.empty();
  gc_ready_ = Chance(opt_.gc_ready_percent);
  d.gc_rsp_ready = gc_ready_;
  d.cr_l2p_base = kL2pBase;
  d.cr_apply_pause = (opt_.pause_at >= 0 && applied_ >= opt_.pause_at && pause_cycles_ < 400);

  // Power fail, with APPLY_PAUSE set as well to show that it is overridden
  if (!frozen_ && !in_reset_ && opt_.freeze_at >= 0 && applied_ >= opt_.freeze_at &&
      (!opt_.freeze_in_log_wait || (log_pending_ && cycle_ < log_cycle_))) {
    frozen_ = true;
    freeze_cycle_ = cycle_;
    created_at_freeze_ = created_;
    std::printf("  %s: power fail taken at cycle %llu with %zu records pending\n", opt_.name.c_str(),
                static_cast<unsigned long long>(cycle_), records_.size());
  }
  d.pw_freeze = frozen_;
  d.cr_fatal = 0;
  if (frozen_) d.cr_apply_pause = 1;

  // Refused GC requests, held until taken
  if (!gc_error_offered_ && !in_reset_ && created_ < opt_.records && Chance(opt_.gc_error_percent)) {
    gc_error_offered_ = true;
    gc_error_tag_ = Draw(256);
  }
  d.cs_gc_err_valid = gc_error_offered_;
  d.cs_gc_err_tag = gc_error_offered_ ? gc_error_tag_ : Draw(256);
  d.cr_gc_logged = !in_reset_ && log_pending_ && cycle_ >= log_cycle_;

  if (in_reset_) return;

  // Durable records
  int backlog = static_cast<int>(records_.size());
  int limit = frozen_ ? std::min(opt_.records, created_at_freeze_ + opt_.freeze_extra) : opt_.records;
  if (created_ < limit && backlog < kBacklog && Chance(50)) {
    if (Chance(opt_.gc_percent)) {
      CreateGcRecord();
    } else {
      CreateRecord();
    }
  }

  // Window response two cycles after the handshake
  if (lock_pending_ && --lock_due_ == 0) {
    lock_pending_ = false;
    d.rl_ap_rsp_valid = 1;
    d.rl_ap_rsp_grant = lock_grant_;
    d.rl_ap_rsp_win = lock_window_;
    d.rl_ap_rsp_stale = lock_stale_;
  }

  // Shadow-map read data
  if (rows_due_) {
    rows_due_ = false;
    for (auto& rec : records_) {
      if (rec.slot == rows_slot_ && rec.granted && !rec.gc) {
        for (int w = 0; w < 3; ++w) d.sm_ap_rows[w] = 0;
        for (unsigned g = 0; g < 8; ++g) {
          for (unsigned b = 0; b < 9; ++b) {
            if (rec.rows[g] >> b & 1) d.sm_ap_rows[(9 * g + b) / 32] |= 1u << ((9 * g + b) % 32);
          }
        }
      }
    }
  }
  if (new_due_) {
    new_due_ = false;
    d.sm_ap_new_rd_data_valid = 1;
    for (int lane = 0; lane < 4; ++lane) d.sm_ap_new_rd_data[lane] = shadow_new_[new_row_][lane];
  }
  if (old_due_) {
    old_due_ = false;
    d.sm_ap_old_rd_data_valid = 1;
    for (int lane = 0; lane < 4; ++lane) d.sm_ap_old_rd_data[lane] = shadow_old_[old_row_][lane];
  }

  // Write responses in order
  if (!b_due_.empty() && b_due_.front() <= cycle_) {
    b_due_.pop_front();
    d.ax_ap_b_valid = 1;
    d.ax_ap_b_resp = (b_count_ == opt_.error_at) ? 2 : 0;
    if (b_count_ == opt_.error_at) write_error_sent_ = true;
    ++b_count_;
  }

  // Read data, taken from DRAM when it returns
  if (!r_beats_.empty() && r_beats_.front().due <= cycle_) {
    Beat beat = r_beats_.front();
    r_beats_.pop_front();
    d.ax_ap_r_valid = 1;
    d.ax_ap_r_last = beat.last;
    d.ax_ap_r_resp = beat.error ? 2 : 0;
    uint32_t lpn = static_cast<uint32_t>((beat.addr - kL2pBase) / 4);
    for (int lane = 0; lane < 4; ++lane) d.ax_ap_r_data[lane] = Table(lpn + lane);
    if (beat.error) {
      read_error_sent_ = true;
      read_error_cycle_ = cycle_;
    }
  }
}

void Bench::SampleBeforeEdge() {
  Vbza_apply& d = *dut_;
  if (in_reset_) {
    if (cycle_ > 0 && (d.ap_rl_valid || d.ap_aw_valid || d.ap_w_valid || d.ap_ar_valid || d.ap_rel_valid ||
        d.ap_sm_new_rd_valid || d.ap_applied_valid || d.ap_slot_free_valid ||
        d.ap_row_free_valid || d.ap_sm_rows_rd_valid || d.ap_gc_rsp_valid || d.ap_cs_gc_err_ready ||
        d.ap_err_gc || d.ap_fatal || d.ap_err_axi)) {
      Fail("valid output asserted during reset");
    }
    prev_rel_valid_ = prev_rsp_valid_ = false;
    return;
  }

  // Idle exactly when no record is waiting or in flight
  bool model_idle = records_.empty() && !d.jw_ap_valid;
  if (d.ap_idle != model_idle) Fail("ap_idle differs from the model", d.ap_idle);
  if (d.ap_idle) ++idle_cycles_;

  // Fatal state after a read error
  if (d.ap_err_axi) {
    ++fatal_pulses_;
    if (!read_error_sent_) Fail("read error reported without an error response");
  }
  if (d.ap_fatal) fatal_seen_ = true;
  if (fatal_seen_ && !d.ap_fatal) Fail("ap_fatal cleared");
  if (read_error_sent_ && !d.ap_fatal && cycle_ > read_error_cycle_ + 2) Fail("read error did not set ap_fatal");
  if (!read_error_sent_ && !write_error_sent_ && d.ap_fatal) Fail("ap_fatal without an error");

  // Nothing new on the release and GC response ports after the freeze
  bool rel_new = d.ap_rel_valid && (!prev_rel_valid_ || prev_rel_taken_);
  bool rsp_new = d.ap_gc_rsp_valid && (!prev_rsp_valid_ || prev_rsp_taken_);
  if (frozen_ && cycle_ > freeze_cycle_ && rel_new) Fail("release offered after the freeze", d.ap_rel_ppa);
  if (frozen_ && cycle_ > freeze_cycle_ && rsp_new) Fail("GC answer offered after the freeze", d.ap_gc_rsp_tag);
  if (frozen_ && d.ap_cs_gc_err_ready) Fail("refused GC request taken after the freeze");
  prev_rel_valid_ = d.ap_rel_valid;
  prev_rel_taken_ = d.ap_rel_valid && rel_ready_;
  prev_rsp_valid_ = d.ap_gc_rsp_valid;
  prev_rsp_taken_ = d.ap_gc_rsp_valid && gc_ready_;

  // Refused GC requests and the error log pulse a cycle later
  if (gc_err_pulse_due_) {
    gc_err_pulse_due_ = false;
    if (!d.ap_err_gc || d.ap_err_gc_tag != gc_err_pulse_tag_) Fail("GC error pulse missing", gc_err_pulse_tag_);
    log_pending_ = true;
    log_cycle_ = cycle_ + Draw(8);
  } else if (d.ap_err_gc) {
    Fail("GC error pulse without a refused request");
  }

  // An ERROR answer follows the log report, and one still waiting at the freeze is discarded
  if (rsp_new && d.ap_gc_rsp_result == kGcError) {
    if (!log_reported_) Fail("GC error answered before the error log settled it", d.ap_gc_rsp_tag);
    log_reported_ = false;
  } else if (log_reported_) {
    Fail("GC error answer missing after the error log settled it");
    log_reported_ = false;
  }
  if (d.cr_gc_logged) {
    log_pending_ = false;
    if (d.pw_freeze) {
      if (!gc_errors_.empty()) gc_errors_.pop_back();
      ++gc_discarded_;
    } else {
      log_reported_ = true;
    }
  }
  if (d.cs_gc_err_valid && d.ap_cs_gc_err_ready) {
    gc_errors_.push_back(gc_error_tag_);
    gc_error_offered_ = false;
    gc_err_pulse_due_ = true;
    gc_err_pulse_tag_ = gc_error_tag_;
    ++gc_refused_;
  }
  // A record answer is posted while its record heads the queue
  if (rsp_new && d.ap_gc_rsp_result != kGcError) {
    if (records_.empty() || !records_.front().gc || records_.front().answered) {
      Fail("GC answer with no GC record at the head");
    } else {
      records_.front().answered = true;
    }
  }
  if (d.ap_gc_rsp_valid && gc_ready_) {
    gc_seen_.push_back({d.ap_gc_rsp_tag, d.ap_gc_rsp_result});
    CheckGcAnswers();
  }
  if (d.ap_cnt_gc_landed) ++gc_count_pulses_[0];
  if (d.ap_cnt_gc_dropped) ++gc_count_pulses_[1];

  // Window port
  if (d.ap_rl_valid && rl_ready_) {
    if (d.ap_rl_unlock) {
      unsigned w = d.ap_rl_win;
      if (!window_[w].held) Fail("unlock of a window that is not held", w);
      if (records_.empty() || records_.front().window != static_cast<int>(w)) {
        Fail("unlock out of order", w);
      }
      window_[w].held = false;
    } else {
      if (lock_pending_) Fail("window request while one is pending");
      if (paused_seen_ && d.cr_apply_pause) Fail("window request while paused");
      Record* head = nullptr;
      for (auto& rec : records_) {
        if (!rec.granted) {
          head = &rec;
          break;
        }
      }
      if (!head) {
        Fail("window request with no record waiting");
      } else {
        if (d.ap_rl_slot != head->slot || d.ap_rl_chunk != head->chunk() ||
            d.ap_rl_mask != head->mask) {
          Fail("window request is not for the oldest waiting record", head->seq);
        }
        int free_window = -1;
        bool overlap = false;
        for (int w = 0; w < kWindows; ++w) {
          if (!window_[w].held && free_window < 0) free_window = w;
          if (window_[w].held && window_[w].chunk == head->chunk() && (window_[w].mask & head->mask)) {
            overlap = true;
          }
        }
        lock_pending_ = true;
        lock_due_ = 2;
        lock_grant_ = !overlap && free_window >= 0 && !Chance(opt_.deny_percent);
        if (head->gc != static_cast<bool>(d.ap_rl_gc)) Fail("window request GC flag is wrong", head->seq);
        if (lock_grant_) {
          // Rotate the window choice to exercise every index
          for (int step = 0; step < kWindows; ++step) {
            int w = (static_cast<int>(cycle_) + step) % kWindows;
            if (!window_[w].held) {
              free_window = w;
              break;
            }
          }
          lock_window_ = free_window;
          Grant(*head, free_window);
          head->grant_cycle = cycle_;
          lock_stale_ = head->stale;
        } else {
          lock_window_ = static_cast<int>(Draw(kWindows));
          lock_stale_ = static_cast<uint32_t>(rng_());
        }
      }
    }
  }

  // Shadow-map ports
  if (d.ap_sm_rows_rd_valid) {
    rows_due_ = true;
    rows_slot_ = d.ap_sm_rows_rd_slot;
  }
  if (d.ap_sm_new_rd_valid && new_ready_) {
    new_due_ = true;
    new_row_ = d.ap_sm_new_rd_row;
  }
  if (d.ap_sm_old_rd_valid) {
    old_due_ = true;
    old_row_ = d.ap_sm_old_rd_row;
  }

  // AXI writes
  if (d.ap_aw_valid && aw_ready_) aw_queue_.push_back({d.ap_aw_addr, d.ap_aw_len + 1u});
  if (d.ap_w_valid && w_ready_) {
    if (aw_queue_.empty()) {
      Fail("W beat without an accepted AW");
    } else {
      auto& aw = aw_queue_.front();
      uint32_t lpn = static_cast<uint32_t>((aw.first - kL2pBase) / 4);
      for (int lane = 0; lane < 4; ++lane) {
        unsigned strobe = (d.ap_w_strb >> (4 * lane)) & 0xF;
        if (strobe == 0xF) {
          dram_[lpn + lane] = d.ap_w_data[lane];
        } else if (strobe != 0) {
          Fail("partial lane strobe", d.ap_w_strb);
        }
      }
      aw.first += 16;
      --aw.second;
      if ((aw.second == 0) != static_cast<bool>(d.ap_w_last)) Fail("W last misplaced");
      if (aw.second == 0) {
        aw_queue_.pop_front();
        uint64_t due = std::max(cycle_ + opt_.latency, last_b_due_ + 1);
        last_b_due_ = due;
        b_due_.push_back(due);
      }
    }
  }

  // AXI re-reads and GC reads
  if (d.ap_ar_valid && ar_ready_) {
    if (d.ap_ar_rtag != 0) Fail("unexpected read tag", d.ap_ar_rtag);
    unsigned beats = d.ap_ar_len + 1u;
    uint64_t due = std::max(cycle_ + opt_.latency, last_r_due_ + 1);
    bool error = ar_count_ == opt_.read_error_at;
    for (unsigned i = 0; i < beats; ++i) {
      r_beats_.push_back(Beat{due + i, i + 1 == beats, d.ap_ar_addr + 16ull * i, error && i == 0});
    }
    last_r_due_ = due + beats - 1;
    ++ar_count_;

    // A GC read is one beat of a granted GC record's group
    bool gc_read = false;
    for (const auto& rec : records_) {
      uint64_t addr = kL2pBase + 128ull * rec.chunk() + 16ull * rec.first_group();
      if (rec.gc && rec.granted && d.ap_ar_addr == addr && d.ap_ar_len == 0) gc_read = true;
    }
    // Once every granted commit was granted after the freeze, no commit may re-read
    bool all_late = frozen_;
    for (const auto& rec : records_) {
      if (!rec.gc && rec.granted && rec.grant_cycle <= freeze_cycle_) all_late = false;
    }
    if (!gc_read && all_late) {
      ++quiesce_rereads_;
      Fail("stale re-read of a commit granted during quiesce", d.ap_ar_addr);
    }
  }

  // Completion outputs
  // A release offered before the freeze may be taken after its record applied
  if (d.ap_rel_valid && rel_ready_) {
    Record* owner = nullptr;
    for (auto& rec : records_) {
      if (rec.seq == d.ap_rel_seq) owner = &rec;
    }
    if (!frozen_ && (records_.empty() || owner != &records_.front())) {
      Fail("release carries the wrong sequence number", d.ap_rel_seq);
    } else if (owner) {
      owner->released.push_back({d.ap_rel_ppa, d.ap_rel_reason});
    }
  }
  if (d.ap_row_free_valid && !records_.empty()) records_.front().freed_rows.push_back(d.ap_row_free_row);
  if (d.ap_slot_free_valid && !records_.empty()) {
    if (records_.front().gc) Fail("slot free for a GC record");
    if (d.ap_slot_free_slot != records_.front().slot) Fail("slot free names the wrong slot");
    records_.front().slot_freed = true;
  }
  if (d.ap_applied_valid) {
    if (records_.empty()) {
      Fail("applied pulse with no record");
    } else {
      Record& rec = records_.front();
      if (opt_.error_at >= 0 && applied_ >= opt_.error_at) Fail("record applied after a write error", rec.seq);
      if (d.ap_applied_seq != rec.seq + 1) Fail("applied sequence is not record + 1", rec.seq);
      if (d.ap_applied_off != rec.end_off) Fail("applied offset is not the record end", rec.seq);
      if (window_[rec.window].held) Fail("applied before the window was unlocked", rec.seq);
      if (!frozen_) {
        for (uint64_t seq : rel_stage_) {
          if (seq == rec.seq) Fail("applied while a release waits at the port", rec.seq);
        }
      }
      CheckApplied(rec);
      records_.pop_front();
      if (applied_ == 0) first_applied_cycle_ = cycle_;
      last_applied_cycle_ = cycle_;
      ++applied_;
      if (applied_ % 100 == 0) std::printf("  %s: %d records applied at cycle %llu\n", opt_.name.c_str(), applied_, static_cast<unsigned long long>(cycle_));
    }
  }
  // Move releases through the output stage
  if (rel_out_take_) rel_stage_.pop_front();
  if (d.ap_rel_valid && rel_ready_) rel_stage_.push_back(d.ap_rel_seq);

  if (d.ap_cnt_fwd) ++fwd_pulses_;
  if (d.ap_cnt_reread) ++reread_pulses_;
  if (d.ap_paused) {
    paused_seen_ = true;
    ++pause_cycles_;
    if (!records_.empty() && records_.front().granted) Fail("paused with an apply in flight");
  }
  if (!d.cr_apply_pause) paused_seen_ = false;
}

void Bench::Cycle() {
  DriveInputs();
  dut_->eval();
  SampleBeforeEdge();
  ctx_->timeInc(1);
  dut_->clk = 1;
  dut_->eval();
  ctx_->timeInc(1);
  dut_->clk = 0;
  dut_->eval();
  ++cycle_;
}

int Bench::Run() {
  std::printf("test %s (seed %u)\n", opt_.name.c_str(), opt_.seed);
  dut_->clk = 0;
  dut_->rst_n = 0;
  in_reset_ = true;
  ResetModels();
  for (int i = 0; i < 5; ++i) Cycle();
  dut_->rst_n = 1;
  in_reset_ = false;

  const uint64_t limit = 400000;
  while (cycle_ < limit) {
    if (opt_.reset_at >= 0 && cycle_ == static_cast<uint64_t>(opt_.reset_at)) {
      std::printf("  %s: reset in mid-traffic at cycle %llu with %zu records pending\n",
                  opt_.name.c_str(), static_cast<unsigned long long>(cycle_), records_.size());
      dut_->rst_n = 0;
      in_reset_ = true;
      int lost = static_cast<int>(records_.size());
      ResetModels();
      applied_ += lost;  // records lost in the reset are not replayed here
      for (int i = 0; i < 3; ++i) Cycle();
      dut_->rst_n = 1;
      in_reset_ = false;
      // Push a record in the first cycle after reset
      if (created_ < opt_.records) {
        DriveInputs();
        if (!dut_->jw_ap_valid) CreateRecord();
        dut_->eval();
        SampleBeforeEdge();
        dut_->clk = 1;
        dut_->eval();
        dut_->clk = 0;
        dut_->eval();
        ++cycle_;
      }
    }
    Cycle();
    if (errors_ > 10) break;
    int target = frozen_ ? std::min(opt_.records, created_at_freeze_ + opt_.freeze_extra) : opt_.records;
    if (frozen_ && created_ >= target && records_.empty()) break;
    if (write_error_sent_ && b_due_.empty() && r_beats_.empty() && cycle_ > last_b_due_ + 2000) break;
    if (read_error_sent_ && b_due_.empty() && r_beats_.empty() && cycle_ > read_error_cycle_ + 2000) break;
    if (applied_ >= opt_.records && records_.empty() && !gc_error_offered_ && !log_pending_ && !log_reported_) break;
  }

  // Final DRAM image against the reference
  if (read_error_sent_) {
    if (fatal_pulses_ != 1) Fail("read error not reported exactly once", fatal_pulses_);
    if (applied_ >= opt_.records) Fail("every record applied after a read error");
    if (dut_->ap_idle) Fail("idle with records stuck behind a read error");
  } else if (!write_error_sent_) {
    if (!records_.empty() || (!frozen_ && applied_ < opt_.records)) {
      Fail("records left unapplied (hang)", opt_.records - applied_);
    }
    for (const auto& entry : reference_) {
      if (Table(entry.first) != entry.second) {
        Fail("L2P entry differs from the model", entry.first);
        break;
      }
    }
  } else {
    if (applied_ != opt_.error_at) Fail("records applied around the write error", applied_);
  }
  if (opt_.pause_at >= 0 && pause_cycles_ == 0) Fail("APPLY_PAUSE never reached paused");
  if (opt_.read_error_at >= 0 && !read_error_sent_) Fail("the read error was never sent");
  if (opt_.freeze_at >= 0 && !frozen_) Fail("the power fail was never taken");
  if (!read_error_sent_ && !write_error_sent_ && !dut_->ap_idle) Fail("not idle at the end");

  // GC answers and counters
  CheckGcAnswers();
  if (!gc_seen_.empty()) Fail("GC answers left unmatched", gc_seen_.size());
  if (!frozen_ && !read_error_sent_ && !write_error_sent_ && opt_.reset_at < 0) {
    if (!gc_expected_.empty()) Fail("GC answers missing", gc_expected_.size());
    if (gc_error_offered_ || !gc_errors_.empty()) Fail("refused GC requests not answered");
  }
  if (!read_error_sent_ && !write_error_sent_ && opt_.reset_at < 0 &&
      (gc_count_pulses_[0] != gc_landed_ || gc_count_pulses_[1] != gc_dropped_)) {
    Fail("GC counter pulses differ from the model", (uint64_t(gc_count_pulses_[0]) << 32) | gc_count_pulses_[1]);
  }
  if (opt_.gc_percent > 0 && opt_.reset_at < 0 && !read_error_sent_ && (gc_landed_ == 0 || gc_dropped_ == 0)) {
    Fail("GC test did not both land and drop");
  }
  if (opt_.gc_error_percent > 0 && gc_refused_ == 0) Fail("no refused GC request was answered");
  if (opt_.freeze_in_log_wait && gc_discarded_ == 0) Fail("no ERROR answer was waiting at the freeze");
  if (opt_.gc_percent > 0) {
    std::printf("  %s: %d GC landed, %d dropped, %d refused, %d refused answers discarded at the freeze\n",
                opt_.name.c_str(), gc_landed_, gc_dropped_, gc_refused_, gc_discarded_);
  }

  std::printf("  %s: %d records, %llu cycles, %llu forwarded MUs, %llu re-reads\n",
              opt_.name.c_str(), applied_, static_cast<unsigned long long>(cycle_),
              static_cast<unsigned long long>(fwd_pulses_),
              static_cast<unsigned long long>(reread_pulses_));
  if (opt_.max_cycles_per_record > 0.0 && applied_ > 1) {
    double rate = static_cast<double>(last_applied_cycle_ - first_applied_cycle_) / (applied_ - 1);
    std::printf("  %s: %.1f cycles per record (target %.0f)\n", opt_.name.c_str(), rate,
                opt_.max_cycles_per_record);
    if (rate > opt_.max_cycles_per_record) Fail("throughput target missed");
  }
  dut_->final();
  std::printf("%s %s\n", errors_ ? "FAIL" : "PASS", opt_.name.c_str());
  return errors_;
}

}  // namespace

int main(int argc, char** argv) {
  std::vector<Options> tests;
  Options base;

  Options random = base;
  random.name = "random";
  random.seed = 11;
  random.latency = 40;
  tests.push_back(random);

  Options overlap = base;
  overlap.name = "overlap";
  overlap.seed = 12;
  overlap.chunks = 1;
  overlap.records = 400;
  tests.push_back(overlap);

  Options small = base;
  small.name = "overlap_small";
  small.seed = 13;
  small.chunks = 2;
  small.max_count = 4;
  small.records = 400;
  small.latency = 30;
  small.premapped = false;
  tests.push_back(small);

  Options rate32 = base;
  rate32.name = "rate_32";
  rate32.seed = 14;
  rate32.chunks = 0;
  rate32.min_count = 32;
  rate32.records = 200;
  rate32.max_cycles_per_record = 160;
  tests.push_back(rate32);

  Options rate1 = base;
  rate1.name = "rate_1";
  rate1.seed = 15;
  rate1.chunks = 0;
  rate1.max_count = 1;
  rate1.records = 300;
  rate1.max_cycles_per_record = 64;
  tests.push_back(rate1);

  Options pause = base;
  pause.name = "pause";
  pause.seed = 16;
  pause.pause_at = 50;
  pause.records = 150;
  tests.push_back(pause);

  Options error = base;
  error.name = "write_error";
  error.seed = 17;
  error.error_at = 37;
  error.records = 120;
  tests.push_back(error);

  Options reset = base;
  reset.name = "reset";
  reset.seed = 18;
  reset.reset_at = 6000;
  reset.records = 200;
  tests.push_back(reset);

  Options gc = base;
  gc.name = "gc";
  gc.seed = 21;
  gc.chunks = 2;
  gc.records = 500;
  gc.gc_percent = 40;
  gc.gc_error_percent = 1;
  gc.gc_ready_percent = 60;
  tests.push_back(gc);

  Options gc_dense = base;
  gc_dense.name = "gc_dense";
  gc_dense.seed = 22;
  gc_dense.chunks = 1;
  gc_dense.max_count = 6;
  gc_dense.records = 500;
  gc_dense.latency = 30;
  gc_dense.premapped = false;
  gc_dense.gc_percent = 70;
  gc_dense.gc_hit_percent = 60;
  gc_dense.gc_error_percent = 5;
  gc_dense.gc_ready_percent = 30;
  tests.push_back(gc_dense);

  Options gc_pause = base;
  gc_pause.name = "gc_pause";
  gc_pause.seed = 23;
  gc_pause.records = 200;
  gc_pause.gc_percent = 30;
  gc_pause.pause_at = 60;
  tests.push_back(gc_pause);

  Options quiesce = base;
  quiesce.name = "quiesce";
  quiesce.seed = 24;
  quiesce.chunks = 1;
  quiesce.records = 300;
  quiesce.freeze_at = 40;
  quiesce.freeze_extra = 12;
  quiesce.ready_percent = 50;
  tests.push_back(quiesce);

  Options quiesce_gc = base;
  quiesce_gc.name = "quiesce_gc";
  quiesce_gc.seed = 25;
  quiesce_gc.chunks = 2;
  quiesce_gc.max_count = 8;
  quiesce_gc.records = 300;
  quiesce_gc.gc_percent = 50;
  quiesce_gc.gc_error_percent = 3;
  quiesce_gc.gc_ready_percent = 40;
  quiesce_gc.freeze_at = 70;
  quiesce_gc.freeze_extra = 16;
  tests.push_back(quiesce_gc);

  Options quiesce_log_wait = quiesce_gc;
  quiesce_log_wait.name = "quiesce_log_wait";
  quiesce_log_wait.seed = 29;
  quiesce_log_wait.gc_error_percent = 10;
  quiesce_log_wait.freeze_in_log_wait = true;
  tests.push_back(quiesce_log_wait);

  Options gc_read_error = base;
  gc_read_error.name = "gc_read_error";
  gc_read_error.seed = 26;
  gc_read_error.records = 200;
  gc_read_error.chunks = 0;
  gc_read_error.gc_percent = 50;
  gc_read_error.read_error_at = 20;
  tests.push_back(gc_read_error);

  Options reread_error = base;
  reread_error.name = "reread_error";
  reread_error.seed = 27;
  reread_error.records = 200;
  reread_error.chunks = 1;
  reread_error.read_error_at = 3;
  tests.push_back(reread_error);

  Options gc_reset = base;
  gc_reset.name = "gc_reset";
  gc_reset.seed = 28;
  gc_reset.records = 250;
  gc_reset.gc_percent = 40;
  gc_reset.gc_error_percent = 1;
  gc_reset.reset_at = 5000;
  tests.push_back(gc_reset);

  std::string only;
  for (int i = 1; i < argc; ++i) {
    if (argv[i][0] != '+') only = argv[i];
  }
  int failures = 0;
  for (const auto& t : tests) {
    if (!only.empty() && only != t.name) continue;
    Bench bench(t, argc, argv);
    if (bench.Run()) ++failures;
  }
  std::printf("%s: %d test(s) failed\n", failures ? "FAIL" : "PASS", failures);
  return failures ? 1 : 0;
}
