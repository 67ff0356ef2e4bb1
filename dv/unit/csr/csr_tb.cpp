// CSR block unit test

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <vector>

#include "Vbza_csr.h"
#include "bza_awc_regs.h"
#include "report.h"
#include "verilated.h"

namespace {

// Counter inputs in register order
enum Counter {
  kWrites,
  kReads,
  kInvalid,
  kCommits,
  kProgFails,
  kRetired,
  kAborts,
  kStaleFwd,
  kStaleReread,
  kRingStalls,
  kGlitches,
  kGcLanded,
  kGcDropped,
  kRolledBack,
  kReplayed,
  kCounters
};

const uint32_t kCounterReg[kCounters] = {
    BZA_REG_CNT_WRITES,     BZA_REG_CNT_READS,        BZA_REG_CNT_INVALID,
    BZA_REG_CNT_COMMITS,    BZA_REG_CNT_PROG_FAILS,   BZA_REG_CNT_RETIRED,
    BZA_REG_CNT_ABORTS,     BZA_REG_CNT_STALE_FWD,    BZA_REG_CNT_STALE_REREAD,
    BZA_REG_CNT_RING_STALLS, BZA_REG_CNT_GLITCHES,    BZA_REG_CNT_GC_LANDED,
    BZA_REG_CNT_GC_DROPPED, BZA_REG_CNT_ROLLED_BACK,  BZA_REG_CNT_REPLAYED};

// Read-write registers: offset, implemented bits, reset value
struct RwReg {
  uint32_t offset;
  uint32_t bits;
  uint32_t reset;
};

const RwReg kRwRegs[] = {
    {BZA_REG_CTRL, BZA_CTRL_INTAKE_EN_MASK | BZA_CTRL_APPLY_PAUSE_MASK, 0},
    {BZA_REG_RETRY_LIMIT, BZA_RETRY_LIMIT_MASK, BZA_RETRY_LIMIT_RESET},
    {BZA_REG_DEBOUNCE, BZA_DEBOUNCE_MASK, BZA_DEBOUNCE_RESET},
    {BZA_REG_L2P_BASE_LO, BZA_BASE_LO_MASK, 0},
    {BZA_REG_L2P_BASE_HI, BZA_BASE_HI_MASK, 0},
    {BZA_REG_JNL_BASE_LO, BZA_BASE_LO_MASK, 0},
    {BZA_REG_JNL_BASE_HI, BZA_BASE_HI_MASK, 0},
    {BZA_REG_HEAD_OFF, BZA_RING_OFF_MASK, 0},
    {BZA_REG_HEAD_SEQ_LO, 0xFFFFFFFFu, 0},
    {BZA_REG_HEAD_SEQ_HI, 0xFFFFFFFFu, 0},
    {BZA_REG_IRQ_ENABLE, BZA_IRQ_ALL_MASK, 0},
};

const uint32_t kReadOnly[] = {
    BZA_REG_ID,           BZA_REG_STATUS,           BZA_REG_TAIL_OFF,
    BZA_REG_NEXT_SEQ_LO,  BZA_REG_NEXT_SEQ_HI,      BZA_REG_DURABLE_OFF,
    BZA_REG_DURABLE_SEQ_LO, BZA_REG_DURABLE_SEQ_HI, BZA_REG_APPLIED_OFF,
    BZA_REG_APPLIED_SEQ_LO, BZA_REG_APPLIED_SEQ_HI, BZA_REG_REPLAY_STOP_OFF,
    BZA_REG_REPLAY_STOP_SEQ_LO, BZA_REG_REPLAY_STOP_SEQ_HI, BZA_REG_ERRLOG_STATUS,
    BZA_REG_ERRLOG_HEAD0, BZA_REG_ERRLOG_HEAD1,     BZA_REG_OUTSTANDING,
    BZA_REG_ROWS_FREE,    BZA_REG_CNT_WRITES,       BZA_REG_CNT_GC_LANDED,
    BZA_REG_CNT_GC_DROPPED, BZA_REG_CNT_ROLLED_BACK, BZA_REG_CNT_REPLAYED};

// Registers that read 0 while their sources are quiet after reset
const uint32_t kZeroRegs[] = {BZA_REG_REPLAY_STOP_OFF, BZA_REG_REPLAY_STOP_SEQ_LO,
                              BZA_REG_REPLAY_STOP_SEQ_HI};

struct LogEntry {
  uint32_t head0;
  uint32_t head1;
};

// One cycle of error inputs
struct Errors {
  bool invalid = false;
  uint32_t invalid_tag = 0;
  bool prog_tag = false;
  uint32_t prog_tag_value = 0;
  bool double_free = false;
  uint32_t row = 0;
  bool write_error = false;
  uint32_t axi_id = 0;
  bool read_error = false;
  uint32_t read_tag = 0;
  bool fatal_read = false;
  bool replay_read = false;
  bool replay_stop = false;
  uint32_t stop_reason = 0;
  uint32_t stop_off = 0;
  bool gc_error = false;
  uint32_t gc_tag = 0;
};

class Bench {
 public:
  Bench(uint64_t seed, int argc, char** argv) : rng_(seed) {
    context_ = std::make_unique<VerilatedContext>();
    context_->commandArgs(argc, argv);
    dut_ = std::make_unique<Vbza_csr>(context_.get());
    report_.test = "csr";
    report_.seed = seed;
  }

