// Collector CSR block unit test

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <random>
#include <vector>

#include "Vbza_gc_csr.h"
#include "bza_gc_regs.h"
#include "gc_csr_model.h"
#include "report.h"
#include "verilated.h"

namespace {

using gc_csr::Inputs;
using gc_csr::kCounters;
using gc_csr::kShards;
using gc_csr::kUnitSources;
using gc_csr::Model;

const uint32_t kCounterReg[kCounters] = {
    BZA_GC_REG_CNT_RELEASES,      BZA_GC_REG_CNT_SEALS,       BZA_GC_REG_CNT_PASSES,
    BZA_GC_REG_CNT_VICTIMS,       BZA_GC_REG_CNT_VALID_MUS,   BZA_GC_REG_CNT_COPIES,
    BZA_GC_REG_CNT_LANDED,        BZA_GC_REG_CNT_DROPPED,     BZA_GC_REG_CNT_REMAP_ERRORS,
    BZA_GC_REG_CNT_PROGRAM_FAILS, BZA_GC_REG_CNT_READ_FAILS,  BZA_GC_REG_CNT_RESCANS,
    BZA_GC_REG_CNT_STUCK,         BZA_GC_REG_CNT_ERASES,      BZA_GC_REG_CNT_ERASE_FAILS,
    BZA_GC_REG_CNT_FREED,         BZA_GC_REG_CNT_GLITCHES};

// Read-write registers with their implemented bits and reset values
struct RwReg {
  uint32_t offset;
  uint32_t bits;
  uint32_t reset;
};

const RwReg kRwRegs[] = {
    {BZA_GC_REG_CTRL, BZA_GC_CTRL_ENABLE_MASK | BZA_GC_CTRL_HOLD_MASK, BZA_GC_CTRL_RESET},
    {BZA_GC_REG_GC_LOW, BZA_GC_GC_LOW_MASK, BZA_GC_GC_LOW_RESET},
    {BZA_GC_REG_GC_HIGH, BZA_GC_GC_HIGH_MASK, BZA_GC_GC_HIGH_RESET},
    {BZA_GC_REG_VICTIM_MAX_VALID, BZA_GC_VICTIM_MAX_VALID_MASK, BZA_GC_VICTIM_MAX_VALID_RESET},
    {BZA_GC_REG_SB_PAGES, BZA_GC_SB_PAGES_MASK, BZA_GC_SB_PAGES_RESET},
    {BZA_GC_REG_MAX_INFLIGHT, BZA_GC_MAX_INFLIGHT_MASK, BZA_GC_MAX_INFLIGHT_RESET},
    {BZA_GC_REG_COPY_RETRY, BZA_GC_COPY_RETRY_MASK, BZA_GC_COPY_RETRY_RESET},
    {BZA_GC_REG_RESCAN_LIMIT, BZA_GC_RESCAN_LIMIT_MASK, BZA_GC_RESCAN_LIMIT_RESET},
    {BZA_GC_REG_SETTLE, BZA_GC_SETTLE_MASK, BZA_GC_SETTLE_RESET},
    {BZA_GC_REG_DEBOUNCE, BZA_GC_DEBOUNCE_MASK, BZA_GC_DEBOUNCE_RESET},
    {BZA_GC_REG_P2L_BUF_LO, BZA_GC_BASE_LO_MASK, 0},
    {BZA_GC_REG_P2L_BUF_HI, BZA_GC_BASE_HI_MASK, 0},
    {BZA_GC_REG_L2P_BASE_LO(0), BZA_GC_BASE_LO_MASK, 0},
    {BZA_GC_REG_L2P_BASE_HI(0), BZA_GC_BASE_HI_MASK, 0},
    {BZA_GC_REG_L2P_BASE_LO(1), BZA_GC_BASE_LO_MASK, 0},
    {BZA_GC_REG_L2P_BASE_HI(1), BZA_GC_BASE_HI_MASK, 0},
    {BZA_GC_REG_L2P_BASE_LO(2), BZA_GC_BASE_LO_MASK, 0},
    {BZA_GC_REG_L2P_BASE_HI(2), BZA_GC_BASE_HI_MASK, 0},
    {BZA_GC_REG_L2P_BASE_LO(3), BZA_GC_BASE_LO_MASK, 0},
    {BZA_GC_REG_L2P_BASE_HI(3), BZA_GC_BASE_HI_MASK, 0},
    {BZA_GC_REG_IRQ_ENABLE, BZA_GC_IRQ_ALL_MASK, 0},
    {BZA_GC_REG_TBL_ARG, BZA_GC_TBL_ARG_MASK, 0},
};

const uint32_t kReadOnly[] = {
    BZA_GC_REG_ID,           BZA_GC_REG_STATUS,          BZA_GC_REG_ERRLOG_STATUS,
    BZA_GC_REG_ERRLOG_HEAD0, BZA_GC_REG_ERRLOG_HEAD1,    BZA_GC_REG_TBL_RESULT,
    BZA_GC_REG_RECOUNT_RESULT, BZA_GC_REG_OUTSTANDING,  BZA_GC_REG_REL_SEQ_MAX_LO(0),
    BZA_GC_REG_REL_SEQ_MAX_HI(1), BZA_GC_REG_REL_SEQ_MAX_LO(2), BZA_GC_REG_REL_SEQ_MAX_HI(3),
    BZA_GC_REG_CNT_RELEASES, BZA_GC_REG_CNT_GLITCHES};

const uint32_t kWriteOnly[] = {BZA_GC_REG_ERRLOG_POP, BZA_GC_REG_TBL_CMD, BZA_GC_REG_RECOUNT};

// Background traffic, in percent a cycle
struct Traffic {
  int events = 0;
  int errors = 0;
  int world = 0;
  int glitches = 0;
  int glitch_max = 1;
  int table_ready = 70;
  int table_delay = 6;
  int recount_ready = 70;
  int recount_delay = 20;
  int idle = 40;
};

class Bench {
 public:
  Bench(uint64_t seed, uint64_t cycles, int argc, char** argv) : rng_(seed), random_cycles_(cycles) {
    context_ = std::make_unique<VerilatedContext>();
    context_->commandArgs(argc, argv);
    dut_ = std::make_unique<Vbza_gc_csr>(context_.get());
    report_.test = "gc_csr";
    report_.seed = seed;
  }

