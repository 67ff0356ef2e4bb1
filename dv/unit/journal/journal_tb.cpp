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
constexpr uint32_t kPpaNone = 0xFFFFFFFFu;
constexpr uint64_t kSeqMask = ~uint64_t{0};

// A journal base that is 4 KiB aligned but not ring aligned, so offsets carry into high bits
constexpr uint64_t kJnlBase = 0x3FFFFF1000ull;

using Beat = std::array<uint32_t, 4>;

struct Command {
  uint32_t lpn = 0;
  int count = 0;
  uint32_t mask = 0;
  uint16_t tag = 0;
  uint16_t rows[kGroups] = {};
  uint32_t ppa[32] = {};
};

enum class SlotState { kFree, kWaiting, kReady, kSequenced, kDurable };

struct Slot {
  SlotState state = SlotState::kFree;
  Command cmd;
  uint64_t ready_at = 0;
  uint64_t ready_cycle = 0;
};

struct Record {
  int slot = 0;
  uint64_t seq = 0;
  uint32_t off = 0;
  uint32_t len = 0;
  uint32_t end = 0;
  uint64_t apply_at = 0;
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
  int dram_jitter = 0;
  int apply_min = 5;
  int apply_max = 60;
  bool follow_head = true;
  bool init = true;
  uint32_t init_off = 0;
  uint64_t init_seq = 0;
  int error_burst = -1;     // index of the burst answered with SLVERR
  int freeze_after = -1;    // sequenced records before pw_freeze rises
  int reset_after = -1;     // completions before a reset in mid-traffic
  bool ring_full = false;
  bool serial = false;      // one command at a time
  int latency_limit = 0;
  uint64_t cycle_limit = 400000;
};

uint32_t MaskOf(uint32_t lpn, int count) {
  uint32_t first = lpn & 31;
  uint64_t bits = ((uint64_t{1} << count) - 1) << first;
  return static_cast<uint32_t>(bits);
}

uint32_t RecordLength(uint32_t lpn, int count) {
  uint32_t first = lpn & 31;
  uint32_t first_group = first / 4;
  uint32_t last_group = (first + count - 1) / 4;
  return 2 + (last_group - first_group + 1);
}