  int run() {
    reset();
    report_.note("reset values");
    check_reset_values();
    report_.note("read-write registers with byte strobes");
    check_rw(300);
    report_.note("access errors");
    check_errors();
    report_.note("status and 64-bit pairs");
    check_status_and_pairs(50);
    report_.note("counters");
    check_counters();
    report_.note("control pulses and applied pointer");
    check_pulses();
    report_.note("error log");
    check_error_log();
    report_.note("GC errors settled before their answer");
    check_gc_settle();
    report_.note("interrupts");
    check_interrupts();
    report_.note("replay status, stop point and replay done interrupt");
    check_replay(30);
    report_.note("fatal state");
    check_fatal();
    report_.note("fatal reads of the apply engine, prefetch and replay");
    check_fatal_sources();
    report_.note("reset in mid-traffic");
    pulses_on_ = true;
    for (int i = 0; i < 37; i++) tick();
    reset();
    check_reset_values();
    if (gc_unsettled_ != 0) report_.fail("%d GC errors never reported settled", gc_unsettled_);
    report_.note("%d GC errors reported settled, %llu APB transfers checked", gc_settled_,
                 (unsigned long long)transfers_);
    return report_.failed() ? 1 : 0;
  }

 private:
  std::mt19937_64 rng_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vbza_csr> dut_;
  bza::Reporter report_;
  uint64_t transfers_ = 0;

  // Model state
  std::map<uint32_t, uint32_t> rw_;
  uint32_t counter_[kCounters] = {};
  bool pulses_on_ = false;
  Errors errors_next_;
  std::deque<LogEntry> log_;
  bool overflow_ = false;
  uint32_t irq_status_ = 0;
  bool fatal_ = false;
  bool quiesce_ = false;
  uint64_t applied_seq_ = 0;
  uint32_t applied_off_ = 0;
  uint64_t next_seq_ = 0;
  uint64_t durable_seq_ = 0;
  int init_pulses_ = 0;
  int replay_pulses_ = 0;
  bool start_taken_ = false;
  bool prev_rp_done_ = false;
  uint32_t stop_reason_ = 0;
  uint32_t stop_off_ = 0;
  uint64_t stop_seq_ = 0;
  int gc_unsettled_ = 0;
  int gc_settled_ = 0;

  bool chance(int percent) { return int(rng_() % 100) < percent; }

  // Assert reset with a falling edge, so the asynchronous reset fires even from a
  // random power-up state
  void reset() {
    dut_->rst_n = 1;
    dut_->eval();
    dut_->rst_n = 0;
    dut_->psel = 0;
    dut_->penable = 0;
    quiet_inputs();
    dut_->eval();
    for (int i = 0; i < 3; i++) {
      dut_->clk = 0;
      dut_->eval();
      if (dut_->pready || dut_->cr_init || dut_->cr_fatal || dut_->irq)
        report_.fail("PREADY or a control output high in reset");
      dut_->clk = 1;
      dut_->eval();
      report_.cycle++;
    }
    dut_->clk = 0;
    dut_->eval();
    dut_->rst_n = 1;
    for (const RwReg& r : kRwRegs) rw_[r.offset] = r.reset;
    for (uint32_t& c : counter_) c = 0;
    log_.clear();
    overflow_ = false;
    irq_status_ = 0;
    fatal_ = false;
    quiesce_ = false;
    applied_seq_ = 0;
    applied_off_ = 0;
    pulses_on_ = false;
    prev_rp_done_ = false;
    stop_reason_ = 0;
    stop_off_ = 0;
    stop_seq_ = 0;
    gc_unsettled_ = 0;
  }

  void quiet_inputs() {
    dut_->in_cnt_write = 0;
    dut_->in_cnt_read = 0;
    dut_->in_err_invalid = 0;
    dut_->jw_cnt_commit = 0;
    dut_->pt_cnt_prog_fail = 0;
    dut_->pt_cnt_retire = 0;
    dut_->pt_cnt_abort = 0;
    dut_->pt_err_tag = 0;
    dut_->sm_err_dfree = 0;
    dut_->rd_err_axi = 0;
    dut_->ap_cnt_fwd = 0;
    dut_->ap_cnt_reread = 0;
    dut_->cs_cnt_ring_stall = 0;
    dut_->pw_cnt_glitch = 0;
    dut_->ax_wr_err = 0;
    dut_->jw_fatal = 0;
    dut_->ap_applied_valid = 0;
    dut_->jw_rel_hold = 0;
    dut_->ap_idle = 0;
    dut_->jw_idle = 0;
    dut_->cs_reserve_ok = 1;
    dut_->cs_journal_open = 1;
    start_taken_ = false;
    dut_->quiesce_done = 0;
    dut_->pw_taken = 0;
    dut_->ap_paused = 0;
    dut_->ap_cnt_gc_landed = 0;
    dut_->ap_cnt_gc_dropped = 0;
    dut_->jw_cnt_rolled_back = 0;
    dut_->rp_cnt_replayed = 0;
    dut_->ap_err_gc = 0;
    dut_->ap_fatal = 0;
    dut_->ap_err_axi = 0;
    dut_->rd_fatal = 0;
    dut_->rp_busy = 0;
    dut_->rp_done = 0;
    dut_->rp_fatal = 0;
    dut_->rp_err_axi = 0;
    dut_->rp_stop_valid = 0;
    dut_->rp_stop_reason = 0;
    dut_->rp_stop_off = 0;
    dut_->rp_stop_seq = 0;
    dut_->rp_init_valid = 0;
  }

