// Bzura-RR CSR block unit test

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <random>

#include "Vbza_rr_csr.h"
#include "bza_rr_regs.h"
#include "report.h"
#include "rr_csr_model.h"
#include "verilated.h"

namespace {

using rr_csr::Inputs;
using rr_csr::kCounters;
using rr_csr::kPages;
using rr_csr::kSteps;
using rr_csr::Model;
using rr_csr::Outputs;

const uint32_t kCounterReg[kCounters] = {
    BZA_RR_REG_CNT_REQUESTS,   BZA_RR_REG_CNT_READS,       BZA_RR_REG_CNT_RETRY_OK,
    BZA_RR_REG_CNT_SOFT_OK,    BZA_RR_REG_CNT_UNCORRECTABLE, BZA_RR_REG_CNT_READ_FAIL,
    BZA_RR_REG_CNT_DECODES,    BZA_RR_REG_CNT_ITERATIONS,  BZA_RR_REG_CNT_CORRECTED,
    BZA_RR_REG_CNT_STRAY_BEATS, BZA_RR_REG_CNT_RESET_BURSTS, BZA_RR_REG_CNT_HISTORY_HITS};

// Plain read-write registers with their implemented bits and reset values
struct RwReg {
  uint32_t offset;
  uint32_t bits;
  uint32_t reset;
};

const RwReg kRwRegs[] = {
    {BZA_RR_REG_CTRL, BZA_RR_CTRL_ENABLE_MASK, BZA_RR_CTRL_RESET},
    {BZA_RR_REG_RETRY_STEPS, BZA_RR_RETRY_STEPS_MASK, BZA_RR_RETRY_STEPS_RESET},
    {BZA_RR_REG_RETRY_MAX, BZA_RR_RETRY_MAX_MASK, BZA_RR_RETRY_MAX_RESET},
    {BZA_RR_REG_SOFT_READS, BZA_RR_SOFT_READS_MASK, BZA_RR_SOFT_READS_RESET},
    {BZA_RR_REG_HARD_MAG, BZA_RR_HARD_MAG_MASK, BZA_RR_HARD_MAG_RESET},
    {BZA_RR_REG_OFFSET, BZA_RR_OFFSET_MASK, BZA_RR_OFFSET_RESET},
    {BZA_RR_REG_ITER, BZA_RR_ITER_HARD_MASK | BZA_RR_ITER_SOFT_MASK, BZA_RR_ITER_RESET},
    {BZA_RR_REG_HIST_ADDR, BZA_RR_HIST_ADDR_MASK, 0},
    {BZA_RR_REG_IRQ_ENABLE, BZA_RR_IRQ_ALL_MASK, 0},
};

const uint32_t kReadOnly[] = {BZA_RR_REG_ID,           BZA_RR_REG_STATUS,           BZA_RR_REG_ERRLOG_STATUS,
                              BZA_RR_REG_ERRLOG_HEAD0, BZA_RR_REG_ERRLOG_HEAD1,     BZA_RR_REG_CNT_REQUESTS,
                              BZA_RR_REG_CNT_CORRECTED, BZA_RR_REG_CNT_HISTORY_HITS};

const uint32_t kUnmapped[] = {0x02C, 0x048, 0x07C, 0x090, 0x09C, 0x0C0, 0x0FC, 0x130, 0x200, 0x3FC, 0x500, 0xFFC};

// Background traffic, in percent a cycle
struct Traffic {
  int events = 0;
  int sns_errors = 0;
  int out_errors = 0;
  int world = 0;
  int hist_updates = 0;
  int idle = 40;
};

class Bench {
 public:
  Bench(uint64_t seed, uint64_t cycles, int argc, char** argv) : rng_(seed), random_cycles_(cycles) {
    context_ = std::make_unique<VerilatedContext>();
    context_->commandArgs(argc, argv);
    dut_ = std::make_unique<Vbza_rr_csr>(context_.get());
    report_.test = "rr_csr";
    report_.seed = seed;
    for (uint32_t& entry : hist_) entry = 0;
  }

  int run() {
    reset(3);
    report_.note("reset values, first access in the first cycle after reset");
    check_header();
    check_reset_values();
    report_.note("read-write registers with byte strobes and refused values");
    check_rw(300);
    report_.note("access errors and ignored address bits");
    check_access_errors();
    report_.note("retry, delta and LLR tables");
    check_tables(300);
    report_.note("history access");
    check_history(150);
    report_.note("status");
    check_status(40);
    report_.note("counters and their clear");
    check_counters();
    report_.note("error log from both sources");
    check_error_log();
    report_.note("interrupts");
    check_interrupts(60);
    report_.note("random traffic with resets in mid-traffic");
    check_random();
    report_.note(
        "%llu APB transfers, %llu refused writes, %llu log entries, %llu lost, %d logged out of cycle order, "
        "%llu history clears, %d resets",
        (unsigned long long)transfers_, (unsigned long long)refused_total_, (unsigned long long)pushed_total_,
        (unsigned long long)lost_total_, swaps_, (unsigned long long)hist_clears_, resets_);
    if (pushed_total_ == 0 || lost_total_ == 0 || refused_total_ == 0 || hist_clears_ == 0 || first_cycle_ == 0)
      report_.fail("a feature was not exercised: %llu pushed, %llu lost, %llu refused, %llu clears, %d first-cycle",
                   (unsigned long long)pushed_total_, (unsigned long long)lost_total_,
                   (unsigned long long)refused_total_, (unsigned long long)hist_clears_, first_cycle_);
#if VM_COVERAGE
    context_->coveragep()->write();
#endif
    return report_.failed() ? 1 : 0;
  }

