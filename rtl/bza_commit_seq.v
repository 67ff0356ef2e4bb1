// commit seq (interface stub)

module bza_commit_seq (
    clk,
    rst_n,
    in_alloc_valid,
    in_alloc_slot,
    in_alloc_lpn,
    in_alloc_count,
    in_alloc_mask,
    in_alloc_tag,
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
    cr_head_off,
    cr_head_seq,
    cr_init,
    ap_applied_valid,
    pw_freeze,
    cs_tail,
    cs_next_seq,
    cs_backlog,
    cs_cnt_ring_stall,
    gc_req_valid,
    gc_req_ready,
    gc_req_tag,
    gc_req_lpn,
    gc_req_src_ppa,
    gc_req_dst_ppa
);

`include "bza_params.vh"
`include "bza_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire in_alloc_valid;
  input wire [BZA_SLOT_W-1:0] in_alloc_slot;
  input wire [BZA_LPN_W-1:0] in_alloc_lpn;
  input wire [BZA_COUNT_W-1:0] in_alloc_count;
  input wire [BZA_CHUNK_MUS-1:0] in_alloc_mask;
  input wire [BZA_HTAG_W-1:0] in_alloc_tag;
  input wire [BZA_SLOTS-1:0] rl_ready_vec;
  output wire cs_rl_seq_valid;
  output wire [BZA_SLOT_W-1:0] cs_rl_seq_slot;
  input wire [3:0] pt_retire_cnt;
  input wire [BZA_SLOTS-1:0] pt_rollback_vec;
  output wire cs_pt_retire_take_valid;
  output wire [3:0] cs_pt_retire_take_cnt;
  output wire cs_pt_rollback_take_valid;
  output wire [BZA_SLOT_W-1:0] cs_pt_rollback_take_slot;
  output wire cs_jw_valid;
  input wire jw_cs_ready;
  output wire [1:0] cs_jw_type;
  output wire [1:0] cs_jw_flags;
  output wire [BZA_SEQ_W-1:0] cs_jw_seq;
  output wire [BZA_RING_OFF_W-1:0] cs_jw_off;
  output wire [BZA_REC_LEN_W-1:0] cs_jw_len;
  output wire [BZA_SLOT_W-1:0] cs_jw_slot;
  output wire [BZA_LPN_W-1:0] cs_jw_aux;
  output wire [BZA_COUNT_W-1:0] cs_jw_count;
  output wire [BZA_CHUNK_MUS-1:0] cs_jw_mask;
  output wire [BZA_HTAG_W-1:0] cs_jw_tag;
  input wire [BZA_RING_OFF_W-1:0] cr_head_off;
  input wire [BZA_SEQ_W-1:0] cr_head_seq;
  input wire cr_init;
  input wire ap_applied_valid;
  input wire pw_freeze;
  output wire [BZA_RING_OFF_W-1:0] cs_tail;
  output wire [BZA_SEQ_W-1:0] cs_next_seq;
  output wire [4:0] cs_backlog;
  output wire cs_cnt_ring_stall;
  input wire gc_req_valid;
  output wire gc_req_ready;
  input wire [BZA_GC_TAG_W-1:0] gc_req_tag;
  input wire [BZA_LPN_W-1:0] gc_req_lpn;
  input wire [BZA_PPA_W-1:0] gc_req_src_ppa;
  input wire [BZA_PPA_W-1:0] gc_req_dst_ppa;

  assign cs_rl_seq_valid = 1'b0;
  assign cs_rl_seq_slot = {BZA_SLOT_W{1'b0}};
  assign cs_pt_retire_take_valid = 1'b0;
  assign cs_pt_retire_take_cnt = {4{1'b0}};
  assign cs_pt_rollback_take_valid = 1'b0;
  assign cs_pt_rollback_take_slot = {BZA_SLOT_W{1'b0}};
  assign cs_jw_valid = 1'b0;
  assign cs_jw_type = {2{1'b0}};
  assign cs_jw_flags = {2{1'b0}};
  assign cs_jw_seq = {BZA_SEQ_W{1'b0}};
  assign cs_jw_off = {BZA_RING_OFF_W{1'b0}};
  assign cs_jw_len = {BZA_REC_LEN_W{1'b0}};
  assign cs_jw_slot = {BZA_SLOT_W{1'b0}};
  assign cs_jw_aux = {BZA_LPN_W{1'b0}};
  assign cs_jw_count = {BZA_COUNT_W{1'b0}};
  assign cs_jw_mask = {BZA_CHUNK_MUS{1'b0}};
  assign cs_jw_tag = {BZA_HTAG_W{1'b0}};
  assign cs_tail = {BZA_RING_OFF_W{1'b0}};
  assign cs_next_seq = {BZA_SEQ_W{1'b0}};
  assign cs_backlog = {5{1'b0}};
  assign cs_cnt_ring_stall = 1'b0;
  assign gc_req_ready = 1'b0;

endmodule
