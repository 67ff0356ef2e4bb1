// Summary offer proof harness

module bza_commit_seq_summary_formal (
    clk,
    rst_n,
    in_alloc_valid,
    in_alloc_slot,
    in_alloc_lpn,
    in_alloc_count,
    in_alloc_mask,
    in_alloc_tag,
    intake_take,
    rl_ready_vec,
    pt_retire_cnt,
    pt_rollback_vec,
    rl_pf_vec,
    jw_cs_ready,
    jw_cs_info_rd_valid,
    jw_cs_info_rd_slot,
    cr_head_off,
    cr_head_seq,
    cr_init,
    rp_init_valid,
    rp_stop_off,
    rp_stop_seq,
    rp_busy,
    cr_fatal,
    ap_applied_valid,
    pw_freeze,
    jw_idle,
    jw_fatal,
    gc_req_valid,
    gc_req_tag,
    gc_req_lpn,
    gc_req_src_ppa,
    gc_req_dst_ppa,
    ap_cs_gc_err_ready
);

  `include "bza_params.vh"
  `include "bza_defs.vh"

  // Reduced slot table
  parameter integer SLOTS = 4;
  parameter integer SLOT_W = 2;

  // Cycles from the summary's conditions to its offer
  parameter integer SUMMARY_BOUND = BZA_GC_QUEUE_DEPTH + 2;

  // Let a replay stop anywhere in the ring, the reserve included
  parameter integer ANY_REPLAY_STOP = 0;

  localparam integer SUMMARY_RESERVE = 2 + BZA_GROUPS * SLOTS + (BZA_RETIRE_DEPTH + 3) / 4
      + (BZA_GC_QUEUE_DEPTH + 3) / 4;
  localparam integer NORMAL_LIMIT = BZA_RING_BEATS - 1 - SUMMARY_RESERVE;
  localparam integer SPAN_W = BZA_GROUP_W + 1;
  localparam integer CNT_W = 6;

  input logic clk;
  input logic rst_n;
  input logic in_alloc_valid;
  input logic [SLOT_W-1:0] in_alloc_slot;
  input logic [BZA_LPN_W-1:0] in_alloc_lpn;
  input logic [BZA_COUNT_W-1:0] in_alloc_count;
  input logic [BZA_CHUNK_MUS-1:0] in_alloc_mask;
  input logic [BZA_HTAG_W-1:0] in_alloc_tag;
  input logic intake_take;
  input logic [SLOTS-1:0] rl_ready_vec;
  input logic [3:0] pt_retire_cnt;
  input logic [SLOTS-1:0] pt_rollback_vec;
  input logic [SLOTS-1:0] rl_pf_vec;
  input logic jw_cs_ready;
  input logic jw_cs_info_rd_valid;
  input logic [SLOT_W-1:0] jw_cs_info_rd_slot;
  input logic [BZA_RING_OFF_W-1:0] cr_head_off;
  input logic [BZA_SEQ_W-1:0] cr_head_seq;
  input logic cr_init;
  input logic rp_init_valid;
  input logic [BZA_RING_OFF_W-1:0] rp_stop_off;
  input logic [BZA_SEQ_W-1:0] rp_stop_seq;
  input logic rp_busy;
  input logic cr_fatal;
  input logic ap_applied_valid;
  input logic pw_freeze;
  input logic jw_idle;
  input logic jw_fatal;
  input logic gc_req_valid;
  input logic [BZA_GC_TAG_W-1:0] gc_req_tag;
  input logic [BZA_LPN_W-1:0] gc_req_lpn;
  input logic [BZA_PPA_W-1:0] gc_req_src_ppa;
  input logic [BZA_PPA_W-1:0] gc_req_dst_ppa;
  input logic ap_cs_gc_err_ready;

  wire cs_rl_seq_valid;
  wire [SLOT_W-1:0] cs_rl_seq_slot;
  wire cs_pt_retire_take_valid;
  wire [3:0] cs_pt_retire_take_cnt;
  wire cs_pt_rollback_take_valid;
  wire [SLOT_W-1:0] cs_pt_rollback_take_slot;
  wire cs_jw_valid;
  wire [1:0] cs_jw_type;
  wire [1:0] cs_jw_flags;
  wire [BZA_SEQ_W-1:0] cs_jw_seq;
  wire [BZA_RING_OFF_W-1:0] cs_jw_off;
  wire [BZA_REC_LEN_W-1:0] cs_jw_len;
  wire [SLOT_W-1:0] cs_jw_slot;
  wire [BZA_LPN_W-1:0] cs_jw_aux;
  wire [BZA_COUNT_W-1:0] cs_jw_count;
  wire [BZA_CHUNK_MUS-1:0] cs_jw_mask;
  wire [BZA_HTAG_W-1:0] cs_jw_tag;
  wire [3:0] cs_jw_retire_cnt;
  wire [BZA_PPA_W-1:0] cs_jw_gc_src;
  wire [BZA_PPA_W-1:0] cs_jw_gc_dst;
  wire [BZA_GC_TAG_W-1:0] cs_jw_gc_tag;
  wire [SLOTS-1:0] cs_jw_sum_slots;
  wire [BZA_ROW_BITS-1:0] cs_jw_gc_drop;
  wire [BZA_CHUNK_MUS-1:0] cs_jw_info_mask;
  wire [BZA_RING_OFF_W-1:0] cs_tail;
  wire [BZA_SEQ_W-1:0] cs_next_seq;
  wire [4:0] cs_backlog;
  wire cs_cnt_ring_stall;
  wire cs_reserve_ok;
  wire cs_journal_open;
  wire cs_summary_skip;
  wire gc_req_ready;
  wire cs_gc_err_valid;
  wire [BZA_GC_TAG_W-1:0] cs_gc_err_tag;

  bza_commit_seq #(
      .SLOTS(SLOTS),
      .SLOT_W(SLOT_W)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .in_alloc_valid(in_alloc_valid),
      .in_alloc_slot(in_alloc_slot),
      .in_alloc_lpn(in_alloc_lpn),
      .in_alloc_count(in_alloc_count),
      .in_alloc_mask(in_alloc_mask),
      .in_alloc_tag(in_alloc_tag),
      .rl_ready_vec(rl_ready_vec),
      .cs_rl_seq_valid(cs_rl_seq_valid),
      .cs_rl_seq_slot(cs_rl_seq_slot),
      .pt_retire_cnt(pt_retire_cnt),
      .pt_rollback_vec(pt_rollback_vec),
      .rl_pf_vec(rl_pf_vec),
      .cs_pt_retire_take_valid(cs_pt_retire_take_valid),
      .cs_pt_retire_take_cnt(cs_pt_retire_take_cnt),
      .cs_pt_rollback_take_valid(cs_pt_rollback_take_valid),
      .cs_pt_rollback_take_slot(cs_pt_rollback_take_slot),
      .cs_jw_valid(cs_jw_valid),
      .jw_cs_ready(jw_cs_ready),
      .cs_jw_type(cs_jw_type),
      .cs_jw_flags(cs_jw_flags),
      .cs_jw_seq(cs_jw_seq),
      .cs_jw_off(cs_jw_off),
      .cs_jw_len(cs_jw_len),
      .cs_jw_slot(cs_jw_slot),
      .cs_jw_aux(cs_jw_aux),
      .cs_jw_count(cs_jw_count),
      .cs_jw_mask(cs_jw_mask),
      .cs_jw_tag(cs_jw_tag),
      .cs_jw_retire_cnt(cs_jw_retire_cnt),
      .cs_jw_gc_src(cs_jw_gc_src),
      .cs_jw_gc_dst(cs_jw_gc_dst),
      .cs_jw_gc_tag(cs_jw_gc_tag),
      .cs_jw_sum_slots(cs_jw_sum_slots),
      .cs_jw_gc_drop(cs_jw_gc_drop),
      .jw_cs_info_rd_valid(jw_cs_info_rd_valid),
      .jw_cs_info_rd_slot(jw_cs_info_rd_slot),
      .cs_jw_info_mask(cs_jw_info_mask),
      .cr_head_off(cr_head_off),
      .cr_head_seq(cr_head_seq),
      .cr_init(cr_init),
      .rp_init_valid(rp_init_valid),
      .rp_stop_off(rp_stop_off),
      .rp_stop_seq(rp_stop_seq),
      .rp_busy(rp_busy),
      .cr_fatal(cr_fatal),
      .ap_applied_valid(ap_applied_valid),
      .pw_freeze(pw_freeze),
      .jw_idle(jw_idle),
      .jw_fatal(jw_fatal),
      .cs_tail(cs_tail),
      .cs_next_seq(cs_next_seq),
      .cs_backlog(cs_backlog),
      .cs_cnt_ring_stall(cs_cnt_ring_stall),
      .cs_reserve_ok(cs_reserve_ok),
      .cs_journal_open(cs_journal_open),
      .cs_summary_skip(cs_summary_skip),
      .gc_req_valid(gc_req_valid),
      .gc_req_ready(gc_req_ready),
      .gc_req_tag(gc_req_tag),
      .gc_req_lpn(gc_req_lpn),
      .gc_req_src_ppa(gc_req_src_ppa),
      .gc_req_dst_ppa(gc_req_dst_ppa),
      .cs_gc_err_valid(cs_gc_err_valid),
      .ap_cs_gc_err_ready(ap_cs_gc_err_ready),
      .cs_gc_err_tag(cs_gc_err_tag)
  );

  // Groups touched by a command
  function automatic [SPAN_W-1:0] span_of(input [BZA_LPN_W-1:0] lpn, input [BZA_COUNT_W-1:0] count);
    logic [BZA_COUNT_W-1:0] last_mu;
    begin
      last_mu = {1'b0, lpn[BZA_MU_OFF_W-1:0]} + count - 1'b1;
      span_of = {1'b0, last_mu[BZA_MU_OFF_W-1:2]} - {1'b0, lpn[BZA_MU_OFF_W-1:2]} + 1'b1;
    end
  endfunction

  // Start in reset
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // Slots allocated and not yet in a sequenced record
  logic [SLOTS-1:0] live;
  logic [SLOTS-1:0] ready_seen;
  logic [SLOTS-1:0] rollback_seen;
  logic [SLOTS-1:0] rollback_now;
  logic [BZA_RING_OFF_W-1:0] head_q;
  logic frozen_q;
  logic open_q;
  logic [1:0] intake_held;
  logic alloc_seen;
  wire record_go = cs_jw_valid && jw_cs_ready;
  wire go_slot = record_go && u_dut.rec_has_slot_q;
  wire summary_offer = cs_jw_valid && cs_jw_type == BZA_REC_RELEASE && cs_jw_flags == BZA_FLAG_SUMMARY;
  wire init_now = cr_init || rp_init_valid;

  assign rollback_now = pt_rollback_vec & rl_pf_vec;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live <= '0;
      ready_seen <= '0;
      rollback_seen <= '0;
      head_q <= '0;
      frozen_q <= 1'b0;
      open_q <= 1'b0;
      intake_held <= '0;
      alloc_seen <= 1'b0;
    end else begin
      live <= (live | (in_alloc_valid ? (SLOTS'(1) << in_alloc_slot) : '0))
          & ~(go_slot ? (SLOTS'(1) << cs_jw_slot) : '0);
      ready_seen <= rl_ready_vec;
      rollback_seen <= rollback_now;
      head_q <= cr_head_off;
      frozen_q <= pw_freeze;
      if (init_now) open_q <= 1'b1;
      intake_held <= intake_held + 2'(intake_take) - 2'(in_alloc_valid);
      if (in_alloc_valid) alloc_seen <= 1'b1;
    end
  end

  // Slot rules of the intake, the range lock and the tracker
  // A slot is allocated only while free. It turns ready or aborted only while
  // allocated and unsequenced, and it stays so until its record is taken.
  always @(*) begin
    if (rst_n && started) begin
      if (in_alloc_valid) begin
        assume (!live[in_alloc_slot] && !pw_freeze);
        assume (in_alloc_count != '0 && 32'(in_alloc_lpn[BZA_MU_OFF_W-1:0]) + 32'(in_alloc_count)
            <= BZA_CHUNK_MUS);
      end
      assume ((rl_ready_vec & ~live) == '0);
      assume ((rollback_now & ~live) == '0);
      assume ((rl_ready_vec & rollback_now) == '0);
      assume ((ready_seen & live & ~rl_ready_vec) == '0);
      assume ((rollback_seen & live & ~rollback_now) == '0);
      assume ((ready_seen & rollback_now) == '0);
      assume ((rollback_seen & rl_ready_vec) == '0);
      assume (pt_retire_cnt <= 4'(BZA_RETIRE_DEPTH));
    end
  end

  // Intake and start rules for a replay that stops anywhere
  // The intake takes a descriptor only while the sequencer reports the journal
  // open and the reserve free, holds at most three (its queue and command
  // stage), and allocates a slot only for a descriptor it holds. PPAs are
  // retired only from the programs of allocated commands, and the journal is
  // started once.
  always @(*) begin
    if (rst_n && started && ANY_REPLAY_STOP != 0) begin
      if (intake_take) begin
        assume (cs_journal_open && cs_reserve_ok && !pw_freeze);
        assume (intake_held != 2'd3 || in_alloc_valid);
      end
      if (in_alloc_valid) assume (intake_held != 2'd0);
      if (!alloc_seen) assume (pt_retire_cnt == 4'd0);
      if (init_now) assume (!open_q);
    end
  end

  // Firmware and freeze rules
  // The head only moves forward inside the used part of the ring. A journal
  // is started before the freeze while the sequencer holds no record, and
  // unless ANY_REPLAY_STOP is set a replay leaves room for the summary. The
  // freeze is sticky, and the journal writer reads the slot table only after
  // it.
  always @(*) begin
    if (rst_n && started) begin
      assume (BZA_RING_OFF_W'(cs_tail - cr_head_off) <= BZA_RING_OFF_W'(cs_tail - head_q));
      if (init_now) begin
        assume (!pw_freeze && !(cr_init && rp_init_valid) && !u_dut.rec_valid_q);
        if (rp_init_valid && ANY_REPLAY_STOP == 0)
          assume (32'(BZA_RING_OFF_W'(rp_stop_off - cr_head_off)) <= NORMAL_LIMIT);
      end
      if (frozen_q) assume (pw_freeze);
      if (jw_cs_info_rd_valid) assume (pw_freeze);
    end
  end

  // Cycles that the summary waits with its conditions met
  // The journal writer is idle, no write error or other fatal error has
  // been seen, and no normal record is held. The wait for the freeze to
  // settle and the GC queue to empty is counted.
  logic summary_taken;
  wire summary_wait = pw_freeze && open_q && !jw_fatal && !cr_fatal && jw_idle && !summary_taken
      && !(cs_jw_valid && !summary_offer);
  logic [CNT_W-1:0] waited;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      summary_taken <= 1'b0;
    end else if ((summary_offer && jw_cs_ready) || u_dut.skip_summary) begin
      summary_taken <= 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waited <= '0;
    end else if (summary_wait && !summary_offer) begin
      if (!(&waited)) waited <= waited + 1'b1;
    end else begin
      waited <= '0;
    end
  end

  // Properties
  always @(*) begin
    if (rst_n && started) begin
      assert (waited < CNT_W'(SUMMARY_BOUND));
      if (pw_freeze && cs_jw_valid) assert (u_dut.offered_q || summary_offer);
    end
  end

  // Offer held until taken
  logic offer_q;
  logic [BZA_REC_LEN_W-1:0] offer_len_q;
  logic [1:0] offer_type_q;
  logic [1:0] offer_flags_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_q <= 1'b0;
      offer_len_q <= '0;
      offer_type_q <= '0;
      offer_flags_q <= '0;
    end else begin
      offer_q <= cs_jw_valid && !jw_cs_ready && !init_now;
      offer_len_q <= cs_jw_len;
      offer_type_q <= cs_jw_type;
      offer_flags_q <= cs_jw_flags;
    end
  end

  always @(*) begin
    if (rst_n && started && offer_q) begin
      assert (cs_jw_valid && cs_jw_len == offer_len_q && cs_jw_type == offer_type_q
          && cs_jw_flags == offer_flags_q);
    end
  end

  // Ring reserve
  wire [BZA_RING_OFF_W-1:0] used = cs_tail - cr_head_off;
  wire [BZA_RING_OFF_W-1:0] used_before = cs_tail - head_q;

  // Helper invariants for induction
  logic [SPAN_W-1:0] span[SLOTS];
  logic [BZA_REC_LEN_W-1:0] live_groups;
  integer slot;

  always @(*) begin
    live_groups = '0;
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      span[slot] = span_of(u_dut.u_slot_info.mem[slot][BZA_LPN_W+BZA_COUNT_W+BZA_CHUNK_MUS+BZA_HTAG_W-1-:BZA_LPN_W],
                           u_dut.u_slot_info.mem[slot][BZA_HTAG_W+BZA_CHUNK_MUS+:BZA_COUNT_W]);
      if (live[slot]) live_groups = live_groups + BZA_REC_LEN_W'(span[slot]);
    end
  end

  always @(*) begin
    if (rst_n && started) begin
      assert (u_dut.unseq_q == live);
      assert (u_dut.unseq_groups_q + (u_dut.alloc_valid_q ? BZA_REC_LEN_W'(u_dut.alloc_span_q) : '0)
          == live_groups);
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        if (live[slot]) assert (span[slot] >= SPAN_W'(1) && span[slot] <= SPAN_W'(BZA_GROUPS));
      end
      if (u_dut.alloc_valid_q) assert (!frozen_q);
      if (u_dut.read_valid_s1) begin
        assert (live[u_dut.read_slot_s1]);
        assert (u_dut.read_kind_s1 ? rollback_seen[u_dut.read_slot_s1] : ready_seen[u_dut.read_slot_s1]);
      end
      if (u_dut.data_valid_s2) begin
        assert (live[u_dut.data_slot_s2]);
        assert (u_dut.data_kind_s2 ? rollback_seen[u_dut.data_slot_s2] : ready_seen[u_dut.data_slot_s2]);
        if (!frozen_q) assert (u_dut.info_span == span[u_dut.data_slot_s2]);
      end
      if (u_dut.rec_valid_q && u_dut.rec_has_slot_q) begin
        assert (live[u_dut.rec_slot_q]);
        assert (u_dut.rec_span_q == span[u_dut.rec_slot_q]);
        assert (u_dut.rec_type_q == BZA_REC_COMMIT ? ready_seen[u_dut.rec_slot_q]
            : rollback_seen[u_dut.rec_slot_q]);
      end
      if (u_dut.rec_valid_q && !u_dut.rec_has_slot_q && u_dut.rec_type_q != BZA_REC_RELEASE)
        assert (u_dut.rec_type_q == BZA_REC_GC);
      if (u_dut.rec_valid_q && u_dut.rec_has_slot_q)
        assert (u_dut.rec_type_q == BZA_REC_COMMIT || u_dut.rec_type_q == BZA_REC_RELEASE);
      if (u_dut.rec_summary_q) assert (u_dut.rec_type_q == BZA_REC_RELEASE && !u_dut.rec_has_slot_q);
      if (u_dut.rec_valid_q && u_dut.rec_type_q == BZA_REC_COMMIT) assert (!u_dut.rec_summary_q);

      // Slot picks and their masks
      if (u_dut.read_valid_s1 && u_dut.data_valid_s2) assert (u_dut.read_slot_s1 != u_dut.data_slot_s2);
      if (u_dut.read_valid_s1 && u_dut.rec_valid_q && u_dut.rec_has_slot_q)
        assert (u_dut.read_slot_s1 != u_dut.rec_slot_q);
      if (u_dut.data_valid_s2 && u_dut.rec_valid_q && u_dut.rec_has_slot_q)
        assert (u_dut.data_slot_s2 != u_dut.rec_slot_q);
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        if (u_dut.picked_q[slot]) assert (!u_dut.rollback_q[slot] || !u_dut.ready_q[slot]);
        if ((u_dut.read_valid_s1 && !u_dut.read_kind_s1 && u_dut.read_slot_s1 == slot)
            || (u_dut.data_valid_s2 && !u_dut.data_kind_s2 && u_dut.data_slot_s2 == slot)
            || (u_dut.rec_valid_q && u_dut.rec_type_q == BZA_REC_COMMIT && u_dut.rec_slot_q == slot))
          assert (u_dut.picked_q[slot] || !u_dut.ready_q[slot]);
        if ((u_dut.read_valid_s1 && u_dut.read_kind_s1 && u_dut.read_slot_s1 == slot)
            || (u_dut.data_valid_s2 && u_dut.data_kind_s2 && u_dut.data_slot_s2 == slot)
            || (u_dut.rec_valid_q && u_dut.rec_has_slot_q && u_dut.rec_type_q == BZA_REC_RELEASE
                && u_dut.rec_slot_q == slot))
          assert (u_dut.rollback_picked_q[slot] || !u_dut.rollback_q[slot]);
        if (ready_seen[slot] && !live[slot]) assert (u_dut.picked_q[slot]);
        if (rollback_seen[slot] && !live[slot]) assert (u_dut.rollback_picked_q[slot]);
      end
      assert (u_dut.ready_q == ready_seen);
      assert (u_dut.rollback_q == rollback_seen);
      assert ((u_dut.picked_q & ~ready_seen) == '0);

      // Ring space
      assert (u_dut.journal_open_q == open_q);
      if (!u_dut.tail_moved_q) begin
        assert (u_dut.free_q == 15'(NORMAL_LIMIT) - {1'b0, used_before});
        assert (u_dut.free_all_q == 15'(BZA_RING_BEATS - 1) - {1'b0, used_before});
      end
      if (!u_dut.tail_moved_q) assert (u_dut.reserve_ok_q == (32'(used_before) <= NORMAL_LIMIT));
      if (u_dut.rec_valid_q) assert (32'(used) <= NORMAL_LIMIT);
      if (ANY_REPLAY_STOP == 0 && !u_dut.summary_loaded_q) assert (32'(used) <= NORMAL_LIMIT);

      // Nothing to summarize beyond the normal limit
      if (ANY_REPLAY_STOP != 0) begin
        if (!u_dut.summary_loaded_q && 32'(used) > NORMAL_LIMIT) begin
          assert (!alloc_seen && intake_held == 2'd0 && !u_dut.alloc_valid_q);
          assert (!u_dut.read_valid_s1 && !u_dut.data_valid_s2 && u_dut.retire_cnt_q == 4'd0);
          assert (u_dut.u_gc.u_queue.fill == '0 && u_dut.u_gc.drop_count_q == '0);
        end
        if (!alloc_seen) assert (live == '0 && !u_dut.alloc_valid_q && u_dut.retire_cnt_q == 4'd0);
        if (!open_q) begin
          assert (!alloc_seen && intake_held == 2'd0 && !u_dut.rec_valid_q);
          assert (u_dut.u_gc.u_queue.fill == '0 && u_dut.u_gc.drop_count_q == '0);
        end
      end
      if (u_dut.offered_q && u_dut.rec_valid_q && !u_dut.rec_summary_q)
        assert (32'(used) + 32'(u_dut.rec_len_q) <= NORMAL_LIMIT);
      if (u_dut.offered_q) assert (u_dut.rec_valid_q);
      if (u_dut.rec_summary_q) assert (u_dut.summary_loaded_q && pw_freeze);
      if (u_dut.rec_valid_q && u_dut.rec_summary_q)
        assert (32'(u_dut.rec_len_q) <= SUMMARY_RESERVE);
      if (u_dut.summary_loaded_q) assert (pw_freeze && frozen_q);
      assert (summary_taken == (u_dut.summary_loaded_q && !u_dut.rec_valid_q));
      if (u_dut.summary_loaded_q && u_dut.rec_valid_q) assert (u_dut.rec_summary_q);
      if (!pw_freeze) assert (u_dut.freeze_age_q == 2'd0);
      if (!frozen_q) assert (!u_dut.summary_loaded_q);
      assert (u_dut.u_gc.drop_count_q <= 3'(BZA_GC_QUEUE_DEPTH));
      assert (32'(u_dut.u_gc.u_queue.fill) + 32'(u_dut.u_gc.drop_count_q) <= BZA_GC_QUEUE_DEPTH);
      if (!frozen_q) assert (u_dut.u_gc.drop_count_q == '0);
      if (pw_freeze && u_dut.u_gc.u_queue.fill != '0)
        assert (32'(u_dut.u_gc.u_queue.fill) + 32'(waited) <= BZA_GC_QUEUE_DEPTH);
      if (u_dut.freeze_age_q != 2'd3) assert (waited <= CNT_W'(u_dut.freeze_age_q));
      assert (u_dut.retire_cnt_q <= 4'(BZA_RETIRE_DEPTH));
    end
  end

  // Mark a request taken in the cycle after the journal start
  // The covers avoid this cycle, in which cs_reserve_ok still reflects the
  // tail before the start, so that no cover relies on it.
  logic start_seen_q;
  logic late_take_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_seen_q <= 1'b0;
      late_take_q <= 1'b0;
    end else begin
      start_seen_q <= init_now;
      if (start_seen_q && (intake_take || (gc_req_valid && gc_req_ready))) late_take_q <= 1'b1;
    end
  end

  // Reach the summary offer and the skip
  always @(*) begin
    if (rst_n && started && !late_take_q) begin
      cover (summary_offer && live != '0);
      cover (summary_wait && waited == CNT_W'(SUMMARY_BOUND - 1));
      cover (u_dut.skip_summary && 32'(used) > NORMAL_LIMIT);
    end
  end

endmodule
