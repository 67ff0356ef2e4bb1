// Valid-count table proof harness

module bza_gc_table_formal (
    clk,
    rst_n,
    cr_hold,
    rel_valid,
    rel_ppa,
    rel_reason,
    seal_valid,
    seal_sb,
    seal_count,
    bad_ready,
    se_tb_valid,
    se_tb_op,
    se_tb_sb,
    se_tb_state,
    se_tb_expect,
    se_tb_arg,
    mv_tb_valid,
    mv_tb_op,
    mv_tb_sb,
    mv_tb_state,
    mv_tb_expect,
    mv_tb_arg,
    er_tb_valid,
    er_tb_op,
    er_tb_sb,
    er_tb_state,
    er_tb_expect,
    er_tb_arg,
    cr_tb_valid,
    cr_tb_op,
    cr_tb_sb,
    cr_tb_state,
    cr_tb_expect,
    cr_tb_arg,
    se_rd_valid,
    se_rd_row
);

  `include "bza_gc_params.vh"
  `include "bza_gc_defs.vh"

  // Two rows of four, so that row and lane forwarding both count
  localparam integer SBS = 8;

  localparam integer SH = BZA_GC_SHARDS;
  localparam integer SB_W = BZA_GC_SB_W;
  localparam integer PPA_W = BZA_GC_PPA_W;
  localparam integer ST_W = BZA_GC_STATE_W;
  localparam integer CNT_W = BZA_GC_CNT_W;
  localparam integer ENTRY_W = BZA_GC_ENTRY_W;
  localparam integer LANES = BZA_GC_LANES;
  localparam integer ROWS = SBS / LANES;
  localparam integer USED_LANES = 2;

  input logic clk;
  input logic rst_n;
  input logic cr_hold;
  input logic [SH-1:0] rel_valid;
  input logic [SH*PPA_W-1:0] rel_ppa;
  input logic [SH*3-1:0] rel_reason;
  input logic seal_valid;
  input logic [SB_W-1:0] seal_sb;
  input logic [BZA_GC_PAGES_W-1:0] seal_count;
  input logic bad_ready;
  input logic se_tb_valid;
  input logic [BZA_GC_OP_W-1:0] se_tb_op;
  input logic [SB_W-1:0] se_tb_sb;
  input logic [ST_W-1:0] se_tb_state;
  input logic [7:0] se_tb_expect;
  input logic [BZA_GC_ARG_W-1:0] se_tb_arg;
  input logic mv_tb_valid;
  input logic [BZA_GC_OP_W-1:0] mv_tb_op;
  input logic [SB_W-1:0] mv_tb_sb;
  input logic [ST_W-1:0] mv_tb_state;
  input logic [7:0] mv_tb_expect;
  input logic [BZA_GC_ARG_W-1:0] mv_tb_arg;
  input logic er_tb_valid;
  input logic [BZA_GC_OP_W-1:0] er_tb_op;
  input logic [SB_W-1:0] er_tb_sb;
  input logic [ST_W-1:0] er_tb_state;
  input logic [7:0] er_tb_expect;
  input logic [BZA_GC_ARG_W-1:0] er_tb_arg;
  input logic cr_tb_valid;
  input logic [BZA_GC_OP_W-1:0] cr_tb_op;
  input logic [SB_W-1:0] cr_tb_sb;
  input logic [ST_W-1:0] cr_tb_state;
  input logic [7:0] cr_tb_expect;
  input logic [BZA_GC_ARG_W-1:0] cr_tb_arg;
  input logic se_rd_valid;
  input logic [SB_W-3:0] se_rd_row;

  wire [SH-1:0] rel_ready;
  wire seal_ready;
  wire bad_valid;
  wire [PPA_W-1:0] bad_ppa;
  wire tb_se_ready;
  wire tb_se_rsp_valid;
  wire tb_se_rsp_ok;
  wire [ST_W-1:0] tb_se_rsp_state;
  wire [CNT_W-1:0] tb_se_rsp_count;
  wire tb_mv_ready;
  wire tb_mv_rsp_valid;
  wire tb_mv_rsp_ok;
  wire [ST_W-1:0] tb_mv_rsp_state;
  wire [CNT_W-1:0] tb_mv_rsp_count;
  wire tb_er_ready;
  wire tb_er_rsp_valid;
  wire tb_er_rsp_ok;
  wire [ST_W-1:0] tb_er_rsp_state;
  wire [CNT_W-1:0] tb_er_rsp_count;
  wire tb_cr_ready;
  wire tb_cr_rsp_valid;
  wire tb_cr_rsp_ok;
  wire [ST_W-1:0] tb_cr_rsp_state;
  wire [CNT_W-1:0] tb_cr_rsp_count;
  wire tb_se_rd_ready;
  wire tb_se_rd_data_valid;
  wire [BZA_GC_ROW_BITS-1:0] tb_se_rd_data;
  wire tb_init_done;
  wire [BZA_GC_FREE_CNT_W-1:0] tb_free_count;
  wire tb_free_push_valid;
  wire [SB_W-1:0] tb_free_push_sb;
  wire tb_err_valid;
  wire [BZA_GC_ERR_W-1:0] tb_err_code;
  wire [BZA_GC_INFO_W-1:0] tb_err_info;
  wire [SH-1:0] tb_evt_release;
  wire tb_evt_seal;

  bza_gc_table #(
      .SBS(SBS)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .cr_hold(cr_hold),
      .rel_valid(rel_valid),
      .rel_ppa(rel_ppa),
      .rel_reason(rel_reason),
      .rel_ready(rel_ready),
      .seal_valid(seal_valid),
      .seal_sb(seal_sb),
      .seal_count(seal_count),
      .seal_ready(seal_ready),
      .bad_ready(bad_ready),
      .bad_valid(bad_valid),
      .bad_ppa(bad_ppa),
      .se_tb_valid(se_tb_valid),
      .se_tb_op(se_tb_op),
      .se_tb_sb(se_tb_sb),
      .se_tb_state(se_tb_state),
      .se_tb_expect(se_tb_expect),
      .se_tb_arg(se_tb_arg),
      .tb_se_ready(tb_se_ready),
      .tb_se_rsp_valid(tb_se_rsp_valid),
      .tb_se_rsp_ok(tb_se_rsp_ok),
      .tb_se_rsp_state(tb_se_rsp_state),
      .tb_se_rsp_count(tb_se_rsp_count),
      .mv_tb_valid(mv_tb_valid),
      .mv_tb_op(mv_tb_op),
      .mv_tb_sb(mv_tb_sb),
      .mv_tb_state(mv_tb_state),
      .mv_tb_expect(mv_tb_expect),
      .mv_tb_arg(mv_tb_arg),
      .tb_mv_ready(tb_mv_ready),
      .tb_mv_rsp_valid(tb_mv_rsp_valid),
      .tb_mv_rsp_ok(tb_mv_rsp_ok),
      .tb_mv_rsp_state(tb_mv_rsp_state),
      .tb_mv_rsp_count(tb_mv_rsp_count),
      .er_tb_valid(er_tb_valid),
      .er_tb_op(er_tb_op),
      .er_tb_sb(er_tb_sb),
      .er_tb_state(er_tb_state),
      .er_tb_expect(er_tb_expect),
      .er_tb_arg(er_tb_arg),
      .tb_er_ready(tb_er_ready),
      .tb_er_rsp_valid(tb_er_rsp_valid),
      .tb_er_rsp_ok(tb_er_rsp_ok),
      .tb_er_rsp_state(tb_er_rsp_state),
      .tb_er_rsp_count(tb_er_rsp_count),
      .cr_tb_valid(cr_tb_valid),
      .cr_tb_op(cr_tb_op),
      .cr_tb_sb(cr_tb_sb),
      .cr_tb_state(cr_tb_state),
      .cr_tb_expect(cr_tb_expect),
      .cr_tb_arg(cr_tb_arg),
      .tb_cr_ready(tb_cr_ready),
      .tb_cr_rsp_valid(tb_cr_rsp_valid),
      .tb_cr_rsp_ok(tb_cr_rsp_ok),
      .tb_cr_rsp_state(tb_cr_rsp_state),
      .tb_cr_rsp_count(tb_cr_rsp_count),
      .se_rd_valid(se_rd_valid),
      .se_rd_row(se_rd_row),
      .tb_se_rd_ready(tb_se_rd_ready),
      .tb_se_rd_data_valid(tb_se_rd_data_valid),
      .tb_se_rd_data(tb_se_rd_data),
      .tb_init_done(tb_init_done),
      .tb_free_count(tb_free_count),
      .tb_free_push_valid(tb_free_push_valid),
      .tb_free_push_sb(tb_free_push_sb),
      .tb_err_valid(tb_err_valid),
      .tb_err_code(tb_err_code),
      .tb_err_info(tb_err_info),
      .tb_evt_release(tb_evt_release),
      .tb_evt_seal(tb_evt_seal)
  );

  // Start in reset
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // Keep every superblock inside the table
  // Two release lanes are enough for two updates in flight from different
  // lanes, so the other two stay idle.
  wire [3:0] client_valid = {cr_tb_valid, er_tb_valid, mv_tb_valid, se_tb_valid};
  wire [3:0] outstanding = u_dut.u_table_chk.exp_rsp[0] | u_dut.u_table_chk.exp_rsp[1] |
      u_dut.u_table_chk.exp_rsp[2];

  always @(*) begin
    for (int lane = 0; lane < SH; lane++) begin
      if (lane >= USED_LANES) assume (!rel_valid[lane]);
      assume (rel_ppa[lane*PPA_W+BZA_GC_OFF_W+:SB_W] < SB_W'(SBS));
    end
    assume (seal_sb < SB_W'(SBS));
    assume (se_tb_sb < SB_W'(SBS));
    assume (mv_tb_sb < SB_W'(SBS));
    assume (er_tb_sb < SB_W'(SBS));
    assume (cr_tb_sb < SB_W'(SBS));
    assume (se_rd_row < (SB_W - 2)'(ROWS));

    // One request outstanding per client
    assume ((client_valid & outstanding) == 4'd0);
  end

  // Hold a waiting request
  logic [3:0] client_waiting;
  logic seal_waiting;
  logic read_waiting;
  logic [SB_W-1:0] seal_sb_q;
  logic [BZA_GC_PAGES_W-1:0] seal_count_q;
  logic [SB_W-3:0] read_row_q;
  logic [4*(BZA_GC_OP_W+SB_W+ST_W+8+BZA_GC_ARG_W)-1:0] client_q;

  wire [3:0] client_ready = {tb_cr_ready, tb_er_ready, tb_mv_ready, tb_se_ready};
  wire [4*(BZA_GC_OP_W+SB_W+ST_W+8+BZA_GC_ARG_W)-1:0] client_now = {
    cr_tb_op,
    cr_tb_sb,
    cr_tb_state,
    cr_tb_expect,
    cr_tb_arg,
    er_tb_op,
    er_tb_sb,
    er_tb_state,
    er_tb_expect,
    er_tb_arg,
    mv_tb_op,
    mv_tb_sb,
    mv_tb_state,
    mv_tb_expect,
    mv_tb_arg,
    se_tb_op,
    se_tb_sb,
    se_tb_state,
    se_tb_expect,
    se_tb_arg
  };
  localparam integer REQ_W = BZA_GC_OP_W + SB_W + ST_W + 8 + BZA_GC_ARG_W;

  always @(posedge clk) begin
    if (!rst_n) begin
      client_waiting <= 4'd0;
      seal_waiting   <= 1'b0;
      read_waiting   <= 1'b0;
    end else begin
      client_waiting <= client_valid & ~client_ready;
      seal_waiting   <= seal_valid && !seal_ready;
      read_waiting   <= se_rd_valid && !tb_se_rd_ready;
    end
    client_q <= client_now;
    seal_sb_q <= seal_sb;
    seal_count_q <= seal_count;
    read_row_q <= se_rd_row;
  end

  always @(*) begin
    if (rst_n && started) begin
      for (int client = 0; client < 4; client++) begin
        if (client_waiting[client]) begin
          assume (client_valid[client]);
          assume (client_now[(3-client)*REQ_W+:REQ_W] == client_q[(3-client)*REQ_W+:REQ_W]);
        end
      end
      if (seal_waiting) assume (seal_valid && seal_sb == seal_sb_q && seal_count == seal_count_q);
      if (read_waiting) assume (se_rd_valid && se_rd_row == read_row_q);
    end
  end

  // Delayed copies of the model for the pipeline invariants
  logic [SBS*ST_W-1:0] state_d1;
  logic [SBS*CNT_W-1:0] count_d1;
  logic [SBS*ST_W-1:0] state_d2;
  logic [SBS*CNT_W-1:0] count_d2;
  logic [SBS*ST_W-1:0] state_d3;
  logic [SBS*CNT_W-1:0] count_d3;
  logic picked_d4;
  logic [SB_W-1:0] sb_d4;
  logic picked_d1;
  logic picked_d2;
  logic picked_d3;
  logic [SB_W-1:0] sb_d1;
  logic [SB_W-1:0] sb_d2;
  logic [SB_W-1:0] sb_d3;
  logic [ENTRY_W-1:0] new_d1;
  logic [ENTRY_W-1:0] new_d2;
  logic [ENTRY_W-1:0] new_d3;

  always @(posedge clk) begin
    if (!rst_n) begin
      picked_d1 <= 1'b0;
      picked_d2 <= 1'b0;
      picked_d3 <= 1'b0;
      picked_d4 <= 1'b0;
    end else begin
      picked_d3 <= picked_d2;
      picked_d4 <= picked_d3;
      picked_d1 <= u_dut.upd_pick;
      picked_d2 <= picked_d1;
    end
    if (!rst_n) begin
      state_d1 <= '0;
      count_d1 <= '0;
      state_d2 <= '0;
      count_d2 <= '0;
      state_d3 <= '0;
      count_d3 <= '0;
    end else begin
      state_d1 <= u_dut.u_table_chk.ref_state;
      count_d1 <= u_dut.u_table_chk.ref_count;
      state_d2 <= state_d1;
      count_d2 <= count_d1;
      state_d3 <= state_d2;
      count_d3 <= count_d2;
    end
    sb_d1  <= u_dut.u_table_chk.pick_sb;
    sb_d2  <= sb_d1;
    sb_d3  <= sb_d2;
    sb_d4  <= sb_d3;
    new_d1 <= {u_dut.u_table_chk.model_state, u_dut.u_table_chk.model_count};
    new_d2 <= new_d1;
    new_d3 <= new_d2;
  end

  // Count the FREE entries of a copy
  function automatic [BZA_GC_FREE_CNT_W-1:0] free_in(input [SBS*ST_W-1:0] states);
    free_in = '0;
    for (int index = 0; index < SBS; index++) begin
      free_in = free_in + BZA_GC_FREE_CNT_W'(states[index*ST_W+:ST_W] == BZA_GC_FREE);
    end
  endfunction

  function automatic [ENTRY_W-1:0] entry_d2(input int index);
    entry_d2 = {state_d2[index*ST_W+:ST_W], count_d2[index*CNT_W+:CNT_W]};
  endfunction

  function automatic [ENTRY_W-1:0] entry_d3(input int index);
    entry_d3 = {state_d3[index*ST_W+:ST_W], count_d3[index*CNT_W+:CNT_W]};
  endfunction

  // Tie the RAM and the stages to the model
  // The RAM holds every update chosen four or more cycles ago, which is the
  // model three cycles back. The two writes behind it hold the updates
  // chosen three and four cycles ago, stage 1 sees the model two cycles back
  // once they are forwarded, and stage 2 computes the entry that the model
  // gave its update.
  always @(*) begin
    if (rst_n && started && u_dut.tb_init_done) begin
      assert (!u_dut.sweep_active);
      for (int row = 0; row < ROWS; row++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          assert (u_dut.u_ram.mem[row][lane*ENTRY_W+:ENTRY_W] == entry_d3(row * LANES + lane));
        end
      end
      assert (u_dut.ahead_valid == picked_d3);
      assert (u_dut.older_valid == picked_d4);
      if (u_dut.ahead_valid) begin
        assert ({u_dut.ahead_row, u_dut.ahead_lane} == sb_d3);
        assert (u_dut.ahead_entry == new_d3);
      end
      if (u_dut.older_valid) begin
        assert ({u_dut.older_row, u_dut.older_lane} == sb_d4);
        assert (u_dut.older_entry == entry_d3(sb_d4));
      end
      if (u_dut.s1_update || u_dut.s1_read) begin
        assert (u_dut.s1_row < ROWS);
        for (int lane = 0; lane < LANES; lane++) begin
          assert (u_dut.s1_row_data[lane*ENTRY_W+:ENTRY_W] ==
                  entry_d2(u_dut.s1_row * LANES + lane));
        end
      end
      assert (u_dut.s1_update == picked_d1);
      assert (u_dut.s2_update == picked_d2);
      assert (!(u_dut.s1_update && u_dut.s1_read));
      if (u_dut.s1_update) assert (u_dut.s1_sb == sb_d1 && u_dut.s1_row == sb_d1[2+:1]);
      if (u_dut.s2_update) begin
        assert (u_dut.s2_sb == sb_d2);
        assert (u_dut.s2_new_entry == new_d2);
        if (u_dut.s2_same_entry) begin
          assert (u_dut.ahead_valid && {u_dut.ahead_row, u_dut.ahead_lane} == sb_d2);
        end else begin
          assert (u_dut.s2_old == entry_d2(sb_d2));
        end
      end
      if (u_dut.rd_out_valid && u_dut.rd_out_patch) assert (u_dut.ahead_valid);
      assert (u_dut.s3_update == picked_d3);
      assert (u_dut.s1_read == u_dut.u_table_chk.row_expected[0]);
      assert (u_dut.rd_out_valid == u_dut.u_table_chk.row_expected[1]);
      assert (u_dut.u_table_chk.exp_rsp[0] == ((u_dut.s1_update && u_dut.s1_client) ?
              (4'd1 << u_dut.s1_client_id) : 4'd0));
      assert (u_dut.u_table_chk.exp_rsp[1] == ((u_dut.s2_update && u_dut.s2_client) ?
              (4'd1 << u_dut.s2_client_id) : 4'd0));
      assert (u_dut.u_table_chk.exp_rsp[2] == ((u_dut.s3_update && u_dut.s3_client) ?
              (4'd1 << u_dut.s3_client_id) : 4'd0));
      if (u_dut.s2_update) begin
        assert (u_dut.s2_ok == u_dut.u_table_chk.exp_ok[1]);
        assert (u_dut.old_state == u_dut.u_table_chk.exp_state[1]);
        assert ((u_dut.new_state == BZA_GC_FREE && u_dut.old_state != BZA_GC_FREE) ==
                u_dut.u_table_chk.exp_push[1]);
      end else begin
        assert (!u_dut.u_table_chk.exp_push[1]);
      end
      if (u_dut.s3_update) begin
        assert (u_dut.s3_sb == u_dut.u_table_chk.exp_sb[2]);
        assert (u_dut.s3_ok == u_dut.u_table_chk.exp_ok[2]);
        assert (u_dut.s3_old_state == u_dut.u_table_chk.exp_state[2]);
        assert (u_dut.s3_count == u_dut.u_table_chk.exp_count[2]);
        assert ({u_dut.s3_new_state, u_dut.s3_count} == new_d3);
      end else begin
        assert (!u_dut.u_table_chk.exp_push[2]);
      end
      assert (u_dut.u_table_chk.ref_free == free_in(u_dut.u_table_chk.ref_state));
      assert (u_dut.u_table_chk.exp_free[0] == free_in(state_d1));
      assert (u_dut.u_table_chk.exp_free[1] == free_in(state_d2));
      assert (u_dut.u_table_chk.exp_free[2] == free_in(state_d3));
      assert (u_dut.free_count == free_in(state_d3));
      for (int index = 0; index < SBS; index++) begin
        assert ({u_dut.u_table_chk.ref_state[index*ST_W+:ST_W],
                 u_dut.u_table_chk.ref_count[index*CNT_W+:CNT_W]} ==
                ((picked_d1 && sb_d1 == index) ? new_d1 :
                 {state_d1[index*ST_W+:ST_W], count_d1[index*CNT_W+:CNT_W]}));
        assert ({state_d1[index*ST_W+:ST_W], count_d1[index*CNT_W+:CNT_W]} ==
                ((picked_d2 && sb_d2 == index) ? new_d2 : entry_d2(
            index
        )));
        assert (entry_d2(index) == ((picked_d3 && sb_d3 == index) ? new_d3 : entry_d3(index)));
      end
      if (picked_d3) assert (sb_d3 < SB_W'(SBS));
      if (picked_d4) assert (sb_d4 < SB_W'(SBS));
      if (picked_d1) assert (sb_d1 < SB_W'(SBS));
      if (picked_d2) assert (sb_d2 < SB_W'(SBS));
      if (picked_d1) assert (u_dut.u_table_chk.exp_sb[0] == sb_d1);
      if (!picked_d1)
        assert (!u_dut.u_table_chk.exp_push[0] && u_dut.u_table_chk.exp_rsp[0] == 4'd0);
      if (picked_d2) assert (u_dut.u_table_chk.exp_sb[1] == sb_d2);
      assert (u_dut.seal_held_sb < SB_W'(SBS) || !u_dut.seal_held);
    end
    if (rst_n && started && !u_dut.tb_init_done) begin
      assert (u_dut.sweep_active && !picked_d1 && !picked_d2 && !u_dut.s1_read);
      assert (u_dut.u_table_chk.ref_state == '0 && u_dut.u_table_chk.ref_count == '0);
      assert (state_d2 == '0 && count_d2 == '0 && state_d1 == '0 && count_d1 == '0);
      for (int row = 0; row < ROWS; row++) begin
        if (row < u_dut.sweep_row) assert (u_dut.u_ram.mem[row] == '0);
      end
    end
  end

  // Keep the queued releases inside the table
  localparam integer REL_W = PPA_W + 3;

  always @(*) begin
    if (rst_n && started) begin
      assert (u_dut.g_rel[0].u_rel_fifo.fill <= 4'd8);
      assert (u_dut.g_rel[1].u_rel_fifo.fill <= 4'd8);
      assert (u_dut.g_rel[0].u_rel_fifo.wr_ptr == 3'(u_dut.g_rel[0].u_rel_fifo.g_flops.rd_ptr + u_dut.g_rel[0].u_rel_fifo.fill));
      assert (u_dut.g_rel[1].u_rel_fifo.wr_ptr == 3'(u_dut.g_rel[1].u_rel_fifo.g_flops.rd_ptr + u_dut.g_rel[1].u_rel_fifo.fill));
      assert (u_dut.g_rel[2].u_rel_fifo.fill == 4'd0);
      assert (u_dut.g_rel[3].u_rel_fifo.fill == 4'd0);
      for (int slot = 0; slot < 8; slot++) begin
        if (slot < u_dut.g_rel[0].u_rel_fifo.fill) begin
          assert (u_dut.g_rel[0].u_rel_fifo.g_flops.mem[3'(u_dut.g_rel[0].u_rel_fifo.g_flops.rd_ptr + slot)][REL_W-1-:SB_W] < SB_W'(SBS));
        end
        if (slot < u_dut.g_rel[1].u_rel_fifo.fill) begin
          assert (u_dut.g_rel[1].u_rel_fifo.g_flops.mem[3'(u_dut.g_rel[1].u_rel_fifo.g_flops.rd_ptr + slot)][REL_W-1-:SB_W] < SB_W'(SBS));
        end
      end
    end
  end

  // Reach the forwarding cases
  always @(*) begin
    if (rst_n && started) begin
      cover (u_dut.s2_update && u_dut.s2_same_entry && u_dut.s2_client);
      cover (u_dut.s1_update && u_dut.s2_update && u_dut.s1_row == u_dut.s2_sb[2+:1] &&
             u_dut.s1_sb[1:0] != u_dut.s2_sb[1:0]);
      cover (tb_se_rd_data_valid && u_dut.rd_out_patch);
      cover (tb_cr_rsp_valid && tb_cr_rsp_ok && u_dut.s3_new_state == BZA_GC_FREE);
      cover (tb_mv_rsp_valid && u_dut.s3_count == {CNT_W{1'b1}});
    end
  end

endmodule
