// CSR block checker

module bza_csr_chk (
    clk,
    rst_n,
    psel,
    penable,
    pwrite,
    pready,
    prdata,
    pslverr,
    cr_init,
    cr_replay_start,
    cr_fatal,
    ax_wr_err,
    jw_fatal,
    ap_fatal,
    rd_fatal,
    rp_fatal,
    rp_err_axi,
    log_read_fatal,
    rp_init_valid,
    ap_applied_valid,
    cr_debounce,
    log_count,
    log_overflow,
    log_clear
);

  `include "bza_params.vh"

  input logic clk;
  input logic rst_n;
  input logic psel;
  input logic penable;
  input logic pwrite;
  input logic pready;
  input logic [BZA_APB_DATA_W-1:0] prdata;
  input logic pslverr;
  input logic cr_init;
  input logic cr_replay_start;
  input logic cr_fatal;
  input logic ax_wr_err;
  input logic jw_fatal;
  input logic ap_fatal;
  input logic rd_fatal;
  input logic rp_fatal;
  input logic rp_err_axi;
  input logic log_read_fatal;
  input logic rp_init_valid;
  input logic ap_applied_valid;
  input logic [BZA_DEBOUNCE_W-1:0] cr_debounce;
  input logic [4:0] log_count;
  input logic log_overflow;
  input logic log_clear;

  // The checker samples rst_n on the clock to check reset behaviour
  /* verilator lint_off SYNCASYNCNET */

  // Not ready in reset
  always @(posedge clk) begin
    if (!rst_n) begin
      not_ready_in_reset :
      assert (!pready && !cr_init && !cr_replay_start && !cr_fatal)
      else $error("APB ready or a control pulse high in reset");
    end
  end

  ready_out_of_reset :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> pready)
  else $error("PREADY low out of reset");

  // Response only in the access phase
  error_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> psel && penable)
  else $error("PSLVERR outside an access phase");

  data_only_on_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      prdata != '0 |-> psel && penable && !pwrite && !pslverr)
  else $error("PRDATA driven outside a read access");

  // Control outputs
  init_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) cr_init |=> !cr_init)
  else $error("INIT longer than one cycle");

  replay_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) cr_replay_start |=> !cr_replay_start)
  else $error("REPLAY_START longer than one cycle");

  // One journal start per reset
  logic start_seen;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) start_seen <= 1'b0;
    else if (cr_init || cr_replay_start) start_seen <= 1'b1;
  end

  start_once :
  assert property (@(posedge clk) disable iff (!rst_n) cr_init || cr_replay_start |-> !start_seen)
  else $error("INIT or REPLAY_START pulsed a second time since reset");

  start_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(cr_init && cr_replay_start))
  else $error("INIT and REPLAY_START pulsed together");

  fatal_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) cr_fatal |=> cr_fatal)
  else $error("FATAL cleared before reset");

  fatal_from_every_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      ax_wr_err || jw_fatal || ap_fatal || rd_fatal || rp_fatal |=> cr_fatal)
  else $error("a fatal error did not set FATAL");

  // Replay's table read errors are logged like the other fatal reads
  replay_read_error_logged :
  assert property (@(posedge clk) disable iff (!rst_n) rp_err_axi |-> log_read_fatal)
  else $error("a replay table read error was not logged as AXI_READ_ERROR");

  // Replay ends while the apply engine is idle
  one_pointer_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(rp_init_valid && ap_applied_valid))
  else $error("replay and the apply engine moved the applied pointer together");

  debounce_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) cr_debounce != '0)
  else $error("debounce count is zero");

  // Error log
  log_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) log_count <= 5'd16)
  else $error("error log holds %0d entries", log_count);

  overflow_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) log_overflow && !log_clear |=> log_overflow)
  else $error("log overflow cleared without ERRLOG_POP");

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind bza_csr bza_csr_chk u_csr_chk (.*);
