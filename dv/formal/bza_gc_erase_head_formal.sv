// Erase-wait head progress harness

module bza_gc_erase_head_formal (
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

  // Values cut to their low bits, as in the erase rule harness
  localparam integer SEQ_USED = 3;
  localparam integer SB_USED = 2;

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

  // Register the table handshake and the checker's copies
  logic [SH*SEQ_W-1:0] ref_max_d1;
  logic [SH-1:0] ref_floor_d1;

  always @(posedge clk) begin
    if (!rst_n) begin
      tb_taken <= 3'd0;
      ref_max_d1 <= '0;
      ref_floor_d1 <= '0;
    end else begin
      tb_taken <= {tb_taken[1:0], er_tb_valid && tb_er_ready};
      ref_max_d1 <= u_dut.u_erase_chk.ref_max;
      ref_floor_d1 <= u_dut.u_erase_chk.ref_floor;
    end
  end

  // Only two release lanes carry traffic
  always @(*) begin
    for (int lane = 2; lane < SH; lane++) assume (!rel_take[lane]);
  end

  // Helper invariants for induction
  localparam [2:0] H_IDLE = 3'd0;
  localparam [2:0] H_READ = 3'd1;
  localparam [2:0] H_FENCE = 3'd2;
  localparam [2:0] H_ERASE = 3'd3;
  localparam [2:0] H_CPL = 3'd4;
  localparam [2:0] H_STUCK = 3'd7;
  localparam [7:0] EXPECT_ERASING = 8'd1 << BZA_GC_ERASING;

  // Light or loaded table
`ifdef LOADED
  localparam integer TABLE_WAIT = 23;
  wire head_moving = u_dut.u_erase_chk.head_moving_loaded;
  wire [7:0] head_wait = u_dut.u_erase_chk.head_wait_loaded;
`else
  localparam integer TABLE_WAIT = 2;
  wire head_moving = u_dut.u_erase_chk.head_moving;
  wire [7:0] head_wait = 8'(u_dut.u_erase_chk.head_wait);
`endif
  localparam integer TURN = TABLE_WAIT + 5;
  localparam integer HEAD_BOUND = 2 + 8 * TURN + 1;

  wire [2:0] head_state = u_dut.u_head.state;
  wire head_request = u_dut.u_head.req_q;
  wire head_busy = u_dut.tb_busy && u_dut.tb_owner[2];
  wire [4:0] tb_wait = u_dut.u_erase_chk.tb_wait;

  // Cycles until the port can choose again
  // A request waits at most two cycles for the table while the head's count
  // runs, is answered three cycles after it is taken, and frees the port one
  // cycle after the answer.
  logic [8:0] port_free_in;

  always_comb begin
    if (!u_dut.tb_busy) port_free_in = 9'd0;
    else if (u_dut.tb_valid_q) port_free_in = 9'(TABLE_WAIT + 4) - 9'(tb_wait);
    else if (tb_taken[0]) port_free_in = 9'd3;
    else if (tb_taken[1]) port_free_in = 9'd2;
    else port_free_in = 9'd1;
  end

  // Other requesters that the pointer lets go before the head
  logic [8:0] turns_ahead;

  always_comb begin
    case (u_dut.rr_above)
      4'b1110: turns_ahead = 9'd1;
      4'b1100: turns_ahead = 9'd0;
      4'b1000: turns_ahead = 9'd3;
      default: turns_ahead = 9'd2;
    endcase
  end

  // Most cycles the head can still be held
  // After a count read that is not 0 the STUCK request waits behind all three
  // other requesters, because the pointer has just passed the head.
  localparam integer STUCK_TURNS = 3 * TURN + TURN - 1;
  logic [8:0] cycles_left;

  always_comb begin
    case ({
      head_state == H_READ, head_busy
    })
      2'b10:   cycles_left = port_free_in + TURN * turns_ahead + TURN + STUCK_TURNS;
      2'b11:   cycles_left = port_free_in + STUCK_TURNS;
      2'b00:   cycles_left = port_free_in + TURN * turns_ahead + TURN - 1;
      default: cycles_left = port_free_in - 9'd1;
    endcase
  end

  always @(*) begin
    if (rst_n && started) begin

      // Maxima and snapshot stages against the checker
      assert (u_dut.u_seq.max_q == ref_max_d1);
      assert (u_dut.u_seq.floor_written == ref_floor_d1);
      assert (u_dut.take_s1 == u_dut.u_erase_chk.snap_s1);
      if (u_dut.take_s1) begin
        assert (u_dut.take_sb_s1 == u_dut.u_erase_chk.snap_sb_s1);
        assert (u_dut.u_erase_chk.snap_s1_max == u_dut.u_erase_chk.ref_max);
      end
      if (u_dut.take_s2) begin
        assert (u_dut.take_sb_s2 == u_dut.u_erase_chk.snap_sb_s2);
        assert (u_dut.u_erase_chk.snap_s2_max == ref_max_d1);
      end

      // Queue against the checker's copy
      assert (u_dut.u_wait.fill <= 3'd4);
      assert (u_dut.u_wait.fill == u_dut.u_erase_chk.own_fill);
      assert (u_dut.u_wait.wr_ptr == 2'(u_dut.u_wait.g_flops.rd_ptr + u_dut.u_wait.fill));
      assert (u_dut.u_wait.g_flops.rd_ptr == u_dut.u_erase_chk.own_head);
      assert (3'(u_dut.u_wait.fill) + 3'(u_dut.take_s1) + 3'(u_dut.take_s2) <= 3'd4);
      for (int slot = 0; slot < 4; slot++) begin
        if (slot < u_dut.u_wait.fill) begin
          assert (u_dut.u_wait.g_flops.mem[2'(u_dut.u_wait.g_flops.rd_ptr + slot)] == {
                  u_dut.u_erase_chk.own_sb[2'(u_dut.u_erase_chk.own_head + slot)],
                  u_dut.u_erase_chk.own_snap[2'(u_dut.u_erase_chk.own_head + slot)]});
        end
      end

      // Table port against the checker's open request
      assert (u_dut.u_erase_chk.tb_open == (u_dut.tb_busy && !u_dut.tb_valid_q));
      assert (u_dut.u_erase_chk.tb_open == (tb_taken != 3'd0));
      assert (tb_taken == 3'd0 || tb_taken == 3'd1 || tb_taken == 3'd2 || tb_taken == 3'd4);
      assert (!u_dut.tb_valid_q || u_dut.tb_busy);
      assert (u_dut.tb_valid_q || tb_wait == 5'd0);
      if (u_dut.tb_busy) begin
        assert (u_dut.tb_owner == 4'd1 || u_dut.tb_owner == 4'd2 || u_dut.tb_owner == 4'd4 ||
                u_dut.tb_owner == 4'd8);
        assert (u_dut.rr_above == ~((u_dut.tb_owner - 4'd1) | u_dut.tb_owner));
        if (!u_dut.tb_owner[2]) assert (u_dut.tb_expect_q != EXPECT_ERASING);
      end else begin
        assert (u_dut.rr_above == 4'b1111 || u_dut.rr_above == 4'b1110 ||
                u_dut.rr_above == 4'b1100 || u_dut.rr_above == 4'b1000 ||
                u_dut.rr_above == 4'b0000);
      end
      if (u_dut.u_erase_chk.tb_open) begin
        assert (u_dut.u_erase_chk.tb_open_op == u_dut.tb_op_q);
        assert (u_dut.u_erase_chk.tb_open_sb == u_dut.tb_sb_q);
        assert (u_dut.u_erase_chk.tb_open_expect == u_dut.tb_expect_q);
      end

      // Head against the port and the checker's conditions
      assert (u_dut.u_head.wait_q == head_busy);
      assert (!(head_request && head_busy));
      if (head_busy) assert (u_dut.tb_expect_q == EXPECT_ERASING);
      if (head_busy && head_state == H_READ) begin
        assert (u_dut.tb_op_q == BZA_GC_OP_READ && u_dut.tb_sb_q == u_dut.wq_head_sb);
      end
      if (head_state != H_IDLE) assert (u_dut.u_erase_chk.head_here);
      if (u_dut.u_head.head_passed && u_dut.floors_ok) assert (u_dut.u_erase_chk.cond_held);
      if (u_dut.u_head.snap_valid) begin
        assert (u_dut.u_erase_chk.head_here &&
                u_dut.u_head.snap_held == u_dut.u_erase_chk.head_snap);
      end
      if (head_state != H_FENCE) assert (!u_dut.u_head.fence_q);
      case (head_state)
        H_IDLE: begin
          assert (!u_dut.u_erase_chk.reread_zero);
          assert (!head_request && !u_dut.u_head.wait_q);
        end
        H_READ: begin
          assert (u_dut.u_erase_chk.cond_held && !u_dut.u_erase_chk.reread_zero);
          assert (head_request != u_dut.u_head.wait_q);
        end
        H_FENCE, H_ERASE, H_CPL: begin
          assert (u_dut.u_erase_chk.reread_zero);
          assert (!head_request && !u_dut.u_head.wait_q);
        end
        H_STUCK: begin
          assert (head_request != u_dut.u_head.wait_q);
        end
        default: begin
          assert (u_dut.u_erase_chk.reread_zero);
          assert (head_request != u_dut.u_head.wait_q);
        end
      endcase

      // Rank of the head's wait
      if (head_moving && head_state == H_IDLE) begin
        assert (head_wait <= 8'd2);
        if (head_wait != 8'd0) assert (u_dut.u_head.snap_valid && u_dut.floors_ok);
        if (head_wait > 8'd1) assert (u_dut.u_head.head_passed);
      end
      if (head_moving && head_state != H_IDLE) begin
        assert (9'(head_wait) + 9'(cycles_left) <= 9'(HEAD_BOUND));
      end
    end
  end

  // Steer the cover task to the longest wait
  // The table takes every request at the last cycle allowed and never answers
  // a count of 0, so the head goes on to STUCK. These rules narrow the search
  // of the cover task only, and the proof task is built without them.
`ifdef WORST_CASE
  always @(*) begin
    if (rst_n && started) begin
      assume (!cr_frozen);
      assume (!tb_er_ready || tb_wait == 5'(TABLE_WAIT));
      assume (tb_er_rsp_count_low != 2'd0);
      assume (rel_take == '0);
      assume (&cr_head_seq_low);
      assume (cr_floor_low == '0);
    end
  end
`endif

  // Reach the longest wait
  always @(*) begin
    if (rst_n && started) begin
      cover (head_wait == 8'(HEAD_BOUND - 2));
    end
  end

endmodule
