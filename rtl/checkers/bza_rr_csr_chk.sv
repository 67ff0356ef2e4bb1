// Bzura-RR CSR block checker

module bza_rr_csr_chk (
    clk,
    rst_n,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pready,
    prdata,
    pslverr,
    irq,
    csr_retry_steps,
    csr_soft_reads,
    csr_hard_mag,
    csr_hard_iter,
    csr_soft_iter,
    csr_llr,
    csr_hist_write,
    csr_hist_clear,
    sns_log_valid,
    out_log_valid,
    do_write,
    write_ok,
    irq_status,
    irq_enable,
    log_count,
    log_overflow,
    log_pushed,
    log_lost,
    log_pop,
    log_clear_overflow
);

  `include "bza_rr_params.vh"
  `include "bza_rr_defs.vh"

  localparam int IRQS = 4;
  localparam int LOG_CNT_W = 5;
  localparam logic [LOG_CNT_W-1:0] LOG_DEPTH = 5'd16;

  input logic clk;
  input logic rst_n;
  input logic psel;
  input logic penable;
  input logic pwrite;
  input logic [11:0] paddr;
  input logic [31:0] pwdata;
  input logic [3:0] pstrb;
  input logic pready;
  input logic [31:0] prdata;
  input logic pslverr;
  input logic irq;
  input logic [BZA_RR_STEPS_W-1:0] csr_retry_steps;
  input logic [BZA_RR_SOFT_W-1:0] csr_soft_reads;
  input logic [BZA_RR_HARD_MAG_W-1:0] csr_hard_mag;
  input logic [BZA_RR_ITER_W-1:0] csr_hard_iter;
  input logic [BZA_RR_ITER_W-1:0] csr_soft_iter;
  input logic [BZA_RR_PAGES*BZA_RR_LLR_ROW_W-1:0] csr_llr;
  input logic csr_hist_write;
  input logic csr_hist_clear;
  input logic sns_log_valid;
  input logic out_log_valid;
  input logic do_write;
  input logic write_ok;
  input logic [IRQS-1:0] irq_status;
  input logic [IRQS-1:0] irq_enable;
  input logic [LOG_CNT_W-1:0] log_count;
  input logic log_overflow;
  input logic log_pushed;
  input logic log_lost;
  input logic log_pop;
  input logic log_clear_overflow;

  // The checker samples rst_n on the clock to check reset behaviour
  /* verilator lint_off SYNCASYNCNET */

  // Quiet in reset
  always @(posedge clk) begin
    if (!rst_n) begin
      quiet_in_reset :
      assert (!pready && !irq && !csr_hist_write && !csr_hist_clear && !pslverr && prdata == '0)
      else $error("CSR output active in reset");
    end
  end

  ready_out_of_reset :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> pready)
  else $error("PREADY low after the first cycle out of reset");

  // APB master rules
  env_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable)
  else $error("APB setup phase not followed by an access phase");

  env_access_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      psel && penable && !pready |=> psel && penable && $stable(
      {pwrite, paddr, pwdata, pstrb}
  ))
  else $error("APB transfer changed while waiting");

  // APB responses
  error_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> psel && penable)
  else $error("PSLVERR outside an access phase");

  data_only_on_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      prdata != '0 |-> psel && penable && !pwrite && !pslverr)
  else $error("PRDATA driven outside a read access");

  write_only_when_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) do_write |-> pready && !pslverr && write_ok)
  else $error("register written by a refused or waiting transfer");

  history_in_write :
  assert property (@(posedge clk) disable iff (!rst_n) csr_hist_write || csr_hist_clear |-> do_write)
  else $error("history access outside a register write");

  // Legal configuration
  retry_steps_legal :
  assert property (@(posedge clk) disable iff (!rst_n) csr_retry_steps != '0 && csr_retry_steps <= 5'd16)
  else $error("RETRY_STEPS is %0d", csr_retry_steps);

  soft_reads_legal :
  assert property (@(posedge clk) disable iff (!rst_n) csr_soft_reads inside {3'd0, 3'd3, 3'd5, 3'd7})
  else $error("SOFT_READS is %0d", csr_soft_reads);

  hard_mag_legal :
  assert property (@(posedge clk) disable iff (!rst_n) csr_hard_mag != '0)
  else $error("HARD_MAG is 0");

  iterations_legal :
  assert property (@(posedge clk) disable iff (!rst_n) csr_hard_iter != '0 && csr_soft_iter != '0)
  else $error("an iteration limit is 0");

  logic llr_minus_16;

  always_comb begin
    llr_minus_16 = 1'b0;
    for (int field = 0; field < BZA_RR_PAGES * 8; field++) begin
      if (csr_llr[field*BZA_RR_LLR_W+:BZA_RR_LLR_W] == 5'h10) begin
        llr_minus_16 = 1'b1;
      end
    end
  end

  llr_legal :
  assert property (@(posedge clk) disable iff (!rst_n) !llr_minus_16)
  else $error("an LLR entry is -16");

  // LLR rule: count 0 positive and count SOFT_READS negative in every row
  logic llr_rule_broken;

  always_comb begin
    llr_rule_broken = 1'b0;
    for (int page = 0; page < BZA_RR_PAGES; page++) begin
      logic [BZA_RR_LLR_W-1:0] first;
      logic [BZA_RR_LLR_W-1:0] last;
      first = csr_llr[page*BZA_RR_LLR_ROW_W+:BZA_RR_LLR_W];
      last  = csr_llr[page*BZA_RR_LLR_ROW_W+csr_soft_reads*BZA_RR_LLR_W+:BZA_RR_LLR_W];
      if (csr_soft_reads != '0 && (first[BZA_RR_LLR_W-1] || first == '0 || !last[BZA_RR_LLR_W-1])) begin
        llr_rule_broken = 1'b1;
      end
    end
  end

  llr_rule_kept :
  assert property (@(posedge clk) disable iff (!rst_n) !llr_rule_broken)
  else $error("an LLR row breaks the rule for SOFT_READS %0d", csr_soft_reads);

  // Interrupt
  irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status & irq_enable))
  else $error("irq differs from IRQ_STATUS and IRQ_ENABLE");

  // Error log
  wire both_sources = sns_log_valid && out_log_valid;
  wire any_source = sns_log_valid || out_log_valid;

  log_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) log_count <= LOG_DEPTH)
  else $error("error log holds %0d entries", log_count);

  log_takes_sources :
  assert property (@(posedge clk) disable iff (!rst_n) log_pushed == (any_source && log_count != LOG_DEPTH))
  else $error("error log push differs from its sources");

  log_drops_only_when_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      log_lost |-> log_count == LOG_DEPTH || (both_sources && log_count == LOG_DEPTH - 1'b1))
  else $error("entry dropped with %0d entries held", log_count);

  log_count_moves :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 log_count == $past(
      log_count
  ) + ($past(
      log_pushed
  ) ? ($past(
      both_sources && !log_lost
  ) ? 5'd2 : 5'd1) : 5'd0) - ($past(
      log_pop && log_count != '0
  ) ? 5'd1 : 5'd0))
  else $error("error log count moved wrongly");

  loss_sets_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) log_lost |=> log_overflow && irq_status[1])
  else $error("lost error entry did not set OVERFLOW and IRQ bit 1");

  overflow_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) log_overflow && !log_clear_overflow |=> log_overflow)
  else $error("OVERFLOW cleared without ERRLOG_POP");

  push_sets_irq :
  assert property (@(posedge clk) disable iff (!rst_n) log_pushed |=> irq_status[0])
  else $error("log entry did not set IRQ bit 0");

  // Coverage
  c_both_sources :
  cover property (@(posedge clk) disable iff (!rst_n) both_sources && log_pushed);
  c_one_of_two_lost :
  cover property (@(posedge clk) disable iff (!rst_n) both_sources && log_pushed && log_lost);
  c_log_full :
  cover property (@(posedge clk) disable iff (!rst_n) log_count == LOG_DEPTH);
  c_overflow_clear_race :
  cover property (@(posedge clk) disable iff (!rst_n) log_clear_overflow && log_lost);
  c_refused_write :
  cover property (@(posedge clk) disable iff (!rst_n) psel && penable && pwrite && pslverr);
  c_first_cycle_access :
  cover property (@(posedge clk) disable iff (!rst_n) psel && penable && !pready);
  c_hist_clear :
  cover property (@(posedge clk) disable iff (!rst_n) csr_hist_clear);
  c_irq :
  cover property (@(posedge clk) disable iff (!rst_n) irq);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind bza_rr_csr bza_rr_csr_chk u_rr_csr_chk (.*);
