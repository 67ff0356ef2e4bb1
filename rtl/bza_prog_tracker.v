// prog tracker (interface stub)

module bza_prog_tracker (
    clk,
    rst_n,
    in_alloc_valid,
    in_alloc_slot,
    in_alloc_lpn,
    in_alloc_count,
    in_alloc_tag,
    in_alloc_rows,
    pt_job_ready,
    grant_valid,
    grant_ready,
    grant_ppa,
    prog_req_valid,
    prog_req_ready,
    prog_req_ppa,
    prog_req_lpn,
    prog_req_htag,
    prog_req_offset,
    prog_req_tag,
    prog_cpl_valid,
    prog_cpl_ready,
    prog_cpl_tag,
    prog_cpl_ppa,
    prog_cpl_status,
    pt_sm_new_wr_valid,
    pt_sm_new_wr_row,
    pt_sm_new_wr_lane,
    pt_sm_new_wr_ppa,
    pt_sm_lookup_valid,
    pt_sm_lookup_tag,
    sm_pt_lookup_state,
    pt_sm_cpl_valid,
    pt_sm_cpl_tag,
    pt_sm_cpl_pass,
    pt_rl_done_valid,
    pt_rl_done_slot,
    pt_rl_abort_valid,
    pt_rl_abort_slot,
    pw_freeze,
    cr_retry_limit,
    pt_retire_cnt,
    pt_retire_ppas,
    cs_pt_retire_take_valid,
    cs_pt_retire_take_cnt,
    jw_pt_retire_pop_valid,
    jw_pt_retire_pop_cnt,
    pt_rollback_vec,
    cs_pt_rollback_take_valid,
    cs_pt_rollback_take_slot,
    pt_err_tag,
    pt_err_tag_value,
    pt_cnt_prog_fail,
    pt_cnt_retire,
    pt_cnt_abort
);

`include "bza_params.vh"
`include "bza_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire in_alloc_valid;
  input wire [BZA_SLOT_W-1:0] in_alloc_slot;
  input wire [BZA_LPN_W-1:0] in_alloc_lpn;
  input wire [BZA_COUNT_W-1:0] in_alloc_count;
  input wire [BZA_HTAG_W-1:0] in_alloc_tag;
  input wire [BZA_ROWLIST_W-1:0] in_alloc_rows;
  output wire pt_job_ready;
  input wire grant_valid;
  output wire grant_ready;
  input wire [BZA_PPA_W-1:0] grant_ppa;
  output wire prog_req_valid;
  input wire prog_req_ready;
  output wire [BZA_PPA_W-1:0] prog_req_ppa;
  output wire [BZA_LPN_W-1:0] prog_req_lpn;
  output wire [BZA_HTAG_W-1:0] prog_req_htag;
  output wire [BZA_MU_OFF_W-1:0] prog_req_offset;
  output wire [BZA_PTAG_W-1:0] prog_req_tag;
  input wire prog_cpl_valid;
  output wire prog_cpl_ready;
  input wire [BZA_PTAG_W-1:0] prog_cpl_tag;
  input wire [BZA_PPA_W-1:0] prog_cpl_ppa;
  input wire prog_cpl_status;
  output wire pt_sm_new_wr_valid;
  output wire [BZA_ROW_W-1:0] pt_sm_new_wr_row;
  output wire [1:0] pt_sm_new_wr_lane;
  output wire [BZA_PPA_W-1:0] pt_sm_new_wr_ppa;
  output wire pt_sm_lookup_valid;
  output wire [BZA_PTAG_W-1:0] pt_sm_lookup_tag;
  input wire [1:0] sm_pt_lookup_state;
  output wire pt_sm_cpl_valid;
  output wire [BZA_PTAG_W-1:0] pt_sm_cpl_tag;
  output wire pt_sm_cpl_pass;
  output wire pt_rl_done_valid;
  output wire [BZA_SLOT_W-1:0] pt_rl_done_slot;
  output wire pt_rl_abort_valid;
  output wire [BZA_SLOT_W-1:0] pt_rl_abort_slot;
  input wire pw_freeze;
  input wire [BZA_RETRY_W-1:0] cr_retry_limit;
  output wire [3:0] pt_retire_cnt;
  output wire [255:0] pt_retire_ppas;
  input wire cs_pt_retire_take_valid;
  input wire [3:0] cs_pt_retire_take_cnt;
  input wire jw_pt_retire_pop_valid;
  input wire [3:0] jw_pt_retire_pop_cnt;
  output wire [BZA_SLOTS-1:0] pt_rollback_vec;
  input wire cs_pt_rollback_take_valid;
  input wire [BZA_SLOT_W-1:0] cs_pt_rollback_take_slot;
  output wire pt_err_tag;
  output wire [BZA_PTAG_W-1:0] pt_err_tag_value;
  output wire pt_cnt_prog_fail;
  output wire pt_cnt_retire;
  output wire pt_cnt_abort;

  assign pt_job_ready = 1'b0;
  assign grant_ready = 1'b0;
  assign prog_req_valid = 1'b0;
  assign prog_req_ppa = {BZA_PPA_W{1'b0}};
  assign prog_req_lpn = {BZA_LPN_W{1'b0}};
  assign prog_req_htag = {BZA_HTAG_W{1'b0}};
  assign prog_req_offset = {BZA_MU_OFF_W{1'b0}};
  assign prog_req_tag = {BZA_PTAG_W{1'b0}};
  assign prog_cpl_ready = 1'b0;
  assign pt_sm_new_wr_valid = 1'b0;
  assign pt_sm_new_wr_row = {BZA_ROW_W{1'b0}};
  assign pt_sm_new_wr_lane = {2{1'b0}};
  assign pt_sm_new_wr_ppa = {BZA_PPA_W{1'b0}};
  assign pt_sm_lookup_valid = 1'b0;
  assign pt_sm_lookup_tag = {BZA_PTAG_W{1'b0}};
  assign pt_sm_cpl_valid = 1'b0;
  assign pt_sm_cpl_tag = {BZA_PTAG_W{1'b0}};
  assign pt_sm_cpl_pass = 1'b0;
  assign pt_rl_done_valid = 1'b0;
  assign pt_rl_done_slot = {BZA_SLOT_W{1'b0}};
  assign pt_rl_abort_valid = 1'b0;
  assign pt_rl_abort_slot = {BZA_SLOT_W{1'b0}};
  assign pt_retire_cnt = {4{1'b0}};
  assign pt_retire_ppas = {256{1'b0}};
  assign pt_rollback_vec = {BZA_SLOTS{1'b0}};
  assign pt_err_tag = 1'b0;
  assign pt_err_tag_value = {BZA_PTAG_W{1'b0}};
  assign pt_cnt_prog_fail = 1'b0;
  assign pt_cnt_retire = 1'b0;
  assign pt_cnt_abort = 1'b0;

endmodule
