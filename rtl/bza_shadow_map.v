// shadow map (interface stub)

module bza_shadow_map (
    clk,
    rst_n,
    sm_row_avail,
    sm_row_head,
    in_row_pop,
    ap_row_free_valid,
    ap_row_free_row,
    jw_row_free_valid,
    jw_row_free_row,
    sm_err_dfree,
    sm_err_dfree_row,
    sm_rows_free,
    in_alloc_valid,
    in_alloc_slot,
    in_alloc_rows,
    jw_sm_rows_rd_valid,
    jw_sm_rows_rd_slot,
    sm_jw_rows,
    ap_sm_rows_rd_valid,
    ap_sm_rows_rd_slot,
    sm_ap_rows,
    pt_sm_new_wr_valid,
    pt_sm_new_wr_row,
    pt_sm_new_wr_lane,
    pt_sm_new_wr_ppa,
    jw_sm_new_rd_valid,
    sm_jw_new_rd_ready,
    jw_sm_new_rd_row,
    sm_jw_new_rd_data_valid,
    sm_jw_new_rd_data,
    ap_sm_new_rd_valid,
    sm_ap_new_rd_ready,
    ap_sm_new_rd_row,
    sm_ap_new_rd_data_valid,
    sm_ap_new_rd_data,
    rd_sm_old_wr_valid,
    rd_sm_old_wr_row,
    rd_sm_old_wr_data,
    ap_sm_old_rd_valid,
    ap_sm_old_rd_row,
    sm_ap_old_rd_data_valid,
    sm_ap_old_rd_data,
    pt_sm_lookup_valid,
    pt_sm_lookup_tag,
    sm_pt_lookup_state,
    pt_sm_cpl_valid,
    pt_sm_cpl_tag,
    pt_sm_cpl_pass
);

`include "bza_params.vh"
`include "bza_defs.vh"

  input wire clk;
  input wire rst_n;
  output wire sm_row_avail;
  output wire [BZA_ROW_W-1:0] sm_row_head;
  input wire in_row_pop;
  input wire ap_row_free_valid;
  input wire [BZA_ROW_W-1:0] ap_row_free_row;
  input wire jw_row_free_valid;
  input wire [BZA_ROW_W-1:0] jw_row_free_row;
  output wire sm_err_dfree;
  output wire [BZA_ROW_W-1:0] sm_err_dfree_row;
  output wire [BZA_ROWCNT_W-1:0] sm_rows_free;
  input wire in_alloc_valid;
  input wire [BZA_SLOT_W-1:0] in_alloc_slot;
  input wire [BZA_ROWLIST_W-1:0] in_alloc_rows;
  input wire jw_sm_rows_rd_valid;
  input wire [BZA_SLOT_W-1:0] jw_sm_rows_rd_slot;
  output wire [BZA_ROWLIST_W-1:0] sm_jw_rows;
  input wire ap_sm_rows_rd_valid;
  input wire [BZA_SLOT_W-1:0] ap_sm_rows_rd_slot;
  output wire [BZA_ROWLIST_W-1:0] sm_ap_rows;
  input wire pt_sm_new_wr_valid;
  input wire [BZA_ROW_W-1:0] pt_sm_new_wr_row;
  input wire [1:0] pt_sm_new_wr_lane;
  input wire [BZA_PPA_W-1:0] pt_sm_new_wr_ppa;
  input wire jw_sm_new_rd_valid;
  output wire sm_jw_new_rd_ready;
  input wire [BZA_ROW_W-1:0] jw_sm_new_rd_row;
  output wire sm_jw_new_rd_data_valid;
  output wire [BZA_ROW_BITS-1:0] sm_jw_new_rd_data;
  input wire ap_sm_new_rd_valid;
  output wire sm_ap_new_rd_ready;
  input wire [BZA_ROW_W-1:0] ap_sm_new_rd_row;
  output wire sm_ap_new_rd_data_valid;
  output wire [BZA_ROW_BITS-1:0] sm_ap_new_rd_data;
  input wire rd_sm_old_wr_valid;
  input wire [BZA_ROW_W-1:0] rd_sm_old_wr_row;
  input wire [BZA_ROW_BITS-1:0] rd_sm_old_wr_data;
  input wire ap_sm_old_rd_valid;
  input wire [BZA_ROW_W-1:0] ap_sm_old_rd_row;
  output wire sm_ap_old_rd_data_valid;
  output wire [BZA_ROW_BITS-1:0] sm_ap_old_rd_data;
  input wire pt_sm_lookup_valid;
  input wire [BZA_PTAG_W-1:0] pt_sm_lookup_tag;
  output wire [1:0] sm_pt_lookup_state;
  input wire pt_sm_cpl_valid;
  input wire [BZA_PTAG_W-1:0] pt_sm_cpl_tag;
  input wire pt_sm_cpl_pass;

  assign sm_row_avail = 1'b0;
  assign sm_row_head = {BZA_ROW_W{1'b0}};
  assign sm_err_dfree = 1'b0;
  assign sm_err_dfree_row = {BZA_ROW_W{1'b0}};
  assign sm_rows_free = {BZA_ROWCNT_W{1'b0}};
  assign sm_jw_rows = {BZA_ROWLIST_W{1'b0}};
  assign sm_ap_rows = {BZA_ROWLIST_W{1'b0}};
  assign sm_jw_new_rd_ready = 1'b0;
  assign sm_jw_new_rd_data_valid = 1'b0;
  assign sm_jw_new_rd_data = {BZA_ROW_BITS{1'b0}};
  assign sm_ap_new_rd_ready = 1'b0;
  assign sm_ap_new_rd_data_valid = 1'b0;
  assign sm_ap_new_rd_data = {BZA_ROW_BITS{1'b0}};
  assign sm_ap_old_rd_data_valid = 1'b0;
  assign sm_ap_old_rd_data = {BZA_ROW_BITS{1'b0}};
  assign sm_pt_lookup_state = {2{1'b0}};

endmodule
