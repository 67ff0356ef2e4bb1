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
    rel_head_retired,
    rel_head_ppa,
    seal_held_sb,
    seal_held_count,
    tb_se_rsp_ok,
    tb_se_rsp_state,
    tb_se_rsp_count,
    tb_mv_rsp_ok,
    tb_mv_rsp_state,
    tb_mv_rsp_count,
    tb_er_rsp_ok,
    tb_er_rsp_state,
    tb_er_rsp_count,
    tb_cr_rsp_ok,
    tb_cr_rsp_state,
    tb_cr_rsp_count,
    tb_se_rd_data,
    tb_free_push_sb
);

  `include "bza_gc_params.vh"
  `include "bza_gc_defs.vh"

  parameter integer SBS = BZA_GC_SBS;

  localparam integer SH = BZA_GC_SHARDS;
  localparam integer SB_W = BZA_GC_SB_W;
  localparam integer PPA_W = BZA_GC_PPA_W;
  localparam integer ST_W = BZA_GC_STATE_W;
  localparam integer CNT_W = BZA_GC_CNT_W;
  localparam integer ENTRY_W = BZA_GC_ENTRY_W;
  localparam integer LANES = BZA_GC_LANES;
  localparam integer IDX_W = $clog2(SBS);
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
  input logic [SH*BZA_GC_PPA_W-1:0] rel_head_ppa;
  input logic [SB_W-1:0] seal_held_sb;
  input logic [BZA_GC_PAGES_W-1:0] seal_held_count;
  input logic tb_se_rsp_ok;
  input logic [ST_W-1:0] tb_se_rsp_state;
  input logic [CNT_W-1:0] tb_se_rsp_count;
  input logic tb_mv_rsp_ok;
  input logic [ST_W-1:0] tb_mv_rsp_state;
  input logic [CNT_W-1:0] tb_mv_rsp_count;
  input logic tb_er_rsp_ok;
  input logic [ST_W-1:0] tb_er_rsp_state;
  input logic [CNT_W-1:0] tb_er_rsp_count;
  input logic tb_cr_rsp_ok;
  input logic [ST_W-1:0] tb_cr_rsp_state;
  input logic [CNT_W-1:0] tb_cr_rsp_count;
  input logic [BZA_GC_ROW_BITS-1:0] tb_se_rd_data;
  input logic [SB_W-1:0] tb_free_push_sb;

  // The checker samples rst_n on the clock to check reset behaviour
  /* verilator lint_off SYNCASYNCNET */

  wire [3:0] client_valid = {cr_tb_valid, er_tb_valid, mv_tb_valid, se_tb_valid};
  wire [3:0] client_ready = {tb_cr_ready, tb_er_ready, tb_mv_ready, tb_se_ready};
  wire [3:0] client_rsp = {tb_cr_rsp_valid, tb_er_rsp_valid, tb_mv_rsp_valid, tb_se_rsp_valid};
  wire [3:0] client_take = client_valid & client_ready;
  wire [SH-1:0] rel_take = rel_valid & rel_ready;
  wire any_ready = (rel_ready != 0) || seal_ready || (client_ready != 0) || tb_se_rd_ready;
  wire errq_push = s3_update && (s3_err_code != 0 || s3_limit);

  // Reference copy of the table
  // Every update is applied to the checker's own copy of the entries in the
  // cycle it is chosen, in the order in which the pipeline chooses them. The
  // responses, the rows returned to the selector, the free pushes and the
  // free count must then match the copy. The copy is held in packed vectors
  // so that it can be reset in one step.
  logic [SBS*ST_W-1:0] ref_state;
  logic [SBS*CNT_W-1:0] ref_count;
  logic [BZA_GC_FREE_CNT_W-1:0] ref_free;

  wire [4*SB_W-1:0] client_sb = {cr_tb_sb, er_tb_sb, mv_tb_sb, se_tb_sb};
  wire [4*BZA_GC_OP_W-1:0] client_op = {cr_tb_op, er_tb_op, mv_tb_op, se_tb_op};
  wire [4*ST_W-1:0] client_state = {cr_tb_state, er_tb_state, mv_tb_state, se_tb_state};
  wire [4*8-1:0] client_expect = {cr_tb_expect, er_tb_expect, mv_tb_expect, se_tb_expect};
  wire [4*BZA_GC_ARG_W-1:0] client_arg = {cr_tb_arg, er_tb_arg, mv_tb_arg, se_tb_arg};

  // Decode the chosen update
  logic pick_rel;
  logic pick_seal;
  logic [3:0] pick_client;
  logic [SB_W-1:0] pick_sb;
  logic [BZA_GC_OP_W-1:0] pick_op;
  logic [ST_W-1:0] pick_state;
  logic [7:0] pick_expect;
  logic [CNT_W-1:0] pick_change;

  always_comb begin
    pick_rel = 1'b0;
    pick_seal = grant[SH];
    pick_client = grant[SOURCES-1:SH+1];
    pick_sb = {SB_W{1'b0}};
    pick_op = BZA_GC_OP_READ;
    pick_state = {ST_W{1'b0}};
    pick_expect = 8'd0;
    pick_change = {CNT_W{1'b0}};
    for (int lane = 0; lane < SH; lane++) begin
      if (grant[lane]) begin
        pick_rel = 1'b1;
        pick_sb  = rel_head_ppa[lane*PPA_W+BZA_GC_OFF_W+:SB_W];
      end
    end
    if (grant[SH]) begin
      pick_sb = seal_held_sb;
      pick_change = {{(CNT_W - BZA_GC_PAGES_W) {1'b0}}, seal_held_count};
    end
    for (int client = 0; client < 4; client++) begin
      if (grant[SH+1+client]) begin
        pick_sb = client_sb[client*SB_W+:SB_W];
        pick_op = client_op[client*BZA_GC_OP_W+:BZA_GC_OP_W];
        pick_state = client_state[client*ST_W+:ST_W];
        pick_expect = client_expect[client*8+:8];
        pick_change = client_arg[client*BZA_GC_ARG_W+:CNT_W];
      end
    end
  end

  // Apply it to the copy
  // Index by the superblock bits that the table decodes
  wire [IDX_W-1:0] pick_index = pick_sb[IDX_W-1:0];
  wire [ST_W-1:0] old_state = ref_state[pick_index*ST_W+:ST_W];
  wire [CNT_W-1:0] old_count = ref_count[pick_index*CNT_W+:CNT_W];
  wire refuse_free = (pick_state == BZA_GC_FREE) &&
      (old_state == BZA_GC_FREE || old_state == BZA_GC_OPEN);
  logic model_ok;
  logic [ST_W-1:0] model_state;
  logic [CNT_W-1:0] model_count;

  always_comb begin
    model_ok = 1'b1;
    model_state = old_state;
    model_count = old_count;
    if (pick_rel) begin
      model_count = old_count - 1'b1;
    end else if (pick_seal) begin
      model_count = old_count + pick_change;
      if (old_state == BZA_GC_OPEN) begin
        model_state = BZA_GC_SEALED;
      end
    end else begin
      case (pick_op)
        BZA_GC_OP_READ: ;
        BZA_GC_OP_SET, BZA_GC_OP_WRITE: begin
          if (pick_expect[old_state] && !refuse_free) begin
            model_state = pick_state;
            model_count = (pick_op == BZA_GC_OP_WRITE) ? pick_change : old_count + pick_change;
          end else begin
            model_ok = 1'b0;
          end
        end
        BZA_GC_OP_ADD: model_count = old_count + pick_change;
        BZA_GC_OP_RETIRE: model_count = old_count - 1'b1;
        default: model_ok = 1'b0;
      endcase
    end
  end

  wire model_into_free = upd_pick && model_state == BZA_GC_FREE && old_state != BZA_GC_FREE;
  wire model_out_of_free = upd_pick && old_state == BZA_GC_FREE && model_state != BZA_GC_FREE;

  wire [ROW_W-1:0] read_row = se_rd_row[ROW_W-1:0];

  // Expected results, one stage per pipeline stage
  logic [2:0][3:0] exp_rsp;
  logic [2:0] exp_ok;
  logic [2:0][ST_W-1:0] exp_state;
  logic [2:0][CNT_W-1:0] exp_count;
  logic [2:0] exp_push;
  logic [2:0][SB_W-1:0] exp_sb;
  logic [2:0][BZA_GC_FREE_CNT_W-1:0] exp_free;
  logic [1:0] row_expected;
  logic [1:0][BZA_GC_ROW_BITS-1:0] row_exp;

  // The copy is cleared whole at reset, which is far wider than a usual
  // replication.
  /* verilator lint_off WIDTHCONCAT */
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_state <= '0;
      ref_count <= '0;
      ref_free <= {BZA_GC_FREE_CNT_W{1'b0}};
      row_expected <= 2'd0;
      row_exp <= '0;
      exp_rsp <= '0;
      exp_ok <= '0;
      exp_state <= '0;
      exp_count <= '0;
      exp_push <= '0;
      exp_sb <= '0;
      exp_free <= '0;
    end else begin
      if (upd_pick) begin
        ref_state[pick_index*ST_W+:ST_W]   <= model_state;
        ref_count[pick_index*CNT_W+:CNT_W] <= model_count;
      end
      ref_free <= ref_free + {{(BZA_GC_FREE_CNT_W - 1) {1'b0}}, model_into_free} -
          {{(BZA_GC_FREE_CNT_W - 1) {1'b0}}, model_out_of_free};

      // Shift the expected results
      exp_rsp[0] <= upd_pick ? pick_client : 4'd0;
      exp_ok[0] <= model_ok;
      exp_state[0] <= old_state;
      exp_count[0] <= model_count;
      exp_push[0] <= model_into_free;
      exp_sb[0] <= pick_sb;
      exp_free[0] <= ref_free;
      for (int stage = 1; stage < 3; stage++) begin
        exp_rsp[stage] <= exp_rsp[stage-1];
        exp_ok[stage] <= exp_ok[stage-1];
        exp_state[stage] <= exp_state[stage-1];
        exp_count[stage] <= exp_count[stage-1];
        exp_push[stage] <= exp_push[stage-1];
        exp_sb[stage] <= exp_sb[stage-1];
        exp_free[stage] <= exp_free[stage-1];
      end

      // Take the row as the copy holds it at the grant
      row_expected <= {row_expected[0], se_grant};
      for (int lane = 0; lane < LANES; lane++) begin
        row_exp[0][lane*ENTRY_W+:ENTRY_W] <= {
          ref_state[(read_row*LANES+lane)*ST_W+:ST_W], ref_count[(read_row*LANES+lane)*CNT_W+:CNT_W]
        };
      end
      row_exp[1] <= row_exp[0];
    end
  end
  /* verilator lint_on WIDTHCONCAT */

  // Pick the fields of the client that answers
  wire [3:0] rsp_due = exp_rsp[2];
  wire rsp_ok = |(rsp_due &{tb_cr_rsp_ok, tb_er_rsp_ok, tb_mv_rsp_ok, tb_se_rsp_ok});
  wire [ST_W-1:0] rsp_state = ({ST_W{rsp_due[0]}} & tb_se_rsp_state) |
      ({ST_W{rsp_due[1]}} & tb_mv_rsp_state) | ({ST_W{rsp_due[2]}} & tb_er_rsp_state) |
      ({ST_W{rsp_due[3]}} & tb_cr_rsp_state);
  wire [CNT_W-1:0] rsp_count = ({CNT_W{rsp_due[0]}} & tb_se_rsp_count) |
      ({CNT_W{rsp_due[1]}} & tb_mv_rsp_count) | ({CNT_W{rsp_due[2]}} & tb_er_rsp_count) |
      ({CNT_W{rsp_due[3]}} & tb_cr_rsp_count);

  // Results match the copy
  rsp_three_cycles :
  assert property (@(posedge clk) disable iff (!rst_n) client_rsp == rsp_due)
  else $error("responses %b where the model expects %b", client_rsp, rsp_due);

  rsp_matches_model :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_due == 4'd0 || (rsp_ok == exp_ok[2] && rsp_state == exp_state[2] &&
      rsp_count == exp_count[2]))
  else
    $error(
        "response ok %b state %0d count %0h, model %b %0d %0h",
        rsp_ok,
        rsp_state,
        rsp_count,
        exp_ok[2],
        exp_state[2],
        exp_count[2]
    );

  row_matches_model :
  assert property (@(posedge clk) disable iff (!rst_n)
      tb_se_rd_data_valid == row_expected[1] && (!row_expected[1] || tb_se_rd_data == row_exp[1]))
  else $error("row returned to the selector differs from the model");

  free_push_matches_model :
  assert property (@(posedge clk) disable iff (!rst_n)
      tb_free_push_valid == exp_push[2] && (!exp_push[2] || tb_free_push_sb == exp_sb[2]))
  else $error("free push differs from the model");

  free_count_matches_model :
  assert property (@(posedge clk) disable iff (!rst_n) tb_free_count == exp_free[2])
  else $error("free count %0d, model %0d", tb_free_count, exp_free[2]);

  // Back-to-back updates of one entry
  logic [SB_W-1:0] last_pick_sb;
  logic last_picked;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_picked  <= 1'b0;
      last_pick_sb <= {SB_W{1'b0}};
    end else begin
      last_picked  <= upd_pick;
      last_pick_sb <= pick_sb;
    end
  end

  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n)
      upd_pick && last_picked && pick_sb == last_pick_sb && pick_client != 4'd0);

  // Erase control served within its bound
  // Counts the cycles that a request of the erase control waits after the
  // sweep. The erase control never sends RETIRE, which would also wait for
  // room in the bad-page FIFO.
  localparam logic [4:0] ER_WAIT_LIMIT = 5'd23;

  logic [4:0] er_wait;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      er_wait <= 5'd0;
    end else if (tb_init_done && er_tb_valid && !tb_er_ready && er_tb_op != BZA_GC_OP_RETIRE) begin
      er_wait <= (er_wait == 5'd31) ? er_wait : er_wait + 5'd1;
    end else begin
      er_wait <= 5'd0;
    end
  end

  er_taken_within :
  assert property (@(posedge clk) disable iff (!rst_n) er_wait <= ER_WAIT_LIMIT)
  else $error("erase control request waits %0d cycles", er_wait);

  c_er_wait_long :
  cover property (@(posedge clk) disable iff (!rst_n) er_wait > 5'd2);

`ifndef FORMAL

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

`endif

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind bza_gc_table bza_gc_table_chk #(.SBS(SBS)) u_table_chk (.*);
