// Journal unit testbench

#include <verilated.h>

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vtb_journal_unit.h"
#include "crc32c.h"
#include "report.h"

namespace {

constexpr int kSlots = 64;
constexpr int kRows = 512;
constexpr int kGroups = 8;
constexpr uint32_t kRingBeats = 16384;
constexpr uint32_t kReserve = 517;
constexpr int kBacklogLimit = 16;
constexpr int kRetireDepth = 8;
constexpr int kGcDepth = 4;
constexpr uint32_t kPpaNone = 0xFFFFFFFFu;
constexpr uint64_t kSeqMask = ~uint64_t{0};

// Record types, entry states, release reasons and completion status
constexpr uint32_t kCommit = 1;
constexpr uint32_t kGc = 2;
constexpr uint32_t kRelease = 3;
constexpr int kFree = 0;
constexpr int kProgramming = 1;
constexpr int kProgrammed = 2;
constexpr int kFailed = 3;
constexpr uint32_t kRetired = 1;
constexpr uint32_t kRolledBack = 2;
constexpr uint32_t kStatusOk = 0;
constexpr uint32_t kStatusProgramFail = 3;

// A journal base that is 4 KiB aligned but not ring aligned, so offsets carry into high bits
constexpr uint64_t kJnlBase = 0x3FFFFF1000ull;

using Beat = std::array<uint32_t, 4>;

struct Command {
  uint32_t lpn = 0;
  int count = 0;
  uint32_t mask = 0;
  uint16_t tag = 0;
  bool abort = false;
  uint16_t rows[kGroups] = {};
};

enum class SlotState { kFree, kWaiting, kReady, kAborting, kRollback, kSequenced, kDurable, kRolledSequenced };

struct Slot {
  SlotState state = SlotState::kFree;
  Command cmd;
  uint64_t ready_at = 0;
  uint64_t ready_cycle = 0;
  uint64_t rollback_at = 0;
};

struct GcRequest {
  uint8_t tag = 0;
  uint32_t lpn = 0;
  uint32_t src = 0;
  uint32_t dst = 0;
  bool bad = false;
};

struct Release {
  uint32_t ppa = 0;
  uint32_t reason = 0;
};

enum class Kind { kCommit, kGc, kRelease, kSummary };

struct Record {
  Kind kind = Kind::kCommit;
  int slot = -1;
  uint64_t seq = 0;
  uint32_t off = 0;
  uint32_t len = 0;
  uint32_t end = 0;
  uint64_t apply_at = 0;
  std::vector<Beat> expect;
  GcRequest gc;
  int retired = 0;
  std::vector<Release> releases;
  int rolled_beats = 0;
  int drop_beats = 0;
};

// Releases, frees and completion that a durable RELEASE record owes
struct ReleaseJob {
  uint64_t seq = 0;
  int slot = -1;
  int retired = 0;
  std::vector<Release> releases;
  size_t next = 0;
  bool popped = false;
  std::set<uint16_t> rows;
};

struct Burst {
  uint32_t off = 0;
  uint32_t beats = 0;
  uint32_t written = 0;
  uint64_t due = 0;
};

struct Phase {
  std::string name;
  int commands = 0;
  int interval = 0;         // fixed allocation interval, 0 for random
  int alloc_percent = 0;    // chance per cycle when random
  int min_count = 1;
  int max_count = 32;
  int ready_min = 1;
  int ready_max = 40;
  int backpressure = 0;     // percent of cycles each ready is low
  int cpl_backpressure = 0;
  int rel_backpressure = 0;
  int dram_jitter = 0;
  int apply_min = 5;
  int apply_max = 60;
  int abort_percent = 0;
  int retire_total = 0;
  int retire_percent = 0;
  int gc_total = 0;
  int gc_percent = 0;
  int gc_bad_percent = 0;
  bool follow_head = true;
  bool init = true;
  bool replay_init = false;
  uint32_t init_off = 0;
  uint64_t init_seq = 0;
  int error_burst = -1;     // index of the burst answered with SLVERR
  int freeze_after = -1;    // sequenced records before pw_freeze rises
  bool freeze_after_error = false;
  int reset_after = -1;     // completions before a reset in mid-traffic
  bool ring_full = false;
  bool freeze_on_stall = false;
  bool serial = false;      // one command at a time
  int latency_limit = 0;
  uint64_t cycle_limit = 400000;
};

uint32_t MaskOf(uint32_t lpn, int count) {
  uint32_t first = lpn & 31;
  uint64_t bits = ((uint64_t{1} << count) - 1) << first;
  return static_cast<uint32_t>(bits);
}

int FirstGroup(const Command& cmd) { return static_cast<int>((cmd.lpn & 31) / 4); }
int LastGroup(const Command& cmd) { return static_cast<int>(((cmd.lpn & 31) + cmd.count - 1) / 4); }

std::vector<uint8_t> Bytes(const std::vector<Beat>& beats) {
  std::vector<uint8_t> bytes;
  for (const Beat& beat : beats)
    for (uint32_t word : beat)
      for (int byte = 0; byte < 4; byte++) bytes.push_back(static_cast<uint8_t>(word >> (8 * byte)));
  return bytes;
}

// Record image from the record format alone
std::vector<Beat> EncodeRecord(uint32_t type, uint32_t flags, uint32_t count, uint32_t aux, uint64_t seq,
                               const std::vector<Beat>& payload) {
  uint32_t len = 2 + static_cast<uint32_t>(payload.size());
  std::vector<Beat> beats;
  beats.push_back(Beat{0xA7u | (type << 8) | (flags << 10) | (len << 12) | (count << 24), aux,
                       static_cast<uint32_t>(seq), static_cast<uint32_t>(seq >> 32)});
  beats.insert(beats.end(), payload.begin(), payload.end());
  std::vector<uint8_t> bytes = Bytes(beats);
  beats.push_back(Beat{bza::crc32c(bytes.data(), bytes.size()), 0, 0, 0});
  return beats;
}

uint32_t ReleaseAux(int retired_beats, int rolled_beats, int drop_beats) {
  return static_cast<uint32_t>(retired_beats) | (static_cast<uint32_t>(rolled_beats) << 4) |
         (static_cast<uint32_t>(drop_beats) << 16);
}

// Whole beats of four PPAs, unused lanes unmapped
std::vector<Beat> PackPpas(const std::vector<uint32_t>& ppas) {
  std::vector<Beat> beats;
  for (size_t i = 0; i < ppas.size(); i += 4) {
    Beat beat = {kPpaNone, kPpaNone, kPpaNone, kPpaNone};
    for (size_t lane = 0; lane < 4 && i + lane < ppas.size(); lane++) beat[lane] = ppas[i + lane];
    beats.push_back(beat);
  }
  return beats;
}

class Bench {
 public:
  Bench(VerilatedContext* context, uint64_t seed) : top_(new Vtb_journal_unit(context)), seed_(seed) {
    report_.seed = seed;
  }

  int Run();

 private:
  // Simulation
  void Cycle();
  void Drive();
  void Observe();
  void ResetBlock(int cycles);
  void ResetModel();
  bool RunPhase(const Phase& phase);
  void Freeze();

  // Models
  void Allocate();
  void ObserveSequence();
  void SequenceRelease(Record& record);
  void SequenceSummary(Record& record);
  void ObserveDurable();
  void RecordDurable(Record& record);
  void CheckImage(const Record& record);
  void CheckSummaryImage(const Record& record);
  void ObserveReleases();
  void ObserveGc();
  void ObserveAxi();
  void CheckResetOutputs();
  bool Idle() const;
  int BusySlots() const;
  std::vector<Beat> SlotBeats(int slot, bool summary) const;
  bool chance(int percent) { return static_cast<int>(rng_() % 100) < percent; }

  std::unique_ptr<Vtb_journal_unit> top_;
  bza::Reporter report_;
  uint64_t seed_;
  std::mt19937_64 rng_;
  uint64_t now_ = 0;
  Phase phase_;

  // Command source, range lock and program tracker stand-ins
  Slot slot_[kSlots];
  std::deque<uint16_t> free_rows_;
  Beat new_ppa_[kRows];
  int row_state_[kRows][4] = {};
  uint16_t next_tag_ = 0;
  int allocated_ = 0;
  uint64_t next_alloc_ = 0;
  bool alloc_now_ = false;
  int alloc_slot_ = 0;

  // Retire queue stand-in, pointers run free
  uint32_t retire_ppa_[kRetireDepth] = {};
  uint32_t retire_head_ = 0;
  uint32_t retire_journal_ = 0;
  uint32_t retire_tail_ = 0;
  int retire_pushed_ = 0;