  // Drive one clock cycle of inputs and advance the model
  void tick() {
    uint8_t* counter_inputs[kCounters] = {
        &dut_->in_cnt_write,    &dut_->in_cnt_read,     &dut_->in_err_invalid,
        &dut_->jw_cnt_commit,   &dut_->pt_cnt_prog_fail, &dut_->pt_cnt_retire,
        &dut_->pt_cnt_abort,    &dut_->ap_cnt_fwd,      &dut_->ap_cnt_reread,
        &dut_->cs_cnt_ring_stall, &dut_->pw_cnt_glitch, &dut_->ap_cnt_gc_landed,
        &dut_->ap_cnt_gc_dropped, &dut_->jw_cnt_rolled_back, &dut_->rp_cnt_replayed};
    for (int c = 0; c < kCounters; c++) {
      bool hit = pulses_on_ && c != kInvalid && chance(30);
      *counter_inputs[c] = hit;
      if (hit) counter_[c]++;
    }
    if (dut_->cs_cnt_ring_stall) irq_status_ |= BZA_IRQ_RING_STALL_MASK;

    // Error inputs, logged lowest code first
    const Errors& e = errors_next_;
    dut_->in_err_invalid = e.invalid;
    dut_->in_err_tag = e.invalid_tag;
    dut_->pt_err_tag = e.prog_tag;
    dut_->pt_err_tag_value = e.prog_tag_value;
    dut_->sm_err_dfree = e.double_free;
    dut_->sm_err_dfree_row = e.row;
    dut_->ax_wr_err = e.write_error;
    dut_->ax_wr_err_id = e.axi_id;
    dut_->rd_err_axi = e.read_error;
    dut_->rd_err_tag = e.read_tag;
    dut_->ap_err_axi = e.fatal_read;
    dut_->rp_err_axi = e.replay_read;
    dut_->rp_stop_valid = e.replay_stop;
    if (e.replay_stop) {
      dut_->rp_stop_reason = e.stop_reason;
      dut_->rp_stop_off = e.stop_off;
      stop_reason_ = e.stop_reason;
      stop_off_ = e.stop_off;
    }
    dut_->ap_err_gc = e.gc_error;
    if (e.gc_error) gc_unsettled_++;
    dut_->ap_err_gc_tag = e.gc_error ? e.gc_tag : uint32_t(rng_() & 0xFF);
    if (e.invalid) {
      counter_[kInvalid]++;
      log_entry(1, e.invalid_tag, 0);
    }
    if (e.prog_tag) log_entry(2, 0, e.prog_tag_value);
    if (e.double_free) log_entry(3, 0, e.row);
    if (e.write_error) {
      log_entry(4, 0, e.axi_id);
      if (!fatal_) irq_status_ |= BZA_IRQ_FATAL_MASK;
      fatal_ = true;
    }
    if (e.read_error) log_entry(5, e.read_tag, 0);
    // Fatal reads of one cycle share one entry
    if (e.fatal_read || e.replay_read) log_entry(5, 0, 0);
    if (e.replay_stop) log_entry(6, 0, (e.stop_off << 16) | e.stop_reason);
    if (e.gc_error) log_entry(7, 0, e.gc_tag);
    errors_next_ = Errors();

    // Replay done raises its interrupt on the rising edge
    if (dut_->rp_done && !prev_rp_done_) irq_status_ |= BZA_IRQ_REPLAY_DONE_MASK;
    prev_rp_done_ = dut_->rp_done;

    dut_->eval();
    init_pulses_ += dut_->cr_init;
    replay_pulses_ += dut_->cr_replay_start;
    dut_->clk = 1;
    context_->timeInc(1);
    dut_->eval();
    dut_->clk = 0;
    context_->timeInc(1);
    dut_->eval();
    report_.cycle++;

    // Every GC error is reported settled once, written or dropped
    if (dut_->cr_gc_logged) {
      if (gc_unsettled_ == 0) report_.fail("cr_gc_logged without a GC error");
      else gc_unsettled_--;
      gc_settled_++;
    }
  }

  // Run until the GC error is reported settled, at most a given number of cycles
  bool wait_gc_settled(int cycles) {
    for (int k = 0; k < cycles; k++) {
      tick();
      if (dut_->cr_gc_logged) return true;
    }
    report_.fail("GC error not reported settled within %d cycles", cycles);
    return false;
  }

  void check_gc_settle() {
    pop_and_compare(int(log_.size()));

    // A lone GC error is readable in the cycle after its report
    for (int round = 0; round < 4; round++) {
      Errors e;
      e.gc_error = true;
      e.gc_tag = uint32_t(rng_() & 0xFF);
      errors_next_ = e;
      tick();
      if (wait_gc_settled(4)) pop_and_compare(1);
    }

    // Behind every other code of its cycle and behind an earlier busy cycle
    for (int round = 0; round < 4; round++) {
      Errors e;
      e.invalid = e.prog_tag = e.double_free = e.read_error = e.replay_stop = true;
      e.invalid_tag = uint32_t(rng_() & 0xFFFF);
      e.prog_tag_value = uint32_t(rng_() & 0x7FF);
      e.row = uint32_t(rng_() & 0x1FF);
      e.read_tag = uint32_t(rng_() & 0xFFFF);
      e.stop_reason = 1 + uint32_t(rng_() % 7);
      e.stop_off = uint32_t(rng_() & BZA_RING_OFF_MASK);
      errors_next_ = e;
      if (round & 1) tick();
      e.gc_error = true;
      e.gc_tag = uint32_t(rng_() & 0xFF);
      errors_next_ = e;
      tick();
      if (wait_gc_settled(16)) pop_and_compare(int(log_.size()));
    }

    // A GC error that finds the log full is dropped and still reported
    while (log_.size() < BZA_ERRLOG_DEPTH) {
      Errors e;
      e.prog_tag = true;
      e.prog_tag_value = uint32_t(rng_() & 0x7FF);
      errors_next_ = e;
      tick();
    }
    for (int k = 0; k < 4; k++) tick();
    Errors e;
    e.gc_error = true;
    e.gc_tag = uint32_t(rng_() & 0xFF);
    errors_next_ = e;
    tick();
    if (wait_gc_settled(4)) pop_and_compare(1);
    write(BZA_REG_ERRLOG_POP, BZA_ERRLOG_POP_CLEAR_OVERFLOW_MASK, 0x1);
    overflow_ = false;
    pop_and_compare(int(log_.size()));
  }

