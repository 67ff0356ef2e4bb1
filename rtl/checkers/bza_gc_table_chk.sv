// Valid-count table checker

module bza_gc_table_chk (
    clk,
    rst_n,
    cr_hold,
    rel_valid,
    rel_ppa,
    rel_reason,
    rel_ready,
    seal_valid,
    seal_sb,
    seal_count,
    seal_ready,
    bad_ready,
    bad_valid,
    bad_ppa,
    se_tb_valid,
    se_tb_op,
    se_tb_sb,
    se_tb_state,
    se_tb_expect,
    se_tb_arg,
    tb_se_ready,
    tb_se_rsp_valid,
    mv_tb_valid,
    mv_tb_op,
    mv_tb_sb,
    mv_tb_state,
    mv_tb_expect,
    mv_tb_arg,
    tb_mv_ready,
    tb_mv_rsp_valid,
    er_tb_valid,
    er_tb_op,
    er_tb_sb,
    er_tb_state,
    er_tb_expect,
    er_tb_arg,
    tb_er_ready,
    tb_er_rsp_valid,
    cr_tb_valid,
    cr_tb_op,
    cr_tb_sb,
    cr_tb_state,
    cr_tb_expect,
    cr_tb_arg,
    tb_cr_ready,
    tb_cr_rsp_valid,
    se_rd_valid,
    se_rd_row,
    tb_se_rd_ready,
    tb_se_rd_data_valid,
    tb_init_done,
    tb_free_count,
    tb_free_push_valid,
    tb_err_valid,
    tb_evt_release,
    tb_evt_seal,
    grant,
    upd_pick,
    se_grant,
    se_refused,
    bad_push,
    bad_room,
    errq_level,
    s3_update,
    s3_err_code,
    s3_limit,
    into_free,
    out_of_free,
    s1_update,
    s1_read,
    s1_sb,
    s1_row,
    s2_update,
    s2_sb,
    ahead_valid,
    ahead_row,
    rel_head_valid,
    rel_head_retired
);

  `include "bza_gc_params.vh"
  `include "bza_gc_defs.vh"

  parameter integer SBS = BZA_GC_SBS;

  localparam integer SH = BZA_GC_SHARDS;
  localparam integer SB_W = BZA_GC_SB_W;
  localparam integer ROWS = SBS / BZA_GC_LANES;
  localparam integer ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam integer SOURCES = SH + 1 + 4;
  localparam integer ERRQ_DEPTH = 8;
  localparam [3:0] ERRQ_FULL = ERRQ_DEPTH[3:0];
  localparam [BZA_GC_FREE_CNT_W-1:0] ALL_FREE = SBS[BZA_GC_FREE_CNT_W-1:0];

  input logic clk;
  input logic rst_n;
  input logic cr_hold;
  input logic [SH-1:0] rel_valid;
  input logic [SH*BZA_GC_PPA_W-1:0] rel_ppa;
  input logic [SH*3-1:0] rel_reason;
  input logic [SH-1:0] rel_ready;
  input logic seal_valid;
  input logic [SB_W-1:0] seal_sb;
  input logic [BZA_GC_PAGES_W-1:0] seal_count;
  input logic seal_ready;
  input logic bad_ready;
  input logic bad_valid;
  input logic [BZA_GC_PPA_W-1:0] bad_ppa;
  input logic se_tb_valid;
  input logic [BZA_GC_OP_W-1:0] se_tb_op;
  input logic [SB_W-1:0] se_tb_sb;
  input logic [BZA_GC_STATE_W-1:0] se_tb_state;
  input logic [7:0] se_tb_expect;
  input logic [BZA_GC_ARG_W-1:0] se_tb_arg;
  input logic tb_se_ready;
  input logic tb_se_rsp_valid;
  input logic mv_tb_valid;
  input logic [BZA_GC_OP_W-1:0] mv_tb_op;
  input logic [SB_W-1:0] mv_tb_sb;
  input logic [BZA_GC_STATE_W-1:0] mv_tb_state;
  input logic [7:0] mv_tb_expect;
  input logic [BZA_GC_ARG_W-1:0] mv_tb_arg;
  input logic tb_mv_ready;
  input logic tb_mv_rsp_valid;
  input logic er_tb_valid;
  input logic [BZA_GC_OP_W-1:0] er_tb_op;
  input logic [SB_W-1:0] er_tb_sb;
  input logic [BZA_GC_STATE_W-1:0] er_tb_state;
  input logic [7:0] er_tb_expect;
  input logic [BZA_GC_ARG_W-1:0] er_tb_arg;
  input logic tb_er_ready;
  input logic tb_er_rsp_valid;
  input logic cr_tb_valid;
  input logic [BZA_GC_OP_W-1:0] cr_tb_op;
  input logic [SB_W-1:0] cr_tb_sb;
  input logic [BZA_GC_STATE_W-1:0] cr_tb_state;
  input logic [7:0] cr_tb_expect;
  input logic [BZA_GC_ARG_W-1:0] cr_tb_arg;
  input logic tb_cr_ready;
  input logic tb_cr_rsp_valid;
  input logic se_rd_valid;
  input logic [SB_W-3:0] se_rd_row;
  input logic tb_se_rd_ready;
  input logic tb_se_rd_data_valid;
  input logic tb_init_done;
  input logic [BZA_GC_FREE_CNT_W-1:0] tb_free_count;
  input logic tb_free_push_valid;
  input logic tb_err_valid;
  input logic [SH-1:0] tb_evt_release;
  input logic tb_evt_seal;
  input logic [SOURCES-1:0] grant;
  input logic upd_pick;
  input logic se_grant;
  input logic se_refused;
  input logic bad_push;
  input logic bad_room;
  input logic [3:0] errq_level;
  input logic s3_update;
  input logic [BZA_GC_ERR_W-1:0] s3_err_code;
  input logic s3_limit;
  input logic into_free;
  input logic out_of_free;
  input logic s1_update;
  input logic s1_read;
  input logic [SB_W-1:0] s1_sb;
  input logic [ROW_W-1:0] s1_row;
  input logic s2_update;
  input logic [SB_W-1:0] s2_sb;
  input logic ahead_valid;
  input logic [ROW_W-1:0] ahead_row;
  input logic [SH-1:0] rel_head_valid;
  input logic [SH-1:0] rel_head_retired;

  // The checker samples rst_n on the clock to check reset behaviour
  /* verilator lint_off SYNCASYNCNET */

  wire [3:0] client_valid = {cr_tb_valid, er_tb_valid, mv_tb_valid, se_tb_valid};
  wire [3:0] client_ready = {tb_cr_ready, tb_er_ready, tb_mv_ready, tb_se_ready};
  wire [3:0] client_rsp = {tb_cr_rsp_valid, tb_er_rsp_valid, tb_mv_rsp_valid, tb_se_rsp_valid};
  wire [3:0] client_take = client_valid & client_ready;
  wire [SH-1:0] rel_take = rel_valid & rel_ready;
  wire any_ready = (rel_ready != 0) || seal_ready || (client_ready != 0) || tb_se_rd_ready;
  wire errq_push = s3_update && (s3_err_code != 0 || s3_limit);

  // Quiet in reset
  always @(posedge clk) begin
    if (!rst_n) begin
      quiet_in_reset :
      assert (!any_ready && !bad_valid && !tb_err_valid && !tb_free_push_valid &&
          !tb_se_rd_data_valid && client_rsp == 0 && !tb_init_done && tb_free_count == 0)
      else $error("table ready or valid in reset");
    end
  end

  // Nothing taken before the sweep ends
  ready_after_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) !tb_init_done |-> !any_ready)
  else $error("table input ready before the sweep ended");

  init_stays :
  assert property (@(posedge clk) disable iff (!rst_n) tb_init_done |=> tb_init_done)
  else $error("tb_init_done fell outside reset");

  hold_blocks_inputs :
  assert property (@(posedge clk) disable iff (!rst_n) cr_hold |-> rel_ready == 0 && !seal_ready)
  else $error("release or seal input ready under HOLD");

  // Inputs hold until taken
  for (genvar shard = 0; shard < SH; shard++) begin : g_rel
    rel_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        rel_valid[shard] && !rel_ready[shard] |=> rel_valid[shard] && $stable(
        {rel_ppa[shard*BZA_GC_PPA_W+:BZA_GC_PPA_W], rel_reason[shard*3+:3]}
    ))
    else $error("release lane %0d changed while waiting", shard);
  end

  seal_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      seal_valid && !seal_ready |=> seal_valid && $stable(
      {seal_sb, seal_count}
  ))
  else $error("seal changed while waiting");

  se_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      se_tb_valid && !tb_se_ready |=> se_tb_valid && $stable(
      {se_tb_op, se_tb_sb, se_tb_state, se_tb_expect, se_tb_arg}
  ))
  else $error("selector request changed while waiting");

  mv_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      mv_tb_valid && !tb_mv_ready |=> mv_tb_valid && $stable(
      {mv_tb_op, mv_tb_sb, mv_tb_state, mv_tb_expect, mv_tb_arg}
  ))
  else $error("mover request changed while waiting");

  er_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      er_tb_valid && !tb_er_ready |=> er_tb_valid && $stable(
      {er_tb_op, er_tb_sb, er_tb_state, er_tb_expect, er_tb_arg}
  ))
  else $error("erase control request changed while waiting");

  cr_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      cr_tb_valid && !tb_cr_ready |=> cr_tb_valid && $stable(
      {cr_tb_op, cr_tb_sb, cr_tb_state, cr_tb_expect, cr_tb_arg}
  ))
  else $error("firmware request changed while waiting");

  rd_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      se_rd_valid && !tb_se_rd_ready |=> se_rd_valid && $stable(
      se_rd_row
  ))
  else $error("row read request changed while waiting");

  // Bad-page output holds until taken
  bad_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      bad_valid && !bad_ready |=> bad_valid && $stable(
      bad_ppa
  ))
  else $error("bad-page output changed while waiting");

  // One update a cycle, and reads in the free cycles
  one_update :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant))
  else $error("two updates chosen in one cycle");

  read_in_free_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) tb_se_rd_ready |-> !upd_pick)
  else $error("row read granted beside an update");

  free_cycle_after_refusal :
  assert property (@(posedge clk) disable iff (!rst_n)
      tb_init_done && se_rd_valid && !tb_se_rd_ready |=> !upd_pick)
  else $error("update chosen after a refused row read");

  row_two_cycles :
  assert property (@(posedge clk) disable iff (!rst_n) se_grant |-> ##2 tb_se_rd_data_valid)
  else $error("row not returned two cycles after its grant");

  row_only_when_read :
  assert property (@(posedge clk) disable iff (!rst_n) tb_se_rd_data_valid |-> $past(se_grant, 2))
  else $error("row returned with no read granted");

  // Bad-page and error queues never drop
  bad_push_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) bad_push |-> bad_room)
  else $error("bad-page FIFO pushed while full");

  errq_push_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) errq_push |-> errq_level != ERRQ_FULL)
  else $error("error queue pushed while full");

  // Free count stays inside the table
  free_count_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      (into_free |-> tb_free_count != ALL_FREE) and (out_of_free |-> tb_free_count != 0))
  else $error("free count wrapped");

  // Responses, one outstanding request per client
  logic [3:0] outstanding;

  for (genvar client = 0; client < 4; client++) begin : g_client
    response_not_early :
    assert property (@(posedge clk) disable iff (!rst_n)
        client_take[client] |=> !client_rsp[client])
    else $error("client %0d answered one cycle after the take", client);

    response_in_time :
    assert property (@(posedge clk) disable iff (!rst_n)
        client_take[client] |-> ##[2:3] client_rsp[client])
    else $error("client %0d not answered within three cycles", client);

    c_waited :
    cover property (@(posedge clk) disable iff (!rst_n)
        client_valid[client] && !client_ready[client] ##1 client_take[client]);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= 4'd0;
    end else begin
      single_outstanding :
      assert ((client_take & outstanding) == 0)
      else $error("client request taken with one outstanding: %b", client_take & outstanding);
      response_expected :
      assert ((client_rsp & ~outstanding) == 0)
      else $error("response with no request outstanding: %b", client_rsp & ~outstanding);
      outstanding <= (outstanding | client_take) & ~client_rsp;
    end
  end

  // Events follow the takes
  release_event :
  assert property (@(posedge clk) disable iff (!rst_n) tb_evt_release == $past(
      rel_take
  ) || !$past(
      rst_n
  ))
  else $error("release events differ from the releases taken");

  seal_event :
  assert property (@(posedge clk) disable iff (!rst_n) tb_evt_seal == $past(
      seal_valid && seal_ready
  ) || !$past(
      rst_n
  ))
  else $error("seal event differs from the seals taken");

  // Coverage
  c_same_entry :
  cover property (@(posedge clk) disable iff (!rst_n) s1_update && s2_update && s1_sb == s2_sb);
  c_same_row_other_lane :
  cover property (@(posedge clk) disable iff (!rst_n)
      s1_update && s2_update && s1_sb[SB_W-1:2] == s2_sb[SB_W-1:2] && s1_sb[1:0] != s2_sb[1:0]);
  c_forward_two_ahead :
  cover property (@(posedge clk) disable iff (!rst_n) s1_update && ahead_valid && ahead_row == s1_row);
  c_read_forwarded :
  cover property (@(posedge clk) disable iff (!rst_n)
      s1_read && ((s2_update && s2_sb[ROW_W+1:2] == s1_row) || (ahead_valid && ahead_row == s1_row)));
  c_refused_then_read :
  cover property (@(posedge clk) disable iff (!rst_n) se_refused && se_grant);
  c_retired_waits :
  cover property (@(posedge clk) disable iff (!rst_n) (rel_head_valid & rel_head_retired) != 0 && !bad_room);
  c_errq_throttle :
  cover property (@(posedge clk) disable iff (!rst_n) tb_init_done && errq_level > 4);
  c_two_errors :
  cover property (@(posedge clk) disable iff (!rst_n) s3_update && s3_err_code != 0 && s3_limit);
  c_free_push :
  cover property (@(posedge clk) disable iff (!rst_n) tb_free_push_valid);
  c_all_lanes_taken :
  cover property (@(posedge clk) disable iff (!rst_n) rel_take == {SH{1'b1}});

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind bza_gc_table bza_gc_table_chk #(.SBS(SBS)) u_table_chk (.*);
