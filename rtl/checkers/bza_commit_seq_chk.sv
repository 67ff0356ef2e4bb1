// Commit sequencer checker

module bza_commit_seq_chk (
    clk,
    rst_n,
    rl_ready_vec,
    cs_rl_seq_valid,
    cs_rl_seq_slot,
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
    cr_head_off,
    cr_init,
    pw_freeze,
    offered_q,
    cs_tail,
    cs_next_seq,
    cs_backlog,
    gc_req_ready
);

  `include "bza_params.vh"

  input logic clk;
  input logic rst_n;
  input logic [BZA_SLOTS-1:0] rl_ready_vec;
  input logic cs_rl_seq_valid;
  input logic [BZA_SLOT_W-1:0] cs_rl_seq_slot;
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
  input logic [BZA_RING_OFF_W-1:0] cr_head_off;
  input logic cr_init;
  input logic pw_freeze;
  input logic offered_q;
  input logic [BZA_RING_OFF_W-1:0] cs_tail;
  input logic [BZA_SEQ_W-1:0] cs_next_seq;
  input logic [4:0] cs_backlog;
  input logic gc_req_ready;

  wire record_go = cs_jw_valid && jw_cs_ready;
  wire [BZA_RING_OFF_W-1:0] used = cs_tail - cr_head_off;

  // Record offer handshake
  record_offer_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      cs_jw_valid && !jw_cs_ready && !cr_init |=> cs_jw_valid &&
      $stable(
      {cs_jw_type, cs_jw_flags, cs_jw_seq, cs_jw_off, cs_jw_len, cs_jw_slot,
               cs_jw_aux, cs_jw_count, cs_jw_mask, cs_jw_tag}
  ))
  else $error("record offer changed before it was taken");

  sequenced_with_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      cs_rl_seq_valid == record_go && (!cs_rl_seq_valid || cs_rl_seq_slot == cs_jw_slot))
  else $error("cs_rl_seq does not match the record handshake");

  sequenced_slot_was_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      cs_rl_seq_valid |-> rl_ready_vec[cs_rl_seq_slot])
  else $error("sequenced slot %0d is not ready", cs_rl_seq_slot);

  no_new_offer_when_frozen :
  assert property (@(posedge clk) disable iff (!rst_n) pw_freeze && cs_jw_valid |-> offered_q)
  else $error("record offered while frozen");

  // Sequence numbers and tail
  sequence_follows_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_go && !cr_init |=> cs_next_seq == $past(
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
  ring_keeps_reserve :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(used) + BZA_SUMMARY_RESERVE < BZA_RING_BEATS)
  else $error("tail %0d is within the summary reserve of head %0d", cs_tail, cr_head_off);

  backlog_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(cs_backlog) <= BZA_APPLY_BACKLOG && (!record_go || int'(cs_backlog) < BZA_APPLY_BACKLOG))
  else $error("apply backlog %0d over its limit", cs_backlog);

  gc_port_closed :
  assert property (@(posedge clk) disable iff (!rst_n) !gc_req_ready)
  else $error("GC request taken before GC records are built");

endmodule

bind bza_commit_seq bza_commit_seq_chk u_commit_seq_chk (.*);
