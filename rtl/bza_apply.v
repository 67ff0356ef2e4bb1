// apply (interface stub)

module bza_apply (
    clk,
    rst_n,
    jw_ap_valid,
    jw_ap_type,
    jw_ap_slot,
    jw_ap_lpn,
    jw_ap_count,
    jw_ap_mask,
    jw_ap_seq,
    jw_ap_end_off,
    jw_ap_gc_src,
    jw_ap_gc_dst,
    jw_ap_gc_tag,
    ap_rl_valid,
    rl_ap_ready,
    ap_rl_unlock,
    ap_rl_gc,
    ap_rl_slot,
    ap_rl_chunk,
    ap_rl_mask,
    ap_rl_win,
    rl_ap_rsp_valid,
    rl_ap_rsp_grant,
    rl_ap_rsp_win,
    rl_ap_rsp_stale,
    ap_sm_rows_rd_valid,
    ap_sm_rows_rd_slot,
    sm_ap_rows,
    ap_sm_new_rd_valid,
    sm_ap_new_rd_ready,
    ap_sm_new_rd_row,
    sm_ap_new_rd_data_valid,
    sm_ap_new_rd_data,
    ap_sm_old_rd_valid,
    ap_sm_old_rd_row,
    sm_ap_old_rd_data_valid,
    sm_ap_old_rd_data,
    ap_row_free_valid,
    ap_row_free_row,
    ap_aw_valid,
    ax_ap_aw_ready,
    ap_aw_addr,
    ap_aw_len,
    ap_w_valid,
    ax_ap_w_ready,
    ap_w_data,
    ap_w_strb,
    ap_w_last,
    ax_ap_b_valid,
    ax_ap_b_resp,
    ap_ar_valid,
    ax_ap_ar_ready,
    ap_ar_addr,
    ap_ar_len,
    ap_ar_rtag,
    ax_ap_r_valid,
    ax_ap_r_data,
    ax_ap_r_resp,
    ax_ap_r_last,
    ax_ap_r_rtag,
    ap_rel_valid,
    ra_ap_rel_ready,
    ap_rel_ppa,
    ap_rel_reason,
    ap_rel_seq,
    ap_gc_rsp_valid,
    gc_rsp_ready,
    ap_gc_rsp_tag,
    ap_gc_rsp_result,
    ap_slot_free_valid,
    ap_slot_free_slot,
    ap_applied_valid,
    ap_applied_seq,
    ap_applied_off,
    cr_l2p_base,
    cr_apply_pause,
    pw_freeze,
    ap_paused,
    ap_cnt_fwd,
    ap_cnt_reread
);

