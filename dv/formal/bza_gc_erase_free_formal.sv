// Free FIFO proof harness

module bza_gc_erase_free_formal (
    clk,
    rst_n,
    cr_frozen,
    cr_settle,
    cr_rescan_limit,
    cr_head_seq_low,
    cr_floor_low,
    cr_floor_write,
    rel_take,
    rel_sb_low,
    rel_reason,
    rel_seq_low,
    se_victim_valid,
    se_victim_sb_low,
    sc_er_ready,
    sc_done_valid,
    sc_done_slot,
    sc_done_ok,
    mv_alloc_valid,
    mv_alloc_slot,
    mv_free_valid,
    mv_free_slot,
    mv_landed_valid,
    mv_landed_slot,
    tb_er_ready,
    tb_er_rsp_ok,
    tb_er_rsp_state,
    tb_er_rsp_count_low,
    tb_free_push_valid,
    tb_free_push_sb_low,
    fl_er_ready,
    fl_er_cpl_valid,
    fl_er_cpl_status,
    fence_ack,
    free_ready
);

  `include "bza_gc_params.vh"
  `include "bza_gc_defs.vh"

  localparam integer SBS = 4;
  localparam integer SH = BZA_GC_SHARDS;
  localparam integer SEQ_W = BZA_GC_SEQ_W;
  localparam integer SB_W = BZA_GC_SB_W;
  localparam integer PPA_W = BZA_GC_PPA_W;
  localparam integer CNT_W = BZA_GC_CNT_W;
  localparam integer ST_W = BZA_GC_STATE_W;

  // Values cut to their low bits
  // The erase control only compares and copies sequence numbers and
  // superblock numbers, and it looks only at the sign and zero of a count,
  // so the rule does not depend on their width. The upper bits are tied to 0
  // (counts are sign-extended), which lets the proof drop them.
  localparam integer SEQ_USED = 3;
  localparam integer SB_USED = 2;

  // Most copies in flight for one victim
  localparam integer INFLIGHT = 8;

  input logic clk;
  input logic rst_n;
  input logic cr_frozen;
  input logic [BZA_GC_SETTLE_W-1:0] cr_settle;
  input logic [BZA_GC_RESCAN_W-1:0] cr_rescan_limit;
  input logic [SH*SEQ_USED-1:0] cr_head_seq_low;
  input logic [SH*SEQ_USED-1:0] cr_floor_low;
  input logic [SH-1:0] cr_floor_write;
  input logic [SH-1:0] rel_take;
  input logic [SH*SB_USED-1:0] rel_sb_low;
  input logic [SH*3-1:0] rel_reason;
  input logic [SH*SEQ_USED-1:0] rel_seq_low;
  input logic se_victim_valid;
  input logic [SB_USED-1:0] se_victim_sb_low;
  input logic sc_er_ready;
  input logic sc_done_valid;
  input logic sc_done_slot;
  input logic sc_done_ok;
  input logic mv_alloc_valid;
  input logic mv_alloc_slot;
  input logic mv_free_valid;
  input logic mv_free_slot;
  input logic mv_landed_valid;
  input logic mv_landed_slot;
  input logic tb_er_ready;
  input logic tb_er_rsp_ok;
  input logic [ST_W-1:0] tb_er_rsp_state;
  input logic [1:0] tb_er_rsp_count_low;
  input logic tb_free_push_valid;
  input logic [SB_USED-1:0] tb_free_push_sb_low;
  input logic fl_er_ready;
  input logic fl_er_cpl_valid;
  input logic [BZA_GC_FSTAT_W-1:0] fl_er_cpl_status;
  input logic fence_ack;
  input logic free_ready;

  wire [SH*SEQ_W-1:0] cr_head_seq;
  wire [SH*SEQ_W-1:0] cr_floor;
  wire [SH*SEQ_W-1:0] rel_seq;
  wire [SH*PPA_W-1:0] rel_ppa;
  wire [SB_W-1:0] se_victim_sb = SB_W'(se_victim_sb_low);
  wire [SB_W-1:0] tb_free_push_sb = SB_W'(tb_free_push_sb_low);
  wire [CNT_W-1:0] tb_er_rsp_count = {{(CNT_W - 2) {tb_er_rsp_count_low[1]}}, tb_er_rsp_count_low};

  for (genvar lane = 0; lane < SH; lane++) begin : g_widen
    assign cr_head_seq[lane*SEQ_W+:SEQ_W] = SEQ_W'(cr_head_seq_low[lane*SEQ_USED+:SEQ_USED]);
    assign cr_floor[lane*SEQ_W+:SEQ_W] = SEQ_W'(cr_floor_low[lane*SEQ_USED+:SEQ_USED]);
    assign rel_seq[lane*SEQ_W+:SEQ_W] = SEQ_W'(rel_seq_low[lane*SEQ_USED+:SEQ_USED]);
    assign rel_ppa[lane*PPA_W+:PPA_W] = {
      (SB_W)'(rel_sb_low[lane*SB_USED+:SB_USED]), {BZA_GC_OFF_W{1'b0}}
    };
  end

  wire er_victim_ready;
  wire er_sc_valid;
  wire [SB_W-1:0] er_sc_sb;
  wire er_sc_slot;
  wire er_tb_valid;
  wire [BZA_GC_OP_W-1:0] er_tb_op;
  wire [SB_W-1:0] er_tb_sb;
  wire [ST_W-1:0] er_tb_state;
  wire [7:0] er_tb_expect;
  wire [BZA_GC_ARG_W-1:0] er_tb_arg;
  wire er_fl_valid;
  wire [SB_W-1:0] er_fl_sb;
  wire fence_req;
  wire free_valid;
  wire [SB_W-1:0] free_sb;
  wire er_idle;
  wire er_floors_ok;
  wire [SH*SEQ_W-1:0] er_rel_seq_max;
  wire [2:0] er_wait_count;
  wire er_err_valid;
  wire [BZA_GC_ERR_W-1:0] er_err_code;
  wire [BZA_GC_INFO_W-1:0] er_err_info;
  wire er_evt_rescan;
  wire er_evt_stuck;
  wire er_evt_erase;
  wire er_evt_erase_fail;
  wire er_evt_free;

  // The table answers three cycles after it takes a request
  logic [2:0] tb_taken;
  wire tb_er_rsp_valid = tb_taken[2];

  bza_gc_erase #(
      .SBS(SBS)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .cr_frozen(cr_frozen),
      .cr_settle(cr_settle),
      .cr_rescan_limit(cr_rescan_limit),
      .cr_head_seq(cr_head_seq),
      .cr_floor(cr_floor),
      .cr_floor_write(cr_floor_write),
      .rel_take(rel_take),
      .rel_ppa(rel_ppa),
      .rel_reason(rel_reason),
      .rel_seq(rel_seq),
      .se_victim_valid(se_victim_valid),
      .se_victim_sb(se_victim_sb),
      .er_victim_ready(er_victim_ready),
      .er_sc_valid(er_sc_valid),
      .er_sc_sb(er_sc_sb),
      .er_sc_slot(er_sc_slot),
      .sc_er_ready(sc_er_ready),
      .sc_done_valid(sc_done_valid),
      .sc_done_slot(sc_done_slot),
      .sc_done_ok(sc_done_ok),
      .mv_alloc_valid(mv_alloc_valid),
      .mv_alloc_slot(mv_alloc_slot),
      .mv_free_valid(mv_free_valid),
      .mv_free_slot(mv_free_slot),
      .mv_landed_valid(mv_landed_valid),
      .mv_landed_slot(mv_landed_slot),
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
      .tb_free_push_valid(tb_free_push_valid),
      .tb_free_push_sb(tb_free_push_sb),
      .er_fl_valid(er_fl_valid),
      .er_fl_sb(er_fl_sb),
      .fl_er_ready(fl_er_ready),
      .fl_er_cpl_valid(fl_er_cpl_valid),
      .fl_er_cpl_status(fl_er_cpl_status),
      .fence_ack(fence_ack),
      .fence_req(fence_req),
      .free_ready(free_ready),
      .free_valid(free_valid),
      .free_sb(free_sb),
      .er_idle(er_idle),
      .er_floors_ok(er_floors_ok),
      .er_rel_seq_max(er_rel_seq_max),
      .er_wait_count(er_wait_count),
      .er_err_valid(er_err_valid),
      .er_err_code(er_err_code),
      .er_err_info(er_err_info),
      .er_evt_rescan(er_evt_rescan),
      .er_evt_stuck(er_evt_stuck),
      .er_evt_erase(er_evt_erase),
      .er_evt_erase_fail(er_evt_erase_fail),
      .er_evt_free(er_evt_free)
  );

  // Start in reset
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // Register the table handshake and the inputs that must hold
  logic frozen_q;
  logic [3:0] push_history;
  logic victim_waiting;
  logic [SB_W-1:0] victim_sb_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      tb_taken <= 3'd0;
      frozen_q <= 1'b0;
      push_history <= 4'd0;
      victim_waiting <= 1'b0;
    end else begin
      tb_taken <= {tb_taken[1:0], er_tb_valid && tb_er_ready};
      frozen_q <= cr_frozen;
      push_history <= {push_history[2:0], tb_free_push_valid};
      victim_waiting <= se_victim_valid && !er_victim_ready;
    end
    victim_sb_q <= se_victim_sb;
  end


  localparam [7:0] EXPECT_FREE = 8'd1 << BZA_GC_FREE;

  // Neighbour rules
  // The slots, the head and the error events are cut free by the script.
  // STUCK and ERASE_FAIL come at least five cycles apart, as the erase
  // harness proves, and the table pushes at most two superblocks in any four
  // cycles. A push may find the FIFO full.
  always @(*) begin
    if (frozen_q && rst_n) assume (cr_frozen);
    assume (3'(tb_free_push_valid) + 3'(push_history[0]) + 3'(push_history[1]) +
            3'(push_history[2]) <= 3'd2);
    if (!er_tb_valid) assume (!tb_er_ready);
    if (u_dut.stuck_any) assume (u_dut.u_erase_chk.since_stuck >= 3'd4);
    if (u_dut.head_erase_fail) assume (u_dut.u_erase_chk.since_fail >= 3'd4);
  end

  // Helper invariants for induction
  // The free FIFO, the popped superblock and the error queue match the
  // checker's copies.
  logic free_req_q;

  always @(posedge clk) begin
    if (!rst_n) free_req_q <= 1'b0;
    else free_req_q <= u_dut.free_req;
  end

  wire full_in_log = u_dut.err_valid_q && u_dut.err_code_q == BZA_GC_E_FREE_FIFO_FULL;

  always @(*) begin
    if (rst_n && started) begin
      assert (u_dut.u_erase_chk.tb_open == (tb_taken != 3'd0));
      assert (tb_taken == 3'd0 || tb_taken == 3'd1 || tb_taken == 3'd2 || tb_taken == 3'd4);
      assert (!u_dut.tb_valid_q || u_dut.tb_busy);
      assert (u_dut.u_erase_chk.tb_open == (u_dut.tb_busy && !u_dut.tb_valid_q));
      if (u_dut.u_erase_chk.tb_open) begin
        assert (u_dut.u_erase_chk.tb_open_sb == u_dut.tb_sb_q);
        assert (u_dut.u_erase_chk.tb_open_expect == u_dut.tb_expect_q);
      end
      if (u_dut.tb_busy) begin
        assert (u_dut.tb_owner == 4'd1 || u_dut.tb_owner == 4'd2 || u_dut.tb_owner == 4'd4 ||
                u_dut.tb_owner == 4'd8);
        assert (u_dut.tb_owner[3] == (u_dut.tb_expect_q == EXPECT_FREE));
      end
      assert (u_dut.u_free.state <= 2'd2);
      if (u_dut.u_free.offer_q) assert (u_dut.u_free.state == 2'd2);
      if (u_dut.u_free.state == 2'd1) begin
        assert (u_dut.u_free.req_q != u_dut.u_free.wait_q);
      end else begin
        assert (!u_dut.u_free.req_q && !u_dut.u_free.wait_q);
      end
      assert (u_dut.u_free.wait_q == (u_dut.tb_busy && u_dut.tb_owner[3]));

      // Free FIFO against the checker's copy, which runs one cycle behind
      assert (u_dut.u_erase_chk.free_fill <= 3'd4);
      assert (int'(u_dut.u_free.u_queue.fill) == int'(u_dut.u_erase_chk.free_fill) +
              int'(u_dut.u_erase_chk.free_kept_d1) - int'(u_dut.u_erase_chk.free_pop_d1));
      assert (u_dut.u_free.u_queue.g_flops.rd_ptr ==
              2'(u_dut.u_erase_chk.free_head + 2'(u_dut.u_erase_chk.free_pop_d1)));
      assert (u_dut.u_erase_chk.free_tail ==
              2'(u_dut.u_erase_chk.free_head + 2'(u_dut.u_erase_chk.free_fill)));
      assert (u_dut.u_free.u_queue.wr_ptr ==
              2'(u_dut.u_erase_chk.free_tail + 2'(u_dut.u_erase_chk.free_kept_d1)));
      for (int entry = 0; entry < 4; entry++) begin
        if (3'(2'(entry - u_dut.u_erase_chk.free_head)) < u_dut.u_erase_chk.free_fill) begin
          assert (u_dut.u_erase_chk.free_copy[entry] == u_dut.u_free.u_queue.g_flops.mem[entry]);
        end
      end
      if (u_dut.u_erase_chk.free_kept_d1) begin
        assert (u_dut.u_free.u_queue.g_flops.mem[u_dut.u_erase_chk.free_tail] ==
                u_dut.u_erase_chk.push_sb_d1);
      end
      assert (u_dut.u_erase_chk.free_req_d1 == free_req_q);
      if (u_dut.u_erase_chk.free_pop_d1) begin
        assert (u_dut.u_free.sb_q == u_dut.u_erase_chk.free_copy[u_dut.u_erase_chk.free_head]);
      end else if (u_dut.u_free.state != 2'd0) begin
        assert (u_dut.u_free.sb_q == u_dut.u_erase_chk.free_taken_sb);
      end
      if (u_dut.tb_busy && u_dut.tb_owner[3]) begin
        assert (u_dut.tb_sb_q == u_dut.u_erase_chk.free_taken_sb);
      end

      // Dropped pushes against the checker's copy
      assert (3'(push_history[0]) + 3'(push_history[1]) + 3'(push_history[2]) +
              3'(push_history[3]) <= 3'd2);
      assert (u_dut.u_full.fill <= 3'd2);
      if (u_dut.fail_pending) assert (u_dut.u_erase_chk.since_fail == 3'd0);
      if (u_dut.stuck_pending) assert (u_dut.u_erase_chk.since_stuck <= 3'd1);
      assert (u_dut.u_full.wr_ptr == 2'(u_dut.u_full.g_flops.rd_ptr + u_dut.u_full.fill));
      assert (u_dut.u_erase_chk.drop_count == 4'(u_dut.u_full.fill) + 4'(full_in_log));
      if (full_in_log) begin
        assert (u_dut.err_sb_q == u_dut.u_erase_chk.drop_copy[u_dut.u_erase_chk.drop_head]);
      end
      if (u_dut.u_erase_chk.drop_count == '0) assert (u_dut.u_erase_chk.drop_wait == '0);
      if (u_dut.u_full.fill != '0 && !full_in_log) begin
        assert (int'(u_dut.u_erase_chk.drop_wait) + int'(u_dut.fail_pending) +
                int'(u_dut.stuck_pending) <= 2);
      end
      for (int entry = 0; entry < 4; entry++) begin
        if (entry < u_dut.u_full.fill) begin
          assert (u_dut.u_full.g_flops.mem[2'(u_dut.u_full.g_flops.rd_ptr + entry)] ==
                  u_dut.u_erase_chk.drop_copy[3'(u_dut.u_erase_chk.drop_head + 3'(full_in_log) + entry)]);
        end
      end

    end
  end

  // Reach a dropped push and its log entry
  always @(*) begin
    if (rst_n && started) begin
      cover (u_dut.u_erase_chk.full_logged);
      cover (u_dut.u_erase_chk.full_logged && free_valid);
    end
  end

endmodule
