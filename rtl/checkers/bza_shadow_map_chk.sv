// Shadow map checker

module bza_shadow_map_chk (
    clk,
    rst_n,
    sm_row_avail,
    sm_row_head,
    in_row_pop,
    ap_row_free_valid,
    ap_row_free_row,
    jw_row_free_valid,
    jw_row_free_row,
    sm_err_dfree,
    sm_rows_free,
    allocated,
    bank_a_push,
    bank_a_ready,
    bank_b_push,
    bank_b_ready,
    jw_new_take,
    ap_new_take,
    jw_sm_new_rd_valid,
    sm_jw_new_rd_ready,
    ap_sm_new_rd_valid,
    sm_ap_new_rd_ready,
    pt_sm_new_wr_valid,
    pt_sm_new_wr_row,
    pt_sm_new_wr_lane,
    pt_sm_cpl_valid,
    pt_sm_cpl_tag,
    state_q,
    clear_a_valid_q,
    clear_a_row_q,
    clear_b_valid_q,
    clear_b_row_q,
    cpl_valid_q,
    cpl_tag_q,
    cpl_state_q,
    new_valid_q,
    new_tag_q
);

  `include "bza_params.vh"
  `include "bza_defs.vh"

  parameter integer ROWS = BZA_ROWS;

  input logic clk;
  input logic rst_n;
  input logic sm_row_avail;
  input logic [BZA_ROW_W-1:0] sm_row_head;
  input logic in_row_pop;
  input logic ap_row_free_valid;
  input logic [BZA_ROW_W-1:0] ap_row_free_row;
  input logic jw_row_free_valid;
  input logic [BZA_ROW_W-1:0] jw_row_free_row;
  input logic sm_err_dfree;
  input logic [BZA_ROWCNT_W-1:0] sm_rows_free;
  input logic [ROWS-1:0] allocated;
  input logic bank_a_push;
  input logic bank_a_ready;
  input logic bank_b_push;
  input logic bank_b_ready;
  input logic jw_new_take;
  input logic ap_new_take;
  input logic jw_sm_new_rd_valid;
  input logic sm_jw_new_rd_ready;
  input logic ap_sm_new_rd_valid;
  input logic sm_ap_new_rd_ready;
  input logic pt_sm_new_wr_valid;
  input logic [BZA_ROW_W-1:0] pt_sm_new_wr_row;
  input logic [1:0] pt_sm_new_wr_lane;
  input logic pt_sm_cpl_valid;
  input logic [BZA_PTAG_W-1:0] pt_sm_cpl_tag;
  input logic [2*BZA_LANES*ROWS-1:0] state_q;
  input logic clear_a_valid_q;
  input logic [BZA_ROW_W-1:0] clear_a_row_q;
  input logic clear_b_valid_q;
  input logic [BZA_ROW_W-1:0] clear_b_row_q;
  input logic cpl_valid_q;
  input logic [BZA_PTAG_W-1:0] cpl_tag_q;
  input logic [1:0] cpl_state_q;
  input logic new_valid_q;
  input logic [BZA_PTAG_W-1:0] new_tag_q;

  // The disable conditions sample rst_n on the clock
  /* verilator lint_off SYNCASYNCNET */

  // Apply the state writes still in the register stage
  function automatic logic [1:0] entry_state(input logic [BZA_PTAG_W-1:0] tag);
    if ((clear_a_valid_q && clear_a_row_q == tag[BZA_PTAG_W-1:2]) ||
        (clear_b_valid_q && clear_b_row_q == tag[BZA_PTAG_W-1:2]))
      return BZA_ENT_FREE;
    if (cpl_valid_q && cpl_tag_q == tag) return cpl_state_q;
    if (new_valid_q && new_tag_q == tag) return BZA_ENT_PROGRAMMING;
    return state_q[2*tag+:2];
  endfunction

  // Row allocation
  row_pop_when_available :
  assert property (@(posedge clk) disable iff (!rst_n) in_row_pop |-> sm_row_avail)
  else $error("row popped from an empty free list");

  row_never_allocated_twice :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_row_pop && sm_row_avail |-> !allocated[sm_row_head])
  else $error("row %0d allocated twice", sm_row_head);

  free_count_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      sm_rows_free == BZA_ROWCNT_W'(ROWS - $countones(
      allocated
  )))
  else $error("free row count %0d disagrees with allocated bits", sm_rows_free);

  // Rows held by the units, from pops and accepted frees
  // A free is refused when its row is not held or is out of range, and the
  // second port is refused when it names the row the first port frees.
  logic [ROWS-1:0] held;
  logic refused_d1;
  logic refused_d2;
  wire pop = in_row_pop && sm_row_avail;
  wire ap_legal = ap_row_free_valid && 32'(ap_row_free_row) < ROWS && held[ap_row_free_row];
  wire jw_legal = jw_row_free_valid && 32'(jw_row_free_row) < ROWS && held[jw_row_free_row] &&
      !(ap_legal && ap_row_free_row == jw_row_free_row);
  wire refused = (ap_row_free_valid && !ap_legal) || (jw_row_free_valid && !jw_legal);
  wire free_of_popped_row = pop && ((ap_row_free_valid && ap_row_free_row == sm_row_head) ||
      (jw_row_free_valid && jw_row_free_row == sm_row_head));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= '0;
      refused_d1 <= 1'b0;
      refused_d2 <= 1'b0;
    end else begin
      for (int row = 0; row < ROWS; row++) begin
        if ((ap_legal && 32'(ap_row_free_row) == row) || (jw_legal && 32'(jw_row_free_row) == row))
          held[row] <= 1'b0;
      end
      if (pop) held[sm_row_head] <= 1'b1;
      refused_d1 <= refused;
      refused_d2 <= refused_d1;
    end
  end

  row_head_not_held :
  assert property (@(posedge clk) disable iff (!rst_n) !(sm_row_avail && held[sm_row_head]))
  else $error("row %0d offered while a unit holds it", sm_row_head);

  free_not_popped_row :
  assert property (@(posedge clk) disable iff (!rst_n) !free_of_popped_row)
  else $error("row %0d freed in the cycle it was popped", sm_row_head);

  double_free_flagged :
  assert property (@(posedge clk) disable iff (!rst_n) sm_err_dfree == refused_d2)
  else $error("double-free flag disagrees with the refused frees");

  // Free list banks
  bank_a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) bank_a_push |-> bank_a_ready)
  else $error("free list bank A overflow");

  bank_b_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) bank_b_push |-> bank_b_ready)
  else $error("free list bank B overflow");

  // New-PPA read port
  one_new_read_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) !(jw_new_take && ap_new_take))
  else $error("two new-PPA reads accepted in one cycle");

  jw_new_read_taken_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      jw_sm_new_rd_valid && !sm_jw_new_rd_ready |=> !jw_sm_new_rd_valid || sm_jw_new_rd_ready)
  else $error("journal new-PPA read refused twice in a row");

  ap_new_read_taken_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      ap_sm_new_rd_valid && !sm_ap_new_rd_ready |=> !ap_sm_new_rd_valid || sm_ap_new_rd_ready)
  else $error("apply new-PPA read refused twice in a row");

  // Entry state writers
  new_write_to_allocated_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      pt_sm_new_wr_valid |-> allocated[pt_sm_new_wr_row])
  else $error("new PPA written to free row %0d", pt_sm_new_wr_row);

  new_write_to_idle_entry :
  assert property (@(posedge clk) disable iff (!rst_n) pt_sm_new_wr_valid |-> !(entry_state(
      {pt_sm_new_wr_row, pt_sm_new_wr_lane}
  ) inside {BZA_ENT_PROGRAMMING, BZA_ENT_PROGRAMMED}))
  else $error("new PPA written over a live entry");

  completion_to_programming_entry :
  assert property (@(posedge clk) disable iff (!rst_n) pt_sm_cpl_valid |-> entry_state(
      pt_sm_cpl_tag
  ) == BZA_ENT_PROGRAMMING)
  else $error("completion for entry %0d that is not programming", pt_sm_cpl_tag);

  writers_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      pt_sm_new_wr_valid && pt_sm_cpl_valid |-> {pt_sm_new_wr_row, pt_sm_new_wr_lane} != pt_sm_cpl_tag)
  else $error("two state writes to one entry");

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind bza_shadow_map bza_shadow_map_chk #(
    .ROWS(ROWS)
) u_shadow_map_chk (
    .clk(clk),
    .rst_n(rst_n),
    .sm_row_avail(sm_row_avail),
    .sm_row_head(sm_row_head),
    .in_row_pop(in_row_pop),
    .ap_row_free_valid(ap_row_free_valid),
    .ap_row_free_row(ap_row_free_row),
    .jw_row_free_valid(jw_row_free_valid),
    .jw_row_free_row(jw_row_free_row),
    .sm_err_dfree(sm_err_dfree),
    .sm_rows_free(sm_rows_free),
    .allocated(u_free_list.allocated),
    .bank_a_push(u_free_list.a_ok),
    .bank_a_ready(u_free_list.bank_a_ready),
    .bank_b_push(u_free_list.b_ok),
    .bank_b_ready(u_free_list.bank_b_ready),
    .jw_new_take(jw_new_take),
    .ap_new_take(ap_new_take),
    .jw_sm_new_rd_valid(jw_sm_new_rd_valid),
    .sm_jw_new_rd_ready(sm_jw_new_rd_ready),
    .ap_sm_new_rd_valid(ap_sm_new_rd_valid),
    .sm_ap_new_rd_ready(sm_ap_new_rd_ready),
    .pt_sm_new_wr_valid(pt_sm_new_wr_valid),
    .pt_sm_new_wr_row(pt_sm_new_wr_row),
    .pt_sm_new_wr_lane(pt_sm_new_wr_lane),
    .pt_sm_cpl_valid(pt_sm_cpl_valid),
    .pt_sm_cpl_tag(pt_sm_cpl_tag),
    .state_q(state_q),
    .clear_a_valid_q(clear_a_valid_q),
    .clear_a_row_q(clear_a_row_q),
    .clear_b_valid_q(clear_b_valid_q),
    .clear_b_row_q(clear_b_row_q),
    .cpl_valid_q(cpl_valid_q),
    .cpl_tag_q(cpl_tag_q),
    .cpl_state_q(cpl_state_q),
    .new_valid_q(new_valid_q),
    .new_tag_q(new_tag_q)
);
