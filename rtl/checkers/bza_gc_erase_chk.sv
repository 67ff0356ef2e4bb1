// Victim and erase control checker

module bza_gc_erase_chk (
    clk,
    rst_n,
    cr_frozen,
    cr_head_seq,
    cr_floor,
    cr_floor_write,
    rel_take,
    rel_ppa,
    rel_reason,
    rel_seq,
    se_victim_valid,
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
    tb_er_rsp_state,
    tb_er_rsp_count,
    er_fl_valid,
    er_fl_sb,
    fl_er_ready,
    fl_er_cpl_valid,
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
    er_evt_rescan,
    er_evt_stuck,
    er_evt_erase,
    er_evt_erase_fail,
    er_evt_free,
    slot_phase,
    slot_sb,
    wq_take,
    wq_take_sb,
    take_s2,
    seq_max,
    wq_head_valid,
    wq_head_sb,
    wq_head_snap,
    wq_pop,
    slot_stuck,
    head_stuck,
    stuck_any,
    stuck_pending,
    send_stuck,
    head_erase_fail,
    fail_pending,
    send_fail,
    free_full_drop,
    full_ready,
    tb_free_push_valid,
    tb_free_push_sb,
    er_err_code,
    er_err_info,
    free_req
);

  `include "bza_gc_params.vh"
  `include "bza_gc_defs.vh"

  parameter integer SBS = BZA_GC_SBS;

  localparam integer SH = BZA_GC_SHARDS;
  localparam integer SEQ_W = BZA_GC_SEQ_W;
  localparam integer SB_W = BZA_GC_SB_W;
  localparam integer CNT_W = BZA_GC_CNT_W;
  localparam integer PPA_W = BZA_GC_PPA_W;
  localparam integer SLOTS = BZA_GC_VSLOTS;
  localparam integer WAIT_DEPTH = BZA_GC_ERASE_WAIT;
  localparam integer BAL_W = 24;
  localparam logic signed [BAL_W-1:0] BALANCE_LIMIT = 24'sd1048576;
  localparam logic [9:0] INFLIGHT_LIMIT = 10'(BZA_GC_INFLIGHT);
  localparam logic [6:0] ERASE_BOUND = 7'd64;
  localparam logic [2:0] WAIT_LIMIT = 3'(WAIT_DEPTH);

  // Slot phases as the slot encodes them
  localparam [3:0] P_FREE = 4'd0;
  localparam [3:0] P_START = 4'd1;
  localparam [3:0] P_SCAN = 4'd2;
  localparam [3:0] P_DRAIN = 4'd3;
  localparam [3:0] P_FINISH = 4'd4;

  input logic clk;
  input logic rst_n;
  input logic cr_frozen;
  input logic [SH*SEQ_W-1:0] cr_head_seq;
  input logic [SH*SEQ_W-1:0] cr_floor;
  input logic [SH-1:0] cr_floor_write;
  input logic [SH-1:0] rel_take;
  input logic [SH*PPA_W-1:0] rel_ppa;
  input logic [SH*3-1:0] rel_reason;
  input logic [SH*SEQ_W-1:0] rel_seq;
  input logic se_victim_valid;
  input logic er_victim_ready;
  input logic er_sc_valid;
  input logic [SB_W-1:0] er_sc_sb;
  input logic er_sc_slot;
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
  input logic er_tb_valid;
  input logic [BZA_GC_OP_W-1:0] er_tb_op;
  input logic [SB_W-1:0] er_tb_sb;
  input logic [BZA_GC_STATE_W-1:0] er_tb_state;
  input logic [7:0] er_tb_expect;
  input logic [BZA_GC_ARG_W-1:0] er_tb_arg;
  input logic tb_er_ready;
  input logic tb_er_rsp_valid;
  input logic [BZA_GC_STATE_W-1:0] tb_er_rsp_state;
  input logic [CNT_W-1:0] tb_er_rsp_count;
  input logic er_fl_valid;
  input logic [SB_W-1:0] er_fl_sb;
  input logic fl_er_ready;
  input logic fl_er_cpl_valid;
  input logic fence_ack;
  input logic fence_req;
  input logic free_ready;
  input logic free_valid;
  input logic [SB_W-1:0] free_sb;
  input logic er_idle;
  input logic er_floors_ok;
  input logic [SH*SEQ_W-1:0] er_rel_seq_max;
  input logic [2:0] er_wait_count;
  input logic er_err_valid;
  input logic er_evt_rescan;
  input logic er_evt_stuck;
  input logic er_evt_erase;
  input logic er_evt_erase_fail;
  input logic er_evt_free;
  input logic [SLOTS*4-1:0] slot_phase;
  input logic [SLOTS*SB_W-1:0] slot_sb;
  input logic wq_take;
  input logic [SB_W-1:0] wq_take_sb;
  input logic take_s2;
  input logic [SH*SEQ_W-1:0] seq_max;
  input logic wq_head_valid;
  input logic [SB_W-1:0] wq_head_sb;
  input logic [SH*SEQ_W-1:0] wq_head_snap;
  input logic wq_pop;
  input logic [SLOTS-1:0] slot_stuck;
  input logic head_stuck;
  input logic stuck_any;
  input logic stuck_pending;
  input logic send_stuck;
  input logic head_erase_fail;
  input logic fail_pending;
  input logic send_fail;
  input logic free_full_drop;
  input logic full_ready;
  input logic tb_free_push_valid;
  input logic [SB_W-1:0] tb_free_push_sb;
  input logic [BZA_GC_ERR_W-1:0] er_err_code;
  input logic [BZA_GC_INFO_W-1:0] er_err_info;
  input logic free_req;

  // The checker samples rst_n on the clock to check reset behaviour
  /* verilator lint_off SYNCASYNCNET */

  wire tb_take = er_tb_valid && tb_er_ready;
  wire erase_take = er_fl_valid && fl_er_ready;
  wire victim_take = se_victim_valid && er_victim_ready;
  wire fence_done = fence_req && fence_ack;

  // Count the cycles since reset
  logic [1:0] age;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age <= 2'd0;
    end else if (age != 2'd3) begin
      age <= age + 2'd1;
    end
  end

  // Quiet in reset
  always @(posedge clk) begin
    if (!rst_n) begin
      quiet_in_reset :
      assert (!er_victim_ready && !er_sc_valid && !er_tb_valid && !er_fl_valid && !fence_req &&
          !free_valid && !er_err_valid && !er_evt_rescan && !er_evt_stuck && !er_evt_erase &&
          !er_evt_erase_fail && !er_evt_free && er_idle && !er_floors_ok && er_wait_count == 3'd0)
      else $error("erase control active in reset");
    end
  end

`ifndef FORMAL
  // Streams hold until taken
  sc_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      er_sc_valid && !sc_er_ready |=> er_sc_valid && $stable(
      er_sc_sb
  ) && $stable(
      er_sc_slot
  ))
  else $error("scan start changed while waiting");

  tb_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      er_tb_valid && !tb_er_ready |=> er_tb_valid && $stable(
      {er_tb_op, er_tb_sb, er_tb_state, er_tb_expect, er_tb_arg}
  ))
  else $error("table request changed while waiting");

  erase_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      er_fl_valid && !fl_er_ready |=> er_fl_valid && $stable(
      er_fl_sb
  ))
  else $error("ERASE changed while waiting");

  free_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_valid && !free_ready |=> free_valid && $stable(
      free_sb
  ))
  else $error("free offer changed while waiting");

  // Fence handshake
  fence_held :
  assert property (@(posedge clk) disable iff (!rst_n) fence_req && !fence_ack |=> fence_req)
  else $error("fence request dropped before its acknowledge");

  fence_drops :
  assert property (@(posedge clk) disable iff (!rst_n) fence_done |=> !fence_req)
  else $error("fence request held past its acknowledge");

  // Nothing starts while frozen
  frozen_no_victim :
  assert property (@(posedge clk) disable iff (!rst_n) cr_frozen |-> !er_victim_ready)
  else $error("victim taken while frozen");

  frozen_no_scan :
  assert property (@(posedge clk) disable iff (!rst_n) cr_frozen && !er_sc_valid |=> !er_sc_valid)
  else $error("scan start raised while frozen");

  frozen_no_fence :
  assert property (@(posedge clk) disable iff (!rst_n) cr_frozen && !fence_req |=> !fence_req)
  else $error("fence request raised while frozen");

  frozen_no_erase :
  assert property (@(posedge clk) disable iff (!rst_n) cr_frozen && !er_fl_valid |=> !er_fl_valid)
  else $error("ERASE raised while frozen");

  frozen_no_offer :
  assert property (@(posedge clk) disable iff (!rst_n) cr_frozen && !free_valid |=> !free_valid)
  else $error("free offer raised while frozen");

  // The flash port drops ERASE completions after the freeze
  frozen_no_erase_cpl :
  assert property (@(posedge clk) disable iff (!rst_n) !(cr_frozen && fl_er_cpl_valid))
  else $error("ERASE completion reached the erase control while frozen");
`endif

  // Nothing starts while frozen, as one expression for the proofs
  // A valid that rises, or a new word behind a transfer, must come from a
  // cycle that was not frozen.
  logic frozen_d1;
  logic sc_hold_d1;
  logic fence_d1;
  logic erase_hold_d1;
  logic offer_hold_d1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frozen_d1 <= 1'b0;
      sc_hold_d1 <= 1'b0;
      fence_d1 <= 1'b0;
      erase_hold_d1 <= 1'b0;
      offer_hold_d1 <= 1'b0;
    end else begin
      frozen_d1 <= cr_frozen;
      sc_hold_d1 <= er_sc_valid && !sc_er_ready;
      fence_d1 <= fence_req;
      erase_hold_d1 <= er_fl_valid && !fl_er_ready;
      offer_hold_d1 <= free_valid && !free_ready;
    end
  end

  frozen_no_victim_now :
  assert property (@(posedge clk) disable iff (!rst_n) !(cr_frozen && er_victim_ready))
  else $error("victim taken while frozen");

  frozen_no_scan_start :
  assert property (@(posedge clk) disable iff (!rst_n) !(frozen_d1 && er_sc_valid && !sc_hold_d1))
  else $error("scan start raised while frozen");

  frozen_no_fence_start :
  assert property (@(posedge clk) disable iff (!rst_n) !(frozen_d1 && fence_req && !fence_d1))
  else $error("fence request raised while frozen");

  frozen_no_erase_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(frozen_d1 && er_fl_valid && !erase_hold_d1))
  else $error("ERASE raised while frozen");

  frozen_no_offer_start :
  assert property (@(posedge clk) disable iff (!rst_n) !(frozen_d1 && free_valid && !offer_hold_d1))
  else $error("free offer raised while frozen");

  // One table request outstanding
  logic tb_open;
  logic [BZA_GC_OP_W-1:0] tb_open_op;
  logic [SB_W-1:0] tb_open_sb;
  logic [7:0] tb_open_expect;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tb_open <= 1'b0;
    end else begin
      if (er_tb_valid) begin
        one_request :
        assert (!tb_open)
        else $error("table request raised with one outstanding");
      end
      if (tb_take) begin
        tb_open <= 1'b1;
        tb_open_op <= er_tb_op;
        tb_open_sb <= er_tb_sb;
        tb_open_expect <= er_tb_expect;
      end else if (tb_er_rsp_valid) begin
        tb_open <= 1'b0;
      end
    end
  end

  // The table wait bound leaves out RETIRE, which this unit never sends
  op_not_retire :
  assert property (@(posedge clk) disable iff (!rst_n) !er_tb_valid || er_tb_op != BZA_GC_OP_RETIRE)
  else $error("erase control sent a RETIRE");

  // Slot bookkeeping
  // The checker keeps its own in-flight count and answer balance for each
  // slot, with the release lanes registered as the slot registers them.
  logic [SH-1:0] source_s1;
  logic [SH*SB_W-1:0] source_sb_s1;
  logic [SLOTS*10-1:0] own_flight;
  logic [SLOTS*BAL_W-1:0] own_balance;
  logic [SLOTS-1:0] own_ok;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      source_s1 <= {SH{1'b0}};
    end else begin
      for (int lane = 0; lane < SH; lane++) begin
        source_s1[lane] <= rel_take[lane] && rel_reason[lane*3+:3] == BZA_GC_REL_GC_SOURCE;
        source_sb_s1[lane*SB_W+:SB_W] <= rel_ppa[lane*PPA_W+BZA_GC_OFF_W+:SB_W];
      end
    end
  end

  wire [SLOTS-1:0] phase_free;
  wire [SLOTS-1:0] phase_scan;
  wire [SLOTS-1:0] phase_waiting;

  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      localparam logic [0:0] INDEX = slot;
      wire [3:0] phase = slot_phase[slot*4+:4];
      wire [SB_W-1:0] sb = slot_sb[slot*SB_W+:SB_W];
      wire take_here = victim_take && (slot == 0 ? phase_free[0] : !phase_free[0]);
      wire alloc_here = mv_alloc_valid && mv_alloc_slot == INDEX;
      wire free_here = mv_free_valid && mv_free_slot == INDEX;
      wire landed_here = mv_landed_valid && mv_landed_slot == INDEX;
      wire [9:0] flight = own_flight[slot*10+:10];
      wire signed [BAL_W-1:0] balance = own_balance[slot*BAL_W+:BAL_W];
      logic [2:0] hits;

      assign phase_free[slot] = (phase == P_FREE);
      assign phase_scan[slot] = (phase == P_SCAN);
      assign phase_waiting[slot] = (phase == P_START);

      always_comb begin
        hits = 3'd0;
        for (int lane = 0; lane < SH; lane++) begin
          if (source_s1[lane] && source_sb_s1[lane*SB_W+:SB_W] == sb) begin
            hits = hits + 3'd1;
          end
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          own_flight[slot*10+:10] <= 10'd0;
          own_balance[slot*BAL_W+:BAL_W] <= {BAL_W{1'b0}};
          own_ok[slot] <= 1'b0;
        end else if (take_here) begin
          take_into_free :
          assert (phase == P_FREE)
          else $error("victim taken into slot %0d in use", slot);
          own_flight[slot*10+:10] <= 10'd0;
          own_balance[slot*BAL_W+:BAL_W] <= {BAL_W{1'b0}};
          own_ok[slot] <= 1'b0;
        end else begin
          if (alloc_here) begin
            alloc_while_scanning :
            assert (phase == P_SCAN)
            else $error("copy entry taken for slot %0d outside its scan", slot);
          end
          if (free_here) begin
            flight_not_negative :
            assert (flight != 10'd0 || alloc_here)
            else $error("copy entry freed for slot %0d with none in flight", slot);
          end
          if (landed_here) begin
            landed_in_use :
            assert (phase != P_FREE)
            else $error("LANDED answer for free slot %0d", slot);
          end
          if (phase != P_FREE) begin
            own_flight[slot*10+:10] <= flight + {9'd0, alloc_here} - {9'd0, free_here};
            own_balance[slot*BAL_W+:BAL_W] <= balance + {{(BAL_W - 1) {1'b0}}, landed_here} -
                {{(BAL_W - 3) {1'b0}}, hits};
          end
          if (sc_done_valid && sc_done_slot == INDEX) begin
            own_ok[slot] <= sc_done_ok;
          end
        end
      end

      flight_bounded :
      assert property (@(posedge clk) disable iff (!rst_n) flight <= INFLIGHT_LIMIT)
      else $error("slot %0d has %0d copies in flight", slot, flight);

      balance_bounded :
      assert property (@(posedge clk) disable iff (!rst_n)
          balance <= BALANCE_LIMIT && balance >= -BALANCE_LIMIT)
      else $error("slot %0d balance %0d out of bounds", slot, balance);

`ifndef FORMAL
      // A finish needs the scan ended, no copy left and every LANDED matched
      finish_rule :
      assert property (@(posedge clk) disable iff (!rst_n)
          phase == P_DRAIN ##1 phase == P_FINISH |-> $past(
          flight == 10'd0 && balance <= 0 && own_ok[slot]
      ))
      else $error("slot %0d finished with copies or answers outstanding", slot);

      c_negative_finish :
      cover property (@(posedge clk) disable iff (!rst_n)
          phase == P_DRAIN && balance < 0 ##1 phase == P_FINISH);
      c_rescan_same_slot :
      cover property (@(posedge clk) disable iff (!rst_n) phase != P_FREE ##1 phase == P_START);

      // Answer order against the GC_SOURCE releases, by the slot's balance
      c_landed_before_release :
      cover property (@(posedge clk) disable iff (!rst_n) landed_here && balance >= 0);
      c_landed_after_release :
      cover property (@(posedge clk) disable iff (!rst_n) landed_here && balance < 0);
`endif
    end
  endgenerate

  // At most one slot scans
  one_scan :
  assert property (@(posedge clk) disable iff (!rst_n) (phase_scan & (phase_scan - 1'b1)) == 2'b00)
  else $error("two slots scan at once");

  victim_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      !er_victim_ready || (phase_free != 2'b00 && phase_scan == 2'b00 && phase_waiting == 2'b00))
  else $error("victim taken while a slot scans or none is free");

  scan_start_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      !er_sc_valid || (slot_phase[er_sc_slot*4+:4] == P_SCAN &&
      slot_sb[er_sc_slot*SB_W+:SB_W] == er_sc_sb))
  else $error("scan start for a slot that is not scanning");

  idle_rule :
  assert property (@(posedge clk) disable iff (!rst_n) er_idle == (phase_free == 2'b11))
  else $error("idle does not match the slots");

  // Running maxima
  logic [SH*SEQ_W-1:0] ref_max;
  logic [SH*SEQ_W-1:0] ref_max_next;
  logic [SH-1:0] ref_floor;

  always_comb begin
    ref_max_next = ref_max;
    for (int lane = 0; lane < SH; lane++) begin
      if (rel_take[lane] && rel_seq[lane*SEQ_W+:SEQ_W] > ref_max_next[lane*SEQ_W+:SEQ_W]) begin
        ref_max_next[lane*SEQ_W+:SEQ_W] = rel_seq[lane*SEQ_W+:SEQ_W];
      end
      if (cr_floor_write[lane] && cr_floor[lane*SEQ_W+:SEQ_W] > ref_max_next[lane*SEQ_W+:SEQ_W])
      begin
        ref_max_next[lane*SEQ_W+:SEQ_W] = cr_floor[lane*SEQ_W+:SEQ_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_max   <= {(SH * SEQ_W) {1'b0}};
      ref_floor <= {SH{1'b0}};
    end else begin
      ref_max   <= ref_max_next;
      ref_floor <= ref_floor | cr_floor_write;
    end
  end

`ifndef FORMAL
  maxima_match :
  assert property (@(posedge clk) disable iff (!rst_n) age == 2'd3 |-> er_rel_seq_max == $past(
      ref_max
  ))
  else $error("running maxima differ from the releases taken");

  floors_match :
  assert property (@(posedge clk) disable iff (!rst_n) age == 2'd3 |-> er_floors_ok == $past(
      &ref_floor
  ))
  else $error("FLOORS_OK differs from the floor writes");
`endif

  // No entry before the floors
  entry_after_floors :
  assert property (@(posedge clk) disable iff (!rst_n) !wq_take || (&ref_floor))
  else $error("erase-wait entry taken before every floor was written");

  wait_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) er_wait_count <= WAIT_LIMIT)
  else $error("erase-wait count %0d above the queue", er_wait_count);

  // Snapshot of each entry
  // The snapshot must hold every release taken up to and including the
  // cycle of the take, which is the running maximum after that cycle.
  logic snap_s1;
  logic [SB_W-1:0] snap_sb_s1;
  logic [SB_W-1:0] snap_sb_s2;
  logic [SH*SEQ_W-1:0] snap_s1_max;
  logic [SH*SEQ_W-1:0] snap_s2_max;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_s1 <= 1'b0;
    end else begin
      snap_s1 <= wq_take;
      if (wq_take) begin
        snap_s1_max <= ref_max_next;
        snap_sb_s1  <= wq_take_sb;
      end
      if (snap_s1) begin
        snap_s2_max <= snap_s1_max;
        snap_sb_s2  <= snap_sb_s1;
      end
      if (take_s2) begin
        snapshot_exact :
        assert (seq_max == snap_s2_max)
        else $error("erase-wait snapshot differs from the maxima at the take");
      end
    end
  end

  // Own copy of the erase-wait queue
  logic [WAIT_DEPTH-1:0][SB_W-1:0] own_sb;
  logic [WAIT_DEPTH-1:0][SH*SEQ_W-1:0] own_snap;
  logic [1:0] own_head;
  logic [2:0] own_fill;

  wire [SB_W-1:0] head_sb = own_sb[own_head];
  wire [SH*SEQ_W-1:0] head_snap = own_snap[own_head];
  wire head_here = own_fill != 3'd0;

  logic [SH-1:0] head_beyond;

  always_comb begin
    for (int lane = 0; lane < SH; lane++) begin
      head_beyond[lane] = cr_head_seq[lane*SEQ_W+:SEQ_W] > head_snap[lane*SEQ_W+:SEQ_W];
    end
  end

  // The queue head matches the copy
  head_present :
  assert property (@(posedge clk) disable iff (!rst_n) wq_head_valid == head_here)
  else $error("erase-wait queue holds a different number of entries");

  head_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      !head_here || (wq_head_sb == head_sb && wq_head_snap == head_snap))
  else $error("erase-wait head differs from the entry taken");

  // Erase conditions of the head entry
  logic cond_held;
  logic reread_zero;
  logic fence_after;
  logic fence_acked;
  logic erased;
  logic erase_open;
  logic [6:0] since_ack;
  logic ack_waiting;
  logic fence_prev;

  wire conditions = head_here && (&ref_floor) && (&head_beyond);
  // The head's own read expects ERASING, which tells it from a slot's read
  // of the same superblock.
  wire reread_here = tb_er_rsp_valid && tb_open && tb_open_op == BZA_GC_OP_READ &&
      tb_open_expect == (8'd1 << BZA_GC_ERASING) && tb_open_sb == head_sb && head_here;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_head <= 2'd0;
      own_fill <= 3'd0;
      cond_held <= 1'b0;
      reread_zero <= 1'b0;
      fence_after <= 1'b0;
      fence_acked <= 1'b0;
      erased <= 1'b0;
      erase_open <= 1'b0;
      since_ack <= 7'd0;
      ack_waiting <= 1'b0;
      fence_prev <= 1'b0;
    end else begin
      fence_prev <= fence_req;

      // Fill the copy
      if (take_s2) begin
        own_sb[own_head+own_fill[1:0]]   <= snap_sb_s2;
        own_snap[own_head+own_fill[1:0]] <= snap_s2_max;
      end
      own_fill <= own_fill + {2'd0, take_s2} - {2'd0, wq_pop};
      if (wq_pop) begin
        pop_with_entry :
        assert (head_here)
        else $error("erase-wait queue popped while empty");
        own_head <= own_head + 2'd1;
      end

      // Follow the head through its conditions
      if (conditions) begin
        cond_held <= 1'b1;
      end
      if (reread_here && cond_held && tb_er_rsp_count == {CNT_W{1'b0}} &&
          tb_er_rsp_state == BZA_GC_ERASING) begin
        reread_zero <= 1'b1;
      end
      if (fence_req && !fence_prev) begin
        fence_after_reread :
        assert (reread_zero)
        else $error("fence requested before the head's count was read as 0");
        fence_after <= reread_zero;
      end
      if (fence_done && (fence_after || (!fence_prev && reread_zero))) begin
        fence_acked <= 1'b1;
      end

      // Check every ERASE against the rule
      if (erase_take) begin
        erase_rule :
        assert (head_here && er_fl_sb == head_sb && (&ref_floor) && cond_held && reread_zero &&
            fence_acked && !erased)
        else
          $error(
              "ERASE of %0d breaks the rule (head %0d floors %b held %b zero %b fence %b again %b)",
              er_fl_sb,
              head_sb,
              ref_floor,
              cond_held,
              reread_zero,
              fence_acked,
              erased
          );
        erased <= 1'b1;
        erase_open <= 1'b1;
      end
      if (fl_er_cpl_valid) begin
        completion_expected :
        assert (erase_open)
        else $error("ERASE completion with no ERASE outstanding");
        erase_open <= 1'b0;
      end

      // Bound the ERASE after the acknowledge
      if (fence_done) begin
        ack_waiting <= 1'b1;
        since_ack   <= 7'd0;
      end else if (ack_waiting) begin
        if (er_fl_valid || cr_frozen) begin
          ack_waiting <= 1'b0;
        end else begin
          since_ack <= since_ack + 7'd1;
          erase_within_bound :
          assert (since_ack < ERASE_BOUND)
          else $error("no ERASE within %0d cycles of the fence acknowledge", ERASE_BOUND);
        end
      end

      if (wq_pop) begin
        cond_held <= 1'b0;
        reread_zero <= 1'b0;
        fence_after <= 1'b0;
        fence_acked <= 1'b0;
        erased <= 1'b0;
      end
    end
  end

  // Head progress once its conditions hold
  // While the table takes each request of the erase control within
  // TABLE_WAIT cycles and answers three cycles later, the head waits for at
  // most one request of each of the three other requesters before its count
  // read, and as long again for its STUCK request when the count is not 0. A
  // request that waits longer restarts the count, because the bound rests on
  // that rule. The light bound takes a table that is nearly idle. The loaded
  // bound takes the 23 cycles that the table is proved to keep within after
  // its sweep, whatever its other sources do.
  localparam int TABLE_WAIT = 2;
  localparam int TURN = 1 + TABLE_WAIT + 3 + 1;
  localparam int HEAD_BOUND = 2 + 8 * TURN + 1;
  localparam int TABLE_WAIT_LOADED = 23;
  localparam int TURN_LOADED = 1 + TABLE_WAIT_LOADED + 3 + 1;
  localparam int HEAD_BOUND_LOADED = 2 + 8 * TURN_LOADED + 1;

  logic [4:0] tb_wait;
  logic [6:0] head_wait;
  logic [7:0] head_wait_loaded;

  wire head_held = conditions && !cr_frozen && !fence_req && !reread_zero && !wq_pop;
  wire head_moving = head_held && tb_wait <= 5'(TABLE_WAIT);
  wire head_moving_loaded = head_held && tb_wait <= 5'(TABLE_WAIT_LOADED);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tb_wait <= 5'd0;
      head_wait <= 7'd0;
      head_wait_loaded <= 8'd0;
    end else begin
      tb_wait <= (er_tb_valid && !tb_er_ready && tb_wait != 5'd31) ? tb_wait + 5'd1 : 5'd0;
      head_wait <= head_moving ? head_wait + 7'd1 : 7'd0;
      head_wait_loaded <= !head_moving_loaded ? 8'd0 :
          (head_wait_loaded == 8'd255) ? head_wait_loaded : head_wait_loaded + 8'd1;
    end
  end

  head_reaches_fence :
  assert property (@(posedge clk) disable iff (!rst_n) head_wait <= 7'(HEAD_BOUND))
  else $error("erase-wait head held %0d cycles with its conditions met", head_wait);

  head_reaches_fence_loaded :
  assert property (@(posedge clk) disable iff (!rst_n) head_wait_loaded <= 8'(HEAD_BOUND_LOADED))
  else $error("erase-wait head held %0d cycles under a loaded table", head_wait_loaded);

  one_erase :
  assert property (@(posedge clk) disable iff (!rst_n) !(er_fl_valid && erase_open))
  else $error("second ERASE while one is outstanding");

  // Errors are never lost
  stuck_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      ({slot_stuck, head_stuck} & ({slot_stuck, head_stuck} - 1'b1)) == 3'b000)
  else $error("two STUCK outcomes in one cycle");

  stuck_kept :
  assert property (@(posedge clk) disable iff (!rst_n) !stuck_any || !stuck_pending || send_stuck)
  else $error("STUCK error overwritten before it was logged");

  fail_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      !head_erase_fail || !fail_pending || send_fail)
  else $error("ERASE_FAIL error overwritten before it was logged");

  full_kept :
  assert property (@(posedge clk) disable iff (!rst_n) !free_full_drop || full_ready)
  else $error("FREE_FIFO_FULL error lost");

  // STUCK and ERASE_FAIL each come at least five cycles apart
  // Both follow a table answer or an ERASE completion, and the log proof of
  // the dropped free pushes takes them as inputs under this rule.
  logic [2:0] since_stuck;
  logic [2:0] since_fail;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_stuck <= 3'd7;
      since_fail  <= 3'd7;
    end else begin
      since_stuck <= stuck_any ? 3'd0 : (since_stuck == 3'd7) ? since_stuck : since_stuck + 3'd1;
      since_fail  <= head_erase_fail ? 3'd0 : (since_fail == 3'd7) ? since_fail : since_fail + 3'd1;
    end
  end

  stuck_spaced :
  assert property (@(posedge clk) disable iff (!rst_n) !stuck_any || since_stuck >= 3'd4)
  else $error("two STUCK outcomes within five cycles");

  fail_spaced :
  assert property (@(posedge clk) disable iff (!rst_n) !head_erase_fail || since_fail >= 3'd4)
  else $error("two ERASE_FAIL outcomes within five cycles");

  // Own copy of the free FIFO
  // The head leaves the FIFO in the cycle before the free output raises its
  // open request, so the copy runs one cycle behind and checks each push of
  // the cycle before against the fill of that cycle.
  localparam integer FREE_FILL_W = $clog2(SBS + 1);
  localparam integer FREE_PTR_W = (SBS > 1) ? $clog2(SBS) : 1;
  localparam logic [FREE_FILL_W-1:0] FREE_LIMIT = FREE_FILL_W'(SBS);
  localparam logic [FREE_PTR_W-1:0] FREE_LAST = FREE_PTR_W'(SBS - 1);

  logic [SBS-1:0][SB_W-1:0] free_copy;
  logic [FREE_PTR_W-1:0] free_head;
  logic [FREE_PTR_W-1:0] free_tail;
  logic [FREE_FILL_W-1:0] free_fill;
  logic [SB_W-1:0] free_taken_sb;
  logic push_d1;
  logic [SB_W-1:0] push_sb_d1;
  logic drop_d1;
  logic free_req_d1;

  wire free_pop_d1 = free_req && !free_req_d1;
  wire free_full_d1 = (free_fill == FREE_LIMIT);
  wire free_kept_d1 = push_d1 && !free_full_d1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_head <= '0;
      free_tail <= '0;
      free_fill <= '0;
      push_d1 <= 1'b0;
      drop_d1 <= 1'b0;
      free_req_d1 <= 1'b0;
    end else begin
      push_d1 <= tb_free_push_valid;
      push_sb_d1 <= tb_free_push_sb;
      drop_d1 <= free_full_drop;
      free_req_d1 <= free_req;
      if (free_kept_d1) begin
        free_copy[free_tail] <= push_sb_d1;
        free_tail <= (free_tail == FREE_LAST) ? '0 : free_tail + 1'b1;
      end
      if (free_pop_d1) begin
        free_taken_sb <= free_copy[free_head];
        free_head <= (free_head == FREE_LAST) ? '0 : free_head + 1'b1;
      end
      free_fill <= free_fill + FREE_FILL_W'(free_kept_d1) - FREE_FILL_W'(free_pop_d1);
    end
  end

  // A push is dropped exactly when the FIFO holds SBS superblocks
  full_drop_exact :
  assert property (@(posedge clk) disable iff (!rst_n) drop_d1 == (push_d1 && free_full_d1))
  else $error("free push dropped with the FIFO not full, or kept with it full");

  free_pop_held :
  assert property (@(posedge clk) disable iff (!rst_n) !free_pop_d1 || free_fill != '0)
  else $error("free FIFO head taken while the FIFO is empty");

  // Opens and offers follow the pushes kept
  free_open_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(er_tb_valid && er_tb_expect == (8'd1 << BZA_GC_FREE)) || er_tb_sb == free_taken_sb)
  else $error("free output opens %0d out of FIFO order", er_tb_sb);

  free_offer_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) !free_valid || free_sb == free_taken_sb)
  else $error("free output offers %0d out of FIFO order", free_sb);

  // FREE_FIFO_FULL for every dropped push, in order
  // The copy of the drops is deeper than the unit's queue, so a lost entry
  // shows as a log out of order or a late one.
  localparam int DROP_DEPTH = 8;
  localparam logic [2:0] FULL_LOG_WAIT = 3'd4;

  logic [DROP_DEPTH-1:0][SB_W-1:0] drop_copy;
  logic [2:0] drop_head;
  logic [3:0] drop_count;
  logic [2:0] drop_wait;

  wire full_logged = er_err_valid && er_err_code == BZA_GC_E_FREE_FIFO_FULL;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_head  <= '0;
      drop_count <= '0;
      drop_wait  <= '0;
    end else begin
      if (free_full_drop) begin
        drop_copy[drop_head+drop_count[2:0]] <= tb_free_push_sb;
      end
      if (full_logged) begin
        drop_head <= drop_head + 3'd1;
      end
      drop_count <= drop_count + 4'(free_full_drop) - 4'(full_logged);
      drop_wait <= (full_logged || drop_count == '0 || drop_wait == 3'd7) ? 3'd0 : drop_wait + 3'd1;
    end
  end

  full_logged_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      !full_logged || (drop_count != '0 && er_err_info == BZA_GC_INFO_W'(drop_copy[drop_head])))
  else $error("FREE_FIFO_FULL logged for %0d with no such push dropped", er_err_info);

  full_logged_soon :
  assert property (@(posedge clk) disable iff (!rst_n)
      drop_wait < FULL_LOG_WAIT && drop_count < 4'(DROP_DEPTH))
  else $error("dropped free push waits %0d cycles for its FREE_FIFO_FULL", drop_wait);

  // Coverage
  c_two_victims :
  cover property (@(posedge clk) disable iff (!rst_n) phase_free == 2'b00);
  c_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) er_wait_count == WAIT_LIMIT);
  c_rescan :
  cover property (@(posedge clk) disable iff (!rst_n) er_evt_rescan);
  c_stuck :
  cover property (@(posedge clk) disable iff (!rst_n) er_evt_stuck);
  c_erase :
  cover property (@(posedge clk) disable iff (!rst_n) er_evt_erase);
  c_erase_fail :
  cover property (@(posedge clk) disable iff (!rst_n) er_evt_erase_fail);
  c_free :
  cover property (@(posedge clk) disable iff (!rst_n) er_evt_free);
  c_full_drop :
  cover property (@(posedge clk) disable iff (!rst_n) free_full_drop);
  c_fence_frozen :
  cover property (@(posedge clk) disable iff (!rst_n) fence_req && cr_frozen);
  c_head_held :
  cover property (@(posedge clk) disable iff (!rst_n) head_here && (&ref_floor) && !(&head_beyond));
  c_take_behind_erase :
  cover property (@(posedge clk) disable iff (!rst_n) wq_take && erase_open);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind bza_gc_erase bza_gc_erase_chk #(.SBS(SBS)) u_erase_chk (.*);
