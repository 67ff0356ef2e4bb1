// Table wait of the erase control proof harness

module bza_gc_table_wait_formal (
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

  // Two rows of four
  localparam integer SBS = 8;

  localparam integer SH = BZA_GC_SHARDS;
  localparam integer SB_W = BZA_GC_SB_W;
  localparam integer PPA_W = BZA_GC_PPA_W;
  localparam integer ST_W = BZA_GC_STATE_W;
  localparam integer CNT_W = BZA_GC_CNT_W;
  localparam integer ENTRY_W = BZA_GC_ENTRY_W;
  localparam integer LANES = BZA_GC_LANES;
  localparam integer ROWS = SBS / LANES;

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

  // Neighbour rules
  // Every source may ask in every cycle, all four release lanes included.
  // Superblocks stay inside the table, the erase control never sends
  // RETIRE, and a request that waits holds its value.
  wire [3:0] client_valid = {cr_tb_valid, er_tb_valid, mv_tb_valid, se_tb_valid};
  wire [3:0] client_ready = {tb_cr_ready, tb_er_ready, tb_mv_ready, tb_se_ready};
  localparam integer REQ_W = BZA_GC_OP_W + SB_W + ST_W + 8 + BZA_GC_ARG_W;
  wire [4*REQ_W-1:0] client_now = {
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

  logic [3:0] client_waiting;
  logic seal_waiting;
  logic read_waiting;
  logic [4*REQ_W-1:0] client_q;
  logic [SB_W-1:0] seal_sb_q;
  logic [BZA_GC_PAGES_W-1:0] seal_count_q;
  logic [SB_W-3:0] read_row_q;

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
    for (int lane = 0; lane < SH; lane++) begin
      assume (rel_ppa[lane*PPA_W+BZA_GC_OFF_W+:SB_W] < SB_W'(SBS));
    end
    assume (seal_sb < SB_W'(SBS));
    assume (se_tb_sb < SB_W'(SBS));
    assume (mv_tb_sb < SB_W'(SBS));
    assume (er_tb_sb < SB_W'(SBS));
    assume (cr_tb_sb < SB_W'(SBS));
    assume (se_rd_row < (SB_W - 2)'(ROWS));
    assume (er_tb_op != BZA_GC_OP_RETIRE);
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

  // Helper invariants for induction
  // The arbiter's pointer masks the sources up to the last grant, and the
  // error queue never holds more than its depth with the updates in flight.
  wire [8:0] below_next = ~u_dut.u_arb.above_last;

  always @(*) begin
    if (rst_n && started) begin
      assert ((below_next & (below_next + 9'd1)) == 9'd0);
      assert (4'(u_dut.errq_level) + 4'(u_dut.s1_update) + 4'(u_dut.s2_update) +
              4'(u_dut.s3_update) <= 4'd8);
    end
  end

endmodule
