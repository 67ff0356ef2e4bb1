// Erase rule proof harness

module bza_gc_erase_formal (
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
  logic [2:0] push_history;
  logic victim_waiting;
  logic [SB_W-1:0] victim_sb_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      tb_taken <= 3'd0;
      frozen_q <= 1'b0;
      push_history <= 3'd0;
      victim_waiting <= 1'b0;
    end else begin
      tb_taken <= {tb_taken[1:0], er_tb_valid && tb_er_ready};
      frozen_q <= cr_frozen;
      push_history <= {push_history[1:0], tb_free_push_valid};
      victim_waiting <= se_victim_valid && !er_victim_ready;
    end
    victim_sb_q <= se_victim_sb;
  end

  // Neighbour rules
  // Two release lanes, the scanner and mover events of the scanning slot
  // only, and an ERASE completion only for an ERASE outstanding and never
  // while frozen, because the flash port drops it. Only the firmware and the
  // erase control turn entries FREE, each with one request at a time
  // answered after three cycles, so the table pushes at most two
  // superblocks into the free FIFO in any four cycles. Firmware can queue a
  // superblock again after moving it out of FREE and back, so a push may
  // find the FIFO full.
  wire [3:0] alloc_phase = u_dut.slot_phase[mv_alloc_slot*4+:4];
  wire [3:0] done_phase = u_dut.slot_phase[sc_done_slot*4+:4];
  wire [9:0] free_flight = u_dut.u_erase_chk.own_flight[mv_free_slot*10+:10];
  wire [9:0] alloc_flight = u_dut.u_erase_chk.own_flight[mv_alloc_slot*10+:10];

  always @(*) begin
    if (frozen_q && rst_n) assume (cr_frozen);
    if (victim_waiting && rst_n) assume (se_victim_valid && se_victim_sb == victim_sb_q);
    for (int lane = 0; lane < SH; lane++) begin
      if (lane >= 2) begin
        assume (!rel_take[lane]);
      end
    end
    if (sc_done_valid) assume (done_phase == 4'd2 && !er_sc_valid);
    if (mv_alloc_valid) begin
      assume (alloc_phase == 4'd2 && alloc_flight < 10'(INFLIGHT) && !er_sc_valid);
    end
    if (mv_free_valid) assume (free_flight != 10'd0);
    if (mv_landed_valid) assume (mv_free_valid && mv_free_slot == mv_landed_slot);
    if (fl_er_cpl_valid) assume (u_dut.u_erase_chk.erase_open && !cr_frozen);
    assume (3'(tb_free_push_valid) + 3'(push_history[0]) + 3'(push_history[1]) +
            3'(push_history[2]) <= 3'd2);
    if (!er_tb_valid) assume (!tb_er_ready);
    assume (cr_settle < 16'd4);
    assume (cr_rescan_limit < 4'd2);
    for (int slot = 0; slot < 2; slot++) begin
      assume ($signed(u_dut.u_erase_chk.own_balance[slot*24+:24]) < 24'sd4);
      assume ($signed(u_dut.u_erase_chk.own_balance[slot*24+:24]) > -24'sd4);
    end
  end

  // Helper invariants for induction
  // The running maxima, the snapshot stages and the erase-wait queue match
  // the checker's own copies, and the head's state fixes which of the
  // checker's erase conditions have been met.
  localparam [2:0] H_IDLE = 3'd0;
  localparam [2:0] H_READ = 3'd1;
  localparam [2:0] H_FENCE = 3'd2;
  localparam [2:0] H_ERASE = 3'd3;
  localparam [2:0] H_CPL = 3'd4;
  localparam [2:0] H_BAD = 3'd6;
  localparam [7:0] EXPECT_ERASING = 8'd1 << BZA_GC_ERASING;
  localparam [7:0] EXPECT_VICTIM = 8'd1 << BZA_GC_VICTIM;
  localparam [7:0] EXPECT_FREE = 8'd1 << BZA_GC_FREE;

  logic [SH*SEQ_W-1:0] ref_max_d1;
  logic [SH-1:0] ref_floor_d1;

  always @(posedge clk) begin
    if (!rst_n) begin
      ref_max_d1   <= '0;
      ref_floor_d1 <= '0;
    end else begin
      ref_max_d1   <= u_dut.u_erase_chk.ref_max;
      ref_floor_d1 <= u_dut.u_erase_chk.ref_floor;
    end
  end

  wire [2:0] head_state = u_dut.u_head.state;
  wire head_busy = u_dut.tb_busy && u_dut.tb_owner[2];

  always @(*) begin
    if (rst_n && started) begin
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

      // STUCK and ERASE_FAIL against the table port
      // Both follow a table answer, and the next answer comes at the
      // earliest four cycles after the port is chosen again.
      if (u_dut.u_erase_chk.since_stuck <= 3'd1) assert (tb_taken == 3'd0);
      if (u_dut.u_erase_chk.since_stuck == 3'd2) assert (tb_taken <= 3'd1);
      if (u_dut.u_erase_chk.since_stuck == 3'd3) assert (tb_taken <= 3'd3);
      if (u_dut.u_erase_chk.since_fail <= 3'd3) assert (head_state == H_BAD);
      if (u_dut.u_erase_chk.since_fail == 3'd0) assert (u_dut.u_head.req_q);
      if (u_dut.u_erase_chk.since_fail == 3'd1 && head_busy) assert (tb_taken == 3'd0);
      if (u_dut.u_erase_chk.since_fail == 3'd2 && head_busy) assert (tb_taken <= 3'd1);
      if (u_dut.u_erase_chk.since_fail == 3'd3 && head_busy) assert (tb_taken <= 3'd3);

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
      if (u_dut.tb_busy) assert (u_dut.tb_op_q != BZA_GC_OP_RETIRE);
      if (u_dut.tb_busy) begin
        assert (u_dut.tb_owner == 4'd1 || u_dut.tb_owner == 4'd2 || u_dut.tb_owner == 4'd4 ||
                u_dut.tb_owner == 4'd8);
        if (u_dut.tb_owner[0] || u_dut.tb_owner[1]) assert (u_dut.tb_expect_q == EXPECT_VICTIM);
        if (u_dut.tb_owner[3])
          assert (u_dut.tb_expect_q == EXPECT_FREE && u_dut.tb_op_q == BZA_GC_OP_SET);
        if (u_dut.tb_owner[2]) assert (u_dut.tb_expect_q == EXPECT_ERASING);
        if (u_dut.tb_owner[0] || u_dut.tb_owner[1])
          assert (u_dut.tb_op_q != BZA_GC_OP_READ || u_dut.tb_expect_q != EXPECT_ERASING);
      end
      if (u_dut.u_erase_chk.tb_open) begin
        assert (u_dut.u_erase_chk.tb_open_op == u_dut.tb_op_q);
        assert (u_dut.u_erase_chk.tb_open_sb == u_dut.tb_sb_q);
        assert (u_dut.u_erase_chk.tb_open_expect == u_dut.tb_expect_q);
      end
      assert (u_dut.u_head.wait_q == head_busy);
      assert (!(u_dut.u_head.req_q && head_busy));
      if (head_busy && head_state == H_READ) begin
        assert (u_dut.tb_op_q == BZA_GC_OP_READ && u_dut.tb_sb_q == u_dut.wq_head_sb);
      end
      if (head_busy && head_state != H_READ) assert (u_dut.tb_op_q != BZA_GC_OP_READ);

      // Free output and slots against the table port
      assert (u_dut.u_free.state <= 2'd2);
      if (u_dut.u_free.offer_q) assert (u_dut.u_free.state == 2'd2);
      if (u_dut.u_free.state == 2'd1) begin
        assert (u_dut.u_free.req_q != u_dut.u_free.wait_q);
      end else begin
        assert (!u_dut.u_free.req_q && !u_dut.u_free.wait_q);
      end
      assert (u_dut.u_free.wait_q == (u_dut.tb_busy && u_dut.tb_owner[3]));
      assert (u_dut.g_slot[0].u_slot.wait_q == (u_dut.tb_busy && u_dut.tb_owner[0]));
      assert (u_dut.g_slot[1].u_slot.wait_q == (u_dut.tb_busy && u_dut.tb_owner[1]));
      assert (!(u_dut.g_slot[0].u_slot.req_q && u_dut.g_slot[0].u_slot.wait_q));
      assert (!(u_dut.g_slot[1].u_slot.req_q && u_dut.g_slot[1].u_slot.wait_q));
      assert (u_dut.g_slot[0].u_slot.phase_q <= 4'd9 && u_dut.g_slot[1].u_slot.phase_q <= 4'd9);
      for (int slot = 0; slot < 2; slot++) begin
        automatic
        logic [3:0]
        phase = slot == 0 ? u_dut.g_slot[0].u_slot.phase_q : u_dut.g_slot[1].u_slot.phase_q;
        automatic
        logic
        req = slot == 0 ? u_dut.g_slot[0].u_slot.req_q : u_dut.g_slot[1].u_slot.req_q;
        automatic
        logic
        waiting = slot == 0 ? u_dut.g_slot[0].u_slot.wait_q : u_dut.g_slot[1].u_slot.wait_q;
        if (phase == 4'd7 || phase == 4'd8) assert (&u_dut.u_erase_chk.ref_floor);
        if (phase == 4'd4 || phase == 4'd7 || phase == 4'd9) begin
          assert (req != waiting);
        end else if (phase != 4'd5) begin
          assert (!req && !waiting);
        end
      end

      // Slot counts against the checker's own
      assert (u_dut.u_erase_chk.own_flight[0+:10] == 10'(u_dut.g_slot[0].u_slot.inflight));
      assert (u_dut.u_erase_chk.own_flight[10+:10] == 10'(u_dut.g_slot[1].u_slot.inflight));
      assert (u_dut.u_erase_chk.own_balance[0+:CNT_W] == u_dut.g_slot[0].u_slot.balance);
      assert (u_dut.u_erase_chk.own_balance[24+:CNT_W] == u_dut.g_slot[1].u_slot.balance);
      if (u_dut.g_slot[0].u_slot.phase_q != 4'd2 && u_dut.g_slot[0].u_slot.phase_q != 4'd3) begin
        assert (u_dut.g_slot[0].u_slot.inflight == '0);
      end
      if (u_dut.g_slot[1].u_slot.phase_q != 4'd2 && u_dut.g_slot[1].u_slot.phase_q != 4'd3) begin
        assert (u_dut.g_slot[1].u_slot.inflight == '0);
      end
      if (u_dut.g_slot[0].u_slot.phase_q != 4'd2)
        assert (!(u_dut.er_sc_valid && !u_dut.er_sc_slot));
      if (u_dut.g_slot[1].u_slot.phase_q != 4'd2) assert (!(u_dut.er_sc_valid && u_dut.er_sc_slot));

      // Head state against the checker's conditions
      if (head_state != H_IDLE) assert (u_dut.u_erase_chk.head_here);
      if (u_dut.u_head.head_passed && u_dut.floors_ok) assert (u_dut.u_erase_chk.cond_held);
      if (u_dut.u_head.snap_valid) begin
        assert (u_dut.u_erase_chk.head_here &&
                u_dut.u_head.snap_held == u_dut.u_erase_chk.head_snap);
      end
      if (u_dut.u_erase_chk.cond_held) assert (&u_dut.u_erase_chk.ref_floor);
      if (u_dut.u_erase_chk.ack_waiting) begin
        assert (u_dut.u_erase_chk.since_ack == '0 && head_state == H_ERASE);
        assert (u_dut.u_head.erase_q || cr_frozen);
      end
      if (u_dut.u_erase_chk.own_fill != '0 || u_dut.take_s1 || u_dut.take_s2) begin
        assert (&u_dut.u_erase_chk.ref_floor);
      end
      case (head_state)
        H_IDLE: begin
          assert (!u_dut.u_erase_chk.reread_zero && !u_dut.u_erase_chk.fence_acked &&
                  !u_dut.u_erase_chk.erased && !u_dut.u_erase_chk.erase_open &&
                  !u_dut.u_erase_chk.fence_after);
          assert (!u_dut.u_head.req_q && !u_dut.u_head.wait_q && !u_dut.u_head.fence_q &&
                  !u_dut.u_head.erase_q);
        end
        H_READ: begin
          assert (u_dut.u_erase_chk.cond_held && !u_dut.u_erase_chk.reread_zero &&
                  !u_dut.u_erase_chk.fence_acked && !u_dut.u_erase_chk.erased &&
                  !u_dut.u_erase_chk.erase_open && !u_dut.u_erase_chk.fence_after);
          assert (u_dut.u_head.req_q != u_dut.u_head.wait_q);
          assert (!u_dut.u_head.fence_q && !u_dut.u_head.erase_q);
        end
        H_FENCE: begin
          assert (u_dut.u_erase_chk.cond_held && u_dut.u_erase_chk.reread_zero &&
                  !u_dut.u_erase_chk.fence_acked && !u_dut.u_erase_chk.erased &&
                  !u_dut.u_erase_chk.erase_open);
          assert (u_dut.u_erase_chk.fence_after == (u_dut.u_head.fence_q && u_dut.u_erase_chk.fence_prev));
          assert (!u_dut.u_head.req_q && !u_dut.u_head.wait_q && !u_dut.u_head.erase_q);
        end
        H_ERASE: begin
          assert (u_dut.u_erase_chk.cond_held && u_dut.u_erase_chk.reread_zero &&
                  u_dut.u_erase_chk.fence_acked && !u_dut.u_erase_chk.erased &&
                  !u_dut.u_erase_chk.erase_open);
          assert (!u_dut.u_head.req_q && !u_dut.u_head.wait_q && !u_dut.u_head.fence_q);
        end
        H_CPL: begin
          assert (u_dut.u_erase_chk.erased && u_dut.u_erase_chk.erase_open);
          assert (!u_dut.u_head.req_q && !u_dut.u_head.wait_q && !u_dut.u_head.fence_q &&
                  !u_dut.u_head.erase_q);
        end
        default: begin
          assert (!u_dut.u_erase_chk.erase_open);
          assert (u_dut.u_head.req_q != u_dut.u_head.wait_q);
          assert (!u_dut.u_head.fence_q && !u_dut.u_head.erase_q);
          if (head_state != 3'd7) begin
            assert (u_dut.u_erase_chk.erased);
          end else begin
            assert (!u_dut.u_erase_chk.erased && u_dut.u_erase_chk.cond_held);
          end
        end
      endcase
    end
  end

  // Reach an erase, a retry and a freeze in the middle of a fence
  always @(*) begin
    if (rst_n && started) begin
      cover (er_evt_erase);
      cover (er_evt_rescan);
      cover (fence_req && cr_frozen);
      cover (er_wait_count == 3'd2 && er_fl_valid);
    end
  end

endmodule
