// Program tracker and shadow map test top

`include "bza_params.vh"
`include "bza_defs.vh"

module tb_tracker_top (
    input logic clk,
    input logic rst_n,
    // Intake side
    output logic sm_row_avail,
    output logic [BZA_ROW_W-1:0] sm_row_head,
    input logic in_row_pop,
    input logic in_alloc_valid,
    input logic [BZA_SLOT_W-1:0] in_alloc_slot,
    input logic [BZA_LPN_W-1:0] in_alloc_lpn,
    input logic [BZA_COUNT_W-1:0] in_alloc_count,
    input logic [BZA_HTAG_W-1:0] in_alloc_tag,
    input logic [BZA_ROWLIST_W-1:0] in_alloc_rows,
    output logic pt_job_ready,
    // Row release and read-back
    input logic ap_row_free_valid,
    input logic [BZA_ROW_W-1:0] ap_row_free_row,
    input logic jw_row_free_valid,
    input logic [BZA_ROW_W-1:0] jw_row_free_row,
    output logic sm_err_dfree,
    output logic [BZA_ROWCNT_W-1:0] sm_rows_free,
    input logic jw_sm_new_rd_valid,
    output logic sm_jw_new_rd_ready,
    input logic [BZA_ROW_W-1:0] jw_sm_new_rd_row,
    output logic sm_jw_new_rd_data_valid,
    output logic [BZA_ROW_BITS-1:0] sm_jw_new_rd_data,
    output logic [2*BZA_LANES-1:0] sm_jw_new_rd_state,
    // Flash back end
    input logic grant_valid,
    output logic grant_ready,
    input logic [BZA_PPA_W-1:0] grant_ppa,
    output logic prog_req_valid,
    input logic prog_req_ready,
    output logic [BZA_PPA_W-1:0] prog_req_ppa,
    output logic [BZA_LPN_W-1:0] prog_req_lpn,
    output logic [BZA_HTAG_W-1:0] prog_req_htag,
    output logic [BZA_MU_OFF_W-1:0] prog_req_offset,
    output logic [BZA_PTAG_W-1:0] prog_req_tag,
    input logic prog_cpl_valid,
    output logic prog_cpl_ready,
    input logic [BZA_PTAG_W-1:0] prog_cpl_tag,
    input logic [BZA_PPA_W-1:0] prog_cpl_ppa,
    input logic prog_cpl_status,
    // Range lock, sequencer and journal writer side
    output logic pt_rl_done_valid,
    output logic [BZA_SLOT_W-1:0] pt_rl_done_slot,
    output logic pt_rl_abort_valid,
    output logic [BZA_SLOT_W-1:0] pt_rl_abort_slot,
    input logic pw_freeze,
    input logic [BZA_RETRY_W-1:0] cr_retry_limit,
    output logic [3:0] pt_retire_cnt,
    output logic [255:0] pt_retire_ppas,
    input logic cs_pt_retire_take_valid,
    input logic [3:0] cs_pt_retire_take_cnt,
    input logic jw_pt_retire_pop_valid,
    input logic [3:0] jw_pt_retire_pop_cnt,
    output logic [BZA_SLOTS-1:0] pt_rollback_vec,
    input logic cs_pt_rollback_take_valid,
    input logic [BZA_SLOT_W-1:0] cs_pt_rollback_take_slot,
    output logic pt_err_tag,
    output logic [BZA_PTAG_W-1:0] pt_err_tag_value,
    output logic pt_cnt_prog_fail,
    output logic pt_cnt_retire,
    output logic pt_cnt_abort
);

  // Tracker to shadow map
  logic pt_sm_new_wr_valid;
  logic [BZA_ROW_W-1:0] pt_sm_new_wr_row;
  logic [1:0] pt_sm_new_wr_lane;
  logic [BZA_PPA_W-1:0] pt_sm_new_wr_ppa;
  logic pt_sm_lookup_valid;
  logic [BZA_PTAG_W-1:0] pt_sm_lookup_tag;
  logic [1:0] sm_pt_lookup_state;
  logic pt_sm_cpl_valid;
  logic [BZA_PTAG_W-1:0] pt_sm_cpl_tag;
  logic pt_sm_cpl_pass;

  // Unused shadow map outputs
  logic [BZA_ROW_W-1:0] sm_err_dfree_row;
  logic [BZA_ROWLIST_W-1:0] sm_jw_rows;
  logic [BZA_ROWLIST_W-1:0] sm_ap_rows;
  logic sm_ap_new_rd_ready;
  logic sm_ap_new_rd_data_valid;
  logic [BZA_ROW_BITS-1:0] sm_ap_new_rd_data;
  logic sm_ap_old_rd_data_valid;
  logic [BZA_ROW_BITS-1:0] sm_ap_old_rd_data;

  bza_prog_tracker u_prog_tracker (.*);

  bza_shadow_map u_shadow_map (
      .ap_sm_new_rd_valid(1'b0),
      .ap_sm_new_rd_row('0),
      .rd_sm_old_wr_valid(1'b0),
      .rd_sm_old_wr_row('0),
      .rd_sm_old_wr_data('0),
      .ap_sm_old_rd_valid(1'b0),
      .ap_sm_old_rd_row('0),
      .jw_sm_rows_rd_valid(1'b0),
      .jw_sm_rows_rd_slot('0),
      .ap_sm_rows_rd_valid(1'b0),
      .ap_sm_rows_rd_slot('0),
      .*
  );

endmodule
