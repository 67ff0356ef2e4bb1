// Release arbiter checker

module bza_rel_arb_chk (
    clk,
    rst_n,
    ap_rel_valid,
    ra_ap_rel_ready,
    jw_rel_valid,
    ra_jw_rel_ready,
    rel_valid,
    rel_ready,
    rel_ppa,
    rel_reason,
    rel_seq
);

  `include "bza_params.vh"

  input logic clk;
  input logic rst_n;
  input logic ap_rel_valid;
  input logic ra_ap_rel_ready;
  input logic jw_rel_valid;
  input logic ra_jw_rel_ready;
  input logic rel_valid;
  input logic rel_ready;
  input logic [BZA_PPA_W-1:0] rel_ppa;
  input logic [2:0] rel_reason;
  input logic [BZA_SEQ_W-1:0] rel_seq;

  // The checker samples rst_n on the clock to check reset behaviour
  /* verilator lint_off SYNCASYNCNET */

  // Quiet in reset
  always @(posedge clk) begin
    if (!rst_n) begin
      quiet_in_reset :
      assert (!ra_ap_rel_ready && !ra_jw_rel_ready && !rel_valid)
      else $error("release arbiter valid or ready high in reset");
    end
  end

  // Output holds until taken
  output_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rel_valid && !rel_ready |=> rel_valid && $stable(
      {rel_ppa, rel_reason, rel_seq}
  ))
  else $error("release changed while waiting");

  // One source at a time
  one_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(ap_rel_valid && ra_ap_rel_ready && jw_rel_valid && ra_jw_rel_ready))
  else $error("two release sources granted at once");

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind bza_rel_arb bza_rel_arb_chk u_rel_arb_chk (.*);
