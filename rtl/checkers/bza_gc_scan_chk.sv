// Bzura-GC summary scanner checker

module bza_gc_scan_chk (
    clk,
    rst_n,
    cr_frozen,
    cr_p2l_buf,
    er_sc_valid,
    sc_er_ready,
    sc_done_valid,
    sc_done_ok,
    er_idle,
    cr_recount_valid,
    sc_recount_ready,
    sc_recount_done,
    sc_recount_ok,
    sc_busy,
    sc_fl_valid,
    sc_fl_sb,
    fl_sc_ready,
    fl_sc_cpl_valid,
    sc_sum_valid,
    sc_sum_addr,
    sc_sum_slot,
    ax_sum_ready,
    ax_sum_rvalid,
    ax_sum_rslot,
    ax_sum_rerr,
    ax_sum_rlast,
    sc_flt_valid,
    sc_flt_addr,
    sc_flt_slot,
    ax_flt_ready,
    ax_flt_rvalid,
    ax_flt_rslot,
    sc_mv_valid,
    sc_mv_src,
    sc_mv_lpn,
    sc_mv_shard,
    sc_mv_slot,
    mv_sc_ready,
    sc_err_valid,
    sc_err_code,
    sc_evt_valid_mu,
    state,
    count_only,
    scan_sb,
    scan_slot,
    scan_abort,
    sum_busy,
    flt_busy,
    beat_used,
    mv_used,
    beat_count,
    beat_tag_count,
    beat_valid,
    beat_tag_valid,
    beat_data_ready,
    beat_tag_ready,
    mv_in_ready,
    mv_count,
    sum_push,
    mv_push,
    res_valid_r1,
    load_fail,
    sum_err_s1,
    res_err_new
);

  `include "bza_gc_params.vh"
  `include "bza_gc_defs.vh"

  localparam integer ADDR_W = BZA_GC_AXI_ADDR_W;
  localparam integer SUM_SLOTS = BZA_GC_SUM_BURSTS;
  localparam integer FLT_SLOTS = BZA_GC_FILTERS;
  localparam integer BEAT_DEPTH = SUM_SLOTS * BZA_GC_SUM_BEATS;
  localparam integer BEAT_CNT_W = $clog2(BEAT_DEPTH + 1);
  localparam integer MV_CNT_W = $clog2(FLT_SLOTS + 1);
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_WAIT = 3'd2;
  localparam [2:0] ST_READ = 3'd3;
  localparam [2:0] ST_DONE = 3'd4;

  input logic clk;
  input logic rst_n;
  input logic cr_frozen;
  input logic [ADDR_W-1:0] cr_p2l_buf;
  input logic er_sc_valid;
  input logic sc_er_ready;
  input logic sc_done_valid;
  input logic sc_done_ok;
  input logic er_idle;
  input logic cr_recount_valid;
  input logic sc_recount_ready;
  input logic sc_recount_done;
  input logic sc_recount_ok;
  input logic sc_busy;
  input logic sc_fl_valid;
  input logic [BZA_GC_SB_W-1:0] sc_fl_sb;
  input logic fl_sc_ready;
  input logic fl_sc_cpl_valid;
  input logic sc_sum_valid;
  input logic [ADDR_W-1:0] sc_sum_addr;
  input logic [BZA_GC_SUM_SLOT_W-1:0] sc_sum_slot;
  input logic ax_sum_ready;
  input logic ax_sum_rvalid;
  input logic [BZA_GC_SUM_SLOT_W-1:0] ax_sum_rslot;
  input logic ax_sum_rerr;
  input logic ax_sum_rlast;
  input logic sc_flt_valid;
  input logic [ADDR_W-1:0] sc_flt_addr;
  input logic [BZA_GC_FLT_SLOT_W-1:0] sc_flt_slot;
  input logic ax_flt_ready;
  input logic ax_flt_rvalid;
  input logic [BZA_GC_FLT_SLOT_W-1:0] ax_flt_rslot;
  input logic sc_mv_valid;
  input logic [BZA_GC_PPA_W-1:0] sc_mv_src;
  input logic [BZA_GC_LPN_W-1:0] sc_mv_lpn;
  input logic [BZA_GC_SHARD_W-1:0] sc_mv_shard;
  input logic sc_mv_slot;
  input logic mv_sc_ready;
  input logic sc_err_valid;
  input logic [BZA_GC_ERR_W-1:0] sc_err_code;
  input logic sc_evt_valid_mu;
  input logic [2:0] state;
  input logic count_only;
  input logic [BZA_GC_SB_W-1:0] scan_sb;
  input logic scan_slot;
  input logic scan_abort;
  input logic [SUM_SLOTS-1:0] sum_busy;
  input logic [FLT_SLOTS-1:0] flt_busy;
  input logic [BEAT_CNT_W-1:0] beat_used;
  input logic [MV_CNT_W-1:0] mv_used;
  input logic [BEAT_CNT_W-1:0] beat_count;
  input logic [BEAT_CNT_W-1:0] beat_tag_count;
  input logic beat_valid;
  input logic beat_tag_valid;
  input logic beat_data_ready;
  input logic beat_tag_ready;
  input logic mv_in_ready;
  input logic [MV_CNT_W-1:0] mv_count;
  input logic sum_push;
  input logic mv_push;
  input logic res_valid_r1;
  input logic load_fail;
  input logic sum_err_s1;
  input logic res_err_new;

  // The checker samples rst_n on the clock to check reset behaviour
  /* verilator lint_off SYNCASYNCNET */

  wire start_take = er_sc_valid && sc_er_ready;
  wire recount_take = cr_recount_valid && sc_recount_ready;
  wire fl_take = sc_fl_valid && fl_sc_ready;
  wire sum_take = sc_sum_valid && ax_sum_ready;
  wire flt_take = sc_flt_valid && ax_flt_ready;
  wire mv_take = sc_mv_valid && mv_sc_ready;
  wire scan_end = sc_done_valid || sc_recount_done;

  // Quiet in reset
  always @(posedge clk) begin
    if (!rst_n) begin
      quiet_in_reset :
      assert (!sc_er_ready && !sc_recount_ready && !sc_fl_valid && !sc_sum_valid &&
          !sc_flt_valid && !sc_mv_valid && !sc_done_valid && !sc_recount_done &&
          !sc_err_valid && !sc_evt_valid_mu && !sc_busy)
      else $error("scanner valid or ready high in reset");
    end
  end

  // Requests hold until taken
  fl_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      sc_fl_valid && !fl_sc_ready |=> sc_fl_valid && $stable(
      sc_fl_sb
  ))
  else $error("LOAD_P2L request changed while waiting");

  sum_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      sc_sum_valid && !ax_sum_ready |=> sc_sum_valid && $stable(
      {sc_sum_addr, sc_sum_slot}
  ))
  else $error("summary request changed while waiting");

  flt_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      sc_flt_valid && !ax_flt_ready |=> sc_flt_valid && $stable(
      {sc_flt_addr, sc_flt_slot}
  ))
  else $error("filter request changed while waiting");

  mv_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      sc_mv_valid && !mv_sc_ready |=> sc_mv_valid && $stable(
      {sc_mv_src, sc_mv_lpn, sc_mv_shard, sc_mv_slot}
  ))
  else $error("valid MU changed while waiting");

  // Nothing new starts while frozen
  logic fl_held;
  logic sum_held;
  logic flt_held;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fl_held  <= 1'b0;
      sum_held <= 1'b0;
      flt_held <= 1'b0;
    end else begin
      fl_held  <= sc_fl_valid && !fl_sc_ready;
      sum_held <= sc_sum_valid && !ax_sum_ready;
      flt_held <= sc_flt_valid && !ax_flt_ready;
    end
  end

  wire fl_new = sc_fl_valid && !fl_held;
  wire sum_new = sc_sum_valid && !sum_held;
  wire flt_new = sc_flt_valid && !flt_held;

  no_new_request_frozen :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && (fl_new || sum_new || flt_new) |-> !$past(
      cr_frozen
  ))
  else $error("request raised after the freeze");

  no_end_frozen :
  assert property (@(posedge clk) disable iff (!rst_n) cr_frozen |-> !scan_end)
  else $error("scan ended while frozen");

  // Starts
  start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      sc_er_ready |-> !sc_busy && !cr_frozen && state == ST_IDLE)
  else $error("start ready while busy or frozen");

  recount_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      sc_recount_ready |-> sc_er_ready && er_idle && !er_sc_valid)
  else $error("recount ready while a victim is in progress or offered");

  busy_after_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_take || recount_take |=> sc_busy && sc_fl_valid && count_only == $past(
      recount_take
  ))
  else $error("start taken without a LOAD_P2L request");

  // The checker keeps its own copy of every read slot
  logic [SUM_SLOTS-1:0] sum_open;
  logic [2:0] sum_beats[0:SUM_SLOTS-1];
  logic [FLT_SLOTS-1:0] flt_open;
  logic [15:0] bursts_taken;
  logic sum_error_seen;
  logic load_waiting;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_open <= '0;
      flt_open <= '0;
      bursts_taken <= '0;
      sum_error_seen <= 1'b0;
      load_waiting <= 1'b0;
      for (int s = 0; s < SUM_SLOTS; s++) begin
        sum_beats[s] <= '0;
      end
    end else begin
      if (start_take || recount_take) begin
        bursts_taken   <= '0;
        sum_error_seen <= 1'b0;
      end
      if (fl_take) begin
        load_waiting <= 1'b1;
      end
      if (fl_sc_cpl_valid) begin
        cpl_expected :
        assert (load_waiting)
        else $error("LOAD_P2L completion with none outstanding");
        load_waiting <= 1'b0;
      end
      if (sum_take) begin
        sum_slot_free :
        assert (!sum_open[sc_sum_slot])
        else $error("summary slot %0d reused before its last beat", sc_sum_slot);
        sum_address :
        assert (sc_sum_addr == {cr_p2l_buf[ADDR_W-1:12], 12'd0} + {17'd0, bursts_taken, 7'd0})
        else $error("summary burst %0d at %h", bursts_taken, sc_sum_addr);
        sum_open[sc_sum_slot] <= 1'b1;
        sum_beats[sc_sum_slot] <= '0;
        bursts_taken <= bursts_taken + 16'd1;
      end
      if (ax_sum_rvalid) begin
        sum_beat_expected :
        assert (sum_open[ax_sum_rslot])
        else $error("summary beat for idle slot %0d", ax_sum_rslot);
        sum_beats[ax_sum_rslot] <= sum_beats[ax_sum_rslot] + 3'd1;
        if (ax_sum_rlast) begin
          sum_open[ax_sum_rslot] <= 1'b0;
        end
        if (ax_sum_rerr) begin
          sum_error_seen <= 1'b1;
        end
      end
      if (flt_take) begin
        flt_slot_free :
        assert (int'(sc_flt_slot) < FLT_SLOTS && !flt_open[sc_flt_slot])
        else $error("filter slot %0d out of range or reused", sc_flt_slot);
        flt_open[sc_flt_slot] <= 1'b1;
      end
      if (ax_flt_rvalid) begin
        flt_beat_expected :
        assert (int'(ax_flt_rslot) < FLT_SLOTS && flt_open[ax_flt_rslot])
        else $error("filter beat for idle slot %0d", ax_flt_rslot);
        flt_open[ax_flt_rslot] <= 1'b0;
      end
    end
  end

  // Slot tables match the copy
  wire [SUM_SLOTS-1:0] sum_waiting = sc_sum_valid ? SUM_SLOTS'(1) << sc_sum_slot : '0;
  wire [FLT_SLOTS-1:0] flt_waiting = sc_flt_valid ? FLT_SLOTS'(1) << sc_flt_slot : '0;

  sum_slots_match :
  assert property (@(posedge clk) disable iff (!rst_n) sum_busy == (sum_open | sum_waiting))
  else $error("summary slots %b, expected %b", sum_busy, sum_open | sum_waiting);

  flt_slots_match :
  assert property (@(posedge clk) disable iff (!rst_n) flt_busy == (flt_open | flt_waiting))
  else $error("filter slots %b, expected %b", flt_busy, flt_open | flt_waiting);

  // Reservations cover every beat and result in flight
  int beats_due;
  always_comb begin
    beats_due = sc_sum_valid ? BZA_GC_SUM_BEATS : 0;
    for (int s = 0; s < SUM_SLOTS; s++) begin
      if (sum_open[s]) beats_due += BZA_GC_SUM_BEATS - int'(sum_beats[s]);
    end
  end

  beat_reservation :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(beat_used) == beats_due + int'(beat_count) && int'(beat_used) <= BEAT_DEPTH)
  else $error("beat reservations %0d, expected %0d", beat_used, beats_due + int'(beat_count));

  mv_reservation :
  assert property (@(posedge clk) disable iff (!rst_n) int'(mv_used) == $countones(
      flt_busy
  ) + int'(res_valid_r1) + int'(mv_count) && int'(mv_used) <= FLT_SLOTS)
  else $error("mover reservations %0d wrong", mv_used);

  // Queues never overflow and stay in step
  beat_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) sum_push |-> beat_data_ready && beat_tag_ready)
  else $error("beat queue overflow");

  beat_queues_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_count == beat_tag_count && beat_valid == beat_tag_valid)
  else $error("beat data and tag queues out of step");

  mv_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) mv_push |-> mv_in_ready)
  else $error("mover queue overflow");

  // Returns come one at a time from the R channel
  one_return :
  assert property (@(posedge clk) disable iff (!rst_n) !(ax_sum_rvalid && ax_flt_rvalid))
  else $error("summary and filter beats in one cycle");

  one_error_source :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {load_fail, sum_err_s1, res_err_new}
  ))
  else $error("two errors in one cycle");

  error_codes :
  assert property (@(posedge clk) disable iff (!rst_n)
      sc_err_valid |-> sc_err_code == BZA_GC_E_P2L_FAIL || sc_err_code == BZA_GC_E_AXI_READ)
  else $error("scanner error code %0d", sc_err_code);

  // Valid MUs belong to the scan
  mv_from_scan :
  assert property (@(posedge clk) disable iff (!rst_n)
      sc_mv_valid |-> !count_only && sc_busy && sc_mv_src[BZA_GC_PPA_W-1-:BZA_GC_SB_W] == scan_sb &&
          sc_mv_slot == scan_slot && sc_mv_lpn[BZA_GC_LPN_W-1-:2] == 2'b00)
  else $error("valid MU outside its scan");

  no_moves_in_recount :
  assert property (@(posedge clk) disable iff (!rst_n) count_only |-> !mv_push)
  else $error("recount pushed a valid MU");

  // Ends
  end_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
      scan_end |-> sum_open == '0 && flt_open == '0 && !sc_sum_valid && !sc_flt_valid &&
          !sc_mv_valid && !sc_fl_valid && state == ST_DONE)
  else $error("scan ended with reads or valid MUs left");

  end_then_idle :
  assert property (@(posedge clk) disable iff (!rst_n) scan_end |=> !sc_busy)
  else $error("scanner busy after its end");

  end_not_ok_after_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      scan_end && sum_error_seen |-> !sc_done_ok && !sc_recount_ok)
  else $error("scan ended ok after a summary read error");

  abort_issues_nothing :
  assert property (@(posedge clk) disable iff (!rst_n) scan_abort |=> !sum_new && !flt_new)
  else $error("read issued after the summary error");

  reads_only_while_reading :
  assert property (@(posedge clk) disable iff (!rst_n) sum_new || flt_new |-> $past(
      state
  ) == ST_READ)
  else $error("read issued outside the read phase");

  wait_for_completion :
  assert property (@(posedge clk) disable iff (!rst_n) load_fail |-> state == ST_WAIT)
  else $error("LOAD_P2L failure outside the wait");

  // Coverage
  c_four_bursts :
  cover property (@(posedge clk) disable iff (!rst_n) sum_open == '1);
  c_twelve_filters :
  cover property (@(posedge clk) disable iff (!rst_n) flt_open == '1);
  c_mover_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) int'(mv_count) == FLT_SLOTS);
  c_beat_queue_deep :
  cover property (@(posedge clk) disable iff (!rst_n) int'(beat_count) >= 24);
  c_summary_error_end :
  cover property (@(posedge clk) disable iff (!rst_n) sc_done_valid && !sc_done_ok && scan_abort);
  c_load_fail_end :
  cover property (@(posedge clk) disable iff (!rst_n) sc_done_valid && !sc_done_ok && !scan_abort);
  c_filter_error :
  cover property (@(posedge clk) disable iff (!rst_n) res_err_new);
  c_recount_end :
  cover property (@(posedge clk) disable iff (!rst_n) sc_recount_done && sc_recount_ok);
  c_recount_held_by_start :
  cover property (@(posedge clk) disable iff (!rst_n) cr_recount_valid && start_take);
  c_frozen_waiting :
  cover property (@(posedge clk) disable iff (!rst_n) cr_frozen && state == ST_WAIT);
  c_frozen_reading :
  cover property (@(posedge clk) disable iff (!rst_n) cr_frozen && state == ST_READ && flt_busy != '0);
  c_mover_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) sc_mv_valid && !mv_sc_ready ##1 mv_take);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind bza_gc_scan bza_gc_scan_chk u_scan_chk (.*);