  void log_entry(uint32_t code, uint32_t tag, uint32_t detail) {
    if (log_.size() == BZA_ERRLOG_DEPTH) {
      overflow_ = true;
      irq_status_ |= BZA_IRQ_ERRLOG_OVERFLOW_MASK;
      return;
    }
    log_.push_back({(tag << 16) | (BZA_ERRLOG_SLOT_NONE << 8) | code, detail});
    irq_status_ |= BZA_IRQ_ERRLOG_MASK;
  }

  // One APB transfer: setup phase, then access phase
  uint32_t apb(bool write, uint32_t addr, uint32_t data, uint32_t strb, bool* error) {
    dut_->psel = 1;
    dut_->penable = 0;
    dut_->pwrite = write;
    dut_->paddr = addr;
    dut_->pwdata = data;
    dut_->pstrb = strb;
    dut_->pprot = rng_() % 8;
    tick();
    dut_->penable = 1;
    dut_->eval();
    if (!dut_->pready) report_.fail("PREADY low in the access phase");
    uint32_t rdata = dut_->prdata;
    *error = dut_->pslverr;
    tick();
    dut_->psel = 0;
    dut_->penable = 0;
    if (chance(50)) tick();
    transfers_++;
    return rdata;
  }

  uint32_t read(uint32_t addr, bool expect_error = false) {
    bool error;
    uint32_t value = apb(false, addr, uint32_t(rng_()), 0, &error);
    if (error != expect_error) report_.fail("read of %03x: PSLVERR %d expected %d", addr, error, expect_error);
    if (error && value != 0) report_.fail("failed read of %03x returned %08x", addr, value);
    return value;
  }

  void write(uint32_t addr, uint32_t data, uint32_t strb = 0xF, bool expect_error = false) {
    bool error;
    apb(true, addr, data, strb, &error);
    if (error != expect_error)
      report_.fail("write of %03x: PSLVERR %d expected %d", addr, error, expect_error);
  }

  void expect_read(uint32_t addr, uint32_t want) {
    uint32_t got = read(addr);
    if (got != want) report_.fail("register %03x reads %08x, expected %08x", addr, got, want);
  }

  static uint32_t byte_mask(uint32_t strb) {
    uint32_t m = 0;
    for (int b = 0; b < 4; b++)
      if (strb & (1u << b)) m |= 0xFFu << (8 * b);
    return m;
  }

  void check_outputs() {
    dut_->eval();
    uint64_t l2p = (uint64_t(rw_[BZA_REG_L2P_BASE_HI]) << 32) | rw_[BZA_REG_L2P_BASE_LO];
    uint64_t jnl = (uint64_t(rw_[BZA_REG_JNL_BASE_HI]) << 32) | rw_[BZA_REG_JNL_BASE_LO];
    uint64_t head_seq = (uint64_t(rw_[BZA_REG_HEAD_SEQ_HI]) << 32) | rw_[BZA_REG_HEAD_SEQ_LO];
    if (dut_->cr_l2p_base != l2p || dut_->cr_jnl_base != jnl) report_.fail("base address outputs differ");
    if (dut_->cr_head_seq != head_seq || dut_->cr_head_off != rw_[BZA_REG_HEAD_OFF])
      report_.fail("head outputs differ");
    if (dut_->cr_retry_limit != rw_[BZA_REG_RETRY_LIMIT] || dut_->cr_debounce != rw_[BZA_REG_DEBOUNCE])
      report_.fail("retry or debounce outputs differ");
    if (dut_->cr_intake_en != (rw_[BZA_REG_CTRL] & 1) || dut_->cr_apply_pause != ((rw_[BZA_REG_CTRL] >> 1) & 1))
      report_.fail("CTRL outputs differ");
    if (dut_->cr_fatal != fatal_) report_.fail("cr_fatal %d expected %d", dut_->cr_fatal, fatal_);
  }

  // The first transfer starts in the first cycle after reset
  void check_reset_values() {
    expect_read(BZA_REG_ID, BZA_ID_VALUE);
    for (const RwReg& r : kRwRegs) expect_read(r.offset, r.reset);
    for (uint32_t offset : kZeroRegs) expect_read(offset, 0);
    for (int c = 0; c < kCounters; c++) expect_read(kCounterReg[c], 0);
    expect_read(BZA_REG_IRQ_STATUS, 0);
    expect_read(BZA_REG_ERRLOG_STATUS, 0);
    expect_read(BZA_REG_ERRLOG_HEAD0, 0);
    expect_read(BZA_REG_ERRLOG_HEAD1, 0);
    expect_read(BZA_REG_APPLIED_SEQ_LO, 0);
    expect_read(BZA_REG_APPLIED_SEQ_HI, 0);
    check_outputs();
  }