 private:
  std::mt19937_64 rng_;
  uint64_t random_cycles_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vbza_rr_csr> dut_;
  bza::Reporter report_;
  Model model_;
  Inputs in_;
  Traffic traffic_;
  uint32_t hist_[rr_csr::kHistEntries];
  uint64_t transfers_ = 0;
  uint64_t pushed_total_ = 0;
  uint64_t lost_total_ = 0;
  uint64_t refused_total_ = 0;
  uint64_t hist_clears_ = 0;
  int resets_ = 0;
  int first_cycle_ = 0;
  int swaps_ = 0;
  bool last_slverr_ = false;
  uint32_t last_prdata_ = 0;
  bool pending_update_ = false;
  uint32_t pending_index_ = 0;
  uint32_t pending_step_ = 0;

  // Sources forced high in the next cycle (bit 0 sense buffer, bit 1 output)
  uint32_t forced_errors_ = 0;

  bool chance(int percent) { return int(rng_() % 100) < percent; }
  uint32_t random_below(uint32_t n) { return uint32_t(rng_() % n); }

  // Background stimulus of one cycle
  void fill_background() {
    in_.ev_request = chance(traffic_.events);
    in_.ev_hist_hit = in_.ev_request && chance(50);
    in_.ev_read = chance(traffic_.events);
    in_.ev_decode = chance(traffic_.events);
    in_.iter = 1 + random_below(31);
    in_.ev_result = chance(traffic_.events);
    in_.result_status = random_below(4);
    in_.corrected = in_.result_status < 2 ? random_below(8193) : 0;
    in_.ev_stray = chance(traffic_.events);
    in_.ev_reset_burst = chance(traffic_.events);
    in_.sns_log = chance(traffic_.sns_errors) || (forced_errors_ & 1);
    in_.sns_code = 1 + random_below(2);
    in_.sns_detail = uint32_t(rng_());
    in_.out_log = chance(traffic_.out_errors) || (forced_errors_ & 2);
    in_.out_code = 3 + random_below(2);
    in_.out_detail = uint32_t(rng_());
    forced_errors_ = 0;
    if (chance(traffic_.world)) randomize_world();
    in_.tbl_page = random_below(kPages);
    in_.tbl_step = random_below(kSteps);
    in_.pprot = random_below(8);
    pending_update_ = chance(traffic_.hist_updates);
    pending_index_ = random_below(rr_csr::kHistEntries);
    pending_step_ = random_below(16);
  }

  void randomize_world() {
    in_.fl_seen = chance(70);
    in_.in_use = chance(30) ? 0 : random_below(17);
  }

  void drive() {
    dut_->psel = in_.psel;
    dut_->penable = in_.penable;
    dut_->pwrite = in_.pwrite;
    dut_->paddr = in_.paddr;
    dut_->pwdata = in_.pwdata;
    dut_->pstrb = in_.pstrb;
    dut_->pprot = in_.pprot;
    dut_->fl_seen = in_.fl_seen;
    dut_->job_in_use_count = in_.in_use;
    dut_->job_ev_request = in_.ev_request;
    dut_->job_ev_hist_hit = in_.ev_hist_hit;
    dut_->seq_ev_read = in_.ev_read;
    dut_->dec_ev_decode = in_.ev_decode;
    dut_->dec_ev_iter = in_.iter;
    dut_->out_ev_result_valid = in_.ev_result;
    dut_->out_ev_status = in_.result_status;
    dut_->out_ev_corrected = in_.corrected;
    dut_->sns_ev_stray_beat = in_.ev_stray;
    dut_->sns_ev_reset_burst = in_.ev_reset_burst;
    dut_->sns_log_valid = in_.sns_log;
    dut_->sns_log_code = in_.sns_code;
    dut_->sns_log_detail = in_.sns_detail;
    dut_->out_log_valid = in_.out_log;
    dut_->out_log_code = in_.out_code;
    dut_->out_log_detail = in_.out_detail;
    dut_->seq_tbl_page = in_.tbl_page;
    dut_->seq_tbl_step = in_.tbl_step;
  }

  template <typename Wide>
  static uint64_t bits_of(const Wide& words, int lo, int width) {
    uint64_t value = 0;
    for (int i = 0; i < width; i++) {
      int b = lo + i;
      if ((words[b / 32] >> (b % 32)) & 1) value |= uint64_t(1) << i;
    }
    return value;
  }