  // GC source
  bool gc_offer_ = false;
  GcRequest gc_req_;
  int gc_sent_ = 0;
  uint8_t gc_tag_ = 0;
  std::deque<GcRequest> gc_good_;
  std::deque<GcRequest> gc_bad_;
  bool err_ready_ = false;
  int gc_errors_ = 0;
  int gc_records_ = 0;
  int gc_streak_ = 0;
  uint64_t gc_streak_start_ = 0;

  // Sequencer expectations
  uint64_t next_seq_ = 0;
  uint32_t tail_ = 0;
  uint32_t head_ = 0;
  uint64_t head_seq_ = 0;
  int backlog_ = 0;
  std::deque<Record> in_flight_;
  std::deque<Record> durable_;
  struct Completion {
    uint16_t tag;
    uint32_t status;
    uint64_t ready_cycle;
  };
  std::deque<Completion> expect_cpl_;
  std::deque<ReleaseJob> jobs_;
  uint32_t applied_end_ = 0;
  uint64_t durable_seq_seen_ = kSeqMask;
  bool force_alloc_ = false;
  bool init_now_ = false;
  bool replay_now_ = false;
  bool journal_open_ = false;
  bool freeze_ = false;
  int normal_after_freeze_ = 0;
  int sequenced_ = 0;
  int completed_ = 0;
  int stalls_ = 0;
  int releases_ = 0;
  int rollbacks_ = 0;
  uint64_t last_seq_cycle_ = 0;
  bool apply_now_ = false;
  bool summary_sequenced_ = false;
  bool summary_durable_ = false;
  bool summary_in_reserve_ = false;
  uint64_t summary_done_cycle_ = 0;
  uint64_t freeze_cycle_ = 0;

  // Shadow map stand-in
  bool rows_pending_ = false;
  int rows_slot_ = 0;
  bool data_pending_ = false;
  int data_row_ = 0;
  bool new_ready_ = false;

  // AXI write slave
  std::vector<Beat> ring_;
  std::vector<uint8_t> acked_;
  std::vector<uint64_t> ack_cycle_;
  std::deque<Burst> aw_queue_;
  std::deque<Burst> b_queue_;
  bool aw_ready_ = false;
  bool w_ready_ = false;
  bool b_now_ = false;
  bool b_error_now_ = false;
  int bursts_answered_ = 0;
  int aw_count_ = 0;
  uint64_t error_cycle_ = kSeqMask;
  uint64_t last_b_due_ = 0;
  bool cpl_ready_ = false;
  bool rel_ready_ = false;

  // Release arbiter output stage, by record sequence number
  std::deque<uint64_t> rel_stage_;
  bool rel_out_take_ = false;
  uint64_t rel_held_cycles_ = 0;

