// journal wr (interface stub)

module bza_journal_wr (
    clk,
    rst_n,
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
    jw_sm_rows_rd_valid,
    jw_sm_rows_rd_slot,
    sm_jw_rows,
    jw_sm_new_rd_valid,
    sm_jw_new_rd_ready,
    jw_sm_new_rd_row,
    sm_jw_new_rd_data_valid,
    sm_jw_new_rd_data,
    pt_retire_cnt,
    pt_retire_ppas,
    jw_pt_retire_pop_valid,
    jw_pt_retire_pop_cnt,
    jw_aw_valid,
    ax_jw_aw_ready,
    jw_aw_addr,
    jw_aw_len,
    jw_w_valid,
    ax_jw_w_ready,
    jw_w_data,
    jw_w_last,
    ax_jw_b_valid,
    ax_jw_b_resp,
    cr_jnl_base,
    jw_rl_durable_valid,
    jw_rl_durable_slot,
    jw_cpl_valid,
    ca_jw_cpl_ready,
    jw_cpl_tag,
    jw_cpl_status,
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
    jw_rel_valid,
    ra_jw_rel_ready,
    jw_rel_ppa,
    jw_rel_reason,
    jw_rel_seq,
    jw_slot_free_valid,
    jw_slot_free_slot,
    jw_row_free_valid,
    jw_row_free_row,
    cr_head_off,
    cr_head_seq,
    cr_init,
    jw_durable_seq,
    jw_durable_off,
    jw_fatal,
    jw_cnt_commit
);