  // Compare every output of this cycle with the model
  void check_outputs(const Outputs& o) {
    if (dut_->pready != o.pready) report_.fail("pready %d expected %d", dut_->pready, o.pready);
    if (o.complete) {
      bool alternate = o.prdata_has_alt && dut_->prdata != o.prdata && dut_->prdata == o.prdata_alt;
      bool data_ok = dut_->prdata == o.prdata || alternate;
      if (!data_ok || dut_->pslverr != o.pslverr)
        report_.fail("APB %s of %03x: %08x/%d expected %08x/%d", in_.pwrite ? "write" : "read", in_.paddr,
                     dut_->prdata, dut_->pslverr, o.prdata, o.pslverr);
      if (alternate) {
        model_.swap_head();
        swaps_++;
      }
    }
    if (dut_->irq != o.irq) report_.fail("irq %d expected %d", dut_->irq, o.irq);
    if (dut_->csr_enable != o.enable || dut_->csr_retry_steps != o.retry_steps ||
        dut_->csr_retry_max != o.retry_max || dut_->csr_soft_reads != o.soft_reads ||
        dut_->csr_hard_mag != o.hard_mag || dut_->csr_offset != o.offset || dut_->csr_hard_iter != o.hard_iter ||
        dut_->csr_soft_iter != o.soft_iter)
      report_.fail("configuration outputs %d %u %u %u %u %u %u %u, expected %d %u %u %u %u %u %u %u",
                   dut_->csr_enable, dut_->csr_retry_steps, dut_->csr_retry_max, dut_->csr_soft_reads,
                   dut_->csr_hard_mag, dut_->csr_offset, dut_->csr_hard_iter, dut_->csr_soft_iter, o.enable,
                   o.retry_steps, o.retry_max, o.soft_reads, o.hard_mag, o.offset, o.hard_iter, o.soft_iter);
    for (int p = 0; p < kPages; p++) {
      uint64_t deltas = bits_of(dut_->csr_deltas, 21 * p, 21);
      if (deltas != model_.deltas_bus(p))
        report_.fail("csr_deltas page %d %06llx expected %06x", p, (unsigned long long)deltas, model_.deltas_bus(p));
      uint64_t llr = bits_of(dut_->csr_llr, 40 * p, 40);
      if (llr != model_.llr_bus(p))
        report_.fail("csr_llr page %d %010llx expected %010llx", p, (unsigned long long)llr,
                     (unsigned long long)model_.llr_bus(p));
    }
    if (dut_->csr_tbl_offsets != o.tbl_offsets)
      report_.fail("retry table page %u step %u reads %08x expected %08x", in_.tbl_page, in_.tbl_step,
                   dut_->csr_tbl_offsets, o.tbl_offsets);
    if (dut_->csr_hist_index != o.hist_index) report_.fail("csr_hist_index %u expected %u", dut_->csr_hist_index, o.hist_index);
    if (dut_->csr_hist_write != o.hist_write || (o.hist_write && dut_->csr_hist_wdata != o.hist_wdata))
      report_.fail("history write %d/%u expected %d/%u", dut_->csr_hist_write, dut_->csr_hist_wdata, o.hist_write,
                   o.hist_wdata);
    if (dut_->csr_hist_clear != o.hist_clear) report_.fail("history clear %d expected %d", dut_->csr_hist_clear, o.hist_clear);
  }

  void tick() {
    fill_background();
    drive();
    dut_->clk = 0;
    dut_->eval();
    dut_->hist_cpu_rdata = hist_[dut_->csr_hist_index];
    dut_->eval();
    in_.hist_rdata = hist_[model_.hist_addr];
    check_outputs(model_.outputs(in_));
    last_prdata_ = dut_->prdata;
    last_slverr_ = dut_->pslverr;

    // Update the history stub, where a clear wins over a firmware write and that over a job
    bool clear = dut_->csr_hist_clear;
    bool write = dut_->csr_hist_write;
    uint32_t index = dut_->csr_hist_index;
    uint32_t wdata = dut_->csr_hist_wdata;

    model_.clock(in_, report_.cycle);
    dut_->clk = 1;
    context_->timeInc(1);
    dut_->eval();
    if (clear) {
      for (uint32_t& entry : hist_) entry = 0;
    } else {
      if (pending_update_) hist_[pending_index_] = pending_step_;
      if (write) hist_[index] = wdata & 0xF;
    }
    dut_->clk = 0;
    context_->timeInc(1);
    dut_->eval();
    report_.cycle++;
  }

  void collect_statistics() {
    pushed_total_ += model_.pushed_total;
    lost_total_ += model_.lost_total;
    refused_total_ += model_.refused_total;
    hist_clears_ += model_.hist_clears;
    model_.pushed_total = model_.lost_total = model_.refused_total = model_.hist_clears = 0;
  }

  // Assert reset asynchronously, hold it, and release it before a clock edge
  void reset(int cycles) {
    collect_statistics();
    resets_++;
    dut_->rst_n = 1;
    dut_->eval();
    dut_->rst_n = 0;
    dut_->eval();
    model_ = Model();
    for (uint32_t& entry : hist_) entry = 0;
    for (int i = 0; i < cycles; i++) {
      fill_background();
      drive();
      dut_->clk = 0;
      dut_->eval();
      if (dut_->pready || dut_->irq || dut_->prdata || dut_->pslverr || dut_->csr_hist_write || dut_->csr_hist_clear)
        report_.fail("output active in reset");
      dut_->clk = 1;
      dut_->eval();
      report_.cycle++;
    }
    dut_->clk = 0;
    dut_->eval();
    dut_->rst_n = 1;
    dut_->eval();
  }

  // Run one APB transfer, then an idle cycle at random
  uint32_t apb(bool write, uint32_t addr, uint32_t data, uint32_t strb, bool* error) {
    in_.psel = true;
    in_.penable = false;
    in_.pwrite = write;
    in_.paddr = addr;
    in_.pwdata = data;
    in_.pstrb = write ? strb : random_below(16);
    tick();
    in_.penable = true;
    do {
      tick();
    } while (!model_.ready);
    *error = last_slverr_;
    uint32_t value = last_prdata_;
    in_.psel = false;
    in_.penable = false;
    in_.paddr = random_below(0x1000);
    in_.pwdata = uint32_t(rng_());
    if (chance(traffic_.idle)) tick();
    transfers_++;
    return value;
  }

