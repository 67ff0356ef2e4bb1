// Power-loss controller checker

module bza_pwr_ctl_chk (
    clk,
    rst_n,
    pw_taken,
    pw_freeze,
    pw_cnt_glitch,
    quiesce_done
);

  input logic clk;
  input logic rst_n;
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

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind bza_pwr_ctl bza_pwr_ctl_chk u_pwr_ctl_chk (.*);