`include "bza_params.vh"
`include "bza_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire cs_jw_valid;
  output wire jw_cs_ready;
  input wire [1:0] cs_jw_type;
  input wire [1:0] cs_jw_flags;
  input wire [BZA_SEQ_W-1:0] cs_jw_seq;
  input wire [BZA_RING_OFF_W-1:0] cs_jw_off;
  input wire [BZA_REC_LEN_W-1:0] cs_jw_len;
  input wire [BZA_SLOT_W-1:0] cs_jw_slot;
  input wire [BZA_LPN_W-1:0] cs_jw_aux;
  input wire [BZA_COUNT_W-1:0] cs_jw_count;
  input wire [BZA_CHUNK_MUS-1:0] cs_jw_mask;
  input wire [BZA_HTAG_W-1:0] cs_jw_tag;
  output wire jw_sm_rows_rd_valid;
  output wire [BZA_SLOT_W-1:0] jw_sm_rows_rd_slot;
  input wire [BZA_ROWLIST_W-1:0] sm_jw_rows;
  output wire jw_sm_new_rd_valid;
  input wire sm_jw_new_rd_ready;
  output wire [BZA_ROW_W-1:0] jw_sm_new_rd_row;
  input wire sm_jw_new_rd_data_valid;
  input wire [BZA_ROW_BITS-1:0] sm_jw_new_rd_data;
  input wire [3:0] pt_retire_cnt;
  input wire [255:0] pt_retire_ppas;
  output wire jw_pt_retire_pop_valid;
  output wire [3:0] jw_pt_retire_pop_cnt;
  output wire jw_aw_valid;
  input wire ax_jw_aw_ready;
  output wire [BZA_AXI_ADDR_W-1:0] jw_aw_addr;
  output wire [BZA_AXI_LEN_W-1:0] jw_aw_len;
  output wire jw_w_valid;
  input wire ax_jw_w_ready;
  output wire [BZA_AXI_DATA_W-1:0] jw_w_data;
  output wire jw_w_last;
  input wire ax_jw_b_valid;
  input wire [1:0] ax_jw_b_resp;
  input wire [BZA_AXI_ADDR_W-1:0] cr_jnl_base;
  output wire jw_rl_durable_valid;
  output wire [BZA_SLOT_W-1:0] jw_rl_durable_slot;
  output wire jw_cpl_valid;
  input wire ca_jw_cpl_ready;
  output wire [BZA_HTAG_W-1:0] jw_cpl_tag;
  output wire [2:0] jw_cpl_status;
  output wire jw_ap_valid;
  output wire [1:0] jw_ap_type;
  output wire [BZA_SLOT_W-1:0] jw_ap_slot;
  output wire [BZA_LPN_W-1:0] jw_ap_lpn;
  output wire [BZA_COUNT_W-1:0] jw_ap_count;
  output wire [BZA_CHUNK_MUS-1:0] jw_ap_mask;
  output wire [BZA_SEQ_W-1:0] jw_ap_seq;
  output wire [BZA_RING_OFF_W-1:0] jw_ap_end_off;
  output wire [BZA_PPA_W-1:0] jw_ap_gc_src;
  output wire [BZA_PPA_W-1:0] jw_ap_gc_dst;
  output wire [BZA_GC_TAG_W-1:0] jw_ap_gc_tag;
  output wire jw_rel_valid;
  input wire ra_jw_rel_ready;
  output wire [BZA_PPA_W-1:0] jw_rel_ppa;
  output wire [2:0] jw_rel_reason;
  output wire [BZA_SEQ_W-1:0] jw_rel_seq;
  output wire jw_slot_free_valid;
  output wire [BZA_SLOT_W-1:0] jw_slot_free_slot;
  output wire jw_row_free_valid;
  output wire [BZA_ROW_W-1:0] jw_row_free_row;
  input wire [BZA_RING_OFF_W-1:0] cr_head_off;
  input wire [BZA_SEQ_W-1:0] cr_head_seq;
  input wire cr_init;
  output wire [BZA_SEQ_W-1:0] jw_durable_seq;
  output wire [BZA_RING_OFF_W-1:0] jw_durable_off;
  output wire jw_fatal;
  output wire jw_cnt_commit;

  assign jw_cs_ready = 1'b0;
  assign jw_sm_rows_rd_valid = 1'b0;
  assign jw_sm_rows_rd_slot = {BZA_SLOT_W{1'b0}};
  assign jw_sm_new_rd_valid = 1'b0;
  assign jw_sm_new_rd_row = {BZA_ROW_W{1'b0}};
  assign jw_pt_retire_pop_valid = 1'b0;
  assign jw_pt_retire_pop_cnt = {4{1'b0}};
  assign jw_aw_valid = 1'b0;
  assign jw_aw_addr = {BZA_AXI_ADDR_W{1'b0}};
  assign jw_aw_len = {BZA_AXI_LEN_W{1'b0}};
  assign jw_w_valid = 1'b0;
  assign jw_w_data = {BZA_AXI_DATA_W{1'b0}};
  assign jw_w_last = 1'b0;
  assign jw_rl_durable_valid = 1'b0;
  assign jw_rl_durable_slot = {BZA_SLOT_W{1'b0}};
  assign jw_cpl_valid = 1'b0;
  assign jw_cpl_tag = {BZA_HTAG_W{1'b0}};
  assign jw_cpl_status = {3{1'b0}};
  assign jw_ap_valid = 1'b0;
  assign jw_ap_type = {2{1'b0}};
  assign jw_ap_slot = {BZA_SLOT_W{1'b0}};
  assign jw_ap_lpn = {BZA_LPN_W{1'b0}};
  assign jw_ap_count = {BZA_COUNT_W{1'b0}};
  assign jw_ap_mask = {BZA_CHUNK_MUS{1'b0}};
  assign jw_ap_seq = {BZA_SEQ_W{1'b0}};
  assign jw_ap_end_off = {BZA_RING_OFF_W{1'b0}};
  assign jw_ap_gc_src = {BZA_PPA_W{1'b0}};
  assign jw_ap_gc_dst = {BZA_PPA_W{1'b0}};
  assign jw_ap_gc_tag = {BZA_GC_TAG_W{1'b0}};
  assign jw_rel_valid = 1'b0;
  assign jw_rel_ppa = {BZA_PPA_W{1'b0}};
  assign jw_rel_reason = {3{1'b0}};
  assign jw_rel_seq = {BZA_SEQ_W{1'b0}};
  assign jw_slot_free_valid = 1'b0;
  assign jw_slot_free_slot = {BZA_SLOT_W{1'b0}};
  assign jw_row_free_valid = 1'b0;
  assign jw_row_free_row = {BZA_ROW_W{1'b0}};
  assign jw_durable_seq = {BZA_SEQ_W{1'b0}};
  assign jw_durable_off = {BZA_RING_OFF_W{1'b0}};
  assign jw_fatal = 1'b0;
  assign jw_cnt_commit = 1'b0;

endmodule