  int run() {
    reset(3);
    report_.note("reset values, first access in the first cycle after reset");
    check_reset_values();
    report_.note("read-write registers with byte strobes and refused values");
    check_rw(400);
    report_.note("access errors");
    check_access_errors();
    report_.note("64-bit pairs");
    check_pairs(200);
    report_.note("status and outstanding");
    check_status(60);
    report_.note("counters and their clear");
    check_counters();
    report_.note("error log from all sources at once");
    check_error_log();
    report_.note("interrupts");
    check_interrupts(60);
    report_.note("table access");
    check_table(150);
    report_.note("recount");
    check_recount(60);
    report_.note("power-fail glitches and a taken failure");
    check_power();
    report_.note("random traffic with resets in mid-traffic");
    check_random();
    report_.note("%llu APB transfers, %llu log entries, %llu lost, worst visibility %llu cycles, %d resets",
                 (unsigned long long)transfers_, (unsigned long long)pushed_total_,
                 (unsigned long long)lost_total_, (unsigned long long)worst_latency_, resets_);
    if (pushed_total_ == 0 || lost_total_ == 0 || takes_ == 0 || table_ops_ == 0 || recounts_ == 0)
      report_.fail("a feature was not exercised: %llu pushed, %llu lost, %d takes, %d table ops, %d recounts",
                   (unsigned long long)pushed_total_, (unsigned long long)lost_total_, takes_, table_ops_,
                   recounts_);
#if VM_COVERAGE
    context_->coveragep()->write();
#endif
    return report_.failed() ? 1 : 0;
  }

 private:
  std::mt19937_64 rng_;
  uint64_t random_cycles_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vbza_gc_csr> dut_;
  bza::Reporter report_;
  Model model_;
  Inputs in_;
  Traffic traffic_;
  uint64_t transfers_ = 0;
  uint64_t pushed_total_ = 0;
  uint64_t lost_total_ = 0;
  uint64_t worst_latency_ = 0;
  int resets_ = 0;
  int takes_ = 0;
  int table_ops_ = 0;
  int recounts_ = 0;

  // Stubs of the table and the scanner
  bool table_waiting_ = false;
  uint64_t table_due_ = 0;
  bool recount_waiting_ = false;
  uint64_t recount_due_ = 0;

  // Scripted power_fail_n: cycles left low
  int power_low_ = 0;
  bool last_slverr_ = false;
  uint32_t last_prdata_ = 0;

  // Sources and events forced high in the next cycle
  uint32_t forced_errors_ = 0;
  int forced_event_ = -1;

  bool chance(int percent) { return int(rng_() % 100) < percent; }
  uint32_t random_below(uint32_t n) { return uint32_t(rng_() % n); }

  // Background stimulus of one cycle
  void fill_background() {
    uint64_t cycle = report_.cycle;
    for (int s = 0; s < kUnitSources; s++) {
      in_.err_valid[s] = chance(traffic_.errors) || ((forced_errors_ >> s) & 1);
      in_.err_code[s] = 1 + random_below(15);
      in_.err_info[s] = uint32_t(rng_());
    }
    in_.release_lanes = chance(traffic_.events) ? random_below(16) : 0;
    for (int c = gc_csr::kSeals; c < gc_csr::kGlitches; c++) in_.event[c] = chance(traffic_.events) || c == forced_event_;
    forced_errors_ = 0;
    forced_event_ = -1;
    if (chance(traffic_.world)) randomize_world();

    // Table stub
    in_.tb_ready = chance(traffic_.table_ready);
    in_.tb_rsp_valid = table_waiting_ && cycle == table_due_;
    in_.tb_rsp_ok = chance(80);
    in_.tb_rsp_state = random_below(8);
    in_.tb_rsp_count = uint32_t(rng_()) & BZA_GC_TBL_RESULT_COUNT_MASK;

    // Scanner stub
    in_.rc_ready = chance(traffic_.recount_ready);
    in_.rc_done = recount_waiting_ && cycle == recount_due_;
    in_.rc_ok = chance(75);
    in_.rc_count = uint32_t(rng_()) & BZA_GC_RECOUNT_RESULT_COUNT_MASK;

    // Power input
    if (power_low_ == 0 && chance(traffic_.glitches)) power_low_ = 1 + int(random_below(uint32_t(traffic_.glitch_max)));
    in_.power_fail_n = power_low_ == 0;
    if (power_low_ > 0) power_low_--;
    in_.pprot = random_below(8);
  }

  void randomize_world() {
    in_.init_done = chance(50);
    in_.collecting = chance(50);
    in_.se_busy = chance(50);
    in_.sc_busy = chance(50);
    in_.er_idle = chance(50);
    in_.floors_ok = chance(50);
    in_.wait_count = chance(50) ? 0 : random_below(5);
    in_.free_count = random_below(4097);
    in_.in_use = random_below(257);
    in_.ax_outstanding = random_below(17);
    for (int s = 0; s < kShards; s++) in_.rel_seq_max[s] = rng_();
  }

