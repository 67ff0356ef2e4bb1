// Collector CSR block checker

module bza_gc_csr_chk (
    clk,
    rst_n,
    psel,
    penable,
    pwrite,
    pready,
    prdata,
    pslverr,
    irq,
    cr_frozen,
    cr_force,
    cr_floor_write,
    cr_sb_pages,
    cr_max_inflight,
    cr_tb_valid,
    cr_tb_op,
    cr_tb_sb,
    cr_tb_state,
    cr_tb_expect,
    cr_tb_arg,
    tb_cr_ready,
    tb_cr_rsp_valid,
    cr_recount_valid,
    cr_recount_sb,
    sc_recount_ready,
    sc_recount_done,
    tb_err_valid,
    sc_err_valid,
    mv_err_valid,
    er_err_valid,
    fl_err_valid,
    csr_err_valid,
    tbl_busy,
    recount_busy,
    tbl_refused_valid,
    power_take,
    power_glitch,
    debounce,
    irq_status,
    irq_enable,
    log_count,
    log_overflow,
    log_pushed,
    log_queue_lost,
    log_full_lost,
    log_clear_overflow
);

  `include "bza_gc_params.vh"
  `include "bza_gc_defs.vh"

  localparam int SH = BZA_GC_SHARDS;
  localparam int SOURCES = 6;
  localparam int IRQS = 7;
  localparam logic [4:0] LOG_DEPTH = 5'd16;
  localparam longint unsigned VISIBLE_BOUND = 16;

  input logic clk;
  input logic rst_n;
  input logic psel;
  input logic penable;
  input logic pwrite;
  input logic pready;
  input logic [BZA_GC_APB_DATA_W-1:0] prdata;
  input logic pslverr;
  input logic irq;
  input logic cr_frozen;
  input logic cr_force;
  input logic [SH-1:0] cr_floor_write;
  input logic [BZA_GC_PAGES_W-1:0] cr_sb_pages;
  input logic [BZA_GC_INFLIGHT_W-1:0] cr_max_inflight;
  input logic cr_tb_valid;
  input logic [BZA_GC_OP_W-1:0] cr_tb_op;
  input logic [BZA_GC_SB_W-1:0] cr_tb_sb;
  input logic [BZA_GC_STATE_W-1:0] cr_tb_state;
  input logic [7:0] cr_tb_expect;
  input logic [BZA_GC_ARG_W-1:0] cr_tb_arg;
  input logic tb_cr_ready;
  input logic tb_cr_rsp_valid;
  input logic cr_recount_valid;
  input logic [BZA_GC_SB_W-1:0] cr_recount_sb;
  input logic sc_recount_ready;
  input logic sc_recount_done;
  input logic tb_err_valid;
  input logic sc_err_valid;
  input logic mv_err_valid;
  input logic er_err_valid;
  input logic fl_err_valid;
  input logic csr_err_valid;
  input logic tbl_busy;
  input logic recount_busy;
  input logic tbl_refused_valid;
  input logic power_take;
  input logic power_glitch;
  input logic [BZA_GC_DEBOUNCE_W-1:0] debounce;
  input logic [IRQS-1:0] irq_status;
  input logic [IRQS-1:0] irq_enable;
  input logic [4:0] log_count;
  input logic log_overflow;
  input logic log_pushed;
  input logic [SOURCES-1:0] log_queue_lost;
  input logic log_full_lost;
  input logic log_clear_overflow;

  // The checker samples rst_n on the clock to check reset behaviour
  /* verilator lint_off SYNCASYNCNET */

  // Quiet in reset
  always @(posedge clk) begin
    if (!rst_n) begin
      quiet_in_reset :
      assert (!pready && !cr_tb_valid && !cr_recount_valid && !cr_force && cr_floor_write == '0
          && !cr_frozen && !irq)
      else $error("CSR output active in reset");
    end
  end

  ready_out_of_reset :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> pready)
  else $error("PREADY low out of reset");

  // APB responses
  error_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> psel && penable)
  else $error("PSLVERR outside an access phase");

  data_only_on_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      prdata != '0 |-> psel && penable && !pwrite && !pslverr)
  else $error("PRDATA driven outside a read access");

  // Table requests
  table_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      cr_tb_valid && !tb_cr_ready |=> cr_tb_valid && $stable(
      {cr_tb_op, cr_tb_sb, cr_tb_state, cr_tb_expect, cr_tb_arg}
  ))
  else $error("table request changed before it was taken");

  table_request_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) cr_tb_valid |-> tbl_busy)
  else $error("table request outside a busy table access");

  table_request_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      cr_tb_valid |-> cr_tb_expect == BZA_GC_ANY_STATE && cr_tb_op <= BZA_GC_OP_ADD
      && cr_tb_arg[BZA_GC_ARG_W-1:BZA_GC_CNT_W-1] inside {'0, '1})
  else $error("table request with op %0d, expect %h, arg %h", cr_tb_op, cr_tb_expect, cr_tb_arg);

  refused_write_reads :
  assert property (@(posedge clk) disable iff (!rst_n)
      tbl_refused_valid |=> cr_tb_valid && cr_tb_op == BZA_GC_OP_READ)
  else $error("refused table write not sent as a read");

  refused_write_logged :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_refused_valid |-> csr_err_valid)
  else $error("refused table write not reported to the log");

  env_table_response :
  assert property (@(posedge clk) disable iff (!rst_n) tb_cr_rsp_valid |-> tbl_busy && !cr_tb_valid)
  else $error("table response without a taken request");

  // Recount requests
  recount_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      cr_recount_valid && !sc_recount_ready |=> cr_recount_valid && $stable(
      cr_recount_sb
  ))
  else $error("recount request changed before it was taken");

  recount_request_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) cr_recount_valid |-> recount_busy)
  else $error("recount request outside a busy recount");

  env_recount_done :
  assert property (@(posedge clk) disable iff (!rst_n) sc_recount_done |-> recount_busy && !cr_recount_valid)
  else $error("recount done without a taken request");

  // Pulses
  force_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) cr_force |=> !cr_force)
  else $error("FORCE longer than one cycle");

  floor_write_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) cr_floor_write != '0 |=> cr_floor_write == '0)
  else $error("floor write longer than one cycle");

  floor_write_one_shard :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(cr_floor_write))
  else $error("floor write to several shards at once");

  // Power fail
  frozen_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) cr_frozen |=> cr_frozen)
  else $error("cr_frozen released before reset");

  frozen_after_take :
  assert property (@(posedge clk) disable iff (!rst_n) power_take |=> cr_frozen)
  else $error("cr_frozen not raised in the cycle after the take");

  frozen_has_take :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(cr_frozen) |-> $past(power_take))
  else $error("cr_frozen rose without a take");

  one_take :
  assert property (@(posedge clk) disable iff (!rst_n) cr_frozen |-> !power_take)
  else $error("power fail taken twice");

  no_glitch_when_frozen :
  assert property (@(posedge clk) disable iff (!rst_n) cr_frozen && $past(
      cr_frozen
  ) |-> !power_glitch)
  else $error("glitch counted after the power fail was taken");

  power_irq :
  assert property (@(posedge clk) disable iff (!rst_n) power_take |=> irq_status[4])
  else $error("power fail did not set IRQ bit 4");

  // Legal configuration
  debounce_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) debounce != '0)
  else $error("DEBOUNCE is zero");

  max_inflight_legal :
  assert property (@(posedge clk) disable iff (!rst_n) cr_max_inflight != '0 && cr_max_inflight <= 9'd256)
  else $error("MAX_INFLIGHT is %0d", cr_max_inflight);

  sb_pages_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      cr_sb_pages != '0 && cr_sb_pages <= 21'h10_0000 && cr_sb_pages[4:0] == 5'd0)
  else $error("SB_PAGES is %0d", cr_sb_pages);

  // Interrupt
  irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status & irq_enable))
  else $error("irq differs from IRQ_STATUS and IRQ_ENABLE");

  // Error log
  log_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) log_count <= LOG_DEPTH)
  else $error("error log holds %0d entries", log_count);

  log_full_drops_only :
  assert property (@(posedge clk) disable iff (!rst_n) log_full_lost |-> log_count == LOG_DEPTH)
  else $error("entry dropped with %0d entries held", log_count);

  loss_sets_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      log_full_lost || log_queue_lost != '0 |=> log_overflow && irq_status[1])
  else $error("lost error entry did not set OVERFLOW and IRQ bit 1");

  overflow_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) log_overflow && !log_clear_overflow |=> log_overflow)
  else $error("OVERFLOW cleared without ERRLOG_POP");

  push_sets_irq :
  assert property (@(posedge clk) disable iff (!rst_n) log_pushed |=> irq_status[0])
  else $error("log entry did not set IRQ bit 0");

  // Error visibility
  // The checker keeps the cause cycle of every queued error, oldest first.
  // The log moves one error a cycle, oldest first, and an error moved in a
  // cycle shows in ERRLOG_STATUS in the next one. So the oldest error still
  // queued after cycle c must be younger than 15 cycles.
  wire [SOURCES-1:0] err_in = {
    csr_err_valid, fl_err_valid, er_err_valid, mv_err_valid, sc_err_valid, tb_err_valid
  };
  wire [SOURCES-1:0] err_kept = err_in & ~log_queue_lost;
  wire moved = log_pushed || log_full_lost;
  longint unsigned cycle;
  longint unsigned cause[$];
  int pending;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= 0;
      cause.delete();
    end else begin
      if (moved) begin
        moved_has_cause :
        assert (cause.size() != 0)
        else $error("error log moved an entry that no source reported");
        if (cause.size() != 0) begin
          void'(cause.pop_front());
        end
      end
      if (cause.size() != 0) begin
        visible_in_time :
        assert (cycle - cause[0] < VISIBLE_BOUND - 1)
        else $error("error of cycle %0d not in the log after cycle %0d", cause[0], cycle);
      end
      for (int source = 0; source < SOURCES; source++) begin
        if (err_kept[source]) begin
          cause.push_back(cycle);
        end
      end
      cycle <= cycle + 1;
    end
    pending <= cause.size();
  end

  // Coverage
  c_all_sources :
  cover property (@(posedge clk) disable iff (!rst_n) err_in == '1);
  c_queue_lost :
  cover property (@(posedge clk) disable iff (!rst_n) log_queue_lost != '0);
  c_log_full_lost :
  cover property (@(posedge clk) disable iff (!rst_n) log_full_lost);
  c_deep_backlog :
  cover property (@(posedge clk) disable iff (!rst_n) pending >= 10);
  c_overflow_clear_race :
  cover property (@(posedge clk) disable iff (!rst_n)
      log_clear_overflow && (log_full_lost || log_queue_lost != '0));
  c_table_wait :
  cover property (@(posedge clk) disable iff (!rst_n) cr_tb_valid && !tb_cr_ready);
  c_write_refused :
  cover property (@(posedge clk) disable iff (!rst_n) tbl_refused_valid);
  c_recount_wait :
  cover property (@(posedge clk) disable iff (!rst_n) cr_recount_valid && !sc_recount_ready);
  c_power_take :
  cover property (@(posedge clk) disable iff (!rst_n) power_take);
  c_glitch :
  cover property (@(posedge clk) disable iff (!rst_n) power_glitch);
  c_floor_write :
  cover property (@(posedge clk) disable iff (!rst_n) cr_floor_write != '0);
  c_irq :
  cover property (@(posedge clk) disable iff (!rst_n) irq);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind bza_gc_csr bza_gc_csr_chk u_gc_csr_chk (.*);