  uint32_t read(uint32_t addr) {
    bool error;
    return apb(false, addr, 0, 0, &error);
  }

  void write(uint32_t addr, uint32_t data, uint32_t strb = 0xF) {
    bool error;
    apb(true, addr, data, strb, &error);
  }

  // Directed expectations, written from the register table, on top of the model
  void expect_read(uint32_t addr, uint32_t want) {
    bool error;
    uint32_t got = apb(false, addr, 0, 0, &error);
    if (error || got != want) report_.fail("register %03x reads %08x (error %d), expected %08x", addr, got, error, want);
  }

  void expect_write_error(uint32_t addr, uint32_t data, uint32_t strb, bool want) {
    bool error;
    apb(true, addr, data, strb, &error);
    if (error != want) report_.fail("write %08x/%x to %03x: PSLVERR %d expected %d", data, strb, addr, error, want);
  }

  void idle(int cycles) {
    for (int i = 0; i < cycles; i++) tick();
  }

  void quiet() { traffic_ = Traffic(); }

  // The header's reset values against the model's, which come from the specification
  void check_header() {
    if (BZA_RR_DELTA_RESET != model_.delta_word(0)) report_.fail("header DELTA reset differs");
    if (BZA_RR_LLR_LO_RESET != model_.llr_word(0, false) || BZA_RR_LLR_HI_RESET != model_.llr_word(0, true))
      report_.fail("header LLR reset differs");
    if (BZA_RR_ITER_RESET != (model_.hard_iter | (model_.soft_iter << 8))) report_.fail("header ITER reset differs");
  }

  void check_reset_values() {
    expect_read(BZA_RR_REG_ID, 0xB2A77201u);
    expect_read(BZA_RR_REG_CTRL, 1);
    expect_read(BZA_RR_REG_RETRY_STEPS, 16);
    expect_read(BZA_RR_REG_RETRY_MAX, 15);
    expect_read(BZA_RR_REG_SOFT_READS, 7);
    expect_read(BZA_RR_REG_HARD_MAG, 8);
    expect_read(BZA_RR_REG_OFFSET, 1);
    expect_read(BZA_RR_REG_ITER, (20u << 8) | 10u);
    expect_read(BZA_RR_REG_HIST_ADDR, 0);
    expect_read(BZA_RR_REG_HIST_DATA, 0);
    expect_read(BZA_RR_REG_IRQ_STATUS, 0);
    expect_read(BZA_RR_REG_IRQ_ENABLE, 0);
    expect_read(BZA_RR_REG_ERRLOG_STATUS, 0);
    expect_read(BZA_RR_REG_ERRLOG_HEAD0, 0);
    expect_read(BZA_RR_REG_ERRLOG_HEAD1, 0);
    read(BZA_RR_REG_STATUS);
    for (int p = 0; p < kPages; p++) {
      expect_read(BZA_RR_REG_DELTA(p), 0x000C0804u);
      expect_read(BZA_RR_REG_LLR_LO(p), 0x0104070Cu);
      expect_read(BZA_RR_REG_LLR_HI(p), 0x14191C1Fu);
      expect_read(BZA_RR_REG_RETRY(p, 0), 0);
      expect_read(BZA_RR_REG_RETRY(p, 1), 0xFCFCFCFCu);
      expect_read(BZA_RR_REG_RETRY(p, 2), 0x04040404u);
      expect_read(BZA_RR_REG_RETRY(p, 15), 0xE0E0E0E0u);
      for (int s = 3; s < 15; s++) read(BZA_RR_REG_RETRY(p, s));
    }
    for (uint32_t offset : kCounterReg) expect_read(offset, 0);
  }

