// Collector reference model

#include "gc_ref_model.h"

#include <algorithm>
#include <cinttypes>

namespace bza {
namespace gc {

namespace {

// Slack for an effect that the design makes some cycles after its port event
constexpr uint64_t kSettleSlack = 32;

// Visibility bound of an error log entry after its cause
constexpr uint64_t kErrlogDelay = 16;

bool in_state(uint32_t state, std::initializer_list<uint32_t> states) {
  for (uint32_t candidate : states)
    if (state == candidate) return true;
  return false;
}

uint32_t byte_mask(uint32_t strobe) {
  uint32_t mask = 0;
  for (int i = 0; i < 4; i++)
    if (strobe & (1u << i)) mask |= 0xFFu << (8 * i);
  return mask;
}

}  // namespace

const char* state_name(uint32_t state) {
  static const char* names[] = {"ABSENT", "FREE", "OPEN", "SEALED", "VICTIM", "ERASING", "STUCK", "BAD"};
  return state < 8 ? names[state] : "?";
}

const char* error_name(uint32_t code) {
  static const char* names[] = {"NONE",         "COUNT_LIMIT",  "RELEASE_STATE",  "SEAL_STATE",
                                "FREE_REFUSED", "WRITE_REFUSED", "FREE_FIFO_FULL", "UNKNOWN_FTAG",
                                "UNKNOWN_RTAG", "REMAP_ERROR",   "COPY_READ_FAIL", "COPY_RETRY",
                                "P2L_FAIL",     "AXI_READ",      "STUCK",          "ERASE_FAIL"};
  return code < 16 ? names[code] : "?";
}

const char* counter_name(int index) {
  static const char* names[] = {"CNT_RELEASES",   "CNT_SEALS",         "CNT_PASSES",      "CNT_VICTIMS",
                                "CNT_VALID_MUS",  "CNT_COPIES",        "CNT_LANDED",      "CNT_DROPPED",
                                "CNT_REMAP_ERRORS", "CNT_PROGRAM_FAILS", "CNT_READ_FAILS", "CNT_RESCANS",
                                "CNT_STUCK",      "CNT_ERASES",        "CNT_ERASE_FAILS", "CNT_FREED",
                                "CNT_GLITCHES"};
  return index >= 0 && index < kCounterCount ? names[index] : "?";
}

int32_t sign_extend22(uint32_t value) {
  value &= 0x3FFFFF;
  return (value & 0x200000) ? (int32_t)(value | 0xFFC00000u) : (int32_t)value;
}

GcModel::GcModel(Reporter& report) : report_(report) {
  table_.resize(kSuperblocks);
  history_.resize(kSuperblocks);
  pushed_cycle_.assign(kSuperblocks, 0);
  pushed_by_firmware_.assign(kSuperblocks, false);
  last_other_.assign(kSuperblocks, 0);
  other_seen_.assign(kSuperblocks, false);
  reset();
}

void GcModel::at(uint64_t cycle) {
  now_ = cycle;
  report_.cycle = cycle;
}

// Reset of the collector alone

void GcModel::reset() {
  // Leak the destinations that were in flight
  for (auto& entry : entries_) {
    if (entry.used && entry.dst != kNone) {
      auto it = ledger_.find(entry.dst);
      if (it != ledger_.end() && !terminal(it->second)) it->second = Dest::kLeaked;
    }
    entry = InFlight();
  }
  for (uint32_t ppa : held_) ledger_[ppa] = Dest::kLeaked;
  held_.clear();

  // Clear the table, queues and victims
  for (uint32_t sb = 0; sb < kSuperblocks; sb++) {
    table_[sb] = Entry();
    history_[sb].clear();
    history_[sb].push_back(History{now_, kAbsent, 0, true});
    other_seen_[sb] = false;
  }
  free_count_ = 0;
  free_fifo_.clear();
  victims_.clear();
  recount_scan_ = Scan();
  recount_pending_ = recount_running_ = false;
  recount_done_ = false;
  load_out_ = erase_out_ = false;
  for (auto& read : axi_) read = ReadSlot();
  unknown_answers_.fill(0);
  for (auto& lane : bad_lane_) lane.clear();
  bad_copy_.clear();

  // Sequence state
  running_max_.fill(0);
  running_max_cycle_.fill(0);
  running_max_before_.fill(0);
  head_seq_.fill(0);
  head_before_.fill(0);
  head_cycle_.fill(0);
  floor_.fill(0);
  floors_written_ = 0;
  floors_cycle_ = 0;

  // Fence and power
  fence_up_ = fence_acked_ = false;
  frozen_ = false;
  outputs_seen_ = false;

  // Registers, counters, log and interrupts
  reset_registers();
  table_busy_ = false;
  force_seen_ = false;
  collecting_ = false;
  collecting_seen_ = false;
  pass_floor_ = UINT64_MAX;
  hold_cycle_ = now_;
  for (auto& events : counter_events_) events.clear();
  clear_cycle_ = now_;
  for (auto& error : errors_) error.matched = true;
  errors_.clear();
  log_open_ = 0;
  irq_certain_.fill(0);
  irq_possible_.fill(0);
  irq_has_certain_.fill(false);
  irq_has_possible_.fill(false);
  irq_clear_.fill(now_);
  reset_cycle_ = now_;
}

// Registers

void GcModel::reset_registers() {
  regs_.value.clear();
  regs_.holding.clear();
  regs_.staged.clear();
  regs_.value[reg::kCtrl] = reg::kCtrlHold;
  regs_.value[reg::kGcLow] = 16;
  regs_.value[reg::kGcHigh] = 32;
  regs_.value[reg::kVictimMaxValid] = 0x100000;
  regs_.value[reg::kSbPages] = 1024;
  regs_.value[reg::kMaxInflight] = 256;
  regs_.value[reg::kCopyRetry] = 3;
  regs_.value[reg::kRescanLimit] = 3;
  regs_.value[reg::kSettle] = 1024;
  regs_.value[reg::kDebounce] = 32;
  regs_.value[reg::kP2lBufLo] = 0;
  regs_.value[reg::kP2lBufHi] = 0;
  for (int s = 0; s < kShards; s++) {
    regs_.value[reg::kL2pBaseLo + 8 * s] = 0;
    regs_.value[reg::kL2pBaseLo + 8 * s + 4] = 0;
    regs_.value[reg::kHeadSeqLo + 8 * s] = 0;
    regs_.value[reg::kHeadSeqLo + 8 * s + 4] = 0;
    regs_.value[reg::kFloorLo + 8 * s] = 0;
    regs_.value[reg::kFloorLo + 8 * s + 4] = 0;
  }
  regs_.value[reg::kIrqEnable] = 0;
  regs_.value[reg::kTblArg] = 0;
}

uint32_t GcModel::reg_value(uint16_t addr) const {
  auto it = regs_.value.find(addr);
  return it == regs_.value.end() ? 0 : it->second;
}

uint32_t GcModel::field_mask(uint16_t addr) const {
  if (addr >= reg::kL2pBaseLo && addr < reg::kHeadSeqLo) return (addr & 4) ? 0xFFu : 0xFFFFF000u;
  if (addr >= reg::kHeadSeqLo && addr < reg::kRelSeqMaxLo) return 0xFFFFFFFFu;
  switch (addr) {
    case reg::kCtrl: return reg::kCtrlEnable | reg::kCtrlHold;
    case reg::kGcLow:
    case reg::kGcHigh: return 0x1FFF;
    case reg::kVictimMaxValid:
    case reg::kSbPages: return 0x1FFFFF;
    case reg::kMaxInflight: return 0x1FF;
    case reg::kCopyRetry:
    case reg::kRescanLimit: return 0xF;
    case reg::kSettle: return 0xFFFF;
    case reg::kDebounce: return 0xFF;
    case reg::kP2lBufLo: return 0xFFFFF000u;
    case reg::kP2lBufHi: return 0xFF;
    case reg::kIrqEnable: return 0x7F;
    case reg::kTblArg: return 0x3FFFFF;
  }
  return 0;
}

bool GcModel::readable(uint16_t addr) const {
  if (addr & 3) return false;
  if (addr >= reg::kCntReleases && addr <= reg::kCntGlitches) return true;
  if (addr >= reg::kL2pBaseLo && addr < reg::kIrqStatus) return true;
  switch (addr) {
    case reg::kId:
    case reg::kCtrl:
    case reg::kStatus:
    case reg::kGcLow:
    case reg::kGcHigh:
    case reg::kVictimMaxValid:
    case reg::kSbPages:
    case reg::kMaxInflight:
    case reg::kCopyRetry:
    case reg::kRescanLimit:
    case reg::kSettle:
    case reg::kDebounce:
    case reg::kP2lBufLo:
    case reg::kP2lBufHi:
    case reg::kIrqStatus:
    case reg::kIrqEnable:
    case reg::kErrlogStatus:
    case reg::kErrlogHead0:
    case reg::kErrlogHead1:
    case reg::kTblArg:
    case reg::kTblResult:
    case reg::kRecountResult:
    case reg::kOutstanding: return true;
  }
  return false;
}

bool GcModel::writable(uint16_t addr) const {
  if (addr & 3) return false;
  if (addr >= reg::kL2pBaseLo && addr < reg::kRelSeqMaxLo) return true;
  switch (addr) {
    case reg::kCtrl:
    case reg::kGcLow:
    case reg::kGcHigh:
    case reg::kVictimMaxValid:
    case reg::kSbPages:
    case reg::kMaxInflight:
    case reg::kCopyRetry:
    case reg::kRescanLimit:
    case reg::kSettle:
    case reg::kDebounce:
    case reg::kP2lBufLo:
    case reg::kP2lBufHi:
    case reg::kIrqStatus:
    case reg::kIrqEnable:
    case reg::kErrlogPop:
    case reg::kTblArg:
    case reg::kTblCmd:
    case reg::kRecount: return true;
  }
  return false;
}

// The 64-bit registers. The specification does not call the 40-bit address
// pairs 64-bit, so P2L_BUF and L2P_BASE are judged as plain registers.
bool GcModel::is_pair(uint16_t addr) const { return addr >= reg::kHeadSeqLo && addr < reg::kIrqStatus; }

uint64_t GcModel::l2p_base(int shard) const {
  return ((uint64_t)reg_value(reg::kL2pBaseLo + 8 * shard + 4) << 32) | reg_value(reg::kL2pBaseLo + 8 * shard);
}

uint64_t GcModel::p2l_buf() const { return ((uint64_t)reg_value(reg::kP2lBufHi) << 32) | reg_value(reg::kP2lBufLo); }

uint64_t GcModel::head_in_effect(int shard, uint64_t cycle) const {
  return cycle > head_cycle_[shard] ? head_seq_[shard] : head_before_[shard];
}

void GcModel::apb_write(uint16_t addr, uint32_t data, uint32_t strobe, bool slverr) {
  uint32_t mask = byte_mask(strobe);

  // Refusals that depend on the address alone
  if (!writable(addr)) {
    if (!slverr) report_.fail("write to 0x%03x completed without PSLVERR, the register is not writable", addr);
    return;
  }

  // Pulses and commands
  // A command field in a byte whose strobe is low reads as 0
  data &= mask;
  if (addr == reg::kTblCmd) {
    table_command(data, slverr);
    return;
  }
  if (addr == reg::kRecount) {
    bool busy = recount_pending_ || recount_running_;
    if (slverr) {
      if (!busy) report_.fail("RECOUNT write refused while no recount runs");
      return;
    }
    if (busy && !(recount_running_ && recount_scan_.ended))
      report_.fail("RECOUNT write taken while the recount of superblock %u runs", recount_sb_);
    recount_pending_ = true;
    recount_running_ = false;
    recount_done_ = false;
    recount_sb_ = data & 0xFFF;
      irq_event(kBitRecountDone, false);
    return;
  }
  if (addr == reg::kErrlogPop) {
    if (slverr) report_.fail("ERRLOG_POP write refused");
    return;
  }
  if (addr == reg::kIrqStatus) {
    if (slverr) report_.fail("IRQ_STATUS write refused");
    for (int bit = 0; bit < kIrqBits; bit++)
      if (data & mask & (1u << bit)) irq_clear_[bit] = now_;
    return;
  }

  // Merge the strobed bytes and check the value
  uint32_t merged = ((reg_value(addr) & ~mask) | (data & mask)) & field_mask(addr);
  bool refuse = false;
  if (addr == reg::kSbPages) refuse = merged == 0 || merged > (1u << 20) || (merged % 32) != 0;
  if (addr == reg::kMaxInflight) refuse = merged == 0 || merged > 256;
  if (addr == reg::kDebounce) refuse = merged == 0;
  if (refuse != slverr) {
    report_.fail("write of 0x%08x (strobe 0x%x) to 0x%03x %s, expected %s", data, strobe, addr,
                 slverr ? "refused" : "taken", refuse ? "PSLVERR" : "no PSLVERR");
  }
  if (refuse || slverr) return;

  if (addr == reg::kCtrl) {
    uint32_t full = (reg_value(addr) & ~mask) | (data & mask);
    if (full & reg::kCtrlForce) {
      // With no collection since the last claim, no pass began before this one
      force_seen_ = true;
      if (!collecting_seen_ && pass_floor_ == UINT64_MAX) pass_floor_ = now_;
    }
    if (full & reg::kCtrlClearCounters) clear_cycle_ = now_;
    if ((merged & reg::kCtrlHold) && !(reg_value(addr) & reg::kCtrlHold)) hold_cycle_ = now_;
    regs_.value[addr] = merged;
    update_collecting();
    return;
  }

  // Stage or commit the 64-bit pairs
  if (is_pair(addr) && !(addr & 4)) {
    uint32_t base = regs_.staged.count(addr) ? regs_.staged[addr] : reg_value(addr);
    regs_.staged[addr] = ((base & ~mask) | (data & mask)) & field_mask(addr);
    return;
  }
  if (is_pair(addr)) {
    uint16_t lo = addr - 4;
    if (regs_.staged.count(lo)) {
      regs_.value[lo] = regs_.staged[lo];
      regs_.staged.erase(lo);
    }
    regs_.value[addr] = merged;
    int shard = ((addr - reg::kHeadSeqLo) / 8) % 4;
    uint64_t value = ((uint64_t)regs_.value[addr] << 32) | regs_.value[lo];
    if (trace) report_.note("model: %s[%d] = 0x%" PRIx64, addr < reg::kFloorLo ? "HEAD_SEQ" : "FLOOR", shard, value);
    if (addr < reg::kFloorLo) {
      head_before_[shard] = head_in_effect(shard, now_);
      head_seq_[shard] = value;
      head_cycle_[shard] = now_ + 1;
    } else {
      floor_[shard] = value;
      floors_written_ |= 1u << shard;
      if (floors_written_ == 0xF && floors_cycle_ <= reset_cycle_) floors_cycle_ = now_ + 1;
      if (value > running_max_[shard]) {
        running_max_before_[shard] = running_max_[shard];
        running_max_[shard] = value;
        running_max_cycle_[shard] = now_;
      }
      evaluate_all();
    }
    return;
  }
  regs_.value[addr] = merged;
  if (addr == reg::kGcLow || addr == reg::kGcHigh) update_collecting();
}

void GcModel::apb_read(uint16_t addr, uint32_t data, bool slverr) {
  if (!readable(addr)) {
    if (!slverr) report_.fail("read of 0x%03x completed without PSLVERR, the register is not readable", addr);
    if (data != 0) report_.fail("refused read of 0x%03x returned 0x%08x, expected 0", addr, data);
    return;
  }
  if (slverr) {
    report_.fail("read of 0x%03x refused with PSLVERR", addr);
    return;
  }

  // Counters
  if (addr >= reg::kCntReleases && addr <= reg::kCntGlitches) {
    int index = (addr - reg::kCntReleases) / 4;
    uint64_t low = 0, high = 0;
    if (!counter_range(index, &low, &high)) return;
    uint64_t seen = data;
    bool inside = false;
    for (uint64_t value = low; value <= high && !inside; value++) inside = (uint32_t)value == seen;
    if (!inside && high != low)
      report_.fail("%s reads %" PRIu64 ", expected %" PRIu64 " to %" PRIu64, counter_name(index), seen, low, high);
    if (!inside && high == low) report_.fail("%s reads %" PRIu64 ", expected %" PRIu64, counter_name(index), seen, low);
    return;
  }

  // A LO read of a pair captures HI
  if (is_pair(addr)) {
    uint16_t lo = addr & ~4;
    uint64_t value;
    std::vector<uint64_t> allowed;
    if (lo >= reg::kRelSeqMaxLo) {
      int shard = (lo - reg::kRelSeqMaxLo) / 8;
      allowed.push_back(running_max_[shard]);
      if (now_ <= running_max_cycle_[shard] + kSettleSlack) allowed.push_back(running_max_before_[shard]);
    } else {
      value = ((uint64_t)reg_value(lo + 4) << 32) | reg_value(lo);
      allowed.push_back(value);
    }
    if (!(addr & 4)) {
      bool match = false;
      for (uint64_t candidate : allowed)
        if ((uint32_t)candidate == data) {
          match = true;
          regs_.holding[lo] = (uint32_t)(candidate >> 32);
        }
      if (!match && lo >= reg::kRelSeqMaxLo) {
        // A release taken in this window may or may not be counted yet
        int shard = (lo - reg::kRelSeqMaxLo) / 8;
        if (now_ <= running_max_cycle_[shard] + kSettleSlack && data >= (uint32_t)running_max_before_[shard] &&
            data <= (uint32_t)running_max_[shard]) {
          match = true;
          regs_.holding[lo] = (uint32_t)(running_max_[shard] >> 32);
        }
      }
      if (!match)
        report_.fail("0x%03x reads 0x%08x, expected 0x%08x", addr, data, (uint32_t)allowed.front());
    } else {
      auto held = regs_.holding.find(lo);
      if (held == regs_.holding.end()) return;
      if (data != held->second)
        report_.fail("0x%03x reads 0x%08x, expected the captured 0x%08x", addr, data, held->second);
    }
    return;
  }

  switch (addr) {
    case reg::kId:
      if (data != reg::kIdValue) report_.fail("ID reads 0x%08x, expected 0x%08x", data, reg::kIdValue);
      return;
    case reg::kStatus:
      check_status(data);
      return;
    case reg::kIrqStatus:
      check_irq_status(data);
      return;
    case reg::kErrlogStatus:
      if ((data & 0x1F) > 16) report_.fail("ERRLOG_STATUS holds %u entries", data & 0x1F);
      return;
    case reg::kErrlogHead0:
    case reg::kErrlogHead1:
    case reg::kOutstanding:
      if (addr == reg::kOutstanding && ((data & 0x1F) > 16 || ((data >> 16) & 0x1FF) > 256))
        report_.fail("OUTSTANDING reads 0x%08x", data);
      return;
    case reg::kTblResult:
      check_table_result(data);
      return;
    case reg::kRecountResult:
      check_recount_result(data);
      return;
  }

  // Plain read-write registers
  uint32_t expected = reg_value(addr);
  if (data != expected) report_.fail("0x%03x reads 0x%08x, expected 0x%08x", addr, data, expected);
}

void GcModel::check_status(uint32_t data) {
  if (trace)
    report_.note("model: STATUS 0x%08x, floors written 0x%x from cycle %" PRIu64 ", FREE %u", data, floors_written_,
                 floors_cycle_, free_count_);
  bool init = data & reg::kStatusInitDone;
  if (now_ <= reset_cycle_ + 1 && init) report_.fail("STATUS.INIT_DONE is set in the first cycle after reset");
  if (now_ > reset_cycle_ + 2100 && !init) report_.fail("STATUS.INIT_DONE is still clear 2,100 cycles after reset");

  bool frozen = data & reg::kStatusFrozen;
  if (frozen_ && now_ >= take_cycle_ + 8 && !frozen) report_.fail("STATUS.FROZEN is clear after a taken power failure");
  if (!frozen_ && frozen && !low_) report_.fail("STATUS.FROZEN is set with no power failure taken");

  bool floors = data & reg::kStatusFloorsOk;
  // STATUS.FLOORS_OK shows the last floor within 4 cycles of its write
  if (floors_ok() && now_ >= floors_cycle_ + 4 && !floors) report_.fail("STATUS.FLOORS_OK is clear after four floor writes");
  if (!floors_ok() && floors) report_.fail("STATUS.FLOORS_OK is set before all four floors were written since reset");

  // The head of the free FIFO turns OPEN just before it is offered
  uint32_t free_count = (data >> 16) & 0x1FFF;
  bool offer_close = free_count + 1 == free_count_ && !free_fifo_.empty();
  if (now_ > last_free_change_ + kRaceWindow && free_count != free_count_ && !offer_close)
    report_.fail("STATUS.FREE_COUNT reads %u, expected %u", free_count, free_count_);

  bool idle = data & reg::kStatusIdle;
  bool busy = false;
  for (const auto& victim : victims_)
    if (!victim.left && (!victim.scan.ended || victim.entries > 0)) busy = true;
  if (idle && busy && now_ > last_victim_change_ + kSettleSlack) report_.fail("STATUS.IDLE is set while a victim is scanned or moved");
}

void GcModel::check_irq_status(uint32_t data) {
  if (data & ~0x7Fu) report_.fail("IRQ_STATUS reads 0x%08x, bits above 6 are set", data);
  for (int bit = 0; bit < kIrqBits; bit++) {
    bool set = data & (1u << bit);
    uint64_t clear = irq_clear_[bit];
    if (set && !(irq_has_possible_[bit] && irq_possible_[bit] + 2 >= clear))
      report_.fail("IRQ_STATUS bit %d is set with no cause since it was cleared", bit);
    if (!set && irq_has_certain_[bit] && irq_certain_[bit] > clear + 2 && irq_certain_[bit] + kSettleSlack <= now_)
      report_.fail("IRQ_STATUS bit %d is clear, its cause came at cycle %" PRIu64, bit, irq_certain_[bit]);
  }
}

void GcModel::irq_event(int bit, bool certain) {
  irq_has_possible_[bit] = true;
  irq_possible_[bit] = now_;
  if (certain) {
    irq_has_certain_[bit] = true;
    irq_certain_[bit] = now_;
  }
}

// Counters must hold every event older than the slack, and may hold newer ones

bool GcModel::counter_range(int index, uint64_t* low, uint64_t* high) const {
  if (index < 0 || index >= kCounterCount) return false;
  uint64_t certain = 0, possible = 0;
  for (uint64_t cycle : counter_events_[index]) {
    if (cycle + 2 < clear_cycle_) continue;
    possible++;
    if (cycle > clear_cycle_ + 2 && cycle + kSettleSlack <= now_) certain++;
  }
  *low = certain;
  *high = possible;
  switch (index) {
    case counter_index(reg::kCntPasses):
      *low = 0;
      *high = UINT32_MAX;
      break;
    case counter_index(reg::kCntVictims):
      *low = 0;
      *high = possible + 1;
      break;
    case counter_index(reg::kCntStuck):
      *low = 0;
      *high = possible + active_victims() + waiting_victims();
      break;
    case counter_index(reg::kCntLanded):
    case counter_index(reg::kCntDropped):
    case counter_index(reg::kCntRemapErrors): {
      // An answer with an unknown tag may or may not be counted
      int result = index - counter_index(reg::kCntLanded);
      *high = possible + unknown_answers_[result];
      break;
    }
    case counter_index(reg::kCntFreed):
    case counter_index(reg::kCntCopies):
    case counter_index(reg::kCntErases):
    case counter_index(reg::kCntRescans):
      *high = possible + 1;
      break;
  }
  return true;
}

void GcModel::count_event(uint16_t addr) { counter_events_[counter_index(addr)].push_back(now_); }

// Table access through TBL_CMD

void GcModel::table_command(uint32_t data, bool slverr) {
  if (slverr) {
    if (!table_busy_ || now_ > table_cycle_ + 64)
      report_.fail("TBL_CMD write refused while no table operation was busy");
    return;
  }
  uint32_t sb = data & 0xFFF;
  uint32_t state = (data >> 12) & 7;
  uint32_t op = (data >> 16) & 3;
  int64_t arg = sign_extend22(reg_value(reg::kTblArg));
  if (trace) report_.note("model: table op %u superblock %u state %u arg %" PRId64, op, sb, state, arg);
  Entry& entry = table_[sb];
  bool hold = reg_value(reg::kCtrl) & reg::kCtrlHold;

  table_busy_ = true;
  table_cycle_ = now_;
  table_sb_ = sb;
  table_refused_ = false;
  irq_event(kBitTableDone, false);

  if (op == kWrite && !hold) {
    table_refused_ = true;
    expect_error(kWriteRefused, sb, sb, true);
  } else if ((op == kSet || op == kWrite) && state == kFree && in_state(entry.state, {kFree, kOpen})) {
    table_refused_ = true;
    expect_error(kFreeRefused, sb, sb, !racy(sb));
  } else if (op == kSet || op == kWrite) {
    // A victim that firmware moves to another state is dropped without a log entry
    Victim* victim = victim_of(sb);
    if (victim && state != entry.state) {
      retire_stuck(sb);
      victim->dropped = true;
      victim->left = true;
      last_victim_change_ = now_;
    }
    firmware_update_ = true;
    update(sb, state, op == kSet ? arg : arg - entry.count, true, op == kSet ? "SET" : "WRITE");
  } else if (op == kAdd) {
    update(sb, entry.state, arg, true, "ADD");
  }
  firmware_update_ = false;
  evaluate_all();
}

void GcModel::check_table_result(uint32_t data) {
  bool busy = data & reg::kTblBusy;
  if (!table_busy_) return;
  if (busy) {
    if (now_ > table_cycle_ + 64 + 2) report_.fail("TBL_RESULT.BUSY still set %" PRIu64 " cycles after TBL_CMD", now_ - table_cycle_);
    if (data != reg::kTblBusy) report_.fail("TBL_RESULT reads 0x%08x while BUSY, expected 0x80000000", data);
    return;
  }
  table_busy_ = false;
  irq_event(kBitTableDone, true);
  uint32_t state = (data >> 22) & 7;
  int64_t count = sign_extend22(data);
  bool refused = data & reg::kTblRefused;
  if (refused != table_refused_)
    report_.fail("TBL_RESULT.REFUSED is %d for superblock %u, expected %d", refused, table_sb_, table_refused_);
  check_window(table_sb_, state, count, table_cycle_, "TBL_RESULT");
}

// A state and count seen by software must be one the entry held around the access

void GcModel::check_window(uint32_t sb, uint32_t state, int64_t count, uint64_t from, const char* what) {
  const auto& history = history_[sb];
  uint64_t start = from > kRaceWindow ? from - kRaceWindow : 0;
  bool states_ok = false;
  int64_t low = INT64_MAX, high = INT64_MIN;
  for (size_t i = 0; i < history.size(); i++) {
    uint64_t until = i + 1 < history.size() ? history[i + 1].cycle : UINT64_MAX;
    if (until < start || history[i].cycle > now_) continue;
    if (history[i].state == state) states_ok = true;
    low = std::min(low, history[i].count);
    high = std::max(high, history[i].count);
  }
  // The collector's own claims are seen at the ports only later
  if (!states_ok && state == kVictim && table_[sb].state == kSealed) states_ok = true;
  if (!states_ok && state == kErasing && table_[sb].state == kVictim) states_ok = true;
  if (!states_ok && state == kStuck && table_[sb].state == kVictim) states_ok = victim_stuck_allowed(sb);
  if (!states_ok)
    report_.fail("%s: superblock %u is %s, expected %s", what, sb, state_name(state), state_name(table_[sb].state));
  if (count < low || count > high)
    report_.fail("%s: superblock %u count %" PRId64 ", expected %" PRId64 "%s", what, sb, count, table_[sb].count,
                 low != high ? " (or a value it held around the access)" : "");
}

void GcModel::check_recount_result(uint32_t data) {
  bool busy = data & reg::kRecountBusy;
  if (!recount_pending_ && !recount_running_ && !recount_done_) return;
  if (busy) {
    if (recount_done_ && now_ > recount_end_cycle_ + kSettleSlack)
      report_.fail("RECOUNT_RESULT.BUSY still set %" PRIu64 " cycles after the recount's last read", now_ - recount_end_cycle_);
    return;
  }
  if (!recount_done_) {
    report_.fail("RECOUNT_RESULT.BUSY is clear before the recount of superblock %u has read its summary", recount_sb_);
    return;
  }
  irq_event(kBitRecountDone, true);
  bool failed = data & reg::kRecountFailed;
  uint32_t value = data & 0x1FFFFF;
  if (failed != recount_failed_) report_.fail("RECOUNT_RESULT.FAILED is %d, expected %d", failed, recount_failed_);
  if (!failed && value != recount_value_)
    report_.fail("RECOUNT_RESULT reads %u valid MUs for superblock %u, expected %u", value, recount_sb_, recount_value_);
}

// Table updates

void GcModel::update(uint32_t sb, uint32_t new_state, int64_t delta, bool other_source, const char* why) {
  Entry& entry = table_[sb];
  uint32_t old_state = entry.state;
  entry.count += delta;
  entry.state = new_state;
  if (old_state != new_state) {
    if (old_state == kFree) free_count_--;
    if (new_state == kFree) free_count_++;
    if (old_state == kFree || new_state == kFree) last_free_change_ = now_;
    if (new_state == kFree) push_free(sb);
  }
  history_[sb].push_back(History{now_, entry.state, entry.count, other_source});
  if (other_source) mark_other(sb);
  if (delta > 0 && in_state(old_state, {kSealed, kVictim}) && in_state(new_state, {kSealed, kVictim})) rose_[sb] = now_;
  (void)why;
  check_count_limit(sb);
  if (old_state != new_state) update_collecting();
}

void GcModel::set_state(uint32_t sb, uint32_t state, const char* why) { update(sb, state, 0, true, why); }

void GcModel::mark_other(uint32_t sb) {
  last_other_[sb] = now_;
  other_seen_[sb] = true;

  // Errors of this superblock logged just before may have seen the other order
  for (size_t i = log_open_; i < errors_.size(); i++) {
    ErrorExpect& error = errors_[i];
    if (error.sb == sb && error.cycle + kRaceWindow >= now_ &&
        in_state(error.code, {kCountLimit, kReleaseState, kSealState, kFreeRefused}))
      error.required = false;
  }
}

bool GcModel::racy(uint32_t sb) const { return other_seen_[sb] && last_other_[sb] + kRaceWindow >= now_; }

void GcModel::check_count_limit(uint32_t sb) {
  const Entry& entry = table_[sb];
  bool outside = (entry.state == kOpen && entry.count > 0) ||
                 (in_state(entry.state, {kSealed, kVictim, kErasing}) && entry.count < 0);
  if (outside) expect_error(kCountLimit, sb, sb, !racy(sb));
}

void GcModel::push_free(uint32_t sb) {
  if (free_fifo_.size() >= kSuperblocks) {
    expect_error(kFreeFifoFull, sb, sb, true);
    return;
  }
  free_fifo_.push_back(sb);
  pushed_cycle_[sb] = now_;
  pushed_by_firmware_[sb] = firmware_update_;
}

uint32_t GcModel::free_count() const { return free_count_; }

void GcModel::update_collecting() {
  bool enable = reg_value(reg::kCtrl) & reg::kCtrlEnable;
  if (!enable) {
    collecting_ = false;
  } else if (free_count_ < reg_value(reg::kGcLow)) {
    collecting_ = true;
  } else if (free_count_ >= reg_value(reg::kGcHigh)) {
    collecting_ = false;
  }
  if (collecting_) collecting_seen_ = true;
}

// Errors

void GcModel::expect_error(uint32_t code, uint32_t detail, uint32_t sb, bool required) {
  expect_error_any(code, {detail}, sb, required);
}

void GcModel::expect_error_any(uint32_t code, const std::vector<uint32_t>& details, uint32_t sb, bool required) {
  ErrorExpect error;
  error.code = code;
  error.details = details;
  error.sb = sb;
  error.cycle = now_;
  error.required = required;
  errors_.push_back(error);
  irq_event(kBitErrlog, required);
  size_t open = 0;
  for (size_t i = log_open_; i < errors_.size(); i++)
    if (!errors_[i].matched) open++;
  if (open > 16) irq_event(kBitOverflow, false);
}

void GcModel::errlog_entry(uint32_t code, uint32_t detail) {
  ErrorExpect* best = nullptr;
  for (size_t i = log_open_; i < errors_.size(); i++) {
    ErrorExpect& error = errors_[i];
    if (error.matched || error.code != code) continue;
    if (std::find(error.details.begin(), error.details.end(), detail) == error.details.end()) continue;
    if (!best || (error.required && !best->required)) best = &error;
    if (best->required) break;
  }
  if (best) {
    best->matched = true;
  } else {
    // Another order of racing updates of one superblock
    uint32_t sb = code == kReleaseState ? sb_of(detail) : detail;
    bool order_free = in_state(code, {kCountLimit, kReleaseState, kSealState, kFreeRefused}) &&
                      sb < kSuperblocks && other_seen_[sb] && last_other_[sb] + 16 * kRaceWindow >= now_;
    if (!order_free) {
      report_.fail("error log holds %s (%u) detail 0x%08x, which no event explains", error_name(code), code, detail);
      return;
    }
  }

  // A logged STUCK ends the victim
  if (code == kStuckError && detail < kSuperblocks) {
    Victim* victim = victim_of(detail);
    if (victim) {
      victim->stuck = true;
      victim->left = true;
      last_victim_change_ = now_;
      count_event(reg::kCntStuck);
      irq_event(kBitStuck, true);
      set_state(detail, kStuck, "STUCK");
      drop_finished();
    }
  }
}

void GcModel::retire_stuck(uint32_t sb) {
  for (size_t i = log_open_; i < errors_.size(); i++)
    if (errors_[i].code == kStuckError && errors_[i].sb == sb && !errors_[i].required) errors_[i].matched = true;
}

void GcModel::errlog_drained(bool overflow) {
  for (size_t i = log_open_; i < errors_.size(); i++) {
    ErrorExpect& error = errors_[i];
    if (error.matched || error.cycle + kErrlogDelay + kSettleSlack > now_) continue;
    // A STUCK that is allowed can still come at the end of a settle time
    if (error.code == kStuckError && !error.required) continue;
    if (error.required && !overflow)
      report_.fail("%s (%u) detail 0x%08x from cycle %" PRIu64 " is missing from the error log",
                   error_name(error.code), error.code, error.details.front(), error.cycle);
    error.matched = true;
  }
  while (log_open_ < errors_.size() && errors_[log_open_].matched) log_open_++;
}

// Power fail synchronizer and debounce, and the freeze

void GcModel::outputs(const OutputLevels& levels, const OutputTransfers& taken) {
  if (outputs_seen_ && !in_reset_) {
    const OutputLevels& last = last_outputs_;
    bool after_freeze = frozen_ && now_ + 1 >= take_cycle_ + 4 + 1;
    auto start = [&](bool valid, bool last_valid, bool last_taken, const char* name) {
      if (after_freeze && valid && (!last_valid || last_taken))
        report_.fail("%s starts %" PRIu64 " cycles after the power failure was taken", name, now_ + 1 - take_cycle_);
    };
    start(levels.arvalid, last.arvalid, taken.ar, "an AXI read");
    start(levels.fcmd_valid, last.fcmd_valid, taken.fcmd, "a flash command");
    for (int s = 0; s < kShards; s++)
      start(levels.remap_req_valid >> s & 1, last.remap_req_valid >> s & 1, taken.remap_req >> s & 1,
            "a remap request");
    start(levels.fence_req, last.fence_req, false, "a fence request");
    start(levels.free_valid, last.free_valid, taken.free, "a free offer");

    // Fence handshake
    if (taken.fence_ack && levels.fence_req) report_.fail("fence_req stays high in the cycle after the acknowledge");
    if (last.fence_req && !taken.fence_ack && !levels.fence_req) report_.fail("fence_req falls without an acknowledge");

    // A raised valid is held until its transfer
    if (last.fcmd_valid && !taken.fcmd && !levels.fcmd_valid) report_.fail("fcmd_valid falls before its transfer");
    if (last.arvalid && !taken.ar && !levels.arvalid) report_.fail("axi_arvalid falls before its transfer");
    if (last.free_valid && !taken.free && !levels.free_valid) report_.fail("free_valid falls before its transfer");
    if (last.remap_req_valid & ~taken.remap_req & ~levels.remap_req_valid)
      report_.fail("remap_req_valid falls before its transfer");
    // Count the cycles in which the flash command stream does not accept
    if (last.fcmd_valid && !taken.fcmd) command_stalls_++;
    if (levels.fcmd_valid && (!last.fcmd_valid || taken.fcmd)) {
      command_rise_cycle_ = now_ + 1;
      command_rise_stalls_ = command_stalls_;
    }
    if (levels.arvalid && (!last.arvalid || taken.ar)) read_rise_cycle_ = now_ + 1;
  }
  last_outputs_ = levels;
  outputs_seen_ = true;
}

// Adapters from the environment's port events

void GcModel::apb_access(const ApbAccess& access) {
  at(access.cycle);
  if (in_reset_) report_.fail("APB access completes in reset");
  if (access.write) {
    apb_write(access.addr, access.wdata, access.strobe, access.slverr);
    if (access.addr == reg::kErrlogPop && !access.slverr && (access.wdata & 1) && (access.strobe & 1)) {
      if (errlog_head_read_) errlog_entry(errlog_code_, errlog_detail_);
      errlog_head_read_ = false;
    }
    return;
  }
  apb_read(access.addr, access.rdata, access.slverr);
  if (access.slverr) return;

  // Follow software through the error log
  if (access.addr == reg::kErrlogHead0) {
    errlog_code_ = access.rdata & 0x1F;
    errlog_head_read_ = errlog_code_ != 0;
  } else if (access.addr == reg::kErrlogHead1) {
    errlog_detail_ = access.rdata;
  } else if (access.addr == reg::kErrlogStatus) {
    // Software may clear OVERFLOW before the log reads empty
    overflow_seen_ = overflow_seen_ || (access.rdata & (1u << 8));
    if ((access.rdata & 0x1F) == 0) {
      errlog_drained(overflow_seen_);
      overflow_seen_ = false;
    }
  }
}

void GcModel::release_taken(int shard, const Release& event) {
  at(event.cycle);
  if (in_reset_) report_.fail("release taken on lane %d in reset", shard);
  release(shard, event.ppa, event.reason, event.seq);
}

void GcModel::seal_taken(const Seal& event) {
  at(event.cycle);
  if (in_reset_) report_.fail("seal taken in reset");
  seal(event.sb, event.count);
}

void GcModel::free_offered(uint16_t sb, uint64_t cycle) {
  at(cycle);
  if (offer_pending_ && offer_sb_ == sb) return;
  offer_pending_ = true;
  offer_sb_ = sb;
  free_offer(sb);
}

void GcModel::free_taken(uint16_t sb, uint64_t cycle) {
  at(cycle);
  if (!offer_pending_ || offer_sb_ != sb) free_offer(sb);
  offer_pending_ = false;
  count_event(reg::kCntFreed);
  taken_.free = true;
}

void GcModel::grant_taken(uint32_t ppa, uint64_t cycle) {
  at(cycle);
  if (in_reset_) report_.fail("grant taken in reset");
  grant(ppa);
}

void GcModel::bad_taken(uint32_t ppa, uint64_t cycle) {
  at(cycle);
  bad(ppa);
}

void GcModel::flash_command(const FlashCommand& command) {
  at(command.cycle);
  taken_.fcmd = true;
  flash_cmd(command.op, command.tag, command.src, command.dst);
}

void GcModel::flash_completion(const FlashCompletion& completion) {
  at(completion.cycle);
  flash_cpl(completion.tag, completion.status);
}

void GcModel::remap_request(int shard, const RemapRequest& request) {
  at(request.cycle);
  taken_.remap_req |= 1u << shard;
  remap_req(shard, request.tag, request.lpn, request.src, request.dst);
}

void GcModel::remap_answer(int shard, const RemapAnswer& answer) {
  at(answer.cycle);
  remap_rsp(shard, answer.tag, answer.result);
}

void GcModel::fence_request(uint64_t cycle) {
  at(cycle);
  fence_rise();
}

void GcModel::fence_ack(uint64_t cycle) {
  at(cycle);
  taken_.fence_ack = true;
  fence_taken();
}

void GcModel::axi_read(const AxiRead& read) {
  at(read.cycle);
  taken_.ar = true;
  axi_ar(read.id, read.addr, read.len, 4, 1, 0, 3, 0);
}

void GcModel::axi_beat(const AxiBeat& beat) {
  at(beat.cycle);
  axi_r(beat.id, beat.words, beat.resp, beat.last);
}

void GcModel::reset_changed(bool asserted, uint64_t cycle) {
  at(cycle);
  in_reset_ = asserted;
  reset();
  outputs_seen_ = false;
  offer_pending_ = false;
  errlog_head_read_ = false;
  overflow_seen_ = false;
}

void GcModel::power_fail_changed(bool low, uint64_t cycle) {
  at(cycle);
  if (low) {
    low_ = true;
    low_start_ = cycle;
    return;
  }
  if (low_ && !frozen_ && cycle - low_start_ < reg_value(reg::kDebounce)) count_event(reg::kCntGlitches);
  low_ = false;
}

void GcModel::cycle_end(uint64_t cycle) {
  at(cycle);

  // Take a low run on its DEBOUNCE-th cycle, two flops after the pin
  if (low_ && !frozen_ && cycle + 1 - low_start_ >= reg_value(reg::kDebounce)) {
    frozen_ = true;
    take_cycle_ = low_start_ + reg_value(reg::kDebounce) - 1 + 2;
    irq_event(kBitPowerFail, true);
  }
  if (sample_levels) outputs(sample_levels(), taken_);
  taken_ = OutputTransfers();
}

// Release inputs

void GcModel::release(int lane, uint32_t ppa, uint32_t reason, uint64_t seq) {
  if ((reg_value(reg::kCtrl) & reg::kCtrlHold) && now_ > hold_cycle_ + 2)
    report_.fail("release taken on lane %d while CTRL.HOLD is set", lane);
  count_event(reg::kCntReleases);
  if (seq > running_max_[lane]) {
    running_max_before_[lane] = running_max_[lane];
    running_max_[lane] = seq;
    running_max_cycle_[lane] = now_;
  }
  uint32_t sb = sb_of(ppa);
  if (sb >= kSuperblocks) return;
  if (in_state(table_[sb].state, {kFree, kAbsent, kBad})) expect_error(kReleaseState, ppa, sb, !racy(sb));
  if (racy(sb)) irq_event(kBitErrlog, false);
  if (reason == kRetired) bad_lane_[lane].push_back(ppa);

  // Answers and their GC_SOURCE releases come in either order
  if (reason == kGcSource) {
    Victim* victim = victim_of(sb);
    if (victim && !victim->left) victim->balance--;
  }
  if (reason == kGcDropped) {
    auto it = ledger_.find(ppa);
    if (it != ledger_.end()) {
      if (it->second == Dest::kDropPending || it->second == Dest::kRequested) {
        it->second = Dest::kDropped;
      } else if (in_state((uint32_t)it->second, {(uint32_t)Dest::kHeld, (uint32_t)Dest::kCopying,
                                                  (uint32_t)Dest::kProgrammed})) {
        report_.fail("GC_DROPPED release of 0x%08x, which the collector never sent to a shard", ppa);
      }
    }
  }
  update(sb, table_[sb].state, -1, false, "release");
  evaluate_all();
}

// Seal input

void GcModel::seal(uint32_t sb, uint32_t count) {
  if ((reg_value(reg::kCtrl) & reg::kCtrlHold) && now_ > hold_cycle_ + 2) report_.fail("seal taken while CTRL.HOLD is set");
  count_event(reg::kCntSeals);
  if (racy(sb)) irq_event(kBitErrlog, false);
  uint32_t state = table_[sb].state;
  if (state != kOpen) {
    expect_error(kSealState, sb, sb, !racy(sb));
    update(sb, state, count, true, "seal");
  } else {
    update(sb, kSealed, count, true, "seal");
  }
  evaluate_all();
}

// Free output

void GcModel::free_offer(uint32_t sb) {
  auto it = std::find(free_fifo_.begin(), free_fifo_.end(), sb);
  if (it == free_fifo_.end()) {
    report_.fail("free output offers superblock %u, which is not in the free FIFO", sb);
    return;
  }

  // Entries ahead of it must have been dropped or pushed in the same window
  std::deque<uint32_t> kept;
  for (auto ahead = free_fifo_.begin(); ahead != it; ++ahead) {
    uint32_t other = *ahead;
    if (table_[other].state != kFree && !racy(other)) continue;
    bool same_source = pushed_by_firmware_[other] == pushed_by_firmware_[sb];
    if ((!same_source && pushed_cycle_[other] + kRaceWindow >= pushed_cycle_[sb]) || racy(other)) {
      kept.push_back(other);
      continue;
    }
    report_.fail("free output offers superblock %u ahead of superblock %u, which is FREE and was queued earlier", sb, other);
    kept.push_back(other);
  }
  free_fifo_.erase(free_fifo_.begin(), it + 1);
  for (auto back = kept.rbegin(); back != kept.rend(); ++back) free_fifo_.push_front(*back);

  if (table_[sb].state != kFree && !racy(sb))
    report_.fail("free output offers superblock %u, which is %s", sb, state_name(table_[sb].state));
  set_state(sb, kOpen, "offer");
}

// GC PPA grant and bad-page output

void GcModel::grant(uint32_t ppa) {
  if (trace) report_.note("model: grant 0x%08x", ppa);
  auto it = ledger_.find(ppa);
  if (it != ledger_.end() && !terminal(it->second))
    report_.fail("grant of 0x%08x, which the collector still holds", ppa);
  ledger_[ppa] = Dest::kHeld;
  held_.insert(ppa);
}

void GcModel::bad(uint32_t ppa) {
  if (!bad_copy_.empty() && bad_copy_.front() == ppa) {
    bad_copy_.pop_front();
    return;
  }
  for (auto& lane : bad_lane_)
    if (!lane.empty() && lane.front() == ppa) {
      lane.pop_front();
      return;
    }
  report_.fail("bad-page output gives 0x%08x, which is at the head of no retired stream", ppa);
}

// Flash commands

void GcModel::flash_cmd(uint32_t op, uint32_t tag, uint32_t src, uint32_t dst) {
  if (op == kCopy) {
    copy_command(tag, src, dst);
    return;
  }
  if (op != kLoadP2l && op != kErase) {
    report_.fail("flash command with op %u", op);
    return;
  }
  uint32_t sb = src >> 20;
  if ((src & 0xFFFFF) || dst != 0)
    report_.fail("%s command with src 0x%08x dst 0x%08x", op == kErase ? "ERASE" : "LOAD_P2L", src, dst);
  if (op == kLoadP2l) {
    if (tag != kTagLoadP2l) report_.fail("LOAD_P2L with tag 0x%03x", tag);
    if (load_out_) report_.fail("second LOAD_P2L while the one for superblock %u is outstanding", load_sb_);
    load_out_ = true;
    load_sb_ = sb;
    start_load(sb);
  } else {
    if (tag != kTagErase) report_.fail("ERASE with tag 0x%03x", tag);
    if (erase_out_) report_.fail("second ERASE while the one for superblock %u is outstanding", erase_sb_);
    erase_out_ = true;
    erase_sb_ = sb;
    erase_command(sb);
  }
}

void GcModel::copy_command(uint32_t tag, uint32_t src, uint32_t dst) {
  if (trace)
    report_.note("model: COPY tag %u src 0x%08x dst 0x%08x, raised at cycle %" PRIu64, tag, src, dst, command_rise_cycle_);
  if (tag >= kEntries) {
    report_.fail("COPY with tag 0x%03x", tag);
    return;
  }
  InFlight& entry = entries_[tag];
  if (!held_.count(dst)) {
    report_.fail("COPY to 0x%08x, which was not granted or is already used", dst);
  } else {
    held_.erase(dst);
    ledger_[dst] = Dest::kCopying;
  }
  count_event(reg::kCntCopies);

  // Reissue after a program failure
  if (entry.used) {
    if (entry.stage != InFlight::kReissue || entry.src != src)
      report_.fail("COPY reuses tag %u, whose copy of 0x%08x is still in flight", tag, entry.src);
    entry.dst = dst;
    entry.stage = InFlight::kCopying;
    return;
  }

  // A new copy needs a valid MU of a victim and a free entry
  if (inflight() >= reg_value(reg::kMaxInflight))
    report_.fail("COPY takes entry %u while %zu entries are in use and MAX_INFLIGHT is %u", tag, inflight(),
                 reg_value(reg::kMaxInflight));
  Victim* victim = victim_of(sb_of(src));
  if (!victim || !victim->scan.found.count(src)) {
    report_.fail("COPY of 0x%08x, which no scan found valid%s", src, victim ? "" : " (no victim holds it)");
    entry = InFlight();
    entry.used = true;
    entry.src = src;
    entry.dst = dst;
    entry.victim = sb_of(src);
    entry.shard = kShards;
    return;
  }
  auto found = victim->scan.found.find(src);
  entry = InFlight();
  entry.used = true;
  entry.src = src;
  entry.dst = dst;
  entry.shard = found->second.first;
  entry.lpn = found->second.second;
  entry.victim = victim->sb;
  victim->scan.found.erase(found);
  victim->entries++;
}

void GcModel::free_entry(int tag) {
  InFlight& entry = entries_[tag];
  Victim* victim = victim_of(entry.victim);
  if (victim && victim->entries > 0) victim->entries--;
  entry = InFlight();
  evaluate_all();
}

size_t GcModel::inflight() const {
  size_t count = 0;
  for (const auto& entry : entries_)
    if (entry.used) count++;
  return count;
}

bool GcModel::terminal(Dest how) const {
  return how == Dest::kMapped || how == Dest::kDropped || how == Dest::kRetired || how == Dest::kInternal ||
         how == Dest::kLeaked;
}

void GcModel::leave_dest(uint32_t ppa, Dest how, const char* why) {
  auto it = ledger_.find(ppa);
  if (it == ledger_.end()) {
    report_.fail("destination 0x%08x leaves (%s) but was never granted", ppa, why);
    return;
  }
  if (terminal(it->second)) {
    report_.fail("destination 0x%08x leaves twice (%s)", ppa, why);
    return;
  }
  it->second = how;
}

// Flash completions

void GcModel::flash_cpl(uint32_t tag, uint32_t status) {
  if (trace) report_.note("model: flash completion tag 0x%03x status %u", tag, status);
  if (tag == kTagLoadP2l && load_out_) {
    load_out_ = false;
    load_done(status);
    return;
  }
  if (tag == kTagErase && erase_out_) {
    erase_out_ = false;
    erase_done(status);
    return;
  }
  if (tag < kEntries && entries_[tag].used && entries_[tag].stage == InFlight::kCopying) {
    copy_done(tag, status);
    return;
  }
  expect_error(kUnknownFtag, tag, kNone, true);
}

void GcModel::copy_done(uint32_t tag, uint32_t status) {
  InFlight& entry = entries_[tag];
  if (frozen_) {
    entry.stage = InFlight::kPassed;
    return;
  }
  if (status == kPass) {
    entry.stage = InFlight::kPassed;
    ledger_[entry.dst] = Dest::kProgrammed;
    return;
  }
  uint32_t dst_sb = sb_of(entry.dst);
  if (status == kReadFail) {
    count_event(reg::kCntReadFails);
    expect_error(kCopyReadFail, entry.src, kNone, true);
    update(dst_sb, table_[dst_sb].state, -1, false, "read fail");
    leave_dest(entry.dst, Dest::kInternal, "copy read failure");
    free_entry(tag);
    return;
  }

  // Retire the destination of a failed program, then reissue or give up
  count_event(reg::kCntProgramFails);
  update(dst_sb, table_[dst_sb].state, -1, false, "program fail");
  leave_dest(entry.dst, Dest::kRetired, "copy program failure");
  bad_copy_.push_back(entry.dst);
  entry.fails++;
  entry.dst = kNone;
  if (entry.fails <= reg_value(reg::kCopyRetry)) {
    entry.stage = InFlight::kReissue;
  } else {
    expect_error(kCopyRetry, entry.src, kNone, true);
    free_entry(tag);
  }
}

// Remap ports

void GcModel::remap_req(int lane, uint32_t tag, uint32_t lpn, uint32_t src, uint32_t dst) {
  if (trace) report_.note("model: remap request shard %d tag %u src 0x%08x dst 0x%08x", lane, tag, src, dst);
  if (tag >= kEntries || !entries_[tag].used || entries_[tag].stage != InFlight::kPassed) {
    report_.fail("remap request on shard %d with tag %u, which has no passed copy", lane, tag);
    return;
  }
  InFlight& entry = entries_[tag];
  if ((uint32_t)lane != entry.shard || lpn != entry.lpn || src != entry.src || dst != entry.dst)
    report_.fail("remap request shard %d tag %u lpn 0x%08x src 0x%08x dst 0x%08x, expected shard %u lpn 0x%08x "
                 "src 0x%08x dst 0x%08x",
                 lane, tag, lpn, src, dst, entry.shard, entry.lpn, entry.src, entry.dst);
  entry.stage = InFlight::kRequested;
  if (ledger_[entry.dst] != Dest::kDropped) ledger_[entry.dst] = Dest::kRequested;
}

void GcModel::remap_rsp(int lane, uint32_t tag, uint32_t result) {
  if (trace) report_.note("model: remap answer shard %d tag %u result %u", lane, tag, result);
  bool known = tag < kEntries && entries_[tag].used && entries_[tag].stage == InFlight::kRequested &&
               entries_[tag].shard == (uint32_t)lane;
  if (!known) {
    expect_error(kUnknownRtag, ((uint32_t)lane << 8) | tag, kNone, true);
    if (result <= kError) unknown_answers_[result]++;
    return;
  }
  InFlight& entry = entries_[tag];
  if (frozen_) return;
  if (result == kLanded) {
    count_event(reg::kCntLanded);
    Victim* victim = victim_of(entry.victim);
    if (victim) victim->balance++;
    leave_dest(entry.dst, Dest::kMapped, "LANDED");
  } else if (result == kDropped) {
    count_event(reg::kCntDropped);
    if (ledger_[entry.dst] != Dest::kDropped) ledger_[entry.dst] = Dest::kDropPending;
  } else {
    count_event(reg::kCntRemapErrors);
    expect_error(kRemapError, entry.src, kNone, true);
    uint32_t dst_sb = sb_of(entry.dst);
    update(dst_sb, table_[dst_sb].state, -1, false, "remap error");
    leave_dest(entry.dst, Dest::kInternal, "remap ERROR");
  }
  free_entry(tag);
}

// Victims

Victim* GcModel::victim_of(uint32_t sb) {
  for (auto& victim : victims_)
    if (victim.sb == sb && !victim.gone()) return &victim;
  return nullptr;
}

size_t GcModel::active_victims() const {
  size_t count = 0;
  for (const auto& victim : victims_)
    if (!victim.left) count++;
  return count;
}

size_t GcModel::waiting_victims() const {
  size_t count = 0;
  for (const auto& victim : victims_)
    if (victim.left && !victim.gone()) count++;
  return count;
}

bool GcModel::victim_stuck_allowed(uint32_t sb) const {
  for (const auto& victim : victims_)
    if (victim.sb == sb) return victim.stuck_allowed;
  return false;
}

void GcModel::drop_finished() {
  while (!victims_.empty() && victims_.front().gone()) victims_.pop_front();
}

void GcModel::start_load(uint32_t sb) {
  if (trace) report_.note("model: LOAD_P2L of superblock %u", sb);
  Victim* victim = victim_of(sb);
  if (victim && !victim->left) {
    // Rescan of an unsettled victim
    bool failed = victim->scan.failed;
    if (!victim->finishable) report_.fail("LOAD_P2L rescans superblock %u before its scan finished", sb);
    if (victim->finishable && !failed && table_[sb].count <= 0 && !racy(sb))
      report_.fail("superblock %u is scanned again with count %" PRId64, sb, table_[sb].count);
    if (victim->finishable && !failed && now_ < victim->finishable_cycle + reg_value(reg::kSettle))
      report_.fail("superblock %u is scanned again %" PRIu64 " cycles after its finish, SETTLE is %u", sb,
                   now_ - victim->finishable_cycle, reg_value(reg::kSettle));
    if (victim->scans > (int)reg_value(reg::kRescanLimit))
      report_.fail("superblock %u is scanned again after %d rescans, RESCAN_LIMIT is %u", sb, victim->scans - 1,
                   reg_value(reg::kRescanLimit));
    count_event(reg::kCntRescans);
    victim->scans++;
    victim->scan = new_scan(sb, false);
    victim->finishable = false;
    victim->ready = false;
    victim->stuck_allowed = false;
    return;
  }
  size_t moving = 0;
  for (const auto& other : victims_)
    if (!other.left && !other.ready) moving++;
  bool claim_possible = table_[sb].state == kSealed && (force_seen_ || collecting_seen_);
  if (recount_pending_ && sb == recount_sb_ && moving == 0 && !claim_possible) {
    for (auto& other : victims_)
      if (other.ready) other.left = true;
    recount_pending_ = false;
    recount_running_ = true;
    recount_scan_ = new_scan(sb, true);
    return;
  }
  if (recount_running_ && !recount_scan_.ended) report_.fail("superblock %u is claimed while a recount runs", sb);
  claim(sb);
}

Scan GcModel::new_scan(uint32_t sb, bool recount) {
  Scan scan;
  scan.sb = sb;
  scan.recount = recount;
  scan.loading = true;
  scan.pages = reg_value(reg::kSbPages);
  scan.summary.assign(scan.pages, kNone);
  return scan;
}

// A claim must be the SEALED superblock of lowest count, lowest index on a tie

void GcModel::claim(uint32_t sb) {
  if (active_victims() >= 2) {
    // One of the two must have finished and left for the erase-wait queue
    Victim* leaving = nullptr;
    for (auto& victim : victims_)
      if (!victim.left && victim.ready && !leaving) leaving = &victim;
    for (auto& victim : victims_)
      if (!victim.left && victim.finishable && !leaving) {
        leaving = &victim;
        victim.stuck_allowed = true;
      }
    if (!leaving) {
      report_.fail("superblock %u is claimed while two victims are in progress", sb);
    } else {
      leaving->left = true;
      last_victim_change_ = now_;
    }
  }
  if (table_[sb].state != kSealed && !racy(sb))
    report_.fail("superblock %u is claimed while %s", sb, state_name(table_[sb].state));
  if (!collecting_seen_ && !force_seen_)
    report_.fail("superblock %u is claimed with collection off and no FORCE", sb);
  collecting_seen_ = collecting_;
  force_seen_ = false;

  if (trace) report_.note("model: claim of superblock %u with count %" PRId64, sb, table_[sb].count);

  // Earliest possible start of the pass that found it. At most one claimed
  // result waits, so the previous claim came after the load before it.
  uint64_t window = reset_cycle_;
  if (claim_loads_.size() >= 2) window = std::max(window, claim_loads_[claim_loads_.size() - 2]);
  if (pass_floor_ != UINT64_MAX) window = std::max(window, pass_floor_);
  pass_floor_ = UINT64_MAX;

  // Its count now is a lower bound of the count the pass saw, unless it rose since
  int64_t count = table_[sb].count;
  uint32_t limit = reg_value(reg::kVictimMaxValid);
  bool risen = rose_.count(sb) != 0 && rose_[sb] >= window;
  if (count > (int64_t)limit && !risen && !racy(sb))
    report_.fail("superblock %u is claimed with count %" PRId64 " above VICTIM_MAX_VALID %u", sb, count, limit);

  // Judge against every superblock that stayed SEALED through the whole window
  if (!risen) {
    for (uint32_t other = 0; other < kSuperblocks; other++) {
      if (other == sb || table_[other].state != kSealed) continue;
      int64_t then;
      if (!sealed_throughout(other, window, &then)) continue;
      if (then < count || (then == count && other < sb))
        report_.fail("superblock %u is claimed with count %" PRId64 " while superblock %u stayed SEALED with count %" PRId64
                     " since cycle %" PRIu64,
                     sb, count, other, then, window);
    }
  }

  count_event(reg::kCntVictims);
  set_state(sb, kVictim, "claim");
  Victim victim;
  victim.sb = sb;
  victim.scans = 1;
  victim.scan = new_scan(sb, false);
  victims_.push_back(victim);
  last_victim_change_ = now_;
  claim_loads_.push_back(now_);
}

// True when the entry was SEALED from the window start on with no rise of its
// count, and then gives its count at the window start

bool GcModel::sealed_throughout(uint32_t sb, uint64_t from, int64_t* count) const {
  const auto& history = history_[sb];
  size_t start = history.size();
  for (size_t i = history.size(); i-- > 0;) {
    if (history[i].state != kSealed) break;
    start = i;
    if (history[i].cycle <= from) break;
  }
  if (start == history.size() || history[start].cycle > from) return false;
  for (size_t i = start + 1; i < history.size(); i++)
    if (history[i].count > history[i - 1].count) return false;
  *count = history[start].count;
  return true;
}

// Finish of a victim and its erase-wait snapshot

void GcModel::evaluate_all() {
  for (auto& victim : victims_) evaluate(victim);
}

// Other victims that finished with count 0 and are not yet erased, stuck or dropped
size_t GcModel::finished_others(const Victim& victim) const {
  size_t finished = 0;
  for (const auto& other : victims_)
    if (&other != &victim && other.ready && !other.gone()) finished++;
  return finished;
}

void GcModel::evaluate(Victim& victim) {
  if (victim.gone() || frozen_) return;
  bool relocated = victim.scan.ended && victim.entries == 0 && victim.scan.found.empty() && victim.balance <= 0;
  int64_t count = table_[victim.sb].count;
  if (relocated && !victim.finishable) {
    if (trace)
      report_.note("model: superblock %u relocated, count %" PRId64 ", balance %" PRId64 "%s", victim.sb, count,
                   victim.balance, victim.scan.failed ? ", scan failed" : "");
    victim.finishable = true;
    victim.finishable_cycle = now_;
  }
  if (!relocated && !victim.ready) victim.finishable = false;

  // Take the erase-wait entry once the count is 0 and the floors are written
  bool settled = relocated && !victim.scan.failed;
  if (settled && count == 0 && floors_ok() && !victim.ready) {
    if (trace)
      report_.note("model: superblock %u finished with count 0, release maxima 0x%" PRIx64 " 0x%" PRIx64 " 0x%" PRIx64
                   " 0x%" PRIx64,
                   victim.sb, running_max_[0], running_max_[1], running_max_[2], running_max_[3]);
    victim.waited_for_room = finished_others(victim) >= 4;
    victim.ready = true;
    victim.ready_cycle = now_;
    victim.snapshot = running_max_;
  }

  // A failed scan counts like a count that did not settle
  bool unsettled = relocated && (victim.scan.failed || count != 0);
  if (unsettled && !victim.stuck_allowed) {
    if (count < 0) {
      victim.stuck_allowed = true;
      expect_error(kStuckError, victim.sb, victim.sb, !victim.ready);
      irq_event(kBitStuck, false);
    } else if (victim.scans > (int)reg_value(reg::kRescanLimit) || victim.ready) {
      victim.stuck_allowed = true;
      expect_error(kStuckError, victim.sb, victim.sb, false);
      irq_event(kBitStuck, false);
    }
  }
}

// Erase rule

void GcModel::erase_command(uint32_t sb) {
  count_event(reg::kCntErases);
  Victim* victim = victim_of(sb);
  if (!victim || !victim->ready) {
    report_.fail("ERASE of superblock %u, which did not finish with count 0 since its last erase", sb);
    return;
  }
  int64_t count = table_[sb].count;
  if (count != 0 && !racy(sb)) report_.fail("ERASE of superblock %u with count %" PRId64, sb, count);
  if (!fence_acked_) {
    // Judge the rest at the command itself
    report_.fail("ERASE of superblock %u without a fence acknowledge after its finish", sb);
    fence_rise();
    fence_taken();
  } else {
    if (fence_rise_cycle_ <= victim->ready_cycle)
      report_.fail("ERASE of superblock %u under a fence raised at cycle %" PRIu64 ", before its finish at %" PRIu64, sb,
                   fence_rise_cycle_, victim->ready_cycle);
    // The bound holds while the flash command stream accepts, so stalled cycles do not count
    uint64_t issue = std::max(command_rise_cycle_, fence_ack_cycle_);
    uint64_t stalled = command_rise_cycle_ > fence_ack_cycle_ ? command_rise_stalls_ - fence_ack_stalls_ : 0;
    uint64_t delay = issue - fence_ack_cycle_ - std::min(stalled, issue - fence_ack_cycle_);
    erase_after_ack_max = std::max(erase_after_ack_max, delay);
    if (delay > 64) report_.fail("ERASE of superblock %u raised %" PRIu64 " cycles after the fence acknowledge", sb, delay);
  }
  if (!floors_at_rise_) report_.fail("ERASE of superblock %u before all four floors were written since reset", sb);
  for (int s = 0; s < kShards; s++) {
    uint64_t needed = std::max(victim->snapshot[s], floor_[s]);
    if (head_at_rise_[s] <= needed)
      report_.fail("ERASE of superblock %u while HEAD_SEQ[%d] 0x%" PRIx64 " has not passed 0x%" PRIx64
                   " (release maximum 0x%" PRIx64 " at its finish, floor 0x%" PRIx64 ")",
                   sb, s, head_at_rise_[s], needed, victim->snapshot[s], floor_[s]);
  }
  for (int tag = 0; tag < kEntries; tag++) {
    const InFlight& entry = entries_[tag];
    if (entry.used && (sb_of(entry.src) == sb || (entry.dst != kNone && sb_of(entry.dst) == sb)))
      report_.fail("ERASE of superblock %u while entry %d (src 0x%08x dst 0x%08x) is in flight", sb, tag, entry.src,
                   entry.dst);
  }

  // The oldest waiting entry goes first. With more finished victims than
  // erase-wait entries, the order in which the others take a freed entry is
  // free, and so is the order of two victims that both finished while the
  // queue was full. The second rule also accepts such a pair when the first
  // took an entry before the second finished.
  size_t waiting = finished_others(*victim);
  for (const auto& other : victims_) {
    if (waiting >= 4) break;
    if (&other == victim || !other.ready || other.gone()) continue;
    if (other.waited_for_room && victim->waited_for_room) continue;
    if (other.ready_cycle + kRaceWindow < victim->ready_cycle && table_[other.sb].count == 0 && !racy(other.sb))
      report_.fail("ERASE of superblock %u ahead of superblock %u, which finished earlier", sb, other.sb);
  }
  fence_acked_ = false;
  victim->left = true;
  victim->erased = true;
  retire_stuck(sb);
  erased_.push_back(sb);
  last_victim_change_ = now_;
  if (table_[sb].state != kErasing) set_state(sb, kErasing, "erase");
}

void GcModel::erase_done(uint32_t status) {
  if (frozen_) return;
  uint32_t sb = erase_sb_;
  if (status == kPass) {
    update(sb, kFree, -table_[sb].count, true, "erase pass");
  } else {
    count_event(reg::kCntEraseFails);
    expect_error(kEraseFailError, sb, sb, true);
    irq_event(kBitEraseFail, true);
    set_state(sb, kBad, "erase fail");
  }
  drop_finished();
}

void GcModel::fence_rise() {
  if (trace) report_.note("model: fence request");
  for (int s = 0; s < kShards; s++) head_at_rise_[s] = head_in_effect(s, now_);
  floors_at_rise_ = floors_ok() && now_ >= floors_cycle_;
  fence_up_ = true;
  fence_rise_cycle_ = now_;
  fence_acked_ = false;
}

void GcModel::fence_taken() {
  if (!fence_up_) return;
  fence_up_ = false;
  fence_acked_ = true;
  fence_ack_cycle_ = now_;
  fence_ack_stalls_ = command_stalls_;
}

// LOAD_P2L completion

void GcModel::load_done(uint32_t status) {
  Scan* scan = active_load_scan();
  if (!scan || frozen_) return;
  scan->loading = false;
  if (status == kPass) {
    scan->loaded = true;
  } else {
    expect_error(kP2lFail, scan->sb, scan->sb, true);
    scan->failed = true;
    scan->stop_cycle = now_;
    scan->ended = true;
    scan_ended(*scan);
  }
}

Scan* GcModel::active_load_scan() {
  if (recount_running_ && recount_scan_.loading) return &recount_scan_;
  for (auto& victim : victims_)
    if (!victim.left && victim.scan.loading && victim.sb == load_sb_) return &victim.scan;
  return nullptr;
}

Scan* GcModel::reading_scan() {
  if (recount_running_ && recount_scan_.loaded && !recount_scan_.ended) return &recount_scan_;
  for (auto& victim : victims_)
    if (!victim.left && victim.scan.loaded && !victim.scan.ended) return &victim.scan;

  // A read whose address was already offered when a summary read failed
  auto offered = [&](const Scan& scan) { return scan.failed && scan.loaded && read_rise_cycle_ <= scan.stop_cycle + 1; };
  if (recount_running_ && offered(recount_scan_)) return &recount_scan_;
  for (auto& victim : victims_)
    if (!victim.left && offered(victim.scan)) return &victim.scan;
  return nullptr;
}

// AXI reads of the summary and the L2P tables

void GcModel::axi_ar(uint32_t id, uint64_t addr, uint32_t len, uint32_t size, uint32_t burst, uint32_t lock,
                     uint32_t cache, uint32_t prot) {
  if (trace) report_.note("model: AR id %u addr 0x%010" PRIx64 " len %u", id, addr, len);
  if (id >= 16) return;
  if (burst != 1 || size != 4 || lock != 0 || cache != 3 || prot != 0)
    report_.fail("AXI read ID %u with burst %u size %u lock %u cache 0x%x prot %u", id, burst, size, lock, cache, prot);
  if (axi_[id].busy) report_.fail("AXI read ID %u is used again before its last beat returned", id);
  ReadSlot read;
  read.busy = true;
  read.addr = addr;
  read.summary = id < 4;
  Scan* scan = reading_scan();
  if (!scan) {
    report_.fail("AXI read of 0x%010" PRIx64 " while no scan has a loaded summary", addr);
    read.scan_valid = false;
    axi_[id] = read;
    return;
  }
  read.scan = scan;
  read.scan_valid = true;
  if (read.summary) {
    uint64_t base = p2l_buf();
    uint32_t bursts = scan->pages / 32;
    if (len != 7 || addr < base || ((addr - base) % 128) != 0 || (addr - base) / 128 >= bursts) {
      report_.fail("summary read ID %u at 0x%010" PRIx64 " len %u, the buffer is at 0x%010" PRIx64 " with %u bursts", id,
                   addr, len, base, bursts);
      read.scan_valid = false;
    } else {
      read.burst = (uint32_t)((addr - base) / 128);
      scan->reads_out++;
      if (scan->burst_seen.count(read.burst)) report_.fail("summary burst %u is read twice in one scan", read.burst);
      scan->burst_seen.insert(read.burst);
    }
  } else {
    if (len != 0) report_.fail("L2P read ID %u with len %u", id, len);
    // Reads follow the order in which summary entries arrived. An aligned
    // address names the first waiting entry in its beat.
    bool matched = false;
    bool aligned = (addr & 0xF) == 0;
    for (auto it = scan->pending.begin(); it != scan->pending.end(); ++it) {
      uint64_t key = it->second.first;
      int s = (int)(key >> 32);
      uint64_t entry_addr = l2p_base(s) + 4 * (key & 0xFFFFFFFFull);
      if (entry_addr != addr && !(aligned && (entry_addr & ~0xFull) == addr)) continue;
      read.key = key;
      read.shard = s;
      read.word = (uint32_t)((entry_addr >> 2) & 3);
      read.offset = it->second.second;
      scan->pending.erase(it);
      scan->reads_out++;
      matched = true;
      break;
    }
    if (!matched) {
      report_.fail("L2P read of 0x%010" PRIx64 " names no summary entry that waits for one", addr);
      read.scan_valid = false;
    }
  }
  axi_[id] = read;
}

void GcModel::axi_r(uint32_t id, const uint32_t data[4], uint32_t resp, bool last) {
  if (id >= 16 || !axi_[id].busy) {
    report_.fail("AXI read data on ID %u, which has no read outstanding", id);
    return;
  }
  ReadSlot& read = axi_[id];
  uint32_t beats = read.summary ? 8 : 1;
  read.beats++;
  if (last != (read.beats == beats)) report_.fail("AXI read ID %u beat %u has rlast %d", id, read.beats, last);
  bool done = read.beats >= beats || last;
  if (done) read.busy = false;
  if (!read.scan_valid || frozen_) return;
  Scan& scan = *read.scan;
  if (done) scan.reads_out--;
  if (read.summary) {
    summary_beat(scan, read, data, resp);
  } else {
    l2p_answer(scan, read, data[read.word], resp);
  }
}

void GcModel::summary_beat(Scan& scan, const ReadSlot& read, const uint32_t data[4], uint32_t resp) {
  if (scan.ended) return;
  if (resp != 0) {
    // Stop issuing reads, and end the scan as failed once those issued return
    uint64_t beat_addr = read.addr + 16ull * (read.beats - 1);
    expect_error_any(kAxiRead, {(uint32_t)read.addr, (uint32_t)beat_addr}, kNone, !scan.failed);
    if (!scan.failed) scan.stop_cycle = now_;
    scan.failed = true;
    scan_finish_check(scan);
    return;
  }
  if (scan.failed) {
    scan_finish_check(scan);
    return;
  }
  for (int i = 0; i < 4; i++) {
    uint32_t offset = read.burst * 32 + (read.beats - 1) * 4 + i;
    if (offset >= scan.pages) continue;
    uint32_t lpn = data[i];
    scan.summary[offset] = lpn;
    if (lpn == kNone) {
      continue;
    }
    uint64_t key = ((uint64_t)shard_of(lpn) << 32) | local_lpn(lpn);
    scan.pending[scan.arrivals++] = {key, offset};
    scan.l2p_expected++;
  }
  if (read.beats == 8) scan.bursts_done++;
  scan_finish_check(scan);
}

void GcModel::l2p_answer(Scan& scan, const ReadSlot& read, uint32_t word, uint32_t resp) {
  scan.l2p_done++;
  if (scan.ended) return;
  uint32_t offset = read.offset;
  uint32_t ppa = (scan.sb << 20) | offset;
  if (trace)
    report_.note("model: L2P answer for offset %u of superblock %u (lpn 0x%08x): 0x%08x resp %u", offset, scan.sb,
                 scan.summary[offset], word, resp);
  if (resp != 0) {
    expect_error(kAxiRead, scan.summary[offset], kNone, true);
  } else if (word == ppa) {
    scan.valid++;
    count_event(reg::kCntValidMus);
    if (!scan.recount) scan.found[ppa] = {(uint32_t)(read.key >> 32), (uint32_t)(read.key & 0xFFFFFFFFull)};
  } else {
  }
  scan_finish_check(scan);
}

void GcModel::scan_finish_check(Scan& scan) {
  if (scan.ended) return;
  bool offered = last_outputs_.arvalid && read_rise_cycle_ <= scan.stop_cycle + 1;
  bool done = scan.failed ? scan.reads_out == 0 && !offered
                          : scan.bursts_done * 32 >= scan.pages && scan.pending.empty() && scan.l2p_done == scan.l2p_expected;
  if (done) {
    scan.ended = true;
    scan_ended(scan);
  }
}

void GcModel::scan_ended(Scan& scan) {
  scan.end_cycle = now_;
  if (scan.recount) {
    recount_value_ = scan.valid;
    recount_failed_ = scan.failed;
    recount_done_ = true;
    recount_end_cycle_ = now_;
    irq_event(kBitRecountDone, false);
  }
  evaluate_all();
}

// End of test

void GcModel::check_idle_ledger() {
  if (frozen_) return;
  for (uint32_t ppa : held_) report_.fail("granted PPA 0x%08x was never used by a COPY", ppa);
  for (const auto& item : ledger_) {
    if (terminal(item.second) || item.second == Dest::kHeld) continue;
    report_.fail("destination 0x%08x has not left the collector (stage %d)", item.first, (int)item.second);
  }
  for (int tag = 0; tag < kEntries; tag++)
    if (entries_[tag].used) report_.fail("entry %d (src 0x%08x) is still in flight", tag, entries_[tag].src);
  for (int s = 0; s < kShards; s++)
    if (!bad_lane_[s].empty()) report_.fail("%zu RETIRED releases of lane %d never reached the bad-page output", bad_lane_[s].size(), s);
  if (!bad_copy_.empty()) report_.fail("%zu failed copy destinations never reached the bad-page output", bad_copy_.size());
}

}  // namespace gc
}  // namespace bza