// Record image from the record format alone
std::vector<Beat> EncodeCommit(uint64_t seq, const Command& cmd) {
  std::vector<Beat> beats;
  uint32_t len = RecordLength(cmd.lpn, cmd.count);
  Beat header = {0xA7u | (1u << 8) | (len << 12) | (static_cast<uint32_t>(cmd.count) << 24), cmd.lpn,
                 static_cast<uint32_t>(seq), static_cast<uint32_t>(seq >> 32)};
  beats.push_back(header);
  uint32_t first = cmd.lpn & 31;
  uint32_t last = first + cmd.count - 1;
  for (uint32_t group = first / 4; group <= last / 4; group++) {
    Beat payload;
    for (uint32_t lane = 0; lane < 4; lane++) {
      uint32_t mu = group * 4 + lane;
      payload[lane] = (mu >= first && mu <= last) ? cmd.ppa[mu] : kPpaNone;
    }
    beats.push_back(payload);
  }
  std::vector<uint8_t> bytes;
  for (const Beat& beat : beats)
    for (uint32_t word : beat)
      for (int byte = 0; byte < 4; byte++) bytes.push_back(static_cast<uint8_t>(word >> (8 * byte)));
  beats.push_back(Beat{bza::crc32c(bytes.data(), bytes.size()), 0, 0, 0});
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

  // Models
  void Allocate();
  void ObserveSequence();
  void ObserveDurable();
  void ObserveAxi();
  void CheckResetOutputs();
  bool Idle() const;
  int BusySlots() const;

  std::unique_ptr<Vtb_journal_unit> top_;
  bza::Reporter report_;
  uint64_t seed_;
  std::mt19937_64 rng_;
  uint64_t now_ = 0;
  Phase phase_;

  // Command source and range lock stand-in
  Slot slot_[kSlots];
  std::deque<uint16_t> free_rows_;
  Beat new_ppa_[kRows];
  uint16_t next_tag_ = 0;
  int allocated_ = 0;
  uint64_t next_alloc_ = 0;
  bool alloc_now_ = false;
  int alloc_slot_ = 0;

  // Sequencer expectations
  uint64_t next_seq_ = 0;
  uint32_t tail_ = 0;
  uint32_t head_ = 0;
  uint64_t head_seq_ = 0;
  int backlog_ = 0;
  std::deque<Record> in_flight_;
  std::deque<Record> durable_;
  std::deque<std::pair<uint16_t, uint64_t>> expect_cpl_;
  uint32_t applied_end_ = 0;
  bool force_alloc_ = false;
  bool init_now_ = false;
  bool freeze_ = false;
  int seq_after_freeze_ = 0;
  int sequenced_ = 0;
  int completed_ = 0;
  int stalls_ = 0;
  uint64_t last_seq_cycle_ = 0;
  bool apply_now_ = false;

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
  uint64_t error_cycle_ = kSeqMask;
  uint64_t last_b_due_ = 0;
  bool cpl_ready_ = false;

  // Measurements
  uint64_t latency_max_ = 0;
  uint64_t latency_sum_ = 0;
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
  return BusySlots() == 0 && in_flight_.empty() && durable_.empty() && expect_cpl_.empty() &&
         b_queue_.empty() && aw_queue_.empty();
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
  aw_queue_.clear();
  b_queue_.clear();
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
               !top_->jw_aw_valid && !top_->jw_w_valid && !top_->jw_rl_durable_valid &&
               !top_->jw_cpl_valid && !top_->jw_ap_valid && !top_->cs_cnt_ring_stall &&
               !top_->jw_cnt_commit && top_->idle_outputs_low;
  if (!quiet) report_.fail("a valid or ready output is high during reset");
  if (top_->cs_tail != 0 || top_->cs_next_seq != 0 || top_->cs_backlog != 0 ||
      top_->jw_durable_seq != kSeqMask || top_->jw_durable_off != 0 || top_->jw_fatal)
    report_.fail("reset values wrong: tail %u next_seq %llu backlog %u durable_seq %llx fatal %u",
                 top_->cs_tail, (unsigned long long)top_->cs_next_seq, top_->cs_backlog,
                 (unsigned long long)top_->jw_durable_seq, top_->jw_fatal);
}