  void check_rw(int count) {
    const int regs = int(sizeof(kRwRegs) / sizeof(kRwRegs[0]));
    for (int i = 0; i < count; i++) {
      const RwReg& r = kRwRegs[random_below(uint32_t(regs))];
      uint32_t data = uint32_t(rng_());
      if (chance(40)) data &= 0x1F1F;
      if (chance(10)) data = 0;
      uint32_t strb = chance(50) ? 0xF : random_below(16);
      write(r.offset, data, strb);
      read(r.offset);
    }

    // Refused values keep the register
    write(BZA_RR_REG_RETRY_STEPS, 9);
    expect_write_error(BZA_RR_REG_RETRY_STEPS, 0, 0xF, true);
    expect_write_error(BZA_RR_REG_RETRY_STEPS, 17, 0xF, true);
    expect_write_error(BZA_RR_REG_RETRY_STEPS, 0x20, 0xF, true);
    expect_write_error(BZA_RR_REG_RETRY_STEPS, 0x100, 0x2, false);
    expect_read(BZA_RR_REG_RETRY_STEPS, 9);
    expect_write_error(BZA_RR_REG_RETRY_STEPS, 1, 0xF, false);
    expect_write_error(BZA_RR_REG_RETRY_STEPS, 16, 0x1, false);
    expect_read(BZA_RR_REG_RETRY_STEPS, 16);
    for (uint32_t value = 0; value < 8; value++) {
      bool bad = !(value == 0 || value == 3 || value == 5 || value == 7);
      for (int p = 0; p < kPages; p++)
        if (!Model::llr_rule(model_.llr[p], value)) bad = true;
      expect_write_error(BZA_RR_REG_SOFT_READS, value | 0x18u, 0xF, bad);
    }
    expect_write_error(BZA_RR_REG_SOFT_READS, 5, 0x1, false);
    expect_read(BZA_RR_REG_SOFT_READS, 5);
    write(BZA_RR_REG_HARD_MAG, 8);
    expect_write_error(BZA_RR_REG_HARD_MAG, 0x10, 0xF, true);
    expect_write_error(BZA_RR_REG_HARD_MAG, 0x00, 0xE, false);
    expect_read(BZA_RR_REG_HARD_MAG, 8);
    expect_write_error(BZA_RR_REG_ITER, 0x1F00, 0xF, true);
    expect_write_error(BZA_RR_REG_ITER, 0x001F, 0xF, true);
    expect_write_error(BZA_RR_REG_ITER, 0x0000, 0x2, true);
    expect_write_error(BZA_RR_REG_ITER, 0x0001, 0x1, false);
    expect_write_error(BZA_RR_REG_ITER, 0x1F00, 0x2, false);
    expect_read(BZA_RR_REG_ITER, 0x1F01);
    write(BZA_RR_REG_ITER, BZA_RR_ITER_RESET);
    write(BZA_RR_REG_SOFT_READS, BZA_RR_SOFT_READS_RESET);

    // CTRL pulses read 0 and keep ENABLE
    write(BZA_RR_REG_CTRL, 0x301, 0x2);
    expect_read(BZA_RR_REG_CTRL, model_.enable ? 1 : 0);
    write(BZA_RR_REG_CTRL, 1);
  }

  void check_access_errors() {
    for (uint32_t offset : kReadOnly) expect_write_error(offset, uint32_t(rng_()), 0xF, true);
    for (int i = 0; i < 3; i++) {
      bool error;
      uint32_t value = apb(false, BZA_RR_REG_ERRLOG_POP, 0, 0, &error);
      if (!error || value != 0) report_.fail("read of ERRLOG_POP gave %08x, error %d", value, error);
    }
    for (uint32_t offset : kUnmapped) {
      bool error;
      uint32_t value = apb(false, offset, 0, 0, &error);
      if (!error || value != 0) report_.fail("read of unmapped %03x gave %08x, error %d", offset, value, error);
      expect_write_error(offset, uint32_t(rng_()), 0xF, true);
    }
    for (int i = 0; i < 100; i++) {
      bool error;
      apb(chance(50), random_below(0x1000), uint32_t(rng_()), random_below(16), &error);
    }

    // Address bits 1:0 are ignored
    expect_read(BZA_RR_REG_ID + 3, 0xB2A77201u);
    expect_write_error(BZA_RR_REG_RETRY_MAX + 2, 6, 0xF, false);
    expect_read(BZA_RR_REG_RETRY_MAX + 1, 6);
  }

  uint32_t random_llr_word() {
    uint32_t word = 0;
    for (int n = 0; n < 4; n++) {
      uint32_t field = random_below(32);
      if (field == 0x10 && chance(70)) field = 0x11;
      word |= (field | (random_below(8) << 5)) << (8 * n);
    }
    return word;
  }