  void check_rw(int count) {
    for (int i = 0; i < count; i++) {
      const RwReg& r = kRwRegs[rng_() % (sizeof(kRwRegs) / sizeof(kRwRegs[0]))];
      uint32_t data = uint32_t(rng_());
      uint32_t strb = chance(50) ? 0xF : uint32_t(rng_() % 16);
      if (r.offset == BZA_REG_CTRL) data &= ~0x700u;
      bool zero_debounce = r.offset == BZA_REG_DEBOUNCE && (strb & 1) && (data & 0xFF) == 0;
      write(r.offset, data, strb, zero_debounce);
      if (!zero_debounce) {
        uint32_t m = byte_mask(strb) & r.bits;
        rw_[r.offset] = (rw_[r.offset] & ~m) | (data & m);
      }
      expect_read(r.offset, rw_[r.offset]);
      check_outputs();
    }
    // Zero debounce is refused and the value kept
    write(BZA_REG_DEBOUNCE, 0x100, 0xF, true);
    expect_read(BZA_REG_DEBOUNCE, rw_[BZA_REG_DEBOUNCE]);
    write(BZA_REG_DEBOUNCE, 0x00, 0xE, false);
    expect_read(BZA_REG_DEBOUNCE, rw_[BZA_REG_DEBOUNCE]);
  }

  void check_errors() {
    for (uint32_t offset : kReadOnly) {
      uint32_t before = read(offset);
      write(offset, ~before, 0xF, true);
      if (offset != BZA_REG_STATUS && offset != BZA_REG_OUTSTANDING) expect_read(offset, before);
    }
    read(BZA_REG_ERRLOG_POP, true);
    for (int i = 0; i < 40; i++) {
      uint32_t addr = 0x0BC + 4 * uint32_t(rng_() % ((0x1000 - 0x0BC) / 4));
      read(addr, true);
      write(addr, uint32_t(rng_()), 0xF, true);
    }
    read(BZA_REG_ID + 1, true);
    read(BZA_REG_CTRL + 2, true);
    write(BZA_REG_RETRY_LIMIT + 3, 5, 0xF, true);
    expect_read(BZA_REG_RETRY_LIMIT, rw_[BZA_REG_RETRY_LIMIT]);
  }

  void set_world() {
    next_seq_ = rng_();
    durable_seq_ = rng_();
    dut_->cs_next_seq = next_seq_;
    dut_->jw_durable_seq = durable_seq_;
    dut_->cs_tail = rng_() & BZA_RING_OFF_MASK;
    dut_->jw_durable_off = rng_() & BZA_RING_OFF_MASK;
    dut_->cs_backlog = rng_() % 17;
    dut_->in_slots_used = rng_() % 65;
    dut_->sm_rows_free = rng_() % 513;
    dut_->ax_rd_outstanding = rng_() % 17;
    dut_->ax_wr_outstanding = rng_() % 17;
    dut_->ap_paused = rng_() & 1;
    dut_->pw_taken = rng_() & 1;
    dut_->cs_journal_open = rng_() & 1;
    dut_->rp_busy = rng_() & 1;
    stop_reason_ = uint32_t(rng_() % 8);
    stop_off_ = uint32_t(rng_() & BZA_RING_OFF_MASK);
    stop_seq_ = rng_();
    dut_->rp_stop_reason = stop_reason_;
    dut_->rp_stop_off = stop_off_;
    dut_->rp_stop_seq = stop_seq_;
  }

  uint32_t expected_status() {
    uint32_t intake_open = (rw_[BZA_REG_CTRL] & 1) && !fatal_ && !dut_->pw_taken && dut_->cs_journal_open;
    return intake_open | (uint32_t(dut_->ap_paused) << 1) | (uint32_t(dut_->pw_taken) << 2) |
           (uint32_t(quiesce_) << 3) | (uint32_t(fatal_) << 4) | (uint32_t(dut_->rp_busy) << 5) |
           (uint32_t(dut_->rp_done) << 6) | (stop_reason_ << 8) | (uint32_t(dut_->in_slots_used) << 16) |
           (uint32_t(dut_->cs_backlog) << 24);
  }

  void check_status_and_pairs(int count) {
    for (int i = 0; i < count; i++) {
      set_world();
      uint32_t ctrl = uint32_t(rng_() & 3);
      write(BZA_REG_CTRL, ctrl, 1);
      rw_[BZA_REG_CTRL] = ctrl;
      expect_read(BZA_REG_STATUS, expected_status());
      expect_read(BZA_REG_TAIL_OFF, dut_->cs_tail);
      expect_read(BZA_REG_DURABLE_OFF, dut_->jw_durable_off);
      expect_read(BZA_REG_ROWS_FREE, dut_->sm_rows_free);
      expect_read(BZA_REG_OUTSTANDING, dut_->ax_rd_outstanding | (uint32_t(dut_->ax_wr_outstanding) << 8));

      // The HI half comes from the LO read even after the value moves on
      expect_read(BZA_REG_NEXT_SEQ_LO, uint32_t(next_seq_));
      uint64_t old_next = next_seq_;
      expect_read(BZA_REG_DURABLE_SEQ_LO, uint32_t(durable_seq_));
      uint64_t old_durable = durable_seq_;
      expect_read(BZA_REG_REPLAY_STOP_OFF, stop_off_);
      expect_read(BZA_REG_REPLAY_STOP_SEQ_LO, uint32_t(stop_seq_));
      uint64_t old_stop = stop_seq_;
      set_world();
      expect_read(BZA_REG_NEXT_SEQ_HI, uint32_t(old_next >> 32));
      expect_read(BZA_REG_DURABLE_SEQ_HI, uint32_t(old_durable >> 32));
      expect_read(BZA_REG_REPLAY_STOP_SEQ_HI, uint32_t(old_stop >> 32));
    }
  }

