// Release arbiter checker

module bza_rel_arb_chk (
    clk,
    rst_n,
    ap_rel_valid,
    ra_ap_rel_ready,
    jw_rel_valid,
    ra_jw_rel_ready,
    rp_rel_valid,
    ra_rp_rel_ready,
    ra_ap_rel_held,
    ra_jw_rel_held,
    ra_rp_rel_held,
    ap_held_count,
    jw_held_count,
    rp_held_count,
    main_source,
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
  input logic rp_rel_valid;
  input logic ra_rp_rel_ready;
  input logic ra_ap_rel_held;
  input logic ra_jw_rel_held;
  input logic ra_rp_rel_held;
  input logic [1:0] ap_held_count;
  input logic [1:0] jw_held_count;
  input logic [1:0] rp_held_count;
  input logic [1:0] main_source;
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
      held_clear_in_reset :
      assert (!ra_ap_rel_held && !ra_jw_rel_held && !ra_rp_rel_held)
      else $error("release held in reset");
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

  // Held counts match the output stage
  held_within_slice :
  assert property (@(posedge clk) disable iff (!rst_n)
      {1'b0, ap_held_count} + {1'b0, jw_held_count} + {1'b0, rp_held_count} <= 3'd2)
  else $error("more releases held than the output stage holds");

  held_means_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ra_ap_rel_held || ra_jw_rel_held || ra_rp_rel_held) == rel_valid)
  else $error("held flags disagree with the output valid");

  output_source_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rel_valid |-> ((main_source == 2'd0) && ra_ap_rel_held)
      || ((main_source == 2'd1) && ra_jw_rel_held) || ((main_source == 2'd2) && ra_rp_rel_held))
  else $error("release at the port from a source not counted as held");

  // A held release stays held until the port takes it
  ap_held_until_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      ra_ap_rel_held && !(rel_valid && rel_ready) |=> ra_ap_rel_held)
  else $error("apply release dropped from the held count untaken");

  jw_held_until_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      ra_jw_rel_held && !(rel_valid && rel_ready) |=> ra_jw_rel_held)
  else $error("journal release dropped from the held count untaken");

  rp_held_until_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      ra_rp_rel_held && !(rel_valid && rel_ready) |=> ra_rp_rel_held)
  else $error("replay release dropped from the held count untaken");

  // A handshake from a source makes it held
  ap_held_after_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
      ap_rel_valid && ra_ap_rel_ready |=> ra_ap_rel_held)
  else $error("apply release taken but not held");

  jw_held_after_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
      jw_rel_valid && ra_jw_rel_ready |=> ra_jw_rel_held)
  else $error("journal release taken but not held");

  rp_held_after_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
      rp_rel_valid && ra_rp_rel_ready |=> ra_rp_rel_held)
  else $error("replay release taken but not held");

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind bza_rel_arb bza_rel_arb_chk u_rel_arb_chk (.*);