  void check_tables(int count) {
    for (int i = 0; i < count; i++) {
      int p = int(random_below(kPages));
      uint32_t strb = chance(60) ? 0xF : random_below(16);
      switch (random_below(4)) {
        case 0:
          write(BZA_RR_REG_RETRY(p, random_below(kSteps)), uint32_t(rng_()), strb);
          break;
        case 1:
          write(BZA_RR_REG_DELTA(p), uint32_t(rng_()), strb);
          read(BZA_RR_REG_DELTA(p));
          break;
        case 2: {
          bool upper = chance(50);
          write(upper ? BZA_RR_REG_LLR_HI(p) : BZA_RR_REG_LLR_LO(p), random_llr_word(), strb);
          read(upper ? BZA_RR_REG_LLR_HI(p) : BZA_RR_REG_LLR_LO(p));
          break;
        }
        default:
          read(BZA_RR_REG_RETRY(p, random_below(kSteps)));
          break;
      }
    }

    // An LLR of -16 is refused in either half, judged after the byte merge
    write(BZA_RR_REG_LLR_LO(1), 0x0A0B0C0Du);
    expect_write_error(BZA_RR_REG_LLR_LO(1), 0x00100000u, 0xF, true);
    expect_write_error(BZA_RR_REG_LLR_HI(2), 0x10000000u, 0x8, true);
    expect_write_error(BZA_RR_REG_LLR_LO(1), 0x10101010u, 0x0, false);
    expect_read(BZA_RR_REG_LLR_LO(1), 0x0A0B0C0Du);
    expect_write_error(BZA_RR_REG_LLR_LO(1), 0xEFEFEFEFu, 0xF, false);
    expect_read(BZA_RR_REG_LLR_LO(1), 0x0F0F0F0Fu);
    expect_write_error(BZA_RR_REG_LLR_LO(1), 0x00000010u, 0x1, true);
    expect_write_error(BZA_RR_REG_LLR_LO(1), 0x00001000u, 0x2, true);
    expect_write_error(BZA_RR_REG_LLR_LO(1), 0x01010101u, 0xF, false);
    expect_read(BZA_RR_REG_LLR_LO(1), 0x01010101u);

    // The LLR rule against SOFT_READS
    write(BZA_RR_REG_SOFT_READS, 7);
    for (int p = 0; p < kPages; p++) {
      write(BZA_RR_REG_LLR_LO(p), 0x0104070Cu);
      write(BZA_RR_REG_LLR_HI(p), 0x14191C1Fu);
    }
    expect_write_error(BZA_RR_REG_SOFT_READS, 3, 0xF, true);
    expect_write_error(BZA_RR_REG_SOFT_READS, 5, 0x1, false);
    expect_write_error(BZA_RR_REG_SOFT_READS, 7, 0x1, false);
    expect_write_error(BZA_RR_REG_LLR_HI(2), 0x01191C1Fu, 0xF, true);
    expect_write_error(BZA_RR_REG_LLR_HI(2), 0x00191C1Fu, 0x8, true);
    expect_write_error(BZA_RR_REG_LLR_LO(3), 0x0104071Fu, 0x1, true);
    expect_write_error(BZA_RR_REG_LLR_LO(3), 0x01040700u, 0x1, true);
    expect_write_error(BZA_RR_REG_LLR_LO(3), 0x01040701u, 0x1, false);
    for (int p = 0; p < kPages; p++) expect_write_error(BZA_RR_REG_LLR_LO(p), 0x141C040Cu, 0xF, false);
    expect_write_error(BZA_RR_REG_LLR_HI(0), 0x14190C1Fu, 0xF, false);
    expect_write_error(BZA_RR_REG_SOFT_READS, 5, 0xF, true);
    expect_write_error(BZA_RR_REG_SOFT_READS, 3, 0xF, false);
    expect_read(BZA_RR_REG_SOFT_READS, 3);
    expect_write_error(BZA_RR_REG_LLR_LO(1), 0x041C040Cu, 0x8, true);
    expect_write_error(BZA_RR_REG_LLR_HI(1), 0x04040404u, 0xF, false);
    expect_write_error(BZA_RR_REG_SOFT_READS, 7, 0xF, true);
    expect_write_error(BZA_RR_REG_SOFT_READS, 0, 0xF, false);
    expect_write_error(BZA_RR_REG_LLR_LO(1), 0x04040404u, 0xF, false);
    expect_write_error(BZA_RR_REG_SOFT_READS, 3, 0xF, true);
    for (int p = 0; p < kPages; p++) {
      write(BZA_RR_REG_LLR_LO(p), 0x0104070Cu);
      write(BZA_RR_REG_LLR_HI(p), 0x14191C1Fu);
    }
    expect_write_error(BZA_RR_REG_SOFT_READS, 7, 0xF, false);

    // Every entry is read back
    for (int p = 0; p < kPages; p++)
      for (int s = 0; s < kSteps; s++) read(BZA_RR_REG_RETRY(p, s));
  }

  void check_history(int count) {
    quiet();
    traffic_.hist_updates = 20;
    for (int i = 0; i < count; i++) {
      switch (random_below(6)) {
        case 0:
          write(BZA_RR_REG_HIST_ADDR, uint32_t(rng_()), chance(80) ? 0xF : random_below(16));
          break;
        case 1:
        case 2:
          read(BZA_RR_REG_HIST_DATA);
          break;
        case 3:
          write(BZA_RR_REG_HIST_DATA, uint32_t(rng_()), chance(70) ? 0xF : random_below(16));
          read(BZA_RR_REG_HIST_DATA);
          break;
        case 4:
          write(BZA_RR_REG_HIST_ADDR, random_below(256));
          write(BZA_RR_REG_HIST_DATA, random_below(16));
          break;
        default:
          if (chance(20)) write(BZA_RR_REG_CTRL, BZA_RR_CTRL_HIST_CLEAR_MASK | (model_.enable ? 1u : 0u), 0x3);
          read(BZA_RR_REG_HIST_DATA);
          break;
      }
    }

    // A write, then a clear in the cycle before the read's setup
    traffic_.hist_updates = 0;
    traffic_.idle = 0;
    write(BZA_RR_REG_HIST_ADDR, 0x5A);
    write(BZA_RR_REG_HIST_DATA, 0xB);
    expect_read(BZA_RR_REG_HIST_DATA, 0xB);
    write(BZA_RR_REG_HIST_DATA, 0x3, 0x2);
    expect_read(BZA_RR_REG_HIST_DATA, 0xB);
    write(BZA_RR_REG_CTRL, BZA_RR_CTRL_HIST_CLEAR_MASK, 0x2);
    expect_read(BZA_RR_REG_HIST_DATA, 0);
    expect_read(BZA_RR_REG_CTRL, 1);
    quiet();
  }

  void check_status(int count) {
    for (int i = 0; i < count; i++) {
      randomize_world();
      read(BZA_RR_REG_STATUS);
      if (chance(30)) idle(1);
    }
  }

  void check_counters() {
    traffic_.events = 30;
    for (int round = 0; round < 8; round++) {
      idle(50 + int(random_below(200)));
      for (uint32_t offset : kCounterReg) read(offset);
      if (round % 2 == 1) {
        write(BZA_RR_REG_CTRL, BZA_RR_CTRL_CLEAR_COUNTERS_MASK | (model_.enable ? 1u : 0u), chance(70) ? 0x3 : 0x2);
        for (uint32_t offset : kCounterReg) read(offset);
      }
      if (round == 4) {
        // A clear in a byte whose strobe is low does nothing
        write(BZA_RR_REG_CTRL, BZA_RR_CTRL_CLEAR_COUNTERS_MASK | 1u, 0x1);
        read(BZA_RR_REG_CNT_READS);
      }
    }
    quiet();
  }