  void check_counters() {
    pulses_on_ = true;
    for (int round = 0; round < 6; round++) {
      for (int i = 0; i < 50 + int(rng_() % 200); i++) tick();
      for (int c = 0; c < kCounters; c++) {
        // The value read is the count before the setup cycle
        uint32_t want = counter_[c];
        dut_->psel = 1;
        dut_->penable = 0;
        dut_->pwrite = 0;
        dut_->paddr = kCounterReg[c];
        tick();
        dut_->penable = 1;
        dut_->eval();
        if (dut_->prdata != want || dut_->pslverr)
          report_.fail("counter %03x reads %u, expected %u", kCounterReg[c], dut_->prdata, want);
        tick();
        dut_->psel = 0;
        dut_->penable = 0;
        transfers_++;
      }
      if (round % 2 == 1) {
        pulses_on_ = false;
        write(BZA_REG_CTRL, rw_[BZA_REG_CTRL] | BZA_CTRL_CLEAR_COUNTERS_MASK, 0x3);
        for (int i = 0; i < 3; i++) tick();
        for (uint32_t& c : counter_) c = 0;
        for (int c = 0; c < kCounters; c++) expect_read(kCounterReg[c], 0);
        pulses_on_ = true;
      }
    }
    // Counters wrap, which needs 2^32 pulses, so only the reset and clear values are forced
    pulses_on_ = false;
    for (int i = 0; i < 3; i++) tick();
  }

  void check_pulses() {
    for (int i = 0; i < 20; i++) {
      uint32_t bits = uint32_t(rng_() % 4) << 8;
      uint32_t strb = chance(80) ? 0x3 : 0x1;
      init_pulses_ = 0;
      replay_pulses_ = 0;

      // Only the first start after reset is taken, and never both bits together
      bool on = (strb & 2) != 0;
      bool refused = on && bits != 0 && (start_taken_ || bits == (BZA_CTRL_INIT_MASK | BZA_CTRL_REPLAY_START_MASK));
      bool taken = on && bits != 0 && !refused;
      write(BZA_REG_CTRL, rw_[BZA_REG_CTRL] | bits, strb, refused);
      for (int k = 0; k < 3; k++) tick();
      if (init_pulses_ != int(taken && (bits & BZA_CTRL_INIT_MASK)) ||
          replay_pulses_ != int(taken && (bits & BZA_CTRL_REPLAY_START_MASK)))
        report_.fail("INIT gave %d pulses, REPLAY_START %d, for bits %03x strobe %x with %s start before", init_pulses_,
                     replay_pulses_, bits, strb, start_taken_ ? "a" : "no");
      start_taken_ |= taken;
      expect_read(BZA_REG_CTRL, rw_[BZA_REG_CTRL]);
      if (taken && (bits & BZA_CTRL_INIT_MASK)) {
        applied_seq_ = (uint64_t(rw_[BZA_REG_HEAD_SEQ_HI]) << 32) | rw_[BZA_REG_HEAD_SEQ_LO];
        applied_off_ = rw_[BZA_REG_HEAD_OFF];
      }
      expect_read(BZA_REG_APPLIED_OFF, applied_off_);
      expect_read(BZA_REG_APPLIED_SEQ_LO, uint32_t(applied_seq_));
      expect_read(BZA_REG_APPLIED_SEQ_HI, uint32_t(applied_seq_ >> 32));

      // Applied pointer from the apply engine
      dut_->ap_applied_valid = 1;
      applied_seq_ = rng_();
      applied_off_ = rng_() & BZA_RING_OFF_MASK;
      dut_->ap_applied_seq = applied_seq_;
      dut_->ap_applied_off = applied_off_;
      tick();
      dut_->ap_applied_valid = 0;
      dut_->ap_applied_seq = rng_();
      expect_read(BZA_REG_APPLIED_SEQ_LO, uint32_t(applied_seq_));
      expect_read(BZA_REG_APPLIED_SEQ_HI, uint32_t(applied_seq_ >> 32));
      expect_read(BZA_REG_APPLIED_OFF, applied_off_);
    }
  }

  void random_errors(bool allow_write_error) {
    Errors e;
    e.invalid = chance(50);
    e.invalid_tag = rng_() & 0xFFFF;
    e.prog_tag = chance(40);
    e.prog_tag_value = rng_() & 0x7FF;
    e.double_free = chance(40);
    e.row = rng_() & 0x1FF;
    e.write_error = allow_write_error && chance(30);
    e.axi_id = rng_() & 1;
    e.read_error = chance(50);
    e.read_tag = rng_() & 0xFFFF;
    e.fatal_read = chance(20);
    e.replay_read = chance(20);
    e.replay_stop = chance(30);
    e.stop_reason = 1 + uint32_t(rng_() % 7);
    e.stop_off = uint32_t(rng_() & BZA_RING_OFF_MASK);
    e.gc_error = chance(40);
    e.gc_tag = uint32_t(rng_() & 0xFF);
    errors_next_ = e;
    tick();
  }

  void pop_and_compare(int entries) {
    for (int i = 0; i < entries; i++) {
      uint32_t status = read(BZA_REG_ERRLOG_STATUS);
      uint32_t want_status = uint32_t(log_.size()) | (overflow_ ? BZA_ERRLOG_STATUS_OVERFLOW_MASK : 0);
      if (status != want_status) report_.fail("ERRLOG_STATUS %08x expected %08x", status, want_status);
      if (log_.empty()) {
        expect_read(BZA_REG_ERRLOG_HEAD0, 0);
        expect_read(BZA_REG_ERRLOG_HEAD1, 0);
        return;
      }
      expect_read(BZA_REG_ERRLOG_HEAD0, log_.front().head0);
      expect_read(BZA_REG_ERRLOG_HEAD1, log_.front().head1);
      write(BZA_REG_ERRLOG_POP, BZA_ERRLOG_POP_POP_MASK, 0x1);
      log_.pop_front();
    }
  }