  // Measurements
  uint64_t latency_max_ = 0;
  uint64_t latency_sum_ = 0;
  int latency_count_ = 0;
  uint64_t first_cpl_ = 0;
  uint64_t last_cpl_ = 0;
  uint64_t first_alloc_ = 0;
  int durable_count_ = 0;
};

int Bench::BusySlots() const {
  int busy = 0;
  for (const Slot& slot : slot_) busy += slot.state != SlotState::kFree;
  return busy;
}

bool Bench::Idle() const {
  return BusySlots() == 0 && in_flight_.empty() && durable_.empty() && expect_cpl_.empty() && b_queue_.empty() &&
         aw_queue_.empty() && jobs_.empty() && gc_good_.empty() && gc_bad_.empty() && !gc_offer_ &&
         gc_sent_ >= phase_.gc_total && retire_head_ == retire_tail_ && retire_pushed_ >= phase_.retire_total;
}

void Bench::ResetModel() {
  for (Slot& slot : slot_) slot = Slot{};
  free_rows_.clear();
  std::vector<uint16_t> rows(kRows);
  for (int row = 0; row < kRows; row++) rows[row] = static_cast<uint16_t>(row);
  std::shuffle(rows.begin(), rows.end(), rng_);
  free_rows_.assign(rows.begin(), rows.end());
  in_flight_.clear();
  durable_.clear();
  expect_cpl_.clear();
  jobs_.clear();
  aw_queue_.clear();
  b_queue_.clear();
  gc_good_.clear();
  gc_bad_.clear();
  gc_offer_ = false;
  retire_head_ = retire_journal_ = retire_tail_ = 0;
  next_seq_ = 0;
  tail_ = 0;
  head_ = 0;
  head_seq_ = 0;
  backlog_ = 0;
  rows_pending_ = false;
  data_pending_ = false;
  b_now_ = false;
  error_cycle_ = kSeqMask;
  last_b_due_ = 0;
  freeze_ = false;
  journal_open_ = false;
  summary_sequenced_ = false;
  summary_durable_ = false;
  durable_seq_seen_ = kSeqMask;
  rel_stage_.clear();
  acked_.assign(kRingBeats, 0);
  ack_cycle_.assign(kRingBeats, 0);
}

void Bench::ResetBlock(int cycles) {
  top_->rst_n = 0;
  for (int i = 0; i < cycles; i++) {
    top_->clk = 0;
    top_->eval();
    CheckResetOutputs();
    top_->clk = 1;
    top_->eval();
    now_++;
  }
  top_->clk = 0;
  top_->eval();
  CheckResetOutputs();
  ResetModel();
  top_->rst_n = 1;
}

void Bench::CheckResetOutputs() {
  bool quiet = !top_->cs_rl_seq_valid && !top_->jw_sm_rows_rd_valid && !top_->jw_sm_new_rd_valid &&
               !top_->jw_aw_valid && !top_->jw_w_valid && !top_->jw_rl_durable_valid && !top_->jw_cpl_valid &&
               !top_->jw_ap_valid && !top_->cs_cnt_ring_stall && !top_->jw_cnt_commit && top_->idle_outputs_low &&
               !top_->cs_pt_retire_take_valid && !top_->cs_pt_rollback_take_valid && !top_->jw_pt_retire_pop_valid &&
               !top_->gc_req_ready && !top_->cs_gc_err_valid && !top_->jw_rel_valid &&
               !top_->jw_slot_free_valid && !top_->jw_row_free_valid && !top_->jw_summary_done &&
               !top_->cs_reserve_ok;
  if (!quiet) report_.fail("a valid, ready or status output is high during reset");
  if (top_->cs_tail != 0 || top_->cs_next_seq != 0 || top_->cs_backlog != 0 || top_->jw_durable_seq != kSeqMask ||
      top_->jw_durable_off != 0 || top_->jw_fatal || !top_->jw_idle)
    report_.fail("reset values wrong: tail %u next_seq %llu backlog %u durable_seq %llx fatal %u idle %u",
                 top_->cs_tail, (unsigned long long)top_->cs_next_seq, top_->cs_backlog,
                 (unsigned long long)top_->jw_durable_seq, top_->jw_fatal, top_->jw_idle);
}

void Bench::Allocate() {
  alloc_now_ = false;
  if (allocated_ >= phase_.commands || freeze_) return;
  if (phase_.serial && BusySlots() != 0) return;
  if (phase_.interval > 0) {
    if (now_ < next_alloc_) return;
  } else if (!force_alloc_ && !chance(phase_.alloc_percent)) {
    return;
  }
  std::vector<int> free_slots;
  for (int s = 0; s < kSlots; s++)
    if (slot_[s].state == SlotState::kFree) free_slots.push_back(s);
  if (free_slots.empty()) return;
  int span = phase_.max_count - phase_.min_count + 1;
  int count = phase_.min_count + static_cast<int>(rng_() % span);
  uint32_t first = static_cast<uint32_t>(rng_() % (33 - count));
  uint32_t chunk = static_cast<uint32_t>(rng_()) & 0x7FFFFFFu;
  Command cmd;
  cmd.lpn = (chunk << 5) | first;
  cmd.count = count;
  cmd.mask = MaskOf(cmd.lpn, count);
  cmd.tag = next_tag_++;
  cmd.abort = chance(phase_.abort_percent);
  for (int group = FirstGroup(cmd); group <= LastGroup(cmd); group++) {
    uint16_t row = free_rows_.front();
    free_rows_.pop_front();
    cmd.rows[group] = row;
    for (int lane = 0; lane < 4; lane++) {
      new_ppa_[row][lane] = static_cast<uint32_t>(rng_());
      bool inside = (cmd.mask >> (group * 4 + lane)) & 1;
      int pick = static_cast<int>(rng_() % 10);
      row_state_[row][lane] = !inside ? kFree : pick < 5 ? kProgramming : pick < 8 ? kProgrammed : kFree;
    }
  }
  int s = free_slots[rng_() % free_slots.size()];
  Slot& slot = slot_[s];
  slot.cmd = cmd;
  slot.state = SlotState::kWaiting;
  int ready_span = phase_.ready_max - phase_.ready_min + 1;
  slot.ready_at = now_ + phase_.ready_min + rng_() % ready_span;
  alloc_now_ = true;
  alloc_slot_ = s;
  if (allocated_ == 0) first_alloc_ = now_;
  allocated_++;
  next_alloc_ = now_ + phase_.interval;
}

// Set the inputs of the coming cycle
void Bench::Drive() {
  Allocate();
  top_->in_alloc_valid = alloc_now_;
  top_->in_alloc_slot = alloc_slot_;
  const Command& cmd = slot_[alloc_slot_].cmd;
  top_->in_alloc_lpn = alloc_now_ ? cmd.lpn : static_cast<uint32_t>(rng_());
  top_->in_alloc_count = alloc_now_ ? cmd.count : rng_() & 63;
  top_->in_alloc_mask = alloc_now_ ? cmd.mask : static_cast<uint32_t>(rng_());
  top_->in_alloc_tag = alloc_now_ ? cmd.tag : rng_() & 0xFFFF;

  // Program outcomes, frozen by the power failure
  uint64_t ready = 0;
  uint64_t rollback = 0;
  for (int s = 0; s < kSlots; s++) {
    Slot& slot = slot_[s];
    bool fresh = alloc_now_ && alloc_slot_ == s;
    if (!freeze_ && !fresh && slot.state == SlotState::kWaiting && now_ >= slot.ready_at) {
      for (int group = FirstGroup(slot.cmd); group <= LastGroup(slot.cmd); group++) {
        uint16_t row = slot.cmd.rows[group];
        for (int lane = 0; lane < 4; lane++) {
          if (!((slot.cmd.mask >> (group * 4 + lane)) & 1)) continue;
          if (!slot.cmd.abort) {
            row_state_[row][lane] = kProgrammed;
          } else if (row_state_[row][lane] != kFree && chance(40)) {
            row_state_[row][lane] = chance(50) ? kFailed : kProgramming;
          }
        }
      }
      if (slot.cmd.abort) {
        slot.state = SlotState::kAborting;
        slot.rollback_at = now_ + 1 + rng_() % 30;
      } else {
        slot.state = SlotState::kReady;
        slot.ready_cycle = now_;
      }
    }
    if (!freeze_ && slot.state == SlotState::kAborting && now_ >= slot.rollback_at) {
      // Outstanding programs end before the rollback is offered
      for (int group = FirstGroup(slot.cmd); group <= LastGroup(slot.cmd); group++)
        for (int lane = 0; lane < 4; lane++) {
          int& state = row_state_[slot.cmd.rows[group]][lane];
          if (state == kProgramming) state = chance(50) ? kProgrammed : kFailed;
        }
      slot.state = SlotState::kRollback;
    }
    if (slot.state == SlotState::kReady) ready |= uint64_t{1} << s;
    if (slot.state == SlotState::kRollback) rollback |= uint64_t{1} << s;
  }
  top_->rl_ready_vec = ready;
  top_->pt_rollback_vec = rollback;

  // Retire queue
  if (!freeze_ && retire_pushed_ < phase_.retire_total && retire_tail_ - retire_head_ < kRetireDepth &&
      chance(phase_.retire_percent)) {
    retire_ppa_[retire_tail_ % kRetireDepth] = static_cast<uint32_t>(rng_()) & 0x7FFFFFFFu;
    retire_tail_++;
    retire_pushed_++;
  }
  uint32_t unjournaled = retire_tail_ - retire_journal_;
  top_->pt_retire_cnt = unjournaled;
  for (uint32_t lane = 0; lane < kRetireDepth; lane++)
    top_->pt_retire_ppas[lane] =
        lane < unjournaled ? retire_ppa_[(retire_journal_ + lane) % kRetireDepth] : kPpaNone;

  // GC source
  if (!gc_offer_ && !freeze_ && gc_sent_ < phase_.gc_total && chance(phase_.gc_percent)) {
    gc_req_ = GcRequest{};
    gc_req_.tag = gc_tag_++;
    gc_req_.lpn = static_cast<uint32_t>(rng_());
    gc_req_.src = static_cast<uint32_t>(rng_()) & 0x7FFFFFFFu;
    gc_req_.dst = static_cast<uint32_t>(rng_()) & 0x7FFFFFFFu;
    if (chance(phase_.gc_bad_percent)) {
      int kind = static_cast<int>(rng_() % 3);
      if (kind == 0) gc_req_.dst = gc_req_.src;
      if (kind == 1) gc_req_.src = kPpaNone;
      if (kind == 2) gc_req_.dst = kPpaNone;
      gc_req_.bad = true;
    }
    gc_offer_ = true;
  }
  top_->gc_req_valid = gc_offer_;
  top_->gc_req_tag = gc_req_.tag;
  top_->gc_req_lpn = gc_req_.lpn;
  top_->gc_req_src_ppa = gc_req_.src;
  top_->gc_req_dst_ppa = gc_req_.dst;
  err_ready_ = !chance(phase_.backpressure);
  top_->ap_cs_gc_err_ready = err_ready_;

  // Journal control
  top_->cr_init = init_now_;
  top_->rp_init_valid = replay_now_;
  top_->rp_stop_off = phase_.init_off;
  top_->rp_stop_seq = phase_.init_seq;
  top_->cr_head_off = head_;
  top_->cr_head_seq = head_seq_;
  top_->cr_jnl_base = kJnlBase;
  top_->pw_freeze = freeze_;

  // Apply stand-in
  apply_now_ = !durable_.empty() && durable_.front().apply_at <= now_;
  top_->ap_applied_valid = apply_now_;

  // Shadow map stand-in
  for (int word = 0; word < 3; word++) top_->sm_jw_rows[word] = static_cast<uint32_t>(rng_());
  if (rows_pending_) {
    unsigned __int128 packed = 0;
    for (int g = 0; g < kGroups; g++)
      packed |= static_cast<unsigned __int128>(slot_[rows_slot_].cmd.rows[g]) << (9 * g);
    top_->sm_jw_rows[0] = static_cast<uint32_t>(packed);
    top_->sm_jw_rows[1] = static_cast<uint32_t>(packed >> 32);
    top_->sm_jw_rows[2] = static_cast<uint32_t>(packed >> 64) & 0xFF;
  }
  top_->sm_jw_new_rd_data_valid = data_pending_;
  uint32_t states = static_cast<uint32_t>(rng_()) & 0xFF;
  if (data_pending_) {
    states = 0;
    for (int lane = 0; lane < 4; lane++) states |= static_cast<uint32_t>(row_state_[data_row_][lane]) << (2 * lane);
  }
  top_->sm_jw_new_rd_state = states;
  for (int lane = 0; lane < 4; lane++)
    top_->sm_jw_new_rd_data[lane] = data_pending_ ? new_ppa_[data_row_][lane] : static_cast<uint32_t>(rng_());
  new_ready_ = !chance(phase_.backpressure);
  top_->sm_jw_new_rd_ready = new_ready_;

  // AXI write slave
  aw_ready_ = !chance(phase_.backpressure);
  w_ready_ = !chance(phase_.backpressure);
  top_->ax_jw_aw_ready = aw_ready_;
  top_->ax_jw_w_ready = w_ready_;
  b_now_ = !b_queue_.empty() && b_queue_.front().due <= now_;
  b_error_now_ = b_now_ && bursts_answered_ == phase_.error_burst;
  top_->ax_jw_b_valid = b_now_;
  top_->ax_jw_b_resp = b_error_now_ ? 2 : 0;

  cpl_ready_ = !chance(phase_.cpl_backpressure);
  top_->ca_jw_cpl_ready = cpl_ready_;
  // The arbiter's output stage holds two releases and drains at the port
  rel_out_take_ = !rel_stage_.empty() && !chance(phase_.rel_backpressure);
  rel_ready_ = !chance(phase_.rel_backpressure) && rel_stage_.size() < 2;
  top_->ra_jw_rel_ready = rel_ready_;
  top_->ra_jw_rel_held = !rel_stage_.empty();
}

// Payload beats of a slot: every touched group, lanes of the command whose entry is kept
std::vector<Beat> Bench::SlotBeats(int s, bool summary) const {
  const Command& cmd = slot_[s].cmd;
  std::vector<Beat> beats;
  for (int group = FirstGroup(cmd); group <= LastGroup(cmd); group++) {
    uint16_t row = cmd.rows[group];
    Beat beat;
    for (int lane = 0; lane < 4; lane++) {
      int state = row_state_[row][lane];
      bool inside = (cmd.mask >> (group * 4 + lane)) & 1;
      bool keep = summary ? (state == kProgrammed || state == kProgramming) : state == kProgrammed;
      beat[lane] = inside && keep ? new_ppa_[row][lane] : kPpaNone;
    }
    beats.push_back(beat);
  }
  return beats;
}

void Bench::SequenceRelease(Record& record) {
  record.kind = Kind::kRelease;
  int taken = top_->cs_pt_retire_take_valid ? top_->cs_pt_retire_take_cnt : 0;
  uint32_t unjournaled = retire_tail_ - retire_journal_;
  if (taken > static_cast<int>(unjournaled))
    report_.fail("release record takes %d retired PPAs, %u are unjournaled", taken, unjournaled);
  std::vector<uint32_t> retired;
  for (int i = 0; i < taken; i++) retired.push_back(retire_ppa_[(retire_journal_ + i) % kRetireDepth]);
  retire_journal_ += taken;
  for (uint32_t ppa : retired) record.releases.push_back({ppa, kRetired});
  record.retired = taken;
  std::vector<Beat> payload = PackPpas(retired);
  int retired_beats = static_cast<int>(payload.size());
  if (top_->cs_pt_rollback_take_valid) {
    int s = top_->cs_pt_rollback_take_slot;
    if (slot_[s].state != SlotState::kRollback) {
      report_.fail("rollback of slot %d taken while it is not rolling back", s);
    } else {
      record.slot = s;
      std::vector<Beat> rolled = SlotBeats(s, false);
      record.rolled_beats = static_cast<int>(rolled.size());
      payload.insert(payload.end(), rolled.begin(), rolled.end());
      for (const Beat& beat : rolled)
        for (uint32_t ppa : beat)
          if (ppa != kPpaNone) record.releases.push_back({ppa, kRolledBack});
      slot_[s].state = SlotState::kRolledSequenced;
    }
  }
  if (taken == 0 && record.slot < 0) report_.fail("release record with nothing to release");
  record.expect = EncodeRecord(kRelease, 0, 0, ReleaseAux(retired_beats, record.rolled_beats, 0), record.seq, payload);
}

void Bench::SequenceSummary(Record& record) {
  record.kind = Kind::kSummary;
  if (!freeze_) report_.fail("summary sequenced before the freeze");
  if (summary_sequenced_) report_.fail("second summary sequenced");
  if (!journal_open_) report_.fail("summary sequenced with the journal never started");
  if (top_->cs_pt_retire_take_valid || top_->cs_pt_rollback_take_valid)
    report_.fail("summary takes retire entries or a rollback slot");
  summary_sequenced_ = true;
  std::vector<uint32_t> retired;
  for (uint32_t i = retire_journal_; i != retire_tail_; i++) retired.push_back(retire_ppa_[i % kRetireDepth]);
  std::vector<Beat> payload = PackPpas(retired);
  int retired_beats = static_cast<int>(payload.size());
  int slots = 0;
  for (int s = 0; s < kSlots; s++) {
    SlotState state = slot_[s].state;
    if (state != SlotState::kWaiting && state != SlotState::kReady && state != SlotState::kAborting &&
        state != SlotState::kRollback)
      continue;
    std::vector<Beat> rolled = SlotBeats(s, true);
    record.rolled_beats += static_cast<int>(rolled.size());
    payload.insert(payload.end(), rolled.begin(), rolled.end());
    slots++;
  }
  std::vector<uint32_t> dropped;
  for (const GcRequest& request : gc_good_) dropped.push_back(request.dst);
  std::vector<Beat> drop = PackPpas(dropped);
  record.drop_beats = static_cast<int>(drop.size());
  payload.insert(payload.end(), drop.begin(), drop.end());
  record.retired = retired_beats;
  record.expect = EncodeRecord(kRelease, 1, 0, ReleaseAux(retired_beats, record.rolled_beats, record.drop_beats),
                               record.seq, payload);
  report_.note("summary %llu: %zu retired, %d slots in %d beats, %zu GC dropped, %zu beats",
               (unsigned long long)record.seq, retired.size(), slots, record.rolled_beats, dropped.size(),
               record.expect.size());
}

void Bench::ObserveSequence() {
  bool go = top_->rec_valid && top_->rec_ready;
  if (!go) {
    if (top_->cs_rl_seq_valid || top_->cs_pt_retire_take_valid || top_->cs_pt_rollback_take_valid)
      report_.fail("sequencing pulse without a record handshake");
    return;
  }
  if (top_->rec_seq != next_seq_ || top_->rec_off != tail_)
    report_.fail("record at seq %llu offset %u, expected %llu at %u", (unsigned long long)top_->rec_seq,
                 top_->rec_off, (unsigned long long)next_seq_, tail_);
  Record record;
  record.seq = next_seq_;
  record.off = tail_;
  uint32_t type = top_->rec_type;
  bool summary = type == kRelease && top_->rec_flags == 1;
  if (freeze_ && !summary && ++normal_after_freeze_ > 1) report_.fail("normal record sequenced after the freeze");
  if (type != kGc) gc_streak_ = 0;
  if (type == kCommit) {
    int s = top_->cs_rl_seq_slot;
    Slot& slot = slot_[s];
    if (!top_->cs_rl_seq_valid || slot.state != SlotState::kReady) {
      report_.fail("commit record for slot %d, which is not ready", s);
      return;
    }
    record.kind = Kind::kCommit;
    record.slot = s;
    std::vector<Beat> payload = SlotBeats(s, false);
    record.expect = EncodeRecord(kCommit, 0, slot.cmd.count, slot.cmd.lpn, record.seq, payload);
    slot.state = SlotState::kSequenced;
    backlog_++;
  } else if (type == kGc) {
    if (gc_good_.empty()) {
      report_.fail("GC record with no GC request waiting");
      return;
    }
    record.kind = Kind::kGc;
    // Commits and GC records take turns, so a waiting commit never sees three GC records in a row
    if (gc_streak_++ == 0) gc_streak_start_ = now_;
    for (int s = 0; s < kSlots && gc_streak_ >= 3; s++)
      if (slot_[s].state == SlotState::kReady && slot_[s].ready_cycle + 8 < gc_streak_start_)
        report_.fail("GC record %d in a row while slot %d waits since cycle %llu", gc_streak_, s,
                     (unsigned long long)slot_[s].ready_cycle);
    record.gc = gc_good_.front();
    gc_good_.pop_front();
    Beat payload = {record.gc.src, record.gc.dst, record.gc.tag, 0};
    record.expect = EncodeRecord(kGc, 0, 0, record.gc.lpn, record.seq, {payload});
    backlog_++;
    gc_records_++;
  } else if (type == kRelease && !summary) {
    SequenceRelease(record);
    releases_++;
  } else if (summary) {
    SequenceSummary(record);
  } else {
    report_.fail("record of type %u flags %u", type, top_->rec_flags);
    return;
  }
  if (top_->cs_rl_seq_valid && type != kCommit) report_.fail("cs_rl_seq with a record of type %u", type);
  if (backlog_ > kBacklogLimit) report_.fail("record sequenced with a full apply backlog");
  record.len = static_cast<uint32_t>(record.expect.size());
  if (top_->rec_len != record.len) report_.fail("record %llu of %u beats, expected %u", (unsigned long long)record.seq,
                                                top_->rec_len, record.len);
  record.end = (tail_ + record.len) % kRingBeats;
  uint32_t used = (tail_ - head_) % kRingBeats;
  if (summary) {
    if (used + record.len >= kRingBeats)
      report_.fail("summary of %u beats reaches the head with %u beats used", record.len, used);
    summary_in_reserve_ = used + record.len + kReserve >= kRingBeats;
  } else if (used + record.len + kReserve >= kRingBeats) {
    report_.fail("record of %u beats started with %u of %u beats used", record.len, used, kRingBeats);
  }
  tail_ = record.end;
  next_seq_++;
  in_flight_.push_back(record);
  sequenced_++;
  last_seq_cycle_ = now_;
}

void Bench::CheckImage(const Record& record) {
  for (uint32_t i = 0; i < record.len; i++) {
    uint32_t off = (record.off + i) % kRingBeats;
    if (!acked_[off] || ack_cycle_[off] >= error_cycle_) {
      report_.fail("record %llu durable before beat %u was answered OKAY", (unsigned long long)record.seq, off);
      return;
    }
  }
  if (record.kind == Kind::kSummary) {
    CheckSummaryImage(record);
    return;
  }
  for (uint32_t i = 0; i < record.len; i++) {
    uint32_t off = (record.off + i) % kRingBeats;
    if (ring_[off] != record.expect[i]) {
      report_.fail("record %llu beat %u: %08x_%08x_%08x_%08x, expected %08x_%08x_%08x_%08x",
                   (unsigned long long)record.seq, i, ring_[off][3], ring_[off][2], ring_[off][1], ring_[off][0],
                   record.expect[i][3], record.expect[i][2], record.expect[i][1], record.expect[i][0]);
      return;
    }
  }
}

// The order of slots and of GC destinations in a summary is free, so those
// sections are compared as sets and the CRC is checked over the written bytes.
void Bench::CheckSummaryImage(const Record& record) {
  std::vector<Beat> written;
  for (uint32_t i = 0; i < record.len; i++) written.push_back(ring_[(record.off + i) % kRingBeats]);
  const std::vector<Beat>& expect = record.expect;
  if (written[0] != expect[0]) {
    report_.fail("summary header %08x_%08x_%08x_%08x, expected %08x_%08x_%08x_%08x", written[0][3], written[0][2],
                 written[0][1], written[0][0], expect[0][3], expect[0][2], expect[0][1], expect[0][0]);
    return;
  }
  size_t at = 1;
  for (int i = 0; i < record.retired; i++, at++)
    if (written[at] != expect[at]) report_.fail("summary retired beat %d differs", i);
  std::vector<Beat> got(written.begin() + at, written.begin() + at + record.rolled_beats);
  std::vector<Beat> want(expect.begin() + at, expect.begin() + at + record.rolled_beats);
  std::sort(got.begin(), got.end());
  std::sort(want.begin(), want.end());
  if (got != want) report_.fail("summary rolled-back section differs from the unsequenced slots");
  at += record.rolled_beats;
  if (record.drop_beats) {
    Beat got_drop = written[at];
    Beat want_drop = expect[at];
    std::sort(got_drop.begin(), got_drop.end());
    std::sort(want_drop.begin(), want_drop.end());
    if (got_drop != want_drop) report_.fail("summary GC-dropped beat differs from the queued requests");
    at++;
  }
  std::vector<Beat> body(written.begin(), written.begin() + at);
  std::vector<uint8_t> bytes = Bytes(body);
  Beat crc = {bza::crc32c(bytes.data(), bytes.size()), 0, 0, 0};
  if (written[at] != crc) report_.fail("summary CRC beat %08x, expected %08x", written[at][0], crc[0]);
}

void Bench::RecordDurable(Record& record) {
  CheckImage(record);
  durable_count_++;
  if (record.kind == Kind::kCommit) {
    const Slot& slot = slot_[record.slot];
    slot_[record.slot].state = SlotState::kDurable;
    if (!freeze_) expect_cpl_.push_back({slot.cmd.tag, kStatusOk, slot.ready_cycle});
  }
  if (record.kind == Kind::kCommit || record.kind == Kind::kGc) {
    uint64_t apply_at = now_ + phase_.apply_min + rng_() % (phase_.apply_max - phase_.apply_min + 1);
    if (!durable_.empty()) apply_at = std::max(apply_at, durable_.back().apply_at + 1);
    record.apply_at = apply_at;
    durable_.push_back(record);
  }
  if (record.kind == Kind::kRelease && !freeze_) {
    ReleaseJob job;
    job.seq = record.seq;
    job.slot = record.slot;
    job.retired = record.retired;
    job.releases = record.releases;
    if (record.slot >= 0) {
      const Command& cmd = slot_[record.slot].cmd;
      for (int group = FirstGroup(cmd); group <= LastGroup(cmd); group++) job.rows.insert(cmd.rows[group]);
    }
    jobs_.push_back(job);
  }
  if (record.kind == Kind::kSummary) {
    summary_durable_ = true;
    report_.note("summary durable at beat %u, %u beats%s", record.off, record.len,
                 summary_in_reserve_ ? ", inside the reserve" : "");
  }
}

void Bench::ObserveDurable() {
  bool commit_pulse = top_->jw_cnt_commit;
  bool durable_pulse = top_->jw_rl_durable_valid;
  uint64_t durable_seq = top_->jw_durable_seq;
  bool moved = durable_seq != durable_seq_seen_;
  durable_seq_seen_ = durable_seq;
  if (top_->jw_ap_valid) {
    if (in_flight_.empty() || (in_flight_.front().kind != Kind::kCommit && in_flight_.front().kind != Kind::kGc)) {
      report_.fail("apply entry %llu with no commit or GC record next", (unsigned long long)top_->jw_ap_seq);
      return;
    }
    Record record = in_flight_.front();
    in_flight_.pop_front();
    if (record.kind == Kind::kCommit) {
      const Command& cmd = slot_[record.slot].cmd;
      if (top_->jw_ap_seq != record.seq || top_->jw_ap_slot != record.slot || top_->jw_ap_type != kCommit ||
          top_->jw_ap_lpn != cmd.lpn || top_->jw_ap_count != cmd.count || top_->jw_ap_mask != cmd.mask ||
          top_->jw_ap_end_off != record.end)
        report_.fail("apply entry seq %llu slot %u end %u, expected commit %llu slot %d end %u",
                     (unsigned long long)top_->jw_ap_seq, top_->jw_ap_slot, top_->jw_ap_end_off,
                     (unsigned long long)record.seq, record.slot, record.end);
      if (!commit_pulse || !durable_pulse || top_->jw_rl_durable_slot != record.slot)
        report_.fail("record %llu durable without its commit count and slot pulse", (unsigned long long)record.seq);
    } else {
      const GcRequest& gc = record.gc;
      if (top_->jw_ap_seq != record.seq || top_->jw_ap_type != kGc || top_->jw_ap_lpn != gc.lpn ||
          top_->jw_ap_count != 1 || top_->jw_ap_mask != (1u << (gc.lpn & 31)) || top_->jw_ap_gc_src != gc.src ||
          top_->jw_ap_gc_dst != gc.dst || top_->jw_ap_gc_tag != gc.tag || top_->jw_ap_end_off != record.end)
        report_.fail("apply entry seq %llu type %u lpn %08x, expected GC %llu lpn %08x tag %u",
                     (unsigned long long)top_->jw_ap_seq, top_->jw_ap_type, top_->jw_ap_lpn,
                     (unsigned long long)record.seq, gc.lpn, gc.tag);
      if (commit_pulse || durable_pulse) report_.fail("GC record %llu pulsed a commit", (unsigned long long)record.seq);
    }
    if (durable_seq != record.seq || top_->jw_durable_off != record.end)
      report_.fail("durable pointer %llu/%u, expected %llu/%u", (unsigned long long)durable_seq,
                   top_->jw_durable_off, (unsigned long long)record.seq, record.end);
    RecordDurable(record);
    return;
  }
  if (commit_pulse || durable_pulse) report_.fail("durable pulse without an apply queue entry");
  if (moved && !in_flight_.empty() && durable_seq == in_flight_.front().seq) {
    Record record = in_flight_.front();
    if (record.kind != Kind::kRelease && record.kind != Kind::kSummary) {
      report_.fail("record %llu durable without an apply queue entry", (unsigned long long)record.seq);
      return;
    }
    in_flight_.pop_front();
    if (top_->jw_durable_off != record.end)
      report_.fail("durable offset %u, expected %u", top_->jw_durable_off, record.end);
    RecordDurable(record);
  }
}

void Bench::ObserveReleases() {
  if (top_->jw_rel_valid && freeze_) report_.fail("release offered after the freeze");

  // Check that a RELEASE record holds the pointer until the port takes its releases
  if (!freeze_ && !rel_stage_.empty()) {
    rel_held_cycles_++;
    if (!top_->jw_rel_hold || top_->jw_rel_hold_seq > rel_stage_.front())
      report_.fail("release of record %llu waits at the port with no hold on it",
                   (unsigned long long)rel_stage_.front());
  }
  if (rel_out_take_) rel_stage_.pop_front();
  if (top_->jw_rel_valid && rel_ready_) rel_stage_.push_back(top_->jw_rel_seq);
  if (top_->jw_rel_valid && rel_ready_) {
    if (jobs_.empty() || jobs_.front().next >= jobs_.front().releases.size()) {
      report_.fail("release of %08x with none expected", top_->jw_rel_ppa);
    } else {
      ReleaseJob& job = jobs_.front();
      const Release& want = job.releases[job.next++];
      if (top_->jw_rel_ppa != want.ppa || top_->jw_rel_reason != want.reason || top_->jw_rel_seq != job.seq)
        report_.fail("release %08x reason %u seq %llu, expected %08x reason %u seq %llu", top_->jw_rel_ppa,
                     top_->jw_rel_reason, (unsigned long long)top_->jw_rel_seq, want.ppa, want.reason,
                     (unsigned long long)job.seq);
    }
  }
  if (top_->jw_pt_retire_pop_valid) {
    if (jobs_.empty() || jobs_.front().popped || jobs_.front().retired != static_cast<int>(top_->jw_pt_retire_pop_cnt) ||
        static_cast<int>(jobs_.front().next) != jobs_.front().retired) {
      report_.fail("retire pop of %u at the wrong time", top_->jw_pt_retire_pop_cnt);
    } else {
      jobs_.front().popped = true;
    }
    retire_head_ += top_->jw_pt_retire_pop_cnt;
  }
  if (top_->jw_row_free_valid) {
    uint16_t row = top_->jw_row_free_row;
    if (jobs_.empty() || !jobs_.front().rows.count(row)) {
      report_.fail("row %u freed outside a rollback", row);
    } else {
      jobs_.front().rows.erase(row);
      free_rows_.push_back(row);
    }
  }
  if (top_->jw_slot_free_valid) {
    int s = top_->jw_slot_free_slot;
    if (jobs_.empty() || jobs_.front().slot != s || !jobs_.front().rows.empty() ||
        jobs_.front().next != jobs_.front().releases.size()) {
      report_.fail("slot %d freed before its rollback finished", s);
    } else {
      expect_cpl_.push_back({slot_[s].cmd.tag, kStatusProgramFail, 0});
      slot_[s].state = SlotState::kFree;
      jobs_.pop_front();
      rollbacks_++;
    }
  }
  if (!jobs_.empty()) {
    const ReleaseJob& job = jobs_.front();
    if (job.slot < 0 && job.next == job.releases.size() && job.popped) jobs_.pop_front();
  }
}

void Bench::ObserveGc() {
  if (top_->gc_req_valid && top_->gc_req_ready) {
    if (freeze_) report_.fail("GC request taken after the freeze");
    if (!journal_open_) report_.fail("GC request taken before the journal was started");
    if (gc_req_.bad)
      gc_bad_.push_back(gc_req_);
    else
      gc_good_.push_back(gc_req_);
    if (gc_good_.size() + gc_bad_.size() > kGcDepth + 1)
      report_.fail("%zu GC requests held", gc_good_.size() + gc_bad_.size());
    gc_offer_ = false;
    gc_sent_++;
  }
  bool answered = top_->cs_gc_err_valid && err_ready_;
  if (answered) {
    if (gc_bad_.empty()) {
      report_.fail("GC error for tag %u with no bad request", top_->cs_gc_err_tag);
    } else {
      if (top_->cs_gc_err_tag != gc_bad_.front().tag)
        report_.fail("GC error for tag %u, expected %u", top_->cs_gc_err_tag, gc_bad_.front().tag);
      gc_bad_.pop_front();
      gc_errors_++;
    }
  }
}

void Bench::ObserveAxi() {
  if (top_->jw_aw_valid && aw_ready_) {
    uint64_t addr = top_->jw_aw_addr;
    uint32_t len = top_->jw_aw_len;
    aw_count_++;
    if (addr < kJnlBase || addr >= kJnlBase + 16ull * kRingBeats || (addr & 15) != 0) {
      report_.fail("journal burst at %llx outside the ring", (unsigned long long)addr);
    } else {
      Burst burst;
      burst.off = static_cast<uint32_t>((addr - kJnlBase) / 16);
      burst.beats = len + 1;
      if (burst.beats > 16 || ((addr & 0xFFF) + 16ull * burst.beats) > 0x1000)
        report_.fail("journal burst at %llx of %u beats crosses 4 KiB or is too long", (unsigned long long)addr,
                     burst.beats);
      aw_queue_.push_back(burst);
    }
  }
  if (top_->jw_w_valid && w_ready_) {
    if (aw_queue_.empty()) {
      report_.fail("W beat with no outstanding AW");
    } else {
      Burst& burst = aw_queue_.front();
      uint32_t off = (burst.off + burst.written) % kRingBeats;
      uint32_t from_head = (off - head_) % kRingBeats;
      // Only the summary, written after the freeze, may use the reserve
      if (!freeze_ && from_head + kReserve >= kRingBeats)
        report_.fail("write at beat %u reaches the reserve before head %u", off, head_);
      for (int word = 0; word < 4; word++) ring_[off][word] = top_->jw_w_data[word];
      acked_[off] = 0;
      burst.written++;
      bool last = burst.written == burst.beats;
      if (top_->jw_w_last != last) report_.fail("W last at beat %u of %u", burst.written, burst.beats);
      if (last) {
        uint64_t due = now_ + 100 + (phase_.dram_jitter ? rng_() % phase_.dram_jitter : 0);
        burst.due = std::max(due, last_b_due_ + 1);
        last_b_due_ = burst.due;
        b_queue_.push_back(burst);
        aw_queue_.pop_front();
      }
    }
  }
  if (b_now_) {
    const Burst& burst = b_queue_.front();
    for (uint32_t i = 0; i < burst.beats; i++) {
      uint32_t off = (burst.off + i) % kRingBeats;
      acked_[off] = 1;
      ack_cycle_[off] = now_;
    }
    if (b_error_now_) {
      error_cycle_ = now_;
      report_.note("write error injected on the burst at beat %u", burst.off);
    }
    b_queue_.pop_front();
    bursts_answered_++;
  }
}

// Sample the outputs of this cycle and update the models
void Bench::Observe() {
  report_.cycle = now_;
  if (static_cast<int>(top_->cs_backlog) != backlog_)
    report_.fail("backlog %u, expected %d", top_->cs_backlog, backlog_);
  if (top_->jw_idle && in_flight_.size() > 1 && error_cycle_ == kSeqMask) report_.fail("journal writer idle with records in flight");
  ObserveSequence();
  ObserveDurable();
  ObserveReleases();
  ObserveGc();
  ObserveAxi();

  rows_pending_ = top_->jw_sm_rows_rd_valid;
  if (rows_pending_) {
    rows_slot_ = top_->jw_sm_rows_rd_slot;
    SlotState state = slot_[rows_slot_].state;
    if (state == SlotState::kFree || (!freeze_ && state != SlotState::kSequenced &&
                                      state != SlotState::kRolledSequenced))
      report_.fail("row list read for slot %d, which is not sequenced", rows_slot_);
  }
  data_pending_ = top_->jw_sm_new_rd_valid && new_ready_;
  if (data_pending_) data_row_ = top_->jw_sm_new_rd_row;

  if (top_->jw_cpl_valid && cpl_ready_) {
    if (expect_cpl_.empty()) {
      report_.fail("completion tag %u with none expected", top_->jw_cpl_tag);
    } else {
      Completion want = expect_cpl_.front();
      expect_cpl_.pop_front();
      if (top_->jw_cpl_tag != want.tag || top_->jw_cpl_status != want.status)
        report_.fail("completion tag %u status %u, expected tag %u status %u", top_->jw_cpl_tag,
                     top_->jw_cpl_status, want.tag, want.status);
      if (want.status == kStatusOk) {
        uint64_t latency = now_ - want.ready_cycle;
        latency_max_ = std::max(latency_max_, latency);
        latency_sum_ += latency;
        latency_count_++;
        if (completed_ == 0) first_cpl_ = now_;
        last_cpl_ = now_;
      }
      completed_++;
    }
  }

  if (apply_now_) {
    Record record = durable_.front();
    durable_.pop_front();
    if (record.kind == Kind::kCommit) {
      Slot& slot = slot_[record.slot];
      for (int group = FirstGroup(slot.cmd); group <= LastGroup(slot.cmd); group++)
        free_rows_.push_back(slot.cmd.rows[group]);
      slot.state = SlotState::kFree;
    }
    backlog_--;
    applied_end_ = record.end;
    if (phase_.follow_head) {
      head_ = record.end;
      head_seq_ = record.seq + 1;
    }
  }

  if (top_->jw_summary_done && summary_done_cycle_ == 0) summary_done_cycle_ = now_;
  if (top_->jw_summary_done && !summary_durable_ && journal_open_)
    report_.fail("summary done before the summary is durable");
  if (top_->cs_cnt_ring_stall) stalls_++;
  if (init_now_ || replay_now_) {
    tail_ = init_now_ ? head_ : phase_.init_off;
    next_seq_ = init_now_ ? head_seq_ : phase_.init_seq;
    journal_open_ = true;
    init_now_ = false;
    replay_now_ = false;
  }
}

void Bench::Cycle() {
  top_->clk = 0;
  top_->eval();
  Observe();
  top_->clk = 1;
  top_->eval();
  now_++;
  Drive();
}

void Bench::Freeze() {
  freeze_ = true;
  freeze_cycle_ = now_;
  top_->pw_freeze = 1;
  top_->eval();
  // Releases and frees owed by durable records are dropped with the freeze
  jobs_.clear();
  report_.note("freeze with %d records in flight, %d slots busy, %zu GC queued, %u retired unjournaled",
               static_cast<int>(in_flight_.size()), BusySlots(), gc_good_.size(), retire_tail_ - retire_journal_);
}

bool Bench::RunPhase(const Phase& phase) {
  phase_ = phase;
  report_.test = "journal." + phase.name;
  rng_.seed(seed_ * 7919 + std::hash<std::string>{}(phase.name));
  int errors_before = report_.errors;
  report_.note("start: %d commands, %d retired PPAs, %d GC requests", phase.commands, phase.retire_total,
               phase.gc_total);

  ResetBlock(4 + static_cast<int>(rng_() % 4));
  allocated_ = 0;
  sequenced_ = 0;
  completed_ = 0;
  durable_count_ = 0;
  stalls_ = 0;
  releases_ = 0;
  rollbacks_ = 0;
  rel_held_cycles_ = 0;
  normal_after_freeze_ = 0;
  bursts_answered_ = 0;
  aw_count_ = 0;
  latency_max_ = 0;
  latency_sum_ = 0;
  latency_count_ = 0;
  retire_pushed_ = 0;
  gc_sent_ = 0;
  gc_errors_ = 0;
  gc_records_ = 0;
  summary_done_cycle_ = 0;
  summary_in_reserve_ = false;
  next_alloc_ = now_;
  init_now_ = false;
  replay_now_ = false;
  if (phase.init) {
    head_ = phase.init_off;
    head_seq_ = phase.init_seq;
    init_now_ = true;
  }
  if (phase.replay_init) {
    // Head 100 beats ahead of the stop point leaves no room for the reserve
    head_ = (phase.init_off + 100) % kRingBeats;
    head_seq_ = phase.init_seq + 7;
    replay_now_ = true;
  }
  last_seq_cycle_ = now_;
  applied_end_ = head_;
  Drive();
  uint64_t start = now_;
  bool reset_done = false;
  bool stall_seen = false;
  bool head_moved = false;
  uint64_t report_at = now_ + 50000;

  while (now_ - start < phase.cycle_limit && !report_.stopped()) {
    Cycle();
    if (now_ >= report_at) {
      report_.note("%d allocated, %d sequenced, %d completed", allocated_, sequenced_, completed_);
      report_at += 50000;
    }

    // Reset in mid-traffic, then carry on from the reset values
    if (phase.reset_after >= 0 && !reset_done && completed_ >= phase.reset_after && sequenced_ > completed_) {
      report_.note("reset with %d records in flight", static_cast<int>(in_flight_.size()));
      ResetBlock(2 + static_cast<int>(rng_() % 6));
      reset_done = true;
      allocated_ = completed_;

      // Start the journal again at the reset values, which reopens the GC port
      init_now_ = true;
      force_alloc_ = true;
      Drive();
      force_alloc_ = false;
      if (!top_->in_alloc_valid) report_.fail("no allocation in the first cycle after reset");
      continue;
    }

    // Replay hand-over: nothing starts until the head leaves room for the reserve
    if (phase.replay_init && !head_moved && now_ - start == 3000) {
      if (top_->cs_reserve_ok) report_.fail("reserve reported free with the head 100 beats ahead");
      if (sequenced_ != 0) report_.fail("%d records started without room for the reserve", sequenced_);
      if (top_->jw_durable_seq != phase.init_seq - 1 || top_->jw_durable_off != phase.init_off)
        report_.fail("durable pointer %llu/%u after the hand-over", (unsigned long long)top_->jw_durable_seq,
                     top_->jw_durable_off);
      head_ = phase.init_off;
      head_seq_ = phase.init_seq;
      head_moved = true;
      report_.note("head moved to the stop point %u", head_);
    }
    if (phase.replay_init && head_moved && now_ - start == 3004 && !top_->cs_reserve_ok)
      report_.fail("reserve not reported free after the head moved");

    // Freeze after a number of records
    if (phase.freeze_after >= 0 && !freeze_ && sequenced_ >= phase.freeze_after) Freeze();
    if (phase.freeze_after_error && !freeze_ && error_cycle_ != kSeqMask && now_ > error_cycle_ + 50) Freeze();

    // Full ring: wait for the stall, then move the head or freeze
    if (phase.ring_full && !stall_seen && now_ - last_seq_cycle_ > 3000 && sequenced_ > 0) {
      uint32_t used = (tail_ - head_) % kRingBeats;
      bool waiting = false;
      for (const Slot& slot : slot_) waiting |= slot.state == SlotState::kReady;
      if (waiting && used + 10 + kReserve < kRingBeats) report_.fail("sequencer stalled with %u beats used", used);
      if (stalls_ == 0) report_.fail("ring stall not counted");
      report_.note("stalled with %u beats used after %d records, %d stall counts", used, sequenced_, stalls_);
      stall_seen = true;
      if (phase.freeze_on_stall) {
        Freeze();
      } else {
        phase_.follow_head = true;
        head_ = applied_end_;
      }
    }

    bool done = !freeze_ && allocated_ >= phase.commands && Idle();
    if (phase.error_burst >= 0 && error_cycle_ != kSeqMask && now_ > error_cycle_ + 400 &&
        (!phase.freeze_after_error || (freeze_ && now_ > freeze_cycle_ + 300)))
      done = true;
    if (freeze_ && in_flight_.empty() && b_queue_.empty() && now_ > freeze_cycle_ + 300 &&
        (summary_durable_ || !journal_open_ || error_cycle_ != kSeqMask))
      done = true;
    if (done) break;
  }

  // Phase results
  if (freeze_) {
    if (!in_flight_.empty() && error_cycle_ == kSeqMask)
      report_.fail("%d sequenced records not durable after the freeze", static_cast<int>(in_flight_.size()));
    if (error_cycle_ != kSeqMask) {
      if (top_->jw_summary_done) report_.fail("summary reported done after a write error");
    } else if (!journal_open_) {
      if (!top_->jw_summary_done || summary_done_cycle_ > freeze_cycle_ + 3)
        report_.fail("summary done not raised at the freeze of a journal never started");
      if (aw_count_ != 0) report_.fail("%d journal bursts written with the journal never started", aw_count_);
    } else {
      if (!summary_durable_) report_.fail("no summary became durable after the freeze");
      if (!top_->jw_summary_done) report_.fail("summary done not raised");
      if (!top_->jw_idle) report_.fail("journal writer not idle after the summary");
    }
    if (phase.freeze_on_stall && !summary_in_reserve_) report_.fail("summary did not need the reserve");
  } else if (phase.error_burst >= 0) {
    if (error_cycle_ == kSeqMask) report_.fail("write error was never injected");
  } else {
    bool finished = allocated_ >= phase.commands && Idle();
    if (!finished)
      report_.fail("hang: %d allocated, %d sequenced, %d durable, %d completed, backlog %d, %zu jobs, %zu GC, "
                   "%u retired left",
                   allocated_, sequenced_, durable_count_, completed_, backlog_, jobs_.size(),
                   gc_good_.size() + gc_bad_.size(), retire_tail_ - retire_head_);
    if (top_->jw_fatal) report_.fail("fatal without a write error");
  }
  if (phase.error_burst >= 0) {
    if (error_cycle_ == kSeqMask) report_.fail("write error was never injected");
    if (!top_->jw_fatal) report_.fail("fatal not raised after a write error");
    for (const Record& record : in_flight_) {
      bool before = true;
      for (uint32_t i = 0; i < record.len; i++) {
        uint32_t off = (record.off + i) % kRingBeats;
        before &= acked_[off] && ack_cycle_[off] < error_cycle_;
      }
      if (before)
        report_.fail("record %llu answered before the error never became durable", (unsigned long long)record.seq);
    }
  }
  if (phase.ring_full && !stall_seen) report_.fail("ring never filled");
  if (phase.latency_limit > 0 && latency_max_ >= static_cast<uint64_t>(phase.latency_limit))
    report_.fail("latency %llu cycles, limit %d", (unsigned long long)latency_max_, phase.latency_limit);
  if (phase.interval > 0 && completed_ > 1) {
    uint64_t budget = static_cast<uint64_t>(phase.commands) * phase.interval + 300;
    if (last_cpl_ - first_alloc_ > budget)
      report_.fail("%d commands took %llu cycles, rate budget %llu", completed_,
                   (unsigned long long)(last_cpl_ - first_alloc_), (unsigned long long)budget);
    report_.note("rate: %d commands in %llu cycles (one per %.1f)", completed_,
                 (unsigned long long)(last_cpl_ - first_alloc_), double(last_cpl_ - first_alloc_) / completed_);
  }
  if (phase.abort_percent > 0 && !freeze_ && rollbacks_ == 0) report_.fail("no rollback was exercised");
  if (phase.retire_total > 0 && !freeze_ && releases_ == 0) report_.fail("no release record was exercised");
  if (phase.rel_backpressure > 0 && rel_held_cycles_ == 0) report_.fail("no release waited at the port");
  if (phase.gc_total > 0 && !freeze_ && (gc_records_ == 0 || (phase.gc_bad_percent > 0 && gc_errors_ == 0)))
    report_.fail("GC records or GC errors were not exercised");
  report_.note("%s: %d records durable, %d completed, %d releases, %d rollbacks, %d GC records, %d GC errors, "
               "latency max %llu avg %.1f, %d ring stalls, %llu cycles",
               report_.errors == errors_before ? "pass" : "FAIL", durable_count_, completed_, releases_, rollbacks_,
               gc_records_, gc_errors_, (unsigned long long)latency_max_,
               latency_count_ ? double(latency_sum_) / latency_count_ : 0.0, stalls_,
               (unsigned long long)(now_ - start));
  return report_.errors == errors_before;
}

int Bench::Run() {
  ring_.assign(kRingBeats, Beat{0, 0, 0, 0});
  for (Beat& beat : ring_)
    for (uint32_t& word : beat) word = static_cast<uint32_t>(rng_());
  // Start with reset released so that the first reset has an edge
  top_->clk = 0;
  top_->rst_n = 1;
  top_->eval();

  // Software CRC against the published check value
  const char* check = "123456789";
  uint32_t crc = bza::crc32c(reinterpret_cast<const uint8_t*>(check), 9);
  if (crc != 0xE3069283u) report_.fail("software CRC-32C check value %08x", crc);

  std::vector<Phase> phases;
  Phase base;

  Phase basic = base;
  basic.name = "basic";
  basic.commands = 300;
  basic.alloc_percent = 10;
  basic.init_off = 16300;
  basic.init_seq = 0xFFFFFFF0ull;
  phases.push_back(basic);

  Phase pressure = base;
  pressure.name = "backpressure";
  pressure.commands = 2000;
  pressure.alloc_percent = 30;
  pressure.backpressure = 25;
  pressure.cpl_backpressure = 25;
  pressure.dram_jitter = 30;
  pressure.ready_max = 300;
  pressure.init_off = static_cast<uint32_t>(seed_ * 977) % kRingBeats;
  pressure.init_seq = seed_ << 40;
  phases.push_back(pressure);

  Phase small = base;
  small.name = "rate_1_entry";
  small.commands = 200;
  small.interval = 64;
  small.min_count = small.max_count = 1;
  small.ready_min = small.ready_max = 2;
  small.backpressure = 25;
  small.apply_min = 100;
  small.apply_max = 130;
  phases.push_back(small);

  Phase large = small;
  large.name = "rate_32_entry";
  large.interval = 160;
  large.min_count = large.max_count = 32;
  phases.push_back(large);

  Phase latency = base;
  latency.name = "latency";
  latency.commands = 40;
  latency.alloc_percent = 100;
  latency.serial = true;
  latency.ready_min = latency.ready_max = 1;
  latency.latency_limit = 300;
  phases.push_back(latency);

  Phase full = base;
  full.name = "ring_full";
  full.commands = 1800;
  full.alloc_percent = 100;
  full.min_count = 25;
  full.ready_min = 1;
  full.ready_max = 4;
  full.follow_head = false;
  full.ring_full = true;
  full.init_off = 9000;
  full.init_seq = 77;
  full.cycle_limit = 600000;
  phases.push_back(full);

  Phase error = base;
  error.name = "write_error";
  error.commands = 200;
  error.alloc_percent = 30;
  error.backpressure = 25;
  error.error_burst = 40 + static_cast<int>(seed_ % 20);
  phases.push_back(error);

  Phase freeze = base;
  freeze.name = "freeze";
  freeze.commands = 200;
  freeze.alloc_percent = 40;
  freeze.backpressure = 25;
  freeze.freeze_after = 30 + static_cast<int>(seed_ % 10);
  phases.push_back(freeze);

  Phase reset = base;
  reset.name = "reset_in_traffic";
  reset.commands = 300;
  reset.alloc_percent = 30;
  reset.backpressure = 25;
  reset.init = false;
  reset.reset_after = 60 + static_cast<int>(seed_ % 30);
  reset.retire_total = 100;
  reset.retire_percent = 5;
  reset.gc_total = 100;
  reset.gc_percent = 10;
  reset.gc_bad_percent = 20;
  phases.push_back(reset);

  Phase release = base;
  release.name = "release";
  release.commands = 400;
  release.alloc_percent = 20;
  release.abort_percent = 25;
  release.retire_total = 300;
  release.retire_percent = 8;
  release.backpressure = 25;
  release.rel_backpressure = 40;
  release.cpl_backpressure = 25;
  release.dram_jitter = 30;
  release.init_off = 16000;
  release.init_seq = 0x1234;
  phases.push_back(release);

  Phase gc = base;
  gc.name = "gc";
  gc.commands = 300;
  gc.alloc_percent = 15;
  gc.gc_total = 600;
  gc.gc_percent = 30;
  gc.gc_bad_percent = 20;
  gc.backpressure = 25;
  gc.dram_jitter = 30;
  gc.init_off = 5000;
  phases.push_back(gc);

  Phase mixed = base;
  mixed.name = "mixed";
  mixed.commands = 1500;
  mixed.alloc_percent = 30;
  mixed.ready_max = 200;
  mixed.abort_percent = 10;
  mixed.retire_total = 400;
  mixed.retire_percent = 5;
  mixed.gc_total = 600;
  mixed.gc_percent = 10;
  mixed.gc_bad_percent = 10;
  mixed.backpressure = 25;
  mixed.rel_backpressure = 25;
  mixed.cpl_backpressure = 25;
  mixed.dram_jitter = 30;
  mixed.init_off = static_cast<uint32_t>(seed_ * 4099) % kRingBeats;
  mixed.init_seq = seed_ << 33;
  phases.push_back(mixed);

  Phase summary = base;
  summary.name = "summary";
  summary.commands = 400;
  summary.alloc_percent = 60;
  summary.ready_min = 20;
  summary.ready_max = 600;
  summary.abort_percent = 20;
  summary.retire_total = 200;
  summary.retire_percent = 10;
  summary.gc_total = 200;
  summary.gc_percent = 20;
  summary.gc_bad_percent = 10;
  summary.backpressure = 25;
  summary.rel_backpressure = 25;
  summary.dram_jitter = 30;
  summary.init_off = 16200;
  summary.freeze_after = 50 + static_cast<int>(seed_ % 20);
  phases.push_back(summary);

  Phase reserve = base;
  reserve.name = "summary_reserve";
  reserve.commands = 1900;
  reserve.alloc_percent = 100;
  reserve.min_count = 25;
  reserve.ready_min = 1;
  reserve.ready_max = 4;
  reserve.abort_percent = 2;
  reserve.retire_total = 40;
  reserve.retire_percent = 1;
  reserve.gc_total = 40;
  reserve.gc_percent = 1;
  reserve.follow_head = false;
  reserve.ring_full = true;
  reserve.freeze_on_stall = true;
  reserve.init_off = 418;
  reserve.init_seq = 999;
  reserve.cycle_limit = 600000;
  phases.push_back(reserve);

  Phase closed = base;
  closed.name = "summary_closed";
  closed.commands = 20;
  closed.alloc_percent = 10;
  closed.init = false;
  closed.freeze_after = 0;
  phases.push_back(closed);

  Phase fatal = base;
  fatal.name = "fatal_freeze";
  fatal.commands = 200;
  fatal.alloc_percent = 30;
  fatal.backpressure = 25;
  fatal.retire_total = 50;
  fatal.retire_percent = 5;
  fatal.error_burst = 20 + static_cast<int>(seed_ % 10);
  fatal.freeze_after_error = true;
  phases.push_back(fatal);

  Phase replay = base;
  replay.name = "replay_init";
  replay.commands = 200;
  replay.alloc_percent = 20;
  replay.backpressure = 25;
  replay.init = false;
  replay.replay_init = true;
  replay.init_off = 12345;
  replay.init_seq = 0x5555000000ull;
  phases.push_back(replay);

  int failed = 0;
  for (const Phase& phase : phases) failed += !RunPhase(phase);
  report_.test = "journal";
  if (report_.errors == 0)
    report_.note("PASS seed %llu, %zu phases", (unsigned long long)seed_, phases.size());
  else
    report_.note("FAIL seed %llu, %d of %zu phases, %d errors", (unsigned long long)seed_, failed, phases.size(),
                 report_.errors);
  return report_.errors == 0 ? 0 : 1;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  uint64_t seed = 1;
  const char* arg = context->commandArgsPlusMatch("seed=");
  if (arg && *arg) seed = std::strtoull(arg + 6, nullptr, 10);
  Bench bench(context.get(), seed);
  int result = bench.Run();
  if (context->gotError()) result = 1;
  return result;
}