  // Read and pop the whole log, comparing each entry
  void drain_log() {
    for (int i = 0; i < 40 && !model_.log.empty(); i++) {
      read(BZA_RR_REG_ERRLOG_STATUS);
      read(BZA_RR_REG_ERRLOG_HEAD0);
      read(BZA_RR_REG_ERRLOG_HEAD1);
      write(BZA_RR_REG_ERRLOG_POP, BZA_RR_ERRLOG_POP_POP_MASK, chance(80) ? 0x1 : 0xF);
    }
    read(BZA_RR_REG_ERRLOG_STATUS);
    read(BZA_RR_REG_ERRLOG_HEAD0);
    read(BZA_RR_REG_ERRLOG_HEAD1);
  }

  void check_error_log() {
    quiet();
    traffic_.idle = 0;

    // Random bursts from both sources, with ERRLOG_STATUS polled
    for (int round = 0; round < 30; round++) {
      traffic_.sns_errors = chance(30) ? 100 : 10 + int(random_below(60));
      traffic_.out_errors = chance(30) ? 100 : 10 + int(random_below(60));
      int length = 1 + int(random_below(10));
      for (int i = 0; i < length; i++) read(BZA_RR_REG_ERRLOG_STATUS);
      traffic_.sns_errors = traffic_.out_errors = 0;
      for (int i = 0; i < 4; i++) read(BZA_RR_REG_ERRLOG_STATUS);
      if (chance(50) || model_.log.size() > 12) drain_log();
      if (model_.overflow && chance(50)) write(BZA_RR_REG_ERRLOG_POP, BZA_RR_ERRLOG_POP_CLEAR_OVERFLOW_MASK, 0x1);
    }
    drain_log();

    // Fill to 15, then report two at once so that one is kept and one is lost
    write(BZA_RR_REG_ERRLOG_POP, BZA_RR_ERRLOG_POP_CLEAR_OVERFLOW_MASK, 0x1);
    while (model_.log.size() < size_t(rr_csr::kLogDepth - 1)) {
      forced_errors_ = 1u + random_below(3);
      if (model_.log.size() == size_t(rr_csr::kLogDepth - 2)) forced_errors_ = 1u << random_below(2);
      tick();
    }
    idle(2);
    expect_read(BZA_RR_REG_ERRLOG_STATUS, rr_csr::kLogDepth - 1);
    forced_errors_ = 3;
    tick();
    idle(2);
    expect_read(BZA_RR_REG_ERRLOG_STATUS, rr_csr::kLogDepth | BZA_RR_ERRLOG_STATUS_OVERFLOW_MASK);
    if (!(read(BZA_RR_REG_IRQ_STATUS) & BZA_RR_IRQ_ERRLOG_OVERFLOW_MASK)) report_.fail("overflow did not set IRQ bit 1");

    // A pop of a full log in the cycle of a new entry still drops it
    in_.psel = true;
    in_.penable = false;
    in_.pwrite = true;
    in_.paddr = BZA_RR_REG_ERRLOG_POP;
    in_.pwdata = BZA_RR_ERRLOG_POP_POP_MASK | BZA_RR_ERRLOG_POP_CLEAR_OVERFLOW_MASK;
    in_.pstrb = 0x1;
    tick();
    in_.penable = true;
    forced_errors_ = 1;
    tick();
    in_.psel = false;
    in_.penable = false;
    idle(2);
    expect_read(BZA_RR_REG_ERRLOG_STATUS, (rr_csr::kLogDepth - 1) | BZA_RR_ERRLOG_STATUS_OVERFLOW_MASK);
    write(BZA_RR_REG_ERRLOG_POP, BZA_RR_ERRLOG_POP_CLEAR_OVERFLOW_MASK, 0x1);
    drain_log();
    expect_read(BZA_RR_REG_ERRLOG_STATUS, 0);
    expect_read(BZA_RR_REG_ERRLOG_HEAD0, 0);
    write(BZA_RR_REG_ERRLOG_POP, BZA_RR_ERRLOG_POP_POP_MASK, 0x1);
    write(BZA_RR_REG_IRQ_STATUS, BZA_RR_IRQ_ALL_MASK);
    quiet();
  }

  void check_interrupts(int rounds) {
    for (int round = 0; round < rounds; round++) {
      switch (random_below(4)) {
        case 0:
          traffic_.sns_errors = 20;
          traffic_.out_errors = 20;
          idle(3);
          traffic_.sns_errors = traffic_.out_errors = 0;
          break;
        case 1:
          traffic_.events = 40;
          idle(3);
          traffic_.events = 0;
          break;
        default:
          write(BZA_RR_REG_IRQ_STATUS, uint32_t(rng_()), random_below(16));
          break;
      }
      write(BZA_RR_REG_IRQ_ENABLE, uint32_t(rng_()), random_below(16));
      idle(int(random_below(16)));
      read(BZA_RR_REG_IRQ_STATUS);
      if (model_.log.size() > 8) drain_log();
    }

    // A result in the cycle of the write of 1 leaves its bit set
    traffic_.events = 100;
    write(BZA_RR_REG_IRQ_STATUS, BZA_RR_IRQ_ALL_MASK);
    traffic_.events = 0;
    read(BZA_RR_REG_IRQ_STATUS);
    idle(4);
    drain_log();
    write(BZA_RR_REG_IRQ_STATUS, BZA_RR_IRQ_ALL_MASK);
    expect_read(BZA_RR_REG_IRQ_STATUS, 0);
  }

