// Bzura-GC victim and erase control

module bza_gc_erase (
    clk,
    rst_n,
    cr_frozen,
    cr_settle,
    cr_rescan_limit,
    cr_head_seq,
    cr_floor,
    cr_floor_write,
    rel_take,
    rel_ppa,
    rel_reason,
    rel_seq,
    se_victim_valid,
    se_victim_sb,
    er_victim_ready,
    er_sc_valid,
    er_sc_sb,
    er_sc_slot,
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
    er_tb_valid,
    er_tb_op,
    er_tb_sb,
    er_tb_state,
    er_tb_expect,
    er_tb_arg,
    tb_er_ready,
    tb_er_rsp_valid,
    tb_er_rsp_ok,
    tb_er_rsp_state,
    tb_er_rsp_count,
    tb_free_push_valid,
    tb_free_push_sb,
    er_fl_valid,
    er_fl_sb,
    fl_er_ready,
    fl_er_cpl_valid,
    fl_er_cpl_status,
    fence_ack,
    fence_req,
    free_ready,
    free_valid,
    free_sb,
    er_idle,
    er_floors_ok,
    er_rel_seq_max,
    er_wait_count,
    er_err_valid,
    er_err_code,
    er_err_info,
    er_evt_rescan,
    er_evt_stuck,
    er_evt_erase,
    er_evt_erase_fail,
    er_evt_free
);

  `include "bza_gc_params.vh"
  `include "bza_gc_defs.vh"

  parameter integer SBS = BZA_GC_SBS;

  localparam integer SH = BZA_GC_SHARDS;
  localparam integer SEQ_W = BZA_GC_SEQ_W;
  localparam integer SB_W = BZA_GC_SB_W;
  localparam integer CNT_W = BZA_GC_CNT_W;
  localparam integer ST_W = BZA_GC_STATE_W;
  localparam integer OP_W = BZA_GC_OP_W;
  localparam integer ERR_W = BZA_GC_ERR_W;
  localparam integer INFO_W = BZA_GC_INFO_W;
  localparam integer SLOTS = BZA_GC_VSLOTS;
  localparam integer WAIT_DEPTH = BZA_GC_ERASE_WAIT;
  localparam integer WQ_W = SB_W + SH * SEQ_W;
  localparam integer WQ_FILL_W = $clog2(WAIT_DEPTH + 1);
  localparam integer FULL_DEPTH = 4;
  localparam integer FULL_FILL_W = $clog2(FULL_DEPTH + 1);
  localparam [2:0] WAIT_LIMIT = WAIT_DEPTH[2:0];

  // Table requesters
  localparam integer REQS = 4;
  localparam integer R_HEAD = 2;
  localparam integer R_FREE = 3;

  // Slot phases, as in the slot
  localparam [3:0] P_FREE = 4'd0;
  localparam [3:0] P_START = 4'd1;
  localparam [3:0] P_SCAN = 4'd2;

  localparam [7:0] EXPECT_ERASING = 8'd1 << BZA_GC_ERASING;
  localparam [7:0] EXPECT_FREE = 8'd1 << BZA_GC_FREE;

  input wire clk;
  input wire rst_n;
  input wire cr_frozen;
  input wire [BZA_GC_SETTLE_W-1:0] cr_settle;
  input wire [BZA_GC_RESCAN_W-1:0] cr_rescan_limit;
  input wire [SH*SEQ_W-1:0] cr_head_seq;
  input wire [SH*SEQ_W-1:0] cr_floor;
  input wire [SH-1:0] cr_floor_write;

  // Releases taken at the table
  input wire [SH-1:0] rel_take;
  input wire [SH*BZA_GC_PPA_W-1:0] rel_ppa;
  input wire [SH*3-1:0] rel_reason;
  input wire [SH*SEQ_W-1:0] rel_seq;

  // Victim handoff
  input wire se_victim_valid;
  input wire [SB_W-1:0] se_victim_sb;
  output wire er_victim_ready;

  // Scanner control
  output wire er_sc_valid;
  output wire [SB_W-1:0] er_sc_sb;
  output wire er_sc_slot;
  input wire sc_er_ready;
  input wire sc_done_valid;
  input wire sc_done_slot;
  input wire sc_done_ok;

  // Mover events
  input wire mv_alloc_valid;
  input wire mv_alloc_slot;
  input wire mv_free_valid;
  input wire mv_free_slot;
  input wire mv_landed_valid;
  input wire mv_landed_slot;

  // Table requests
  output wire er_tb_valid;
  output wire [OP_W-1:0] er_tb_op;
  output wire [SB_W-1:0] er_tb_sb;
  output wire [ST_W-1:0] er_tb_state;
  output wire [7:0] er_tb_expect;
  output wire [BZA_GC_ARG_W-1:0] er_tb_arg;
  input wire tb_er_ready;
  input wire tb_er_rsp_valid;
  input wire tb_er_rsp_ok;
  input wire [ST_W-1:0] tb_er_rsp_state;
  input wire [CNT_W-1:0] tb_er_rsp_count;
  input wire tb_free_push_valid;
  input wire [SB_W-1:0] tb_free_push_sb;

  // Flash port
  output wire er_fl_valid;
  output wire [SB_W-1:0] er_fl_sb;
  input wire fl_er_ready;
  input wire fl_er_cpl_valid;
  input wire [BZA_GC_FSTAT_W-1:0] fl_er_cpl_status;

  // Read fence and free output
  input wire fence_ack;
  output wire fence_req;
  input wire free_ready;
  output wire free_valid;
  output wire [SB_W-1:0] free_sb;

  // Status
  output wire er_idle;
  output wire er_floors_ok;
  output wire [SH*SEQ_W-1:0] er_rel_seq_max;
  output wire [2:0] er_wait_count;

  // Errors and events
  output wire er_err_valid;
  output wire [ERR_W-1:0] er_err_code;
  output wire [INFO_W-1:0] er_err_info;
  output wire er_evt_rescan;
  output wire er_evt_stuck;
  output wire er_evt_erase;
  output wire er_evt_erase_fail;
  output wire er_evt_free;

  // Open the ports one cycle after reset
  reg alive;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive <= 1'b0;
    end else begin
      alive <= 1'b1;
    end
  end

  // Release stage and running maxima
  wire [SH-1:0] rel_source_s1;
  wire [SH*SB_W-1:0] rel_sb_s1;
  wire [SH*SEQ_W-1:0] seq_max;
  wire floors_ok;

  bza_gc_erase_seq u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .cr_floor(cr_floor),
      .cr_floor_write(cr_floor_write),
      .rel_take(rel_take),
      .rel_ppa(rel_ppa),
      .rel_reason(rel_reason),
      .rel_seq(rel_seq),
      .rel_source_s1(rel_source_s1),
      .rel_sb_s1(rel_sb_s1),
      .seq_max(seq_max),
      .floors_ok(floors_ok)
  );

  assign er_floors_ok   = floors_ok;
  assign er_rel_seq_max = seq_max;

  // Victim slots
  wire [SLOTS-1:0] slot_take;
  wire [SLOTS-1:0] slot_start;
  wire [SLOTS-1:0] slot_req;
  wire [SLOTS*OP_W-1:0] slot_req_op;
  wire [SLOTS*ST_W-1:0] slot_req_state;
  wire [SLOTS*8-1:0] slot_req_expect;
  wire [REQS-1:0] req_grant;
  wire [REQS-1:0] rsp_route;
  wire [SLOTS-1:0] slot_wq_request;
  wire [SLOTS-1:0] slot_wq_grant;
  wire [SLOTS*4-1:0] slot_phase;
  wire [SLOTS*SB_W-1:0] slot_sb;
  wire [SLOTS-1:0] slot_rescan;
  wire [SLOTS-1:0] slot_stuck;
  wire [SLOTS-1:0] slot_free;
  wire [SLOTS-1:0] slot_waiting;
  wire [SLOTS-1:0] slot_scanning;

  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      localparam [0:0] INDEX = slot;

      bza_gc_erase_slot u_slot (
          .clk(clk),
          .rst_n(rst_n),
          .cr_settle(cr_settle),
          .cr_rescan_limit(cr_rescan_limit),
          .floors_ok(floors_ok),
          .take_valid(slot_take[slot]),
          .take_sb(se_victim_sb),
          .start_grant(slot_start[slot]),
          .done_valid(sc_done_valid && (sc_done_slot == INDEX)),
          .done_ok(sc_done_ok),
          .alloc_valid(mv_alloc_valid && (mv_alloc_slot == INDEX)),
          .free_valid(mv_free_valid && (mv_free_slot == INDEX)),
          .landed_valid(mv_landed_valid && (mv_landed_slot == INDEX)),
          .rel_source_s1(rel_source_s1),
          .rel_sb_s1(rel_sb_s1),
          .req_valid(slot_req[slot]),
          .req_op(slot_req_op[slot*OP_W+:OP_W]),
          .req_state(slot_req_state[slot*ST_W+:ST_W]),
          .req_expect(slot_req_expect[slot*8+:8]),
          .req_grant(req_grant[slot]),
          .rsp_valid(rsp_route[slot]),
          .rsp_ok(tb_er_rsp_ok),
          .rsp_state(tb_er_rsp_state),
          .rsp_count(tb_er_rsp_count),
          .wq_request(slot_wq_request[slot]),
          .wq_grant(slot_wq_grant[slot]),
          .phase(slot_phase[slot*4+:4]),
          .sb(slot_sb[slot*SB_W+:SB_W]),
          .evt_rescan(slot_rescan[slot]),
          .evt_stuck(slot_stuck[slot])
      );

      assign slot_free[slot] = (slot_phase[slot*4+:4] == P_FREE);
      assign slot_waiting[slot] = (slot_phase[slot*4+:4] == P_START);
      assign slot_scanning[slot] = (slot_phase[slot*4+:4] == P_SCAN);
    end
  endgenerate

  assign er_idle = &slot_free;

  // Take a victim into the first free slot
  // No victim is taken while a slot waits for the scanner or scans, so a
  // victim is never held behind another victim's scan.
  wire take_open = alive && !cr_frozen && (slot_free != {SLOTS{1'b0}}) &&
      (slot_waiting == {SLOTS{1'b0}}) && (slot_scanning == {SLOTS{1'b0}});
  wire victim_take = se_victim_valid && take_open;

  assign er_victim_ready = take_open;
  assign slot_take[0] = victim_take && slot_free[0];
  assign slot_take[1] = victim_take && !slot_free[0];

  // Start the scanner on a waiting slot
  reg sc_valid_q;
  reg sc_slot_q;
  reg [SB_W-1:0] sc_sb_q;

  wire start_open = alive && !cr_frozen && !sc_valid_q && (slot_scanning == {SLOTS{1'b0}}) &&
      (slot_waiting != {SLOTS{1'b0}});

  assign slot_start[0] = start_open && slot_waiting[0];
  assign slot_start[1] = start_open && !slot_waiting[0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sc_valid_q <= 1'b0;
      sc_slot_q  <= 1'b0;
    end else if (start_open) begin
      sc_valid_q <= 1'b1;
      sc_slot_q  <= !slot_waiting[0];
    end else if (sc_er_ready) begin
      sc_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (start_open) begin
      sc_sb_q <= slot_waiting[0] ? slot_sb[0+:SB_W] : slot_sb[SB_W+:SB_W];
    end
  end

  assign er_sc_valid = sc_valid_q;
  assign er_sc_sb = sc_sb_q;
  assign er_sc_slot = sc_slot_q;

  // Take erase-wait entries
  // The entry is written two cycles after it is taken, when the maxima hold
  // every release taken up to and including the cycle of the take.
  wire [WQ_FILL_W-1:0] wq_fill;
  reg take_s1;
  reg take_s2;
  reg [SB_W-1:0] take_sb_s1;
  reg [SB_W-1:0] take_sb_s2;

  wire [2:0] wq_used = wq_fill + {2'b00, take_s1} + {2'b00, take_s2};
  wire wq_room = (wq_used < WAIT_LIMIT);
  wire wq_take = wq_room && (slot_wq_request != {SLOTS{1'b0}});
  wire [SB_W-1:0] wq_take_sb = slot_wq_request[0] ? slot_sb[0+:SB_W] : slot_sb[SB_W+:SB_W];

  assign slot_wq_grant[0] = wq_take && slot_wq_request[0];
  assign slot_wq_grant[1] = wq_take && !slot_wq_request[0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_s1 <= 1'b0;
      take_s2 <= 1'b0;
    end else begin
      take_s1 <= wq_take;
      take_s2 <= take_s1;
    end
  end

  always @(posedge clk) begin
    if (wq_take) begin
      take_sb_s1 <= wq_take_sb;
    end
    if (take_s1) begin
      take_sb_s2 <= take_sb_s1;
    end
  end

  assign er_wait_count = wq_used;

  // Erase-wait queue
  wire wq_head_valid;
  wire wq_pop;
  wire [WQ_W-1:0] wq_head;

  /* verilator lint_off UNUSEDSIGNAL */
  // Room is counted with the entries still in the take pipeline, so the
  // queue's own ready is never low at a push.
  wire wq_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  bza_fifo #(
      .WIDTH(WQ_W),
      .DEPTH(WAIT_DEPTH)
  ) u_wait (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(take_s2),
      .in_ready(wq_push_ready),
      .in_data({take_sb_s2, seq_max}),
      .out_valid(wq_head_valid),
      .out_ready(wq_pop),
      .out_data(wq_head),
      .count(wq_fill)
  );

  wire [SB_W-1:0] wq_head_sb = wq_head[WQ_W-1-:SB_W];
  wire [SH*SEQ_W-1:0] wq_head_snap = wq_head[SH*SEQ_W-1:0];

  // Fence and erase the head
  wire head_req;
  wire [OP_W-1:0] head_req_op;
  wire [ST_W-1:0] head_req_state;
  wire head_erase;
  wire head_erase_fail;
  wire head_stuck;

  bza_gc_erase_head u_head (
      .clk(clk),
      .rst_n(rst_n),
      .cr_frozen(cr_frozen),
      .cr_head_seq(cr_head_seq),
      .floors_ok(floors_ok),
      .head_valid(wq_head_valid),
      .head_sb(wq_head_sb),
      .head_snap(wq_head_snap),
      .head_pop(wq_pop),
      .req_valid(head_req),
      .req_op(head_req_op),
      .req_state(head_req_state),
      .req_grant(req_grant[R_HEAD]),
      .rsp_valid(rsp_route[R_HEAD]),
      .rsp_ok(tb_er_rsp_ok),
      .rsp_state(tb_er_rsp_state),
      .rsp_count(tb_er_rsp_count),
      .fence_ack(fence_ack),
      .fence_req(fence_req),
      .er_fl_valid(er_fl_valid),
      .er_fl_sb(er_fl_sb),
      .fl_er_ready(fl_er_ready),
      .fl_er_cpl_valid(fl_er_cpl_valid),
      .fl_er_cpl_status(fl_er_cpl_status),
      .evt_erase(head_erase),
      .evt_erase_fail(head_erase_fail),
      .evt_stuck(head_stuck)
  );

  // Free FIFO and free output
  wire free_req;
  wire [SB_W-1:0] free_req_sb;
  wire free_full_drop;
  wire free_taken;

  bza_gc_erase_free #(
      .SBS(SBS)
  ) u_free (
      .clk(clk),
      .rst_n(rst_n),
      .cr_frozen(cr_frozen),
      .tb_free_push_valid(tb_free_push_valid),
      .tb_free_push_sb(tb_free_push_sb),
      .req_valid(free_req),
      .req_sb(free_req_sb),
      .req_grant(req_grant[R_FREE]),
      .rsp_valid(rsp_route[R_FREE]),
      .rsp_ok(tb_er_rsp_ok),
      .free_ready(free_ready),
      .free_valid(free_valid),
      .free_sb(free_sb),
      .full_drop(free_full_drop),
      .evt_free(free_taken)
  );

  // Arbitrate the table port
  // One request is outstanding at a time, so the port is closed from the
  // choice until the response.
  reg tb_busy;
  reg tb_valid_q;
  reg [REQS-1:0] tb_owner;
  reg [REQS-1:0] rr_above;
  reg [OP_W-1:0] tb_op_q;
  reg [SB_W-1:0] tb_sb_q;
  reg [ST_W-1:0] tb_state_q;
  reg [7:0] tb_expect_q;

  wire [REQS-1:0] req_all = {free_req, head_req, slot_req};
  wire [REQS-1:0] req_open = tb_busy ? {REQS{1'b0}} : req_all;
  wire [REQS-1:0] req_above = req_open & rr_above;
  wire [REQS-1:0] first_above = req_above & (~req_above + 1'b1);
  wire [REQS-1:0] first_any = req_open & (~req_open + 1'b1);
  wire req_choose = (req_open != {REQS{1'b0}});

  assign req_grant = (req_above != {REQS{1'b0}}) ? first_above : first_any;
  assign rsp_route = tb_er_rsp_valid ? tb_owner : {REQS{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tb_busy <= 1'b0;
      tb_valid_q <= 1'b0;
      tb_owner <= {REQS{1'b0}};
      rr_above <= {REQS{1'b1}};
    end else begin
      if (req_choose) begin
        tb_busy <= 1'b1;
        tb_valid_q <= 1'b1;
        tb_owner <= req_grant;
        rr_above <= ~((req_grant - 1'b1) | req_grant);
      end else begin
        if (tb_valid_q && tb_er_ready) begin
          tb_valid_q <= 1'b0;
        end
        if (tb_er_rsp_valid) begin
          tb_busy <= 1'b0;
        end
      end
    end
  end

  // Load the chosen request
  always @(posedge clk) begin
    if (req_choose) begin
      case (1'b1)
        req_grant[0]: begin
          tb_op_q <= slot_req_op[0+:OP_W];
          tb_sb_q <= slot_sb[0+:SB_W];
          tb_state_q <= slot_req_state[0+:ST_W];
          tb_expect_q <= slot_req_expect[0+:8];
        end
        req_grant[1]: begin
          tb_op_q <= slot_req_op[OP_W+:OP_W];
          tb_sb_q <= slot_sb[SB_W+:SB_W];
          tb_state_q <= slot_req_state[ST_W+:ST_W];
          tb_expect_q <= slot_req_expect[8+:8];
        end
        req_grant[R_HEAD]: begin
          tb_op_q <= head_req_op;
          tb_sb_q <= wq_head_sb;
          tb_state_q <= head_req_state;
          tb_expect_q <= EXPECT_ERASING;
        end
        default: begin
          tb_op_q <= BZA_GC_OP_SET;
          tb_sb_q <= free_req_sb;
          tb_state_q <= BZA_GC_OPEN;
          tb_expect_q <= EXPECT_FREE;
        end
      endcase
    end
  end

  assign er_tb_valid = tb_valid_q;
  assign er_tb_op = tb_op_q;
  assign er_tb_sb = tb_sb_q;
  assign er_tb_state = tb_state_q;
  assign er_tb_expect = tb_expect_q;
  assign er_tb_arg = {BZA_GC_ARG_W{1'b0}};

  // Collect the errors
  // STUCK and ERASE_FAIL come at most once in three cycles each and go
  // first. FREE_FIFO_FULL can come in consecutive cycles, so it waits in a
  // queue.
  wire stuck_any = (slot_stuck != {SLOTS{1'b0}}) || head_stuck;
  wire [SB_W-1:0] stuck_sb = slot_stuck[0] ? slot_sb[0+:SB_W] :
      slot_stuck[1] ? slot_sb[SB_W+:SB_W] : wq_head_sb;

  reg fail_pending;
  reg stuck_pending;
  reg [SB_W-1:0] fail_sb;
  reg [SB_W-1:0] pending_stuck_sb;
  wire full_valid;
  wire [SB_W-1:0] full_sb;

  /* verilator lint_off UNUSEDSIGNAL */
  // Free pushes come from answers to this unit and to firmware, each at most
  // once in three cycles, so the queue drains faster than it fills.
  // The checker reports a lost error.
  wire full_ready;
  wire [FULL_FILL_W-1:0] full_fill;
  /* verilator lint_on UNUSEDSIGNAL */

  wire send_fail = fail_pending;
  wire send_stuck = stuck_pending && !fail_pending;
  wire send_full = full_valid && !fail_pending && !stuck_pending;

  bza_fifo #(
      .WIDTH(SB_W),
      .DEPTH(FULL_DEPTH)
  ) u_full (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(free_full_drop),
      .in_ready(full_ready),
      .in_data(tb_free_push_sb),
      .out_valid(full_valid),
      .out_ready(send_full),
      .out_data(full_sb),
      .count(full_fill)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fail_pending  <= 1'b0;
      stuck_pending <= 1'b0;
    end else begin
      fail_pending  <= head_erase_fail || (fail_pending && !send_fail);
      stuck_pending <= stuck_any || (stuck_pending && !send_stuck);
    end
  end

  always @(posedge clk) begin
    if (head_erase_fail) begin
      fail_sb <= wq_head_sb;
    end
    if (stuck_any) begin
      pending_stuck_sb <= stuck_sb;
    end
  end

  // Drive the log port
  reg err_valid_q;
  reg [ERR_W-1:0] err_code_q;
  reg [SB_W-1:0] err_sb_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid_q <= 1'b0;
    end else begin
      err_valid_q <= send_fail || send_stuck || send_full;
    end
  end

  always @(posedge clk) begin
    err_code_q <= send_fail ? BZA_GC_E_ERASE_FAIL : send_stuck ? BZA_GC_E_STUCK :
        BZA_GC_E_FREE_FIFO_FULL;
    err_sb_q <= send_fail ? fail_sb : send_stuck ? pending_stuck_sb : full_sb;
  end

  assign er_err_valid = err_valid_q;
  assign er_err_code  = err_code_q;
  assign er_err_info  = {{(INFO_W - SB_W) {1'b0}}, err_sb_q};

  // Register the events
  // Both slots can decide a rescan in one cycle, so rescans are counted
  // out one per cycle.
  reg [1:0] rescans_owed;
  reg evt_stuck_q;
  reg evt_erase_q;
  reg evt_fail_q;
  reg evt_free_q;

  wire [1:0] rescans_new = {1'b0, slot_rescan[0]} + {1'b0, slot_rescan[1]};
  wire rescan_send = (rescans_owed != 2'd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rescans_owed <= 2'd0;
      evt_stuck_q  <= 1'b0;
      evt_erase_q  <= 1'b0;
      evt_fail_q   <= 1'b0;
      evt_free_q   <= 1'b0;
    end else begin
      rescans_owed <= rescans_owed + rescans_new - {1'b0, rescan_send};
      evt_stuck_q  <= stuck_any;
      evt_erase_q  <= head_erase;
      evt_fail_q   <= head_erase_fail;
      evt_free_q   <= free_taken;
    end
  end

  assign er_evt_rescan = rescan_send;
  assign er_evt_stuck = evt_stuck_q;
  assign er_evt_erase = evt_erase_q;
  assign er_evt_erase_fail = evt_fail_q;
  assign er_evt_free = evt_free_q;

endmodule