`include "bza_params.vh"
`include "bza_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire jw_ap_valid;
  input wire [1:0] jw_ap_type;
  input wire [BZA_SLOT_W-1:0] jw_ap_slot;
  input wire [BZA_LPN_W-1:0] jw_ap_lpn;
  input wire [BZA_COUNT_W-1:0] jw_ap_count;
  input wire [BZA_CHUNK_MUS-1:0] jw_ap_mask;
  input wire [BZA_SEQ_W-1:0] jw_ap_seq;
  input wire [BZA_RING_OFF_W-1:0] jw_ap_end_off;
  input wire [BZA_PPA_W-1:0] jw_ap_gc_src;
  input wire [BZA_PPA_W-1:0] jw_ap_gc_dst;
  input wire [BZA_GC_TAG_W-1:0] jw_ap_gc_tag;
  output wire ap_rl_valid;
  input wire rl_ap_ready;
  output wire ap_rl_unlock;
  output wire ap_rl_gc;
  output wire [BZA_SLOT_W-1:0] ap_rl_slot;
  output wire [BZA_CHUNK_W-1:0] ap_rl_chunk;
  output wire [BZA_CHUNK_MUS-1:0] ap_rl_mask;
  output wire [BZA_WIN_W-1:0] ap_rl_win;
  input wire rl_ap_rsp_valid;
  input wire rl_ap_rsp_grant;
  input wire [BZA_WIN_W-1:0] rl_ap_rsp_win;
  input wire [BZA_CHUNK_MUS-1:0] rl_ap_rsp_stale;
  output wire ap_sm_rows_rd_valid;
  output wire [BZA_SLOT_W-1:0] ap_sm_rows_rd_slot;
  input wire [BZA_ROWLIST_W-1:0] sm_ap_rows;
  output wire ap_sm_new_rd_valid;
  input wire sm_ap_new_rd_ready;
  output wire [BZA_ROW_W-1:0] ap_sm_new_rd_row;
  input wire sm_ap_new_rd_data_valid;
  input wire [BZA_ROW_BITS-1:0] sm_ap_new_rd_data;
  output wire ap_sm_old_rd_valid;
  output wire [BZA_ROW_W-1:0] ap_sm_old_rd_row;
  input wire sm_ap_old_rd_data_valid;
  input wire [BZA_ROW_BITS-1:0] sm_ap_old_rd_data;
  output wire ap_row_free_valid;
  output wire [BZA_ROW_W-1:0] ap_row_free_row;
  output wire ap_aw_valid;
  input wire ax_ap_aw_ready;
  output wire [BZA_AXI_ADDR_W-1:0] ap_aw_addr;
  output wire [BZA_AXI_LEN_W-1:0] ap_aw_len;
  output wire ap_w_valid;
  input wire ax_ap_w_ready;
  output wire [BZA_AXI_DATA_W-1:0] ap_w_data;
  output wire [BZA_AXI_STRB_W-1:0] ap_w_strb;
  output wire ap_w_last;
  input wire ax_ap_b_valid;
  input wire [1:0] ax_ap_b_resp;
  output wire ap_ar_valid;
  input wire ax_ap_ar_ready;
  output wire [BZA_AXI_ADDR_W-1:0] ap_ar_addr;
  output wire [BZA_AXI_LEN_W-1:0] ap_ar_len;
  output wire [BZA_RTAG_W-1:0] ap_ar_rtag;
  input wire ax_ap_r_valid;
  input wire [BZA_AXI_DATA_W-1:0] ax_ap_r_data;
  input wire [1:0] ax_ap_r_resp;
  input wire ax_ap_r_last;
  input wire [BZA_RTAG_W-1:0] ax_ap_r_rtag;
  output wire ap_rel_valid;
  input wire ra_ap_rel_ready;
  output wire [BZA_PPA_W-1:0] ap_rel_ppa;
  output wire [2:0] ap_rel_reason;
  output wire [BZA_SEQ_W-1:0] ap_rel_seq;
  output wire ap_gc_rsp_valid;
  input wire gc_rsp_ready;
  output wire [BZA_GC_TAG_W-1:0] ap_gc_rsp_tag;
  output wire [1:0] ap_gc_rsp_result;
  output wire ap_slot_free_valid;
  output wire [BZA_SLOT_W-1:0] ap_slot_free_slot;
  output wire ap_applied_valid;
  output wire [BZA_SEQ_W-1:0] ap_applied_seq;
  output wire [BZA_RING_OFF_W-1:0] ap_applied_off;
  input wire [BZA_AXI_ADDR_W-1:0] cr_l2p_base;
  input wire cr_apply_pause;
  input wire pw_freeze;
  output wire ap_paused;
  output wire ap_cnt_fwd;
  output wire ap_cnt_reread;

  assign ap_rl_valid = 1'b0;
  assign ap_rl_unlock = 1'b0;
  assign ap_rl_gc = 1'b0;
  assign ap_rl_slot = {BZA_SLOT_W{1'b0}};
  assign ap_rl_chunk = {BZA_CHUNK_W{1'b0}};
  assign ap_rl_mask = {BZA_CHUNK_MUS{1'b0}};
  assign ap_rl_win = {BZA_WIN_W{1'b0}};
  assign ap_sm_rows_rd_valid = 1'b0;
  assign ap_sm_rows_rd_slot = {BZA_SLOT_W{1'b0}};
  assign ap_sm_new_rd_valid = 1'b0;
  assign ap_sm_new_rd_row = {BZA_ROW_W{1'b0}};
  assign ap_sm_old_rd_valid = 1'b0;
  assign ap_sm_old_rd_row = {BZA_ROW_W{1'b0}};
  assign ap_row_free_valid = 1'b0;
  assign ap_row_free_row = {BZA_ROW_W{1'b0}};
  assign ap_aw_valid = 1'b0;
  assign ap_aw_addr = {BZA_AXI_ADDR_W{1'b0}};
  assign ap_aw_len = {BZA_AXI_LEN_W{1'b0}};
  assign ap_w_valid = 1'b0;
  assign ap_w_data = {BZA_AXI_DATA_W{1'b0}};
  assign ap_w_strb = {BZA_AXI_STRB_W{1'b0}};
  assign ap_w_last = 1'b0;
  assign ap_ar_valid = 1'b0;
  assign ap_ar_addr = {BZA_AXI_ADDR_W{1'b0}};
  assign ap_ar_len = {BZA_AXI_LEN_W{1'b0}};
  assign ap_ar_rtag = {BZA_RTAG_W{1'b0}};
  assign ap_rel_valid = 1'b0;
  assign ap_rel_ppa = {BZA_PPA_W{1'b0}};
  assign ap_rel_reason = {3{1'b0}};
  assign ap_rel_seq = {BZA_SEQ_W{1'b0}};
  assign ap_gc_rsp_valid = 1'b0;
  assign ap_gc_rsp_tag = {BZA_GC_TAG_W{1'b0}};
  assign ap_gc_rsp_result = {2{1'b0}};
  assign ap_slot_free_valid = 1'b0;
  assign ap_slot_free_slot = {BZA_SLOT_W{1'b0}};
  assign ap_applied_valid = 1'b0;
  assign ap_applied_seq = {BZA_SEQ_W{1'b0}};
  assign ap_applied_off = {BZA_RING_OFF_W{1'b0}};
  assign ap_paused = 1'b0;
  assign ap_cnt_fwd = 1'b0;
  assign ap_cnt_reread = 1'b0;

endmodule