  // Random operations over every register with all traffic running
  void random_op() {
    switch (random_below(12)) {
      case 0: {
        const RwReg& r = kRwRegs[random_below(sizeof(kRwRegs) / sizeof(kRwRegs[0]))];
        write(r.offset, uint32_t(rng_()) & (chance(50) ? 0xFFFFFFFFu : 0x1F1Fu), random_below(16));
        break;
      }
      case 1:
        write(BZA_RR_REG_RETRY(random_below(kPages), random_below(kSteps)), uint32_t(rng_()), random_below(16));
        break;
      case 2: {
        uint32_t p = random_below(kPages);
        uint32_t offset = chance(30) ? BZA_RR_REG_DELTA(p) : (chance(50) ? BZA_RR_REG_LLR_LO(p) : BZA_RR_REG_LLR_HI(p));
        if (chance(50)) {
          write(offset, random_llr_word(), random_below(16));
        } else {
          read(offset);
        }
        break;
      }
      case 3:
        write(BZA_RR_REG_ERRLOG_POP, random_below(4), random_below(2));
        break;
      case 4:
        write(BZA_RR_REG_IRQ_STATUS, uint32_t(rng_()), random_below(16));
        break;
      case 5:
        write(BZA_RR_REG_CTRL, uint32_t(rng_()) & 0x301u, random_below(16));
        break;
      case 6:
        read(kCounterReg[random_below(kCounters)]);
        break;
      case 7: {
        bool error;
        apb(chance(50), random_below(0x1000), uint32_t(rng_()), random_below(16), &error);
        break;
      }
      case 8:
        if (chance(50)) {
          write(BZA_RR_REG_HIST_ADDR, random_below(256));
        } else {
          write(BZA_RR_REG_HIST_DATA, uint32_t(rng_()), random_below(16));
        }
        read(BZA_RR_REG_HIST_DATA);
        break;
      case 9:
      case 10:
        read(BZA_RR_REG_ERRLOG_HEAD0);
        read(BZA_RR_REG_ERRLOG_HEAD1);
        write(BZA_RR_REG_ERRLOG_POP, chance(90) ? 1 : 3, 0x1);
        break;
      default: {
        const uint32_t status_regs[] = {BZA_RR_REG_STATUS, BZA_RR_REG_ERRLOG_STATUS, BZA_RR_REG_ERRLOG_HEAD0,
                                        BZA_RR_REG_ERRLOG_HEAD1, BZA_RR_REG_IRQ_STATUS};
        read(status_regs[random_below(5)]);
        break;
      }
    }
  }

  void check_random() {
    uint64_t end = report_.cycle + random_cycles_;
    uint64_t next_note = report_.cycle + random_cycles_ / 4;
    while (report_.cycle < end && !report_.stopped()) {
      traffic_.events = int(random_below(40));
      traffic_.sns_errors = chance(10) ? int(random_below(100)) : int(random_below(6));
      traffic_.out_errors = chance(10) ? int(random_below(100)) : int(random_below(6));
      traffic_.world = 10;
      traffic_.hist_updates = int(random_below(20));
      traffic_.idle = int(random_below(60));
      int ops = 20 + int(random_below(200));
      for (int i = 0; i < ops; i++) random_op();

      // Reset in mid-traffic, at times inside a transfer, then access at once
      bool inside = chance(50);
      if (inside) {
        in_.psel = true;
        in_.penable = false;
        in_.pwrite = chance(50);
        in_.paddr = random_below(0x1000);
        in_.pwdata = uint32_t(rng_());
        in_.pstrb = random_below(16);
        tick();
      }
      reset(1 + int(random_below(4)));
      quiet();
      if (inside || chance(50)) {
        // The access phase meets the first cycle after reset and waits one cycle
        first_cycle_++;
        in_.psel = true;
        in_.penable = true;
        in_.pwrite = chance(50);
        in_.paddr = in_.pwrite ? BZA_RR_REG_ERRLOG_POP : (chance(50) ? BZA_RR_REG_ID : random_below(0x1000));
        in_.pwdata = BZA_RR_ERRLOG_POP_POP_MASK;
        in_.pstrb = 0xF;
        tick();
        tick();
        in_.psel = false;
        in_.penable = false;
      }
      check_reset_values();
      if (report_.cycle >= next_note) {
        report_.note("random traffic at cycle %llu", (unsigned long long)report_.cycle);
        next_note += random_cycles_ / 4;
      }
    }
    quiet();
    collect_statistics();
  }
};

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 1;
  uint64_t cycles = 200000;
  int position = 0;
  for (int i = 1; i < argc; i++) {
    if (argv[i][0] == '+') continue;
    if (position == 0) seed = strtoull(argv[i], nullptr, 0);
    if (position == 1) cycles = strtoull(argv[i], nullptr, 0);
    position++;
  }
  Bench bench(seed, cycles, argc, argv);
  int status = bench.run();
  printf("rr_csr seed %llu: %s\n", (unsigned long long)seed, status ? "FAILED" : "passed");
  return status;
}
