// Victim selector checker

module bza_gc_select_chk (
    clk,
    rst_n,
    cr_frozen,
    cr_enable,
    cr_gc_low,
    cr_gc_high,
    cr_victim_max,
    tb_init_done,
    tb_free_count,
    se_rd_valid,
    se_rd_row,
    tb_se_rd_ready,
    tb_se_rd_data_valid,
    tb_se_rd_data,
    se_tb_valid,
    se_tb_op,
    se_tb_sb,
    se_tb_state,
    se_tb_expect,
    se_tb_arg,
    tb_se_ready,
    tb_se_rsp_valid,
    tb_se_rsp_ok,
    se_victim_valid,
    se_victim_sb,
    er_victim_ready,
    se_collecting,
    se_busy,
    se_evt_pass,
    se_evt_claim
);

  `include "bza_gc_params.vh"
  `include "bza_gc_defs.vh"

  parameter integer SBS = BZA_GC_SBS;

  localparam integer SB_W = BZA_GC_SB_W;
  localparam integer CNT_W = BZA_GC_CNT_W;
  localparam integer ENTRY_W = BZA_GC_ENTRY_W;
  localparam integer ROWS = SBS / BZA_GC_LANES;
  localparam integer LAST_ROW_INDEX = ROWS - 1;
  localparam [SB_W-3:0] LAST_ROW = LAST_ROW_INDEX[SB_W-3:0];

  input logic clk;
  input logic rst_n;
  input logic cr_frozen;
  input logic cr_enable;
  input logic [BZA_GC_FREE_CNT_W-1:0] cr_gc_low;
  input logic [BZA_GC_FREE_CNT_W-1:0] cr_gc_high;
  input logic [BZA_GC_PAGES_W-1:0] cr_victim_max;
  input logic tb_init_done;
  input logic [BZA_GC_FREE_CNT_W-1:0] tb_free_count;
  input logic se_rd_valid;
  input logic [SB_W-3:0] se_rd_row;
  input logic tb_se_rd_ready;
  input logic tb_se_rd_data_valid;
  input logic [BZA_GC_ROW_BITS-1:0] tb_se_rd_data;
  input logic se_tb_valid;
  input logic [BZA_GC_OP_W-1:0] se_tb_op;
  input logic [SB_W-1:0] se_tb_sb;
  input logic [BZA_GC_STATE_W-1:0] se_tb_state;
  input logic [7:0] se_tb_expect;
  input logic [BZA_GC_ARG_W-1:0] se_tb_arg;
  input logic tb_se_ready;
  input logic tb_se_rsp_valid;
  input logic tb_se_rsp_ok;
  input logic se_victim_valid;
  input logic [SB_W-1:0] se_victim_sb;
  input logic er_victim_ready;
  input logic se_collecting;
  input logic se_busy;
  input logic se_evt_pass;
  input logic se_evt_claim;

  // The checker samples rst_n on the clock to check reset behaviour
  /* verilator lint_off SYNCASYNCNET */

  wire rd_take = se_rd_valid && tb_se_rd_ready;
  wire claim_take = se_tb_valid && tb_se_ready;

  // Quiet in reset
  always @(posedge clk) begin
    if (!rst_n) begin
      quiet_in_reset :
      assert (!se_rd_valid && !se_tb_valid && !se_victim_valid && !se_busy && !se_collecting &&
          !se_evt_pass && !se_evt_claim)
      else $error("selector active in reset");
    end
  end

  // Nothing starts before the sweep ends
  idle_before_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) !tb_init_done |-> !se_rd_valid && !se_tb_valid)
  else $error("selector active before the sweep ended");

  // Requests hold until taken
  rd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      se_rd_valid && !tb_se_rd_ready |=> se_rd_valid && $stable(
      se_rd_row
  ))
  else $error("row read changed while waiting");

  claim_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      se_tb_valid && !tb_se_ready |=> se_tb_valid && $stable(
      se_tb_sb
  ))
  else $error("claim changed while waiting");

  victim_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      se_victim_valid && !er_victim_ready |=> se_victim_valid && $stable(
      se_victim_sb
  ))
  else $error("victim changed while waiting");

  // A claim is SET VICTIM expecting SEALED
  claim_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      se_tb_valid |-> se_tb_op == BZA_GC_OP_SET && se_tb_state == BZA_GC_VICTIM &&
      se_tb_expect == (8'd1 << BZA_GC_SEALED) && se_tb_arg == 0)
  else $error("claim is not SET VICTIM expecting SEALED");

  // No pass while a victim is held
  no_pass_while_offered :
  assert property (@(posedge clk) disable iff (!rst_n) se_victim_valid |-> !se_rd_valid && !se_busy)
  else $error("selection pass ran while a victim was held");

  busy_while_reading :
  assert property (@(posedge clk) disable iff (!rst_n) se_rd_valid || se_tb_valid |-> se_busy)
  else $error("selector reads or claims while not busy");

  // Collection hysteresis
  collecting_rises :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      se_collecting
  ) |-> $past(
      cr_enable && tb_init_done && tb_free_count < cr_gc_low
  ))
  else $error("collection started above GC_LOW");

  collecting_falls :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      se_collecting
  ) |-> $past(
      !cr_enable || tb_free_count >= cr_gc_high
  ))
  else $error("collection stopped below GC_HIGH");

  // Reference pass
  // The checker walks each row's lanes in index order and keeps the first
  // SEALED entry with the lowest count, then compares the claim with it.
  logic [SB_W-3:0] next_row;
  logic [SB_W-3:0] ref_row;
  logic ref_found;
  logic [SB_W-1:0] ref_index;
  logic signed [CNT_W-1:0] ref_count;
  logic claim_outstanding;
  logic found_now;
  logic [SB_W-1:0] index_now;
  logic signed [CNT_W-1:0] count_now;
  logic signed [CNT_W-1:0] lane_count;

  always_comb begin
    found_now  = ref_found;
    index_now  = ref_index;
    count_now  = ref_count;
    lane_count = '0;
    if (rd_take && se_rd_row == 0) begin
      found_now = 1'b0;
    end
    if (tb_se_rd_data_valid) begin
      for (int lane = 0; lane < BZA_GC_LANES; lane++) begin
        lane_count = tb_se_rd_data[lane*ENTRY_W+:CNT_W];
        if (tb_se_rd_data[lane*ENTRY_W+CNT_W+:BZA_GC_STATE_W] == BZA_GC_SEALED &&
            (!found_now || lane_count < count_now)) begin
          found_now = 1'b1;
          count_now = lane_count;
          index_now = SB_W'(ref_row * BZA_GC_LANES + lane);
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_row <= '0;
      ref_row <= '0;
      ref_found <= 1'b0;
      claim_outstanding <= 1'b0;
    end else begin
      if (rd_take) begin
        rows_in_order :
        assert (se_rd_row == next_row)
        else $error("row %0d read, expected row %0d", se_rd_row, next_row);
        next_row <= (se_rd_row == LAST_ROW) ? '0 : se_rd_row + 1'b1;
      end

      if (tb_se_rd_data_valid) begin
        ref_row <= (ref_row == LAST_ROW) ? '0 : ref_row + 1'b1;
      end
      ref_found <= found_now;
      ref_index <= index_now;
      ref_count <= count_now;

      if (claim_take) begin
        claim_is_best :
        assert (ref_found && se_tb_sb == ref_index && ref_count <= $signed({1'b0, cr_victim_max}))
        else
          $error(
              "claim of %0d, reference best %0d count %0d found %0d",
              se_tb_sb,
              ref_index,
              ref_count,
              ref_found
          );
        one_claim :
        assert (!claim_outstanding)
        else $error("claim issued with one outstanding");
      end
      claim_outstanding <= (claim_outstanding || claim_take) && !tb_se_rsp_valid;
    end
  end

  // Coverage
  c_claim_refused :
  cover property (@(posedge clk) disable iff (!rst_n) tb_se_rsp_valid && !tb_se_rsp_ok);
  c_claim_taken :
  cover property (@(posedge clk) disable iff (!rst_n) se_victim_valid && er_victim_ready);
  c_pass_without_claim :
  cover property (@(posedge clk) disable iff (!rst_n) se_evt_pass ##1 !se_tb_valid);
  c_next_pass_after_handoff :
  cover property (@(posedge clk) disable iff (!rst_n)
      se_victim_valid && er_victim_ready ##1 se_rd_valid);
  c_read_refused :
  cover property (@(posedge clk) disable iff (!rst_n) se_rd_valid && !tb_se_rd_ready);
  c_frozen_pass :
  cover property (@(posedge clk) disable iff (!rst_n) cr_frozen && se_rd_valid);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind bza_gc_select bza_gc_select_chk #(.SBS(SBS)) u_select_chk (.*);