  void check_error_log() {
    // Spaced error cycles never fill the input queue
    for (int round = 0; round < 10; round++) {
      int cycles = 1 + int(rng_() % 6);
      for (int i = 0; i < cycles; i++) {
        random_errors(false);
        for (int k = 0; k < 6; k++) tick();
      }
      for (int k = 0; k < 10; k++) tick();
      pop_and_compare(int(rng_() % 12));
    }
    pop_and_compare(20);

    // A full log drops new entries and sets OVERFLOW until it is cleared
    while (log_.size() < BZA_ERRLOG_DEPTH + 4) {
      size_t before = log_.size();
      random_errors(false);
      for (int k = 0; k < 6; k++) tick();
      if (overflow_ && log_.size() == before) break;
    }
    for (int k = 0; k < 10; k++) tick();
    if (!overflow_) report_.fail("test did not fill the log");
    pop_and_compare(3);
    write(BZA_REG_ERRLOG_POP, BZA_ERRLOG_POP_CLEAR_OVERFLOW_MASK, 0x1);
    overflow_ = false;
    pop_and_compare(20);

    // Back-to-back error cycles into an empty log: whatever is not held must be
    // counted as overflow
    for (int i = 0; i < 5; i++) {
      Errors e;
      e.invalid = e.prog_tag = e.double_free = e.read_error = true;
      e.fatal_read = e.replay_stop = e.gc_error = true;
      e.stop_reason = 6;
      e.stop_off = uint32_t(rng_() & BZA_RING_OFF_MASK);
      e.gc_tag = uint32_t(rng_() & 0xFF);
      errors_next_ = e;
      tick();
    }
    for (int k = 0; k < 80; k++) tick();
    uint32_t status = read(BZA_REG_ERRLOG_STATUS);
    uint32_t held = status & BZA_ERRLOG_STATUS_ENTRIES_MASK;
    if (held < 35 && !(status & BZA_ERRLOG_STATUS_OVERFLOW_MASK))
      report_.fail("%u of 35 entries held without OVERFLOW", held);
    if (held < 35 && !(read(BZA_REG_IRQ_STATUS) & BZA_IRQ_ERRLOG_OVERFLOW_MASK))
      report_.fail("lost entries did not set IRQ bit 2");
    counter_[kInvalid] = read(BZA_REG_CNT_INVALID);
    for (int i = 0; i < 20; i++) write(BZA_REG_ERRLOG_POP, 0x3, 0x1);
    log_.clear();
    overflow_ = false;
    pop_and_compare(1);
    write(BZA_REG_IRQ_STATUS, BZA_IRQ_ALL_MASK, 0xF);
    irq_status_ = 0;
    expect_read(BZA_REG_IRQ_STATUS, 0);
  }

  void check_interrupts() {
    write(BZA_REG_IRQ_ENABLE, 0, 0xF);
    rw_[BZA_REG_IRQ_ENABLE] = 0;
    for (int round = 0; round < 30; round++) {
      switch (rng_() % 4) {
        case 0:
          random_errors(false);
          break;
        case 1:
          pulses_on_ = true;
          tick();
          pulses_on_ = false;
          break;
        case 2:
          if (!quiesce_) {
            quiesce_ = true;
            dut_->quiesce_done = 1;
            irq_status_ |= BZA_IRQ_QUIESCE_DONE_MASK;
          }
          break;
        default: {
          uint32_t clear = uint32_t(rng_()) & BZA_IRQ_ALL_MASK;
          write(BZA_REG_IRQ_STATUS, clear, 0x1);
          irq_status_ &= ~clear;
          break;
        }
      }
      uint32_t enable = uint32_t(rng_()) & BZA_IRQ_ALL_MASK;
      write(BZA_REG_IRQ_ENABLE, enable, 0x1);
      rw_[BZA_REG_IRQ_ENABLE] = enable;
      for (int k = 0; k < 12; k++) tick();
      expect_read(BZA_REG_IRQ_STATUS, irq_status_);
      bool want_irq = (irq_status_ & enable) != 0;
      if (dut_->irq != want_irq) report_.fail("irq %d expected %d", dut_->irq, want_irq);
      log_.clear();
      for (int i = 0; i < 6; i++) write(BZA_REG_ERRLOG_POP, 0x1, 0x1);
    }
  }