  void drive() {
    dut_->psel = in_.psel;
    dut_->penable = in_.penable;
    dut_->pwrite = in_.pwrite;
    dut_->paddr = in_.paddr;
    dut_->pwdata = in_.pwdata;
    dut_->pstrb = in_.pstrb;
    dut_->pprot = in_.pprot;
    dut_->power_fail_n = in_.power_fail_n;
    dut_->tb_cr_ready = in_.tb_ready;
    dut_->tb_cr_rsp_valid = in_.tb_rsp_valid;
    dut_->tb_cr_rsp_ok = in_.tb_rsp_ok;
    dut_->tb_cr_rsp_state = in_.tb_rsp_state;
    dut_->tb_cr_rsp_count = in_.tb_rsp_count;
    dut_->sc_recount_ready = in_.rc_ready;
    dut_->sc_recount_done = in_.rc_done;
    dut_->sc_recount_ok = in_.rc_ok;
    dut_->sc_recount_count = in_.rc_count;
    dut_->tb_init_done = in_.init_done;
    dut_->tb_free_count = in_.free_count;
    dut_->se_collecting = in_.collecting;
    dut_->se_busy = in_.se_busy;
    dut_->sc_busy = in_.sc_busy;
    dut_->er_idle = in_.er_idle;
    dut_->er_floors_ok = in_.floors_ok;
    for (int s = 0; s < kShards; s++) {
      dut_->er_rel_seq_max[2 * s] = uint32_t(in_.rel_seq_max[s]);
      dut_->er_rel_seq_max[2 * s + 1] = uint32_t(in_.rel_seq_max[s] >> 32);
    }
    dut_->er_wait_count = in_.wait_count;
    dut_->mv_in_use = in_.in_use;
    dut_->ax_outstanding = in_.ax_outstanding;
    dut_->tb_err_valid = in_.err_valid[0];
    dut_->tb_err_code = in_.err_code[0];
    dut_->tb_err_info = in_.err_info[0];
    dut_->sc_err_valid = in_.err_valid[1];
    dut_->sc_err_code = in_.err_code[1];
    dut_->sc_err_info = in_.err_info[1];
    dut_->mv_err_valid = in_.err_valid[2];
    dut_->mv_err_code = in_.err_code[2];
    dut_->mv_err_info = in_.err_info[2];
    dut_->er_err_valid = in_.err_valid[3];
    dut_->er_err_code = in_.err_code[3];
    dut_->er_err_info = in_.err_info[3];
    dut_->fl_err_valid = in_.err_valid[4];
    dut_->fl_err_code = in_.err_code[4];
    dut_->fl_err_info = in_.err_info[4];
    dut_->tb_evt_release = in_.release_lanes;
    dut_->tb_evt_seal = in_.event[gc_csr::kSeals];
    dut_->se_evt_pass = in_.event[gc_csr::kPasses];
    dut_->se_evt_claim = in_.event[gc_csr::kVictims];
    dut_->sc_evt_valid_mu = in_.event[gc_csr::kValidMus];
    dut_->mv_evt_copy = in_.event[gc_csr::kCopies];
    dut_->mv_evt_landed = in_.event[gc_csr::kLanded];
    dut_->mv_evt_dropped = in_.event[gc_csr::kDropped];
    dut_->mv_evt_remap_error = in_.event[gc_csr::kRemapErrors];
    dut_->mv_evt_program_fail = in_.event[gc_csr::kProgramFails];
    dut_->mv_evt_read_fail = in_.event[gc_csr::kReadFails];
    dut_->er_evt_rescan = in_.event[gc_csr::kRescans];
    dut_->er_evt_stuck = in_.event[gc_csr::kStuck];
    dut_->er_evt_erase = in_.event[gc_csr::kErases];
    dut_->er_evt_erase_fail = in_.event[gc_csr::kEraseFails];
    dut_->er_evt_free = in_.event[gc_csr::kFreed];
  }

  static uint64_t lane_bits(const uint32_t* words, int lo, int width) {
    uint64_t value = 0;
    for (int i = 0; i < width; i++) {
      int b = lo + i;
      if ((words[b / 32] >> (b % 32)) & 1) value |= uint64_t(1) << i;
    }
    return value;
  }

