// Commit sequencer checker

module bza_commit_seq_chk (
    clk,
    rst_n,
    rl_ready_vec,
    cs_rl_seq_valid,
    cs_rl_seq_slot,
    pt_retire_cnt,
    pt_rollback_vec,
    cs_pt_retire_take_valid,
    cs_pt_retire_take_cnt,
    cs_pt_rollback_take_valid,
    cs_pt_rollback_take_slot,
    cs_jw_valid,
    jw_cs_ready,
    cs_jw_type,
    cs_jw_flags,
    cs_jw_seq,
    cs_jw_off,
    cs_jw_len,
    cs_jw_slot,
    cs_jw_aux,
    cs_jw_count,
    cs_jw_mask,
    cs_jw_tag,
    cs_jw_retire_cnt,
    cs_jw_gc_src,
    cs_jw_gc_dst,
    cs_jw_gc_tag,
    cs_jw_sum_slots,
    cs_jw_gc_drop,
    jw_cs_info_rd_valid,
    read_move,
    cr_head_off,
    cr_init,
    rp_init_valid,
    rp_busy,
    cr_fatal,
    pw_freeze,
    offered_q,
    cs_tail,
    cs_next_seq,
    cs_backlog,
    gc_req_ready,
    cs_gc_err_valid,
    ap_cs_gc_err_ready,
    cs_gc_err_tag,
    jw_idle,
    jw_fatal,
    journal_open_q,
    cs_summary_skip
);

  `include "bza_params.vh"
  `include "bza_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic [BZA_SLOTS-1:0] rl_ready_vec;
  input logic cs_rl_seq_valid;
  input logic [BZA_SLOT_W-1:0] cs_rl_seq_slot;
  input logic [3:0] pt_retire_cnt;
  input logic [BZA_SLOTS-1:0] pt_rollback_vec;
  input logic cs_pt_retire_take_valid;
  input logic [3:0] cs_pt_retire_take_cnt;
  input logic cs_pt_rollback_take_valid;
  input logic [BZA_SLOT_W-1:0] cs_pt_rollback_take_slot;
  input logic cs_jw_valid;
  input logic jw_cs_ready;
  input logic [1:0] cs_jw_type;
  input logic [1:0] cs_jw_flags;
  input logic [BZA_SEQ_W-1:0] cs_jw_seq;
  input logic [BZA_RING_OFF_W-1:0] cs_jw_off;
  input logic [BZA_REC_LEN_W-1:0] cs_jw_len;
  input logic [BZA_SLOT_W-1:0] cs_jw_slot;
  input logic [BZA_LPN_W-1:0] cs_jw_aux;
  input logic [BZA_COUNT_W-1:0] cs_jw_count;
  input logic [BZA_CHUNK_MUS-1:0] cs_jw_mask;
  input logic [BZA_HTAG_W-1:0] cs_jw_tag;
  input logic [3:0] cs_jw_retire_cnt;
  input logic [BZA_PPA_W-1:0] cs_jw_gc_src;
  input logic [BZA_PPA_W-1:0] cs_jw_gc_dst;
  input logic [BZA_GC_TAG_W-1:0] cs_jw_gc_tag;
  input logic [BZA_SLOTS-1:0] cs_jw_sum_slots;
  input logic [BZA_ROW_BITS-1:0] cs_jw_gc_drop;
  input logic jw_cs_info_rd_valid;
  input logic read_move;
  input logic [BZA_RING_OFF_W-1:0] cr_head_off;
  input logic cr_init;
  input logic rp_init_valid;
  input logic rp_busy;
  input logic cr_fatal;
  input logic pw_freeze;
  input logic offered_q;
  input logic [BZA_RING_OFF_W-1:0] cs_tail;
  input logic [BZA_SEQ_W-1:0] cs_next_seq;
  input logic [4:0] cs_backlog;
  input logic gc_req_ready;
  input logic cs_gc_err_valid;
  input logic ap_cs_gc_err_ready;
  input logic [BZA_GC_TAG_W-1:0] cs_gc_err_tag;
  input logic jw_idle;
  input logic jw_fatal;
  input logic journal_open_q;
  input logic cs_summary_skip;

  wire record_go = cs_jw_valid && jw_cs_ready;
  wire init_now = cr_init || rp_init_valid;
  wire summary = (cs_jw_type == BZA_REC_RELEASE) && (cs_jw_flags == BZA_FLAG_SUMMARY);
  wire [BZA_RING_OFF_W-1:0] used = cs_tail - cr_head_off;
  wire [3:0] retired = cs_jw_aux[BZA_HDR_NRETIRED_LSB-BZA_HDR_LPN_LSB+:4];
  wire [11:0] rolled = cs_jw_aux[BZA_HDR_NROLLED_LSB-BZA_HDR_LPN_LSB+:12];
  wire [3:0] dropped = cs_jw_aux[BZA_HDR_NGCDROP_LSB-BZA_HDR_LPN_LSB+:4];

  // Record offer handshake
  record_offer_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      cs_jw_valid && !jw_cs_ready && !init_now |=> cs_jw_valid &&
      $stable(
      {cs_jw_type, cs_jw_flags, cs_jw_seq, cs_jw_off, cs_jw_len, cs_jw_slot, cs_jw_aux, cs_jw_count,
               cs_jw_mask, cs_jw_tag, cs_jw_retire_cnt, cs_jw_gc_src, cs_jw_gc_dst, cs_jw_gc_tag,
               cs_jw_sum_slots, cs_jw_gc_drop}
  ))
  else $error("record offer changed before it was taken");

  sequenced_with_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      cs_rl_seq_valid == (record_go && cs_jw_type == BZA_REC_COMMIT) &&
      (!cs_rl_seq_valid || cs_rl_seq_slot == cs_jw_slot))
  else $error("cs_rl_seq does not match the commit record handshake");

  sequenced_slot_was_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      cs_rl_seq_valid |-> rl_ready_vec[cs_rl_seq_slot])
  else $error("sequenced slot %0d is not ready", cs_rl_seq_slot);

  no_new_offer_when_frozen :
  assert property (@(posedge clk) disable iff (!rst_n) pw_freeze && cs_jw_valid |-> offered_q || summary)
  else $error("normal record offered while frozen");

  // Release records
  retire_take_available :
  assert property (@(posedge clk) disable iff (!rst_n)
      cs_pt_retire_take_valid |-> cs_pt_retire_take_cnt != 0 && cs_pt_retire_take_cnt <= pt_retire_cnt)
  else $error("%0d retired PPAs taken with %0d unjournaled", cs_pt_retire_take_cnt, pt_retire_cnt);

  rollback_take_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      cs_pt_rollback_take_valid |-> pt_rollback_vec[cs_pt_rollback_take_slot])
  else $error("rollback of slot %0d taken while not ready", cs_pt_rollback_take_slot);

  release_takes_with_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cs_pt_retire_take_valid || cs_pt_rollback_take_valid) |->
      record_go && cs_jw_type == BZA_REC_RELEASE && !summary)
  else $error("release take without its record handshake");

  release_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      cs_jw_valid && cs_jw_type == BZA_REC_RELEASE |->
      int'(cs_jw_len) == 2 + int'(retired) + int'(rolled) + int'(dropped) &&
      int'(retired) == (int'(cs_jw_retire_cnt) + 3) / 4 && (summary || dropped == 0) &&
      cs_jw_aux[31:20] == 0)
  else $error("release record length %0d does not match its sections", cs_jw_len);

  gc_record_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      cs_jw_valid && cs_jw_type == BZA_REC_GC |->
      cs_jw_len == 3 && cs_jw_gc_src != cs_jw_gc_dst && cs_jw_gc_src != BZA_PPA_NONE &&
      cs_jw_gc_dst != BZA_PPA_NONE)
  else $error("GC record with a bad request or length %0d", cs_jw_len);

  // Summary
  int summaries;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) summaries <= 0;
    else if (record_go && summary) summaries <= summaries + 1;
  end

  // An empty summary is skipped, and then none is written
  summary_skip_after_freeze :
  assert property (@(posedge clk) disable iff (!rst_n) cs_summary_skip |-> pw_freeze && summaries == 0)
  else $error("summary skipped before the freeze or after one was written");

  summary_once_after_freeze :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_go && summary |-> pw_freeze && summaries == 0)
  else $error("summary sequenced before the freeze or twice");

  // Offer the summary once the journal writer is idle
  // The wait covers the freeze settling and the GC queue being collected.
  localparam int SUMMARY_BOUND = BZA_GC_QUEUE_DEPTH + 2;
  wire summary_wait = pw_freeze && journal_open_q && !jw_fatal && !cr_fatal && jw_idle &&
      summaries == 0 && !cs_summary_skip && !(cs_jw_valid && !summary);
  int summary_waited;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) summary_waited <= 0;
    else if (summary_wait && !(cs_jw_valid && summary)) summary_waited <= summary_waited + 1;
    else summary_waited <= 0;
  end

  summary_offer_bound :
  assert property (@(posedge clk) disable iff (!rst_n) summary_waited < SUMMARY_BOUND)
  else
    $error("summary not offered within %0d cycles of the journal writer going idle", SUMMARY_BOUND);

  slot_table_port_shared :
  assert property (@(posedge clk) disable iff (!rst_n)
      jw_cs_info_rd_valid |-> pw_freeze && !read_move)
  else $error("summary slot read while the commit pipeline uses the table");

  // Sequence nothing once any unit is fatal
  nothing_sequenced_after_fatal :
  assert property (@(posedge clk) disable iff (!rst_n) cr_fatal |-> !record_go)
  else $error("record sequenced after a fatal error");

  // Sequence numbers and tail
  sequence_follows_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_go && !init_now |=> cs_next_seq == $past(
      cs_jw_seq
  ) + 1'b1 && cs_tail == $past(
      cs_jw_off
  ) + BZA_RING_OFF_W'($past(
      cs_jw_len
  )))
  else $error("sequence number or tail did not advance by one record");

  offer_at_tail :
  assert property (@(posedge clk) disable iff (!rst_n)
      cs_jw_valid |-> cs_jw_seq == cs_next_seq && cs_jw_off == cs_tail)
  else $error("record offered away from the tail");

  // Ring space and apply backlog
  // Only the summary may use the reserve, and nothing reaches the head.
  normal_record_keeps_reserve :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_go && !summary |-> int'(used) + int'(cs_jw_len) + BZA_SUMMARY_RESERVE < BZA_RING_BEATS)
  else
    $error(
        "record of %0d beats at tail %0d enters the reserve of head %0d",
        cs_jw_len,
        cs_tail,
        cr_head_off
    );

  summary_stops_before_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_go && summary |-> int'(used) + int'(cs_jw_len) < BZA_RING_BEATS)
  else $error("summary of %0d beats at tail %0d reaches head %0d", cs_jw_len, cs_tail, cr_head_off);

  backlog_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(cs_backlog) <= BZA_APPLY_BACKLOG &&
      (!(record_go && cs_jw_type != BZA_REC_RELEASE) || int'(cs_backlog) < BZA_APPLY_BACKLOG))
  else $error("apply backlog %0d over its limit", cs_backlog);

  // GC port
  // The checker keeps its own record of the journal start.
  logic started;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) started <= 1'b0;
    else if (init_now) started <= 1'b1;
  end

  gc_closed_until_started :
  assert property (@(posedge clk) disable iff (!rst_n) gc_req_ready |-> started && !rp_busy && !cr_fatal)
  else
    $error("GC request can be taken before the journal started, in replay or after a fatal error");

  // The port is judged on the ring a cycle back, as the intake is.
  logic [BZA_RING_OFF_W-1:0] used_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) used_q <= '0;
    else used_q <= used;
  end

  gc_closed_inside_reserve :
  assert property (@(posedge clk) disable iff (!rst_n)
      gc_req_ready |-> int'(used_q) + BZA_SUMMARY_RESERVE < BZA_RING_BEATS)
  else $error("GC request can be taken with %0d beats of the ring used", used_q);

  gc_closed_when_frozen :
  assert property (@(posedge clk) disable iff (!rst_n) pw_freeze |-> !gc_req_ready)
  else $error("GC request taken after the freeze");

  gc_error_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      cs_gc_err_valid && !ap_cs_gc_err_ready |=> cs_gc_err_valid && $stable(
      cs_gc_err_tag
  ))
  else $error("GC error answer withdrawn or changed before it was taken");

endmodule

bind bza_commit_seq bza_commit_seq_chk u_commit_seq_chk (.*);