  void check_replay(int rounds) {
    for (int round = 0; round < rounds; round++) {
      // Status follows the replay engine
      dut_->rp_busy = chance(50);
      dut_->rp_done = chance(50);
      stop_reason_ = uint32_t(rng_() % 8);
      dut_->rp_stop_reason = stop_reason_;
      tick();
      expect_read(BZA_REG_STATUS, expected_status());

      // The stop point is logged with its reason and offset
      Errors e;
      e.replay_stop = true;
      e.stop_reason = 1 + uint32_t(rng_() % 7);
      e.stop_off = uint32_t(rng_() & BZA_RING_OFF_MASK);
      errors_next_ = e;
      stop_seq_ = rng_();
      dut_->rp_stop_seq = stop_seq_;
      tick();
      for (int k = 0; k < 8; k++) tick();
      expect_read(BZA_REG_REPLAY_STOP_OFF, stop_off_);
      expect_read(BZA_REG_REPLAY_STOP_SEQ_LO, uint32_t(stop_seq_));
      expect_read(BZA_REG_REPLAY_STOP_SEQ_HI, uint32_t(stop_seq_ >> 32));
      pop_and_compare(int(log_.size()));

      // A finished replay loads the applied pointer from its stop point
      if (chance(50)) {
        dut_->rp_init_valid = 1;
        tick();
        dut_->rp_init_valid = 0;
        applied_seq_ = stop_seq_;
        applied_off_ = stop_off_;
        dut_->rp_stop_seq = rng_();
        dut_->rp_stop_off = rng_() & BZA_RING_OFF_MASK;
        stop_seq_ = dut_->rp_stop_seq;
        stop_off_ = dut_->rp_stop_off;
      }
      expect_read(BZA_REG_APPLIED_OFF, applied_off_);
      expect_read(BZA_REG_APPLIED_SEQ_LO, uint32_t(applied_seq_));
      expect_read(BZA_REG_APPLIED_SEQ_HI, uint32_t(applied_seq_ >> 32));

      // Replay done interrupt on the rising edge only
      uint32_t enable = uint32_t(rng_()) & BZA_IRQ_ALL_MASK;
      write(BZA_REG_IRQ_ENABLE, enable, 0x1);
      rw_[BZA_REG_IRQ_ENABLE] = enable;
      expect_read(BZA_REG_IRQ_STATUS, irq_status_);
      for (int k = 0; k < 3; k++) tick();
      if (dut_->irq != ((irq_status_ & enable) != 0)) report_.fail("irq differs after replay status");
      if (chance(50)) {
        write(BZA_REG_IRQ_STATUS, BZA_IRQ_REPLAY_DONE_MASK, 0x1);
        irq_status_ &= ~BZA_IRQ_REPLAY_DONE_MASK;
        expect_read(BZA_REG_IRQ_STATUS, irq_status_);
      }
    }
    dut_->rp_busy = 0;
    dut_->rp_done = 0;
    tick();
    write(BZA_REG_IRQ_STATUS, BZA_IRQ_ALL_MASK, 0xF);
    irq_status_ = 0;
    expect_read(BZA_REG_IRQ_STATUS, 0);
  }

  // Each fatal level sets FATAL and IRQ bit 0. A prefetch read error also
  // logs one AXI_READ_ERROR with host tag 0 however long it stays high, and
  // so does the pulse of an apply or replay table read error.
  void check_fatal_sources() {
    for (int source = 0; source < 4; source++) {
      reset();
      write(BZA_REG_CTRL, 1, 0x1);
      rw_[BZA_REG_CTRL] = 1;
      for (int k = 0; k < 5; k++) tick();
      if (read(BZA_REG_STATUS) & BZA_STATUS_FATAL_MASK) report_.fail("FATAL set before the error");
      uint8_t* level[4] = {&dut_->ap_fatal, &dut_->rd_fatal, &dut_->rp_fatal, &dut_->rp_fatal};
      *level[source] = 1;
      if (source == 0 || source == 3) {
        Errors e;
        e.fatal_read = source == 0;
        e.replay_read = source == 3;
        errors_next_ = e;
      } else if (source == 1) {
        log_entry(5, 0, 0);
      }
      if (!fatal_) irq_status_ |= BZA_IRQ_FATAL_MASK;
      fatal_ = true;
      for (int k = 0; k < 20; k++) tick();
      check_outputs();
      uint32_t status = read(BZA_REG_STATUS);
      if (!(status & BZA_STATUS_FATAL_MASK) || (status & BZA_STATUS_INTAKE_OPEN_MASK))
        report_.fail("STATUS %08x after fatal source %d", status, source);
      expect_read(BZA_REG_IRQ_STATUS, irq_status_);
      pop_and_compare(int(log_.size()) + 1);
      *level[source] = 0;
    }
    reset();
  }

  void check_fatal() {
    write(BZA_REG_CTRL, 1, 0x1);
    rw_[BZA_REG_CTRL] = 1;
    dut_->pw_taken = 0;
    Errors e;
    e.write_error = true;
    e.axi_id = 1;
    errors_next_ = e;
    tick();
    for (int k = 0; k < 10; k++) tick();
    check_outputs();
    uint32_t status = read(BZA_REG_STATUS);
    if (!(status & BZA_STATUS_FATAL_MASK) || (status & BZA_STATUS_INTAKE_OPEN_MASK))
      report_.fail("STATUS %08x after a write error", status);
    if (!(read(BZA_REG_IRQ_STATUS) & BZA_IRQ_FATAL_MASK)) report_.fail("FATAL interrupt not set");
    write(BZA_REG_IRQ_STATUS, BZA_IRQ_FATAL_MASK, 0x1);
    dut_->jw_fatal = 1;
    for (int k = 0; k < 5; k++) tick();
    if (read(BZA_REG_IRQ_STATUS) & BZA_IRQ_FATAL_MASK) report_.fail("FATAL interrupt set again while fatal");
    if (!dut_->cr_fatal) report_.fail("cr_fatal cleared");
    dut_->jw_fatal = 0;
  }
};

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 1;
  for (int i = 1; i < argc; i++) {
    if (argv[i][0] != '+') {
      seed = strtoull(argv[i], nullptr, 0);
      break;
    }
  }
  Bench bench(seed, argc, argv);
  int status = bench.run();
  printf("csr seed %llu: %s\n", (unsigned long long)seed, status ? "FAILED" : "passed");
  return status;
}