  // Compare every output of this cycle with the model
  void check_outputs() {
    const Model& m = model_;
    if (dut_->pready != m.ready) report_.fail("pready %d expected %d", dut_->pready, m.ready);
    if (dut_->prdata != m.rdata || dut_->pslverr != m.slverr)
      report_.fail("APB response %08x/%d expected %08x/%d (paddr %03x)", dut_->prdata, dut_->pslverr, m.rdata,
                   m.slverr, in_.paddr);
    if (dut_->irq != m.irq()) report_.fail("irq %d expected %d", dut_->irq, m.irq());
    if (dut_->cr_frozen != m.taken) report_.fail("cr_frozen %d expected %d", dut_->cr_frozen, m.taken);
    if (dut_->cr_force != m.force_q) report_.fail("cr_force %d expected %d", dut_->cr_force, m.force_q);
    if (dut_->cr_floor_write != m.floor_write_q)
      report_.fail("cr_floor_write %x expected %x", dut_->cr_floor_write, m.floor_write_q);
    if (dut_->cr_enable != m.enable || dut_->cr_hold != m.hold) report_.fail("CTRL outputs differ");
    if (dut_->cr_gc_low != m.gc_low || dut_->cr_gc_high != m.gc_high || dut_->cr_victim_max != m.victim_max)
      report_.fail("collection limit outputs differ");
    if (dut_->cr_sb_pages != m.sb_pages || dut_->cr_max_inflight != m.max_inflight)
      report_.fail("SB_PAGES %u or MAX_INFLIGHT %u output differs", dut_->cr_sb_pages, dut_->cr_max_inflight);
    if (dut_->cr_copy_retry != m.copy_retry || dut_->cr_rescan_limit != m.rescan_limit ||
        dut_->cr_settle != m.settle)
      report_.fail("retry, rescan or settle output differs");
    if (dut_->cr_p2l_buf != m.p2l_buf()) report_.fail("cr_p2l_buf differs");
    for (int s = 0; s < kShards; s++) {
      if (lane_bits(dut_->cr_l2p_base.data(), 40 * s, 40) != m.l2p_base(s)) report_.fail("cr_l2p_base[%d] differs", s);
      if (lane_bits(dut_->cr_head_seq.data(), 64 * s, 64) != m.head_seq(s))
        report_.fail("cr_head_seq[%d] %016llx expected %016llx", s,
                     (unsigned long long)lane_bits(dut_->cr_head_seq.data(), 64 * s, 64),
                     (unsigned long long)m.head_seq(s));
      if (lane_bits(dut_->cr_floor.data(), 64 * s, 64) != m.floor(s)) report_.fail("cr_floor[%d] differs", s);
    }
    if (dut_->cr_tb_valid != m.tbl_pending) report_.fail("cr_tb_valid %d expected %d", dut_->cr_tb_valid, m.tbl_pending);
    if (m.tbl_pending &&
        (dut_->cr_tb_op != m.req_op || dut_->cr_tb_sb != m.req_sb || dut_->cr_tb_state != m.req_state ||
         dut_->cr_tb_arg != m.req_arg || dut_->cr_tb_expect != 0xFF))
      report_.fail("table request op %u sb %03x state %u arg %08x expect %02x, expected %u %03x %u %08x ff",
                   dut_->cr_tb_op, dut_->cr_tb_sb, dut_->cr_tb_state, dut_->cr_tb_arg, dut_->cr_tb_expect, m.req_op,
                   m.req_sb, m.req_state, m.req_arg);
    if (dut_->cr_recount_valid != m.rc_pending)
      report_.fail("cr_recount_valid %d expected %d", dut_->cr_recount_valid, m.rc_pending);
    if (m.rc_pending && dut_->cr_recount_sb != m.rc_sb) report_.fail("cr_recount_sb differs");
  }

  void tick() {
    fill_background();
    drive();
    dut_->clk = 0;
    dut_->eval();
    check_outputs();
    last_prdata_ = dut_->prdata;
    last_slverr_ = dut_->pslverr;

    // Stubs see the handshakes of this cycle
    uint64_t cycle = report_.cycle;
    if (in_.tb_rsp_valid) table_waiting_ = false;
    if (dut_->cr_tb_valid && in_.tb_ready) {
      table_waiting_ = true;
      table_due_ = cycle + 2 + random_below(uint32_t(traffic_.table_delay) + 1);
    }
    if (in_.rc_done) recount_waiting_ = false;
    if (dut_->cr_recount_valid && in_.rc_ready) {
      recount_waiting_ = true;
      recount_due_ = cycle + 1 + random_below(uint32_t(traffic_.recount_delay) + 1);
    }

    uint64_t pushed_before = model_.pushed_total;
    model_.clock(in_, cycle);
    if (model_.late_entries != 0) {
      report_.fail("error log entry visible %llu cycles after its cause", (unsigned long long)model_.worst_latency);
      model_.late_entries = 0;
    }
    if (model_.worst_latency > worst_latency_) worst_latency_ = model_.worst_latency;
    (void)pushed_before;

    dut_->clk = 1;
    context_->timeInc(1);
    dut_->eval();
    dut_->clk = 0;
    context_->timeInc(1);
    dut_->eval();
    report_.cycle++;
  }

  // Assert reset asynchronously, hold it, and release it before a clock edge
  void reset(int cycles) {
    pushed_total_ += model_.pushed_total;
    lost_total_ += model_.lost_total;
    takes_ += int(model_.takes);
    resets_++;
    dut_->rst_n = 1;
    dut_->eval();
    dut_->rst_n = 0;
    dut_->eval();
    model_ = Model();
    table_waiting_ = false;
    recount_waiting_ = false;
    power_low_ = 0;
    for (int i = 0; i < cycles; i++) {
      fill_background();
      in_.power_fail_n = chance(50);
      drive();
      dut_->clk = 0;
      dut_->eval();
      if (dut_->pready || dut_->irq || dut_->cr_frozen || dut_->cr_force || dut_->cr_floor_write ||
          dut_->cr_tb_valid || dut_->cr_recount_valid || dut_->prdata || dut_->pslverr)
        report_.fail("output active in reset");
      dut_->clk = 1;
      dut_->eval();
      report_.cycle++;
    }
    dut_->clk = 0;
    dut_->eval();
    dut_->rst_n = 1;
    power_low_ = 0;
    in_.power_fail_n = true;
    dut_->eval();
  }