void Bench::Allocate() {
  alloc_now_ = false;
  if (allocated_ >= phase_.commands || freeze_) return;
  if (phase_.serial && BusySlots() != 0) return;
  if (phase_.interval > 0) {
    if (now_ < next_alloc_) return;
  } else if (!force_alloc_ && static_cast<int>(rng_() % 100) >= phase_.alloc_percent) {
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
  for (uint32_t group = first / 4; group <= (first + count - 1) / 4; group++) {
    uint16_t row = free_rows_.front();
    free_rows_.pop_front();
    cmd.rows[group] = row;
    for (int lane = 0; lane < 4; lane++) {
      new_ppa_[row][lane] = static_cast<uint32_t>(rng_());
      cmd.ppa[group * 4 + lane] = new_ppa_[row][lane];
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
  auto chance = [&](int percent) { return static_cast<int>(rng_() % 100) < percent; };

  Allocate();
  top_->in_alloc_valid = alloc_now_;
  top_->in_alloc_slot = alloc_slot_;
  const Command& cmd = slot_[alloc_slot_].cmd;
  top_->in_alloc_lpn = alloc_now_ ? cmd.lpn : static_cast<uint32_t>(rng_());
  top_->in_alloc_count = alloc_now_ ? cmd.count : rng_() & 63;
  top_->in_alloc_mask = alloc_now_ ? cmd.mask : static_cast<uint32_t>(rng_());
  top_->in_alloc_tag = alloc_now_ ? cmd.tag : rng_() & 0xFFFF;

  // Ready vector
  uint64_t ready = 0;
  for (int s = 0; s < kSlots; s++) {
    Slot& slot = slot_[s];
    if (slot.state == SlotState::kWaiting && now_ >= slot.ready_at && !(alloc_now_ && alloc_slot_ == s)) {
      slot.state = SlotState::kReady;
      slot.ready_cycle = now_;
    }
    if (slot.state == SlotState::kReady) ready |= uint64_t{1} << s;
  }
  top_->rl_ready_vec = ready;

  // Journal control
  top_->cr_init = init_now_;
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
}

void Bench::ObserveSequence() {
  if (!top_->cs_rl_seq_valid) return;
  int s = top_->cs_rl_seq_slot;
  Slot& slot = slot_[s];
  if (slot.state != SlotState::kReady) {
    report_.fail("slot %d sequenced while not ready", s);
    return;
  }
  if (backlog_ >= kBacklogLimit) report_.fail("record sequenced with a full apply backlog");
  if (freeze_ && ++seq_after_freeze_ > 1) report_.fail("record sequenced after the freeze");
  Record record;
  record.slot = s;
  record.seq = next_seq_++;
  record.off = tail_;
  record.len = RecordLength(slot.cmd.lpn, slot.cmd.count);
  record.end = (tail_ + record.len) % kRingBeats;
  uint32_t used = (tail_ - head_) % kRingBeats;
  if (used + record.len + kReserve >= kRingBeats)
    report_.fail("record of %u beats started with %u of %u beats used", record.len, used, kRingBeats);
  tail_ = record.end;
  backlog_++;
  slot.state = SlotState::kSequenced;
  in_flight_.push_back(record);
  sequenced_++;
  last_seq_cycle_ = now_;
}

void Bench::ObserveDurable() {
  bool commit_pulse = top_->jw_cnt_commit;
  bool durable_pulse = top_->jw_rl_durable_valid;
  if (!top_->jw_ap_valid) {
    if (commit_pulse || durable_pulse) report_.fail("durable pulse without an apply queue entry");
    return;
  }
  if (in_flight_.empty()) {
    report_.fail("record %llu durable with none in flight", (unsigned long long)top_->jw_ap_seq);
    return;
  }
  Record record = in_flight_.front();
  in_flight_.pop_front();
  const Slot& slot = slot_[record.slot];
  const Command& cmd = slot.cmd;
  if (top_->jw_ap_seq != record.seq || top_->jw_ap_slot != record.slot || top_->jw_ap_type != 1 ||
      top_->jw_ap_lpn != cmd.lpn || top_->jw_ap_count != cmd.count || top_->jw_ap_mask != cmd.mask ||
      top_->jw_ap_end_off != record.end)
    report_.fail("apply entry seq %llu slot %u end %u, expected seq %llu slot %d end %u",
                 (unsigned long long)top_->jw_ap_seq, top_->jw_ap_slot, top_->jw_ap_end_off,
                 (unsigned long long)record.seq, record.slot, record.end);
  if (!commit_pulse || !durable_pulse || top_->jw_rl_durable_slot != record.slot)
    report_.fail("record %llu durable without its commit count and slot pulse", (unsigned long long)record.seq);
  if (top_->jw_durable_seq != record.seq || top_->jw_durable_off != record.end)
    report_.fail("durable pointer %llu/%u, expected %llu/%u", (unsigned long long)top_->jw_durable_seq,
                 top_->jw_durable_off, (unsigned long long)record.seq, record.end);

  // Record image and its write responses
  std::vector<Beat> expect = EncodeCommit(record.seq, cmd);
  for (uint32_t i = 0; i < record.len; i++) {
    uint32_t off = (record.off + i) % kRingBeats;
    if (!acked_[off] || ack_cycle_[off] >= error_cycle_) {
      report_.fail("record %llu durable before beat %u was answered OKAY", (unsigned long long)record.seq, off);
      break;
    }
    if (ring_[off] != expect[i]) {
      report_.fail("record %llu beat %u: %08x_%08x_%08x_%08x, expected %08x_%08x_%08x_%08x",
                   (unsigned long long)record.seq, i, ring_[off][3], ring_[off][2], ring_[off][1],
                   ring_[off][0], expect[i][3], expect[i][2], expect[i][1], expect[i][0]);
      break;
    }
  }
  slot_[record.slot].state = SlotState::kDurable;
  uint64_t apply_at = now_ + phase_.apply_min + rng_() % (phase_.apply_max - phase_.apply_min + 1);
  if (!durable_.empty()) apply_at = std::max(apply_at, durable_.back().apply_at + 1);
  record.apply_at = apply_at;
  durable_.push_back(record);
  expect_cpl_.push_back({cmd.tag, slot.ready_cycle});
  durable_count_++;
}

void Bench::ObserveAxi() {
  if (top_->jw_aw_valid && aw_ready_) {
    uint64_t addr = top_->jw_aw_addr;
    uint32_t len = top_->jw_aw_len;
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
      if (from_head + kReserve >= kRingBeats)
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
  if (!top_->later_outputs_zero) report_.fail("a release, rollback or GC output is not zero");
  if (static_cast<int>(top_->cs_backlog) != backlog_)
    report_.fail("backlog %u, expected %d", top_->cs_backlog, backlog_);
  ObserveSequence();
  ObserveDurable();
  ObserveAxi();

  rows_pending_ = top_->jw_sm_rows_rd_valid;
  if (rows_pending_) {
    rows_slot_ = top_->jw_sm_rows_rd_slot;
    if (slot_[rows_slot_].state != SlotState::kSequenced)
      report_.fail("row list read for slot %d, which is not sequenced", rows_slot_);
  }
  data_pending_ = top_->jw_sm_new_rd_valid && new_ready_;
  if (data_pending_) data_row_ = top_->jw_sm_new_rd_row;

  if (top_->jw_cpl_valid && cpl_ready_) {
    if (expect_cpl_.empty()) {
      report_.fail("completion tag %u with none expected", top_->jw_cpl_tag);
    } else {
      uint16_t tag = expect_cpl_.front().first;
      uint64_t latency = now_ - expect_cpl_.front().second;
      expect_cpl_.pop_front();
      if (top_->jw_cpl_tag != tag || top_->jw_cpl_status != 0)
        report_.fail("completion tag %u status %u, expected tag %u OK", top_->jw_cpl_tag, top_->jw_cpl_status, tag);
      latency_max_ = std::max(latency_max_, latency);
      latency_sum_ += latency;
      if (completed_ == 0) first_cpl_ = now_;
      last_cpl_ = now_;
      completed_++;
    }
  }

  if (apply_now_) {
    Record record = durable_.front();
    durable_.pop_front();
    Slot& slot = slot_[record.slot];
    for (uint32_t group = (slot.cmd.lpn & 31) / 4; group <= ((slot.cmd.lpn & 31) + slot.cmd.count - 1) / 4; group++)
      free_rows_.push_back(slot.cmd.rows[group]);
    slot.state = SlotState::kFree;
    backlog_--;
    applied_end_ = record.end;
    if (phase_.follow_head) {
      head_ = record.end;
      head_seq_ = record.seq + 1;
    }
  }

  if (top_->cs_cnt_ring_stall) stalls_++;
  if (init_now_) {
    tail_ = head_;
    next_seq_ = head_seq_;
    init_now_ = false;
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

bool Bench::RunPhase(const Phase& phase) {
  phase_ = phase;
  report_.test = "journal." + phase.name;
  rng_.seed(seed_ * 7919 + std::hash<std::string>{}(phase.name));
  int errors_before = report_.errors;
  report_.note("start: %d commands", phase.commands);

  ResetBlock(4 + static_cast<int>(rng_() % 4));
  allocated_ = 0;
  sequenced_ = 0;
  completed_ = 0;
  durable_count_ = 0;
  stalls_ = 0;
  seq_after_freeze_ = 0;
  bursts_answered_ = 0;
  latency_max_ = 0;
  latency_sum_ = 0;
  next_alloc_ = now_;
  init_now_ = false;
  if (phase.init) {
    head_ = phase.init_off;
    head_seq_ = phase.init_seq;
    init_now_ = true;
  }
  last_seq_cycle_ = now_;
  applied_end_ = head_;
  Drive();
  uint64_t start = now_;
  bool reset_done = false;
  bool stall_seen = false;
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
      force_alloc_ = true;
      Drive();
      force_alloc_ = false;
      if (!top_->in_alloc_valid) report_.fail("no allocation in the first cycle after reset");
      continue;
    }

    // Freeze after a number of records
    if (phase.freeze_after >= 0 && !freeze_ && sequenced_ >= phase.freeze_after) {
      freeze_ = true;
      top_->pw_freeze = 1;
      report_.note("freeze with %d records in flight", static_cast<int>(in_flight_.size()));
    }

    // Full ring: wait for the stall, then move the head
    if (phase.ring_full && !stall_seen && now_ - last_seq_cycle_ > 3000 && sequenced_ > 0) {
      uint32_t used = (tail_ - head_) % kRingBeats;
      bool waiting = false;
      for (const Slot& slot : slot_) waiting |= slot.state == SlotState::kReady;
      if (waiting && used + 10 + kReserve < kRingBeats)
        report_.fail("sequencer stalled with %u beats used", used);
      if (stalls_ == 0) report_.fail("ring stall not counted");
      report_.note("stalled with %u beats used after %d records, %d stall counts", used, sequenced_, stalls_);
      stall_seen = true;
      phase_.follow_head = true;
      head_ = applied_end_;
    }

    bool done = allocated_ >= phase.commands && Idle();
    if (phase.error_burst >= 0 && error_cycle_ != kSeqMask && now_ > error_cycle_ + 400) done = true;
    if (phase.freeze_after >= 0 && freeze_ && in_flight_.empty() && b_queue_.empty() && now_ > last_seq_cycle_ + 300)
      done = true;
    if (done) break;
  }

  // Phase results
  if (phase.error_burst >= 0) {
    if (error_cycle_ == kSeqMask) report_.fail("write error was never injected");
    if (!top_->jw_fatal) report_.fail("fatal not raised after a write error");
    for (const Record& record : in_flight_) {
      bool before = true;
      for (uint32_t i = 0; i < record.len; i++) {
        uint32_t off = (record.off + i) % kRingBeats;
        before &= acked_[off] && ack_cycle_[off] < error_cycle_;
      }
      if (before) report_.fail("record %llu answered before the error never became durable",
                               (unsigned long long)record.seq);
    }
  } else if (phase.freeze_after >= 0) {
    if (!in_flight_.empty())
      report_.fail("%d sequenced records not durable after the freeze", static_cast<int>(in_flight_.size()));
  } else {
    bool finished = allocated_ >= phase.commands && Idle();
    if (!finished)
      report_.fail("hang: %d allocated, %d sequenced, %d durable, %d completed, backlog %d", allocated_, sequenced_,
                   durable_count_, completed_, backlog_);
    if (top_->jw_fatal) report_.fail("fatal without a write error");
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
                 (unsigned long long)(last_cpl_ - first_alloc_),
                 double(last_cpl_ - first_alloc_) / completed_);
  }
  report_.note("%s: %d records durable, %d completed, latency max %llu avg %.1f, %d ring stalls, %llu cycles",
               report_.errors == errors_before ? "pass" : "FAIL", durable_count_, completed_,
               (unsigned long long)latency_max_, completed_ ? double(latency_sum_) / completed_ : 0.0, stalls_,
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
  phases.push_back(reset);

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
