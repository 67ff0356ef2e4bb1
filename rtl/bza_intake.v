// intake (interface stub)

module bza_intake (
    clk,
    rst_n,
    desc_valid,
    desc_ready,
    desc_opcode,
    desc_tag,
    desc_lpn,
    desc_count,
    cr_intake_en,
    cr_fatal,
    pw_freeze,
    in_cpl_valid,
    ca_in_cpl_ready,
    in_cpl_tag,
    in_cpl_opcode,
    in_cpl_status,
    ap_slot_free_valid,
    ap_slot_free_slot,
    jw_slot_free_valid,
    jw_slot_free_slot,
    sm_row_avail,
    sm_row_head,
    in_row_pop,
    in_rl_valid,
    rl_in_ready,
    in_rl_slot,
    in_rl_chunk,
    in_rl_mask,
    pt_job_ready,
    rd_pf_ready,
    in_alloc_valid,
    in_alloc_slot,
    in_alloc_lpn,
    in_alloc_count,
    in_alloc_mask,
    in_alloc_tag,
    in_alloc_rows,
    in_rd_valid,
    rd_in_ready,
    in_rd_tag,
    in_rd_lpn,
    in_rd_count,
    in_slots_used,
    in_cnt_write,
    in_cnt_read,
    in_err_invalid,
    in_err_tag
);

`include "bza_params.vh"
`include "bza_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire desc_valid;
  output wire desc_ready;
  input wire desc_opcode;
  input wire [BZA_HTAG_W-1:0] desc_tag;
  input wire [BZA_LPN_W-1:0] desc_lpn;
  input wire [BZA_COUNT_W-1:0] desc_count;
  input wire cr_intake_en;
  input wire cr_fatal;
  input wire pw_freeze;
  output wire in_cpl_valid;
  input wire ca_in_cpl_ready;
  output wire [BZA_HTAG_W-1:0] in_cpl_tag;
  output wire in_cpl_opcode;
  output wire [2:0] in_cpl_status;
  input wire ap_slot_free_valid;
  input wire [BZA_SLOT_W-1:0] ap_slot_free_slot;
  input wire jw_slot_free_valid;
  input wire [BZA_SLOT_W-1:0] jw_slot_free_slot;
  input wire sm_row_avail;
  input wire [BZA_ROW_W-1:0] sm_row_head;
  output wire in_row_pop;
  output wire in_rl_valid;
  input wire rl_in_ready;
  output wire [BZA_SLOT_W-1:0] in_rl_slot;
  output wire [BZA_CHUNK_W-1:0] in_rl_chunk;
  output wire [BZA_CHUNK_MUS-1:0] in_rl_mask;
  input wire pt_job_ready;
  input wire rd_pf_ready;
  output wire in_alloc_valid;
  output wire [BZA_SLOT_W-1:0] in_alloc_slot;
  output wire [BZA_LPN_W-1:0] in_alloc_lpn;
  output wire [BZA_COUNT_W-1:0] in_alloc_count;
  output wire [BZA_CHUNK_MUS-1:0] in_alloc_mask;
  output wire [BZA_HTAG_W-1:0] in_alloc_tag;
  output wire [BZA_ROWLIST_W-1:0] in_alloc_rows;
  output wire in_rd_valid;
  input wire rd_in_ready;
  output wire [BZA_HTAG_W-1:0] in_rd_tag;
  output wire [BZA_LPN_W-1:0] in_rd_lpn;
  output wire [BZA_COUNT_W-1:0] in_rd_count;
  output wire [6:0] in_slots_used;
  output wire in_cnt_write;
  output wire in_cnt_read;
  output wire in_err_invalid;
  output wire [BZA_HTAG_W-1:0] in_err_tag;

  assign desc_ready = 1'b0;
  assign in_cpl_valid = 1'b0;
  assign in_cpl_tag = {BZA_HTAG_W{1'b0}};
  assign in_cpl_opcode = 1'b0;
  assign in_cpl_status = {3{1'b0}};
  assign in_row_pop = 1'b0;
  assign in_rl_valid = 1'b0;
  assign in_rl_slot = {BZA_SLOT_W{1'b0}};
  assign in_rl_chunk = {BZA_CHUNK_W{1'b0}};
  assign in_rl_mask = {BZA_CHUNK_MUS{1'b0}};
  assign in_alloc_valid = 1'b0;
  assign in_alloc_slot = {BZA_SLOT_W{1'b0}};
  assign in_alloc_lpn = {BZA_LPN_W{1'b0}};
  assign in_alloc_count = {BZA_COUNT_W{1'b0}};
  assign in_alloc_mask = {BZA_CHUNK_MUS{1'b0}};
  assign in_alloc_tag = {BZA_HTAG_W{1'b0}};
  assign in_alloc_rows = {BZA_ROWLIST_W{1'b0}};
  assign in_rd_valid = 1'b0;
  assign in_rd_tag = {BZA_HTAG_W{1'b0}};
  assign in_rd_lpn = {BZA_LPN_W{1'b0}};
  assign in_rd_count = {BZA_COUNT_W{1'b0}};
  assign in_slots_used = {7{1'b0}};
  assign in_cnt_write = 1'b0;
  assign in_cnt_read = 1'b0;
  assign in_err_invalid = 1'b0;
  assign in_err_tag = {BZA_HTAG_W{1'b0}};

endmodule