  // One APB transfer: setup, access, then an idle cycle at random
  uint32_t apb(bool write, uint32_t addr, uint32_t data, uint32_t strb, bool* error) {
    in_.psel = true;
    in_.penable = false;
    in_.pwrite = write;
    in_.paddr = addr;
    in_.pwdata = data;
    in_.pstrb = write ? strb : random_below(16);
    tick();
    in_.penable = true;
    tick();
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

  void check_reset_values() {
    expect_read(BZA_GC_REG_ID, BZA_GC_ID_VALUE);
    for (const RwReg& r : kRwRegs) expect_read(r.offset, r.reset);
    for (int s = 0; s < kShards; s++) {
      expect_read(BZA_GC_REG_HEAD_SEQ_LO(s), 0);
      expect_read(BZA_GC_REG_HEAD_SEQ_HI(s), 0);
      expect_read(BZA_GC_REG_FLOOR_LO(s), 0);
      expect_read(BZA_GC_REG_FLOOR_HI(s), 0);
    }
    expect_read(BZA_GC_REG_IRQ_STATUS, 0);
    expect_read(BZA_GC_REG_ERRLOG_STATUS, 0);
    expect_read(BZA_GC_REG_ERRLOG_HEAD0, 0);
    expect_read(BZA_GC_REG_ERRLOG_HEAD1, 0);
    expect_read(BZA_GC_REG_TBL_RESULT, 0);
    expect_read(BZA_GC_REG_RECOUNT_RESULT, 0);
    for (uint32_t offset : kCounterReg) expect_read(offset, 0);
  }

  void check_rw(int count) {
    const int regs = int(sizeof(kRwRegs) / sizeof(kRwRegs[0]));
    for (int i = 0; i < count; i++) {
      const RwReg& r = kRwRegs[random_below(uint32_t(regs))];
      uint32_t data = uint32_t(rng_());
      if (chance(30)) data &= 0x1FF;
      if (chance(10)) data = 0;
      uint32_t strb = chance(50) ? 0xF : random_below(16);
      write(r.offset, data, strb);
      read(r.offset);
    }

    // Refused values keep the register
    expect_write_error(BZA_GC_REG_SB_PAGES, 0, 0xF, true);
    expect_write_error(BZA_GC_REG_SB_PAGES, 48, 0xF, true);
    expect_write_error(BZA_GC_REG_SB_PAGES, 0x100020, 0xF, true);
    expect_write_error(BZA_GC_REG_SB_PAGES, 0x100000, 0xF, false);
    expect_read(BZA_GC_REG_SB_PAGES, 0x100000);
    expect_write_error(BZA_GC_REG_SB_PAGES, 32, 0xF, false);
    expect_write_error(BZA_GC_REG_SB_PAGES, 0x0010, 0x1, true);
    expect_read(BZA_GC_REG_SB_PAGES, 32);
    expect_write_error(BZA_GC_REG_MAX_INFLIGHT, 0, 0xF, true);
    expect_write_error(BZA_GC_REG_MAX_INFLIGHT, 257, 0xF, true);
    expect_write_error(BZA_GC_REG_MAX_INFLIGHT, 0x1200, 0xF, true);
    expect_write_error(BZA_GC_REG_MAX_INFLIGHT, 1, 0xF, false);
    expect_write_error(BZA_GC_REG_MAX_INFLIGHT, 0x100, 0x2, true);
    expect_read(BZA_GC_REG_MAX_INFLIGHT, 1);
    expect_write_error(BZA_GC_REG_MAX_INFLIGHT, 0x380, 0x1, false);
    expect_read(BZA_GC_REG_MAX_INFLIGHT, 0x80);
    expect_write_error(BZA_GC_REG_MAX_INFLIGHT, 0x100, 0x3, false);
    expect_read(BZA_GC_REG_MAX_INFLIGHT, 256);
    expect_write_error(BZA_GC_REG_DEBOUNCE, 0x100, 0xF, true);
    expect_write_error(BZA_GC_REG_DEBOUNCE, 0x00, 0xE, false);
    expect_write_error(BZA_GC_REG_DEBOUNCE, 7, 0x1, false);
    expect_read(BZA_GC_REG_DEBOUNCE, 7);
    write(BZA_GC_REG_DEBOUNCE, BZA_GC_DEBOUNCE_RESET);
  }

  void check_access_errors() {
    for (uint32_t offset : kReadOnly) expect_write_error(offset, uint32_t(rng_()), 0xF, true);
    for (uint32_t offset : kWriteOnly) {
      bool error;
      uint32_t value = apb(false, offset, 0, 0, &error);
      if (!error || value != 0) report_.fail("read of write-only %03x gave %08x, error %d", offset, value, error);
    }
    const uint32_t unmapped[] = {0x038, 0x03C, 0x0D8, 0x0DC, 0x0F8, 0x0FC, 0x144, 0x200, 0xFFC};
    for (uint32_t offset : unmapped) {
      bool error;
      uint32_t value = apb(false, offset, 0, 0, &error);
      if (!error || value != 0) report_.fail("read of unmapped %03x gave %08x, error %d", offset, value, error);
      expect_write_error(offset, uint32_t(rng_()), 0xF, true);
    }
    for (int i = 0; i < 60; i++) {
      uint32_t addr = random_below(0x1000);
      bool error;
      apb(chance(50), addr, uint32_t(rng_()), random_below(16), &error);
    }
    bool error;
    apb(false, BZA_GC_REG_ID + 1, 0, 0, &error);
    if (!error) report_.fail("unaligned read accepted");
    expect_write_error(BZA_GC_REG_GC_LOW + 2, 5, 0xF, true);
  }

  void check_pairs(int count) {
    for (int i = 0; i < count; i++) {
      int s = int(random_below(kShards));
      uint32_t strb = chance(60) ? 0xF : random_below(16);
      switch (random_below(7)) {
        case 0:
          write(BZA_GC_REG_HEAD_SEQ_LO(s), uint32_t(rng_()), strb);
          break;
        case 1:
          write(BZA_GC_REG_HEAD_SEQ_HI(s), uint32_t(rng_()), strb);
          break;
        case 2:
          write(BZA_GC_REG_FLOOR_LO(s), uint32_t(rng_()), strb);
          break;
        case 3:
          write(BZA_GC_REG_FLOOR_HI(s), uint32_t(rng_()), strb);
          break;
        case 4:
          read(BZA_GC_REG_HEAD_SEQ_LO(s));
          read(BZA_GC_REG_HEAD_SEQ_HI(s));
          break;
        case 5:
          read(BZA_GC_REG_FLOOR_LO(s));
          if (chance(50)) write(BZA_GC_REG_FLOOR_HI(s), uint32_t(rng_()), strb);
          read(BZA_GC_REG_FLOOR_HI(s));
          break;
        default:
          randomize_world();
          read(BZA_GC_REG_REL_SEQ_MAX_LO(s));
          randomize_world();
          read(BZA_GC_REG_REL_SEQ_MAX_HI(s));
          break;
      }
    }

    // A staged LO is committed only by the HI write
    write(BZA_GC_REG_FLOOR_LO(2), 0x11223344u);
    write(BZA_GC_REG_FLOOR_HI(2), 0x55667788u);
    write(BZA_GC_REG_FLOOR_LO(2), 0xAAAAAAAAu);
    expect_read(BZA_GC_REG_FLOOR_LO(2), 0x11223344u);
    expect_read(BZA_GC_REG_FLOOR_HI(2), 0x55667788u);
    write(BZA_GC_REG_FLOOR_HI(2), 0x0000BB00u, 0x2);
    expect_read(BZA_GC_REG_FLOOR_LO(2), 0xAAAAAAAAu);
    expect_read(BZA_GC_REG_FLOOR_HI(2), 0x5566BB88u);
  }

  void check_status(int count) {
    for (int i = 0; i < count; i++) {
      randomize_world();
      read(BZA_GC_REG_STATUS);
      read(BZA_GC_REG_OUTSTANDING);
      if (chance(30)) idle(1);
    }
  }

  void check_counters() {
    traffic_.events = 30;
    for (int round = 0; round < 8; round++) {
      idle(50 + int(random_below(200)));
      for (uint32_t offset : kCounterReg) read(offset);
      if (round % 2 == 1) {
        write(BZA_GC_REG_CTRL, BZA_GC_CTRL_CLEAR_COUNTERS_MASK | model_.enable, chance(70) ? 0x3 : 0x2);
        for (uint32_t offset : kCounterReg) read(offset);
      }
      if (round == 4) {
        write(BZA_GC_REG_CTRL, BZA_GC_CTRL_CLEAR_COUNTERS_MASK, 0x1);
        read(BZA_GC_REG_CNT_RELEASES);
      }
    }
    quiet();
  }

  // Read and pop the whole log, comparing each entry
  void drain_log() {
    for (int i = 0; i < 40 && !model_.log.empty(); i++) {
      read(BZA_GC_REG_ERRLOG_STATUS);
      read(BZA_GC_REG_ERRLOG_HEAD0);
      read(BZA_GC_REG_ERRLOG_HEAD1);
      write(BZA_GC_REG_ERRLOG_POP, BZA_GC_ERRLOG_POP_POP_MASK, 0x1);
    }
    read(BZA_GC_REG_ERRLOG_STATUS);
    read(BZA_GC_REG_ERRLOG_HEAD0);
  }

  void check_error_log() {
    quiet();
    traffic_.idle = 0;

    // Random bursts from all sources at once, with ERRLOG_STATUS polled
    for (int round = 0; round < 30; round++) {
      traffic_.errors = chance(30) ? 100 : 10 + int(random_below(60));
      int length = 1 + int(random_below(12));
      for (int i = 0; i < length; i++) read(BZA_GC_REG_ERRLOG_STATUS);
      traffic_.errors = 0;
      for (int i = 0; i < 10; i++) read(BZA_GC_REG_ERRLOG_STATUS);
      if (chance(50) || model_.log.size() > 12) drain_log();
      if (model_.overflow && chance(50)) write(BZA_GC_REG_ERRLOG_POP, BZA_GC_ERRLOG_POP_CLEAR_OVERFLOW_MASK, 0x1);
    }
    drain_log();

    // Fill the log exactly, then lose one more and clear OVERFLOW
    write(BZA_GC_REG_ERRLOG_POP, BZA_GC_ERRLOG_POP_CLEAR_OVERFLOW_MASK, 0x1);
    traffic_.errors = 0;
    while (model_.log.size() < gc_csr::kLogDepth) {
      forced_errors_ = 1u << random_below(kUnitSources);
      tick();
      idle(2);
    }
    idle(4);
    expect_read(BZA_GC_REG_ERRLOG_STATUS, gc_csr::kLogDepth);
    forced_errors_ = 0x1F;
    tick();
    traffic_.errors = 0;
    idle(4);
    expect_read(BZA_GC_REG_ERRLOG_STATUS, gc_csr::kLogDepth | BZA_GC_ERRLOG_STATUS_OVERFLOW_MASK);
    if (!(read(BZA_GC_REG_IRQ_STATUS) & BZA_GC_IRQ_ERRLOG_OVERFLOW_MASK)) report_.fail("overflow did not set IRQ bit 1");
    write(BZA_GC_REG_ERRLOG_POP, BZA_GC_ERRLOG_POP_POP_MASK | BZA_GC_ERRLOG_POP_CLEAR_OVERFLOW_MASK, 0x1);
    expect_read(BZA_GC_REG_ERRLOG_STATUS, gc_csr::kLogDepth - 1);
    drain_log();
    expect_read(BZA_GC_REG_ERRLOG_STATUS, 0);
    write(BZA_GC_REG_IRQ_STATUS, BZA_GC_IRQ_ALL_MASK);
    quiet();
  }

  void check_interrupts(int rounds) {
    for (int round = 0; round < rounds; round++) {
      switch (random_below(5)) {
        case 0:
          traffic_.errors = 20;
          idle(3);
          traffic_.errors = 0;
          break;
        case 1:
          forced_event_ = chance(50) ? gc_csr::kStuck : gc_csr::kEraseFails;
          traffic_.events = 50;
          idle(2);
          traffic_.events = 0;
          break;
        case 2:
          write(BZA_GC_REG_IRQ_STATUS, uint32_t(rng_()), random_below(16));
          break;
        case 3:
          write(BZA_GC_REG_TBL_CMD, uint32_t(rng_()) & 0x37FFFu);
          idle(12);
          break;
        default:
          write(BZA_GC_REG_RECOUNT, random_below(4096));
          idle(24);
          break;
      }
      write(BZA_GC_REG_IRQ_ENABLE, uint32_t(rng_()), random_below(16));
      idle(int(random_below(16)));
      read(BZA_GC_REG_IRQ_STATUS);
      if (model_.log.size() > 8) drain_log();
    }
    idle(40);
    drain_log();
    write(BZA_GC_REG_IRQ_STATUS, BZA_GC_IRQ_ALL_MASK);
    expect_read(BZA_GC_REG_IRQ_STATUS, 0);
  }

  void table_command(uint32_t op, bool poll) {
    uint32_t cmd = random_below(4096) | (random_below(8) << BZA_GC_TBL_CMD_STATE_SHIFT) |
                   (op << BZA_GC_TBL_CMD_OP_SHIFT);
    if (chance(30)) write(BZA_GC_REG_TBL_ARG, uint32_t(rng_()), chance(80) ? 0xF : random_below(16));
    bool busy = model_.tbl_busy;
    expect_write_error(BZA_GC_REG_TBL_CMD, cmd, chance(90) ? 0xF : random_below(16), busy);
    table_ops_++;
    if (!poll) return;
    for (int i = 0; i < 40 && model_.tbl_busy; i++) {
      read(BZA_GC_REG_TBL_RESULT);
      if (chance(20)) {
        bool error;
        apb(true, BZA_GC_REG_TBL_CMD, uint32_t(rng_()), 0xF, &error);
      }
    }
    if (model_.tbl_busy) report_.fail("table access still busy");
    read(BZA_GC_REG_TBL_RESULT);
  }

  void check_table(int count) {
    quiet();
    traffic_.table_ready = 50;
    traffic_.table_delay = 10;
    for (int i = 0; i < count; i++) {
      if (chance(25)) write(BZA_GC_REG_CTRL, random_below(8), 0x1);
      table_command(random_below(4), chance(85));
      if (model_.log.size() > 10) drain_log();
    }
    idle(30);

    // A WRITE without HOLD reads the entry and logs WRITE_REFUSED
    write(BZA_GC_REG_CTRL, 0, 0x1);
    drain_log();
    write(BZA_GC_REG_TBL_ARG, 0x155);
    expect_write_error(BZA_GC_REG_TBL_CMD, 0x2A000u | 0x5A5u, 0xF, false);
    idle(30);
    uint32_t result = read(BZA_GC_REG_TBL_RESULT);
    if (!(result & BZA_GC_TBL_RESULT_REFUSED_MASK) || (result & BZA_GC_TBL_RESULT_BUSY_MASK))
      report_.fail("refused write gave TBL_RESULT %08x", result);
    expect_read(BZA_GC_REG_ERRLOG_HEAD0, BZA_GC_ERR_WRITE_REFUSED);
    expect_read(BZA_GC_REG_ERRLOG_HEAD1, 0x5A5u);
    drain_log();
    quiet();
  }

  void check_recount(int count) {
    quiet();
    for (int i = 0; i < count; i++) {
      bool busy = model_.rc_busy;
      expect_write_error(BZA_GC_REG_RECOUNT, uint32_t(rng_()), chance(90) ? 0xF : random_below(16), busy);
      recounts_++;
      for (int k = 0; k < 30 && model_.rc_busy && chance(80); k++) read(BZA_GC_REG_RECOUNT_RESULT);
      read(BZA_GC_REG_RECOUNT_RESULT);
    }
    idle(40);
    read(BZA_GC_REG_RECOUNT_RESULT);
  }

  // Drive power_fail_n low for a number of cycles
  void power_low(int cycles) {
    power_low_ = cycles;
    while (power_low_ > 0) tick();
  }

  void check_power() {
    quiet();
    for (int round = 0; round < 12; round++) {
      uint32_t debounce = 1 + random_below(round < 6 ? 12 : 64);
      write(BZA_GC_REG_DEBOUNCE, debounce);
      uint32_t glitches_before = model_.counter[gc_csr::kGlitches];
      int runs = 1 + int(random_below(4));
      for (int r = 0; r < runs; r++) {
        if (debounce > 1) power_low(1 + int(random_below(debounce - 1)));
        idle(1 + int(random_below(4)));
      }
      idle(4);
      read(BZA_GC_REG_CNT_GLITCHES);
      if (debounce > 1 && model_.counter[gc_csr::kGlitches] != glitches_before + uint32_t(runs))
        report_.fail("%d short runs counted as %u glitches", runs, model_.counter[gc_csr::kGlitches] - glitches_before);
      if (model_.taken) report_.fail("a run shorter than DEBOUNCE %u was taken", debounce);
      read(BZA_GC_REG_STATUS);
    }

    // The synchronized low run starts two cycles after the fall, is taken on its
  // DEBOUNCE-th cycle, and cr_frozen rises in the next one
    for (int round = 0; round < 3; round++) {
      uint32_t debounce = round == 0 ? BZA_GC_DEBOUNCE_RESET : 1 + random_below(40);
      write(BZA_GC_REG_DEBOUNCE, debounce);
      write(BZA_GC_REG_IRQ_ENABLE, BZA_GC_IRQ_POWER_FAIL_MASK);
      idle(3);
      power_low_ = int(debounce) + 20;
      int rise = -1;
      for (int i = 0; i < int(debounce) + 10; i++) {
        tick();
        if (dut_->cr_frozen && rise < 0) rise = i + 1;
      }
      if (rise != int(debounce) + 2)
        report_.fail("cr_frozen rose %d cycles after the fall with DEBOUNCE %u, expected %u", rise, debounce,
                     debounce + 2);
      if (!dut_->irq) report_.fail("POWER_FAIL interrupt not raised");
      if (!(read(BZA_GC_REG_STATUS) & BZA_GC_STATUS_FROZEN_MASK)) report_.fail("STATUS.FROZEN not set");
      idle(30);
      table_command(BZA_GC_TBL_OP_READ, true);
      if (!dut_->cr_frozen) report_.fail("cr_frozen fell before reset");
      reset(2 + int(random_below(3)));
      check_reset_values();
    }
  }

  // Random operations over every register with all traffic running
  void random_op() {
    switch (random_below(14)) {
      case 0: {
        const RwReg& r = kRwRegs[random_below(sizeof(kRwRegs) / sizeof(kRwRegs[0]))];
        write(r.offset, uint32_t(rng_()) & (chance(50) ? 0xFFFFFFFFu : 0x1FFu), random_below(16));
        break;
      }
      case 1: {
        int s = int(random_below(kShards));
        uint32_t base = chance(50) ? BZA_GC_REG_HEAD_SEQ_LO(0) : BZA_GC_REG_FLOOR_LO(0);
        write(base + 8u * uint32_t(s) + 4u * random_below(2), uint32_t(rng_()), random_below(16));
        break;
      }
      case 2: {
        uint32_t group = random_below(4);
        read(0x040u + 0x20u * group + 8u * random_below(kShards));
        read(0x044u + 0x20u * group + 8u * random_below(kShards));
        break;
      }
      case 3:
        table_command(random_below(4), false);
        break;
      case 4: {
        bool error;
        apb(true, BZA_GC_REG_RECOUNT, uint32_t(rng_()), 0xF, &error);
        if (error != model_.rc_busy && !error) recounts_++;
        break;
      }
      case 5:
        write(BZA_GC_REG_ERRLOG_POP, random_below(4), random_below(2));
        break;
      case 6:
        write(BZA_GC_REG_IRQ_STATUS, uint32_t(rng_()), random_below(16));
        break;
      case 7:
        write(BZA_GC_REG_CTRL, uint32_t(rng_()) & 0x107u, random_below(16));
        break;
      case 8:
        read(kCounterReg[random_below(kCounters)]);
        break;
      case 9: {
        bool error;
        apb(chance(50), random_below(0x1000), uint32_t(rng_()), random_below(16), &error);
        break;
      }
      case 10:
        write(BZA_GC_REG_DEBOUNCE, 1 + random_below(20), 0x1);
        break;
      case 11:
      case 12:
        read(BZA_GC_REG_ERRLOG_HEAD0);
        read(BZA_GC_REG_ERRLOG_HEAD1);
        write(BZA_GC_REG_ERRLOG_POP, chance(90) ? 1 : 3, 0x1);
        break;
      default: {
        const uint32_t status_regs[] = {BZA_GC_REG_STATUS,        BZA_GC_REG_OUTSTANDING,    BZA_GC_REG_ERRLOG_STATUS,
                                        BZA_GC_REG_ERRLOG_HEAD0,  BZA_GC_REG_ERRLOG_HEAD1,   BZA_GC_REG_TBL_RESULT,
                                        BZA_GC_REG_RECOUNT_RESULT, BZA_GC_REG_IRQ_STATUS};
        read(status_regs[random_below(8)]);
        break;
      }
    }
  }

  void check_random() {
    uint64_t end = report_.cycle + random_cycles_;
    uint64_t next_note = report_.cycle + random_cycles_ / 4;
    while (report_.cycle < end && !report_.stopped()) {
      traffic_.events = int(random_below(40));
      traffic_.errors = chance(10) ? int(random_below(100)) : int(random_below(6));
      traffic_.world = 10;
      traffic_.glitches = chance(50) ? 0 : 1;
      traffic_.glitch_max = 30;
      traffic_.table_ready = 20 + int(random_below(80));
      traffic_.table_delay = int(random_below(16));
      traffic_.recount_ready = 20 + int(random_below(80));
      traffic_.recount_delay = int(random_below(40));
      traffic_.idle = int(random_below(60));
      int ops = 20 + int(random_below(200));
      for (int i = 0; i < ops; i++) random_op();

      // Reset in mid-traffic, at times inside a transfer, then access at once
      if (chance(50)) {
        in_.psel = true;
        in_.penable = false;
        in_.pwrite = chance(50);
        in_.paddr = chance(50) ? BZA_GC_REG_TBL_CMD : random_below(0x1000);
        in_.pwdata = uint32_t(rng_());
        in_.pstrb = 0xF;
        tick();
        in_.penable = chance(50);
      }
      reset(1 + int(random_below(4)));
      in_.psel = false;
      in_.penable = false;
      quiet();
      check_reset_values();
      if (report_.cycle >= next_note) {
        report_.note("random traffic at cycle %llu", (unsigned long long)report_.cycle);
        next_note += random_cycles_ / 4;
      }
    }
    quiet();
    pushed_total_ += model_.pushed_total;
    lost_total_ += model_.lost_total;
    takes_ += int(model_.takes);
    model_.pushed_total = model_.lost_total = model_.takes = 0;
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
  printf("gc_csr seed %llu: %s\n", (unsigned long long)seed, status ? "FAILED" : "passed");
  return status;
}
