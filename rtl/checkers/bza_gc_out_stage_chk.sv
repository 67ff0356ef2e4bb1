// Bzura-GC frozen output stage checker

module bza_gc_out_stage_chk (
    clk,
    rst_n,
    cr_frozen,
    src_valid,
    src_take,
    out_valid,
    out_ready
);

  input logic clk;
  input logic rst_n;
  input logic cr_frozen;
  input logic src_valid;
  input logic src_take;
  input logic out_valid;
  input logic out_ready;

  /* verilator lint_off SYNCASYNCNET */

  // Pass every valid through before the freeze
  open_before_freeze :
  assert property (@(posedge clk) disable iff (!rst_n) !cr_frozen |-> out_valid == src_valid)
  else $error("output stage changed a valid before the freeze");

  // After the freeze, show only a valid shown before
  shown_before_freeze :
  assert property (@(posedge clk) disable iff (!rst_n) cr_frozen && out_valid |-> $past(
      out_valid && !out_ready
  ))
  else $error("output stage showed a new valid after the freeze");

  held_until_taken :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid)
  else $error("output stage dropped a valid before its transfer");

  // Take from the source only on a transfer
  take_on_transfer :
  assert property (@(posedge clk) disable iff (!rst_n) src_take == (out_valid && out_ready))
  else $error("output stage took from its source without a transfer");

  // Coverage
  c_taken_after_freeze :
  cover property (@(posedge clk) disable iff (!rst_n) cr_frozen && out_valid && out_ready);
  c_held_back :
  cover property (@(posedge clk) disable iff (!rst_n) cr_frozen && src_valid && !out_valid);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind bza_gc_out_stage bza_gc_out_stage_chk u_out_stage_chk (.*);
