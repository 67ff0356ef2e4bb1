// Power-loss controller checker

// Memory timing seen at the AXI port
// The top-level checker sets memory_late in every cycle in which the memory
// breaks a condition of the quiesce bound. It stays low where no top level
// is built, so a unit testbench is always judged.
/* verilator lint_off DECLFILENAME */
package bza_pwr_ctl_chk_pkg;
  bit memory_late;
endpackage
/* verilator lint_on DECLFILENAME */

module bza_pwr_ctl_chk (
    clk,
    rst_n,
    jw_summary_done,
    jw_idle,
    ap_idle,
    jw_stopped,
    ap_stopped,
    rd_stopped,
    rp_busy,
    rp_quiesced,
    ax_rd_outstanding,
    ax_wr_outstanding,
    pw_taken,
    pw_freeze,
    pw_cnt_glitch,
    quiesce_done
);

  localparam int QUIESCE_BOUND = 4096;

  input logic clk;
  input logic rst_n;
  input logic jw_summary_done;
  input logic jw_idle;
  input logic ap_idle;
  input logic jw_stopped;
  input logic ap_stopped;
  input logic rd_stopped;
  input logic rp_busy;
  input logic rp_quiesced;
  input logic [4:0] ax_rd_outstanding;
  input logic [4:0] ax_wr_outstanding;
  input logic pw_taken;
  input logic pw_freeze;
  input logic pw_cnt_glitch;
  input logic quiesce_done;

  // The checker samples rst_n on the clock to check reset behaviour
  /* verilator lint_off SYNCASYNCNET */

  // Clear in reset
  always @(posedge clk) begin
    if (!rst_n) begin
      clear_in_reset :
      assert (!pw_taken && !pw_freeze && !pw_cnt_glitch && !quiesce_done)
      else $error("power-loss state set in reset");
    end
  end

  // Sticky states
  taken_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) pw_taken |=> pw_taken)
  else $error("power fail released before reset");

  quiesce_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) quiesce_done |=> quiesce_done)
  else $error("quiesce_done released before reset");

  freeze_follows_taken :
  assert property (@(posedge clk) disable iff (!rst_n) pw_freeze == pw_taken)
  else $error("freeze differs from power fail taken");

  no_glitch_after_taken :
  assert property (@(posedge clk) disable iff (!rst_n) pw_taken |-> !pw_cnt_glitch)
  else $error("glitch counted after power fail was taken");

  // Quiesce follows a taken power fail and one of its end conditions
  quiesce_after_taken :
  assert property (@(posedge clk) disable iff (!rst_n) quiesce_done |-> pw_taken)
  else $error("quiesce_done without a power fail");

  quiesce_has_cause :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      quiesce_done
  ) |-> $past(
      rp_quiesced
      || (jw_summary_done && jw_idle && ap_idle)
      || (jw_stopped && ap_stopped && rd_stopped && ax_rd_outstanding == 5'd0
          && ax_wr_outstanding == 5'd0)
  ))
  else $error("quiesce_done rose with no end condition");

  // End condition of the mode fixed at the take
  logic taken_q;
  logic rp_busy_q;
  logic replay_q;
  logic ended_q;
  wire replay_now = (pw_taken && !taken_q) ? rp_busy_q : replay_q;
  wire  end_now = replay_now ? rp_quiesced :
      (!rp_busy && jw_summary_done && jw_idle && ap_idle) ||
      (jw_stopped && ap_stopped && rd_stopped && ax_rd_outstanding == 5'd0 &&
       ax_wr_outstanding == 5'd0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q   <= 1'b0;
      rp_busy_q <= 1'b0;
      replay_q  <= 1'b0;
      ended_q   <= 1'b0;
    end else begin
      taken_q   <= pw_taken;
      rp_busy_q <= rp_busy;
      if (pw_taken && !taken_q) replay_q <= rp_busy_q;
      ended_q <= pw_taken && end_now;
    end
  end

  quiesce_follows_end :
  assert property (@(posedge clk) disable iff (!rst_n) !ended_q || quiesce_done)
  else $error("quiesce_done late after its end condition");

  // Cycles since the take edge
  // The bound is judged only while the memory keeps its conditions from the
  // take edge on: every AW, W and AR taken by the second edge after its valid
  // rises, every write answered within 110 cycles of its last beat and every
  // read's last beat within 110 cycles of its address.
  int   since_take;
  logic memory_kept;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_take  <= 0;
      memory_kept <= 1'b1;
    end else if (pw_taken && !quiesce_done) begin
      since_take  <= since_take + 1;
      memory_kept <= memory_kept && !bza_pwr_ctl_chk_pkg::memory_late;
    end
  end

  quiesce_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      pw_taken && !quiesce_done && memory_kept && !bza_pwr_ctl_chk_pkg::memory_late
      |-> since_take < QUIESCE_BOUND)
  else $error("quiesce_done not raised within %0d cycles of the take edge", QUIESCE_BOUND);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind bza_pwr_ctl bza_pwr_ctl_chk u_pwr_ctl_chk (.*);
