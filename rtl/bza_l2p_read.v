// l2p read (interface stub)

module bza_l2p_read (
    clk,
    rst_n,
    in_rd_valid,
    rd_in_ready,
    in_rd_tag,
    in_rd_lpn,
    in_rd_count,
    in_alloc_valid,
    in_alloc_slot,
    in_alloc_lpn,
    in_alloc_count,
    in_alloc_rows,
    rd_pf_ready,
    rd_rl_valid,
    rl_rd_ready,
    rd_rl_unlock,
    rd_rl_class,
    rd_rl_slot,
    rd_rl_chunk,
    rd_rl_mask,
    rd_rl_lock,
    rl_rd_rsp_valid,
    rl_rd_rsp_grant,
    rl_rd_rsp_lock,
    rd_ar_valid,
    ax_rd_ar_ready,
    rd_ar_addr,
    rd_ar_len,
    rd_ar_rtag,
    ax_rd_r_valid,
    ax_rd_r_data,
    ax_rd_r_resp,
    ax_rd_r_last,
    ax_rd_r_rtag,
    rd_sm_old_wr_valid,
    rd_sm_old_wr_row,
    rd_sm_old_wr_data,
    rd_cpl_valid,
    ca_rd_cpl_ready,
    rd_cpl_tag,
    rd_cpl_status,
    rd_cpl_ppas,
    rd_cpl_mask,
    rd_cpl_last,
    cr_l2p_base,
    pw_freeze,
    rd_err_axi,
    rd_err_tag
);

`include "bza_params.vh"
`include "bza_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire in_rd_valid;
  output wire rd_in_ready;
  input wire [BZA_HTAG_W-1:0] in_rd_tag;
  input wire [BZA_LPN_W-1:0] in_rd_lpn;
  input wire [BZA_COUNT_W-1:0] in_rd_count;
  input wire in_alloc_valid;
  input wire [BZA_SLOT_W-1:0] in_alloc_slot;
  input wire [BZA_LPN_W-1:0] in_alloc_lpn;
  input wire [BZA_COUNT_W-1:0] in_alloc_count;
  input wire [BZA_ROWLIST_W-1:0] in_alloc_rows;
  output wire rd_pf_ready;
  output wire rd_rl_valid;
  input wire rl_rd_ready;
  output wire rd_rl_unlock;
  output wire rd_rl_class;
  output wire [BZA_SLOT_W-1:0] rd_rl_slot;
  output wire [BZA_CHUNK_W-1:0] rd_rl_chunk;
  output wire [BZA_CHUNK_MUS-1:0] rd_rl_mask;
  output wire [BZA_RLOCK_W-1:0] rd_rl_lock;
  input wire rl_rd_rsp_valid;
  input wire rl_rd_rsp_grant;
  input wire [BZA_RLOCK_W-1:0] rl_rd_rsp_lock;
  output wire rd_ar_valid;
  input wire ax_rd_ar_ready;
  output wire [BZA_AXI_ADDR_W-1:0] rd_ar_addr;
  output wire [BZA_AXI_LEN_W-1:0] rd_ar_len;
  output wire [BZA_RTAG_W-1:0] rd_ar_rtag;
  input wire ax_rd_r_valid;
  input wire [BZA_AXI_DATA_W-1:0] ax_rd_r_data;
  input wire [1:0] ax_rd_r_resp;
  input wire ax_rd_r_last;
  input wire [BZA_RTAG_W-1:0] ax_rd_r_rtag;
  output wire rd_sm_old_wr_valid;
  output wire [BZA_ROW_W-1:0] rd_sm_old_wr_row;
  output wire [BZA_ROW_BITS-1:0] rd_sm_old_wr_data;
  output wire rd_cpl_valid;
  input wire ca_rd_cpl_ready;
  output wire [BZA_HTAG_W-1:0] rd_cpl_tag;
  output wire [2:0] rd_cpl_status;
  output wire [BZA_ROW_BITS-1:0] rd_cpl_ppas;
  output wire [BZA_LANES-1:0] rd_cpl_mask;
  output wire rd_cpl_last;
  input wire [BZA_AXI_ADDR_W-1:0] cr_l2p_base;
  input wire pw_freeze;
  output wire rd_err_axi;
  output wire [BZA_HTAG_W-1:0] rd_err_tag;

  assign rd_in_ready = 1'b0;
  assign rd_pf_ready = 1'b0;
  assign rd_rl_valid = 1'b0;
  assign rd_rl_unlock = 1'b0;
  assign rd_rl_class = 1'b0;
  assign rd_rl_slot = {BZA_SLOT_W{1'b0}};
  assign rd_rl_chunk = {BZA_CHUNK_W{1'b0}};
  assign rd_rl_mask = {BZA_CHUNK_MUS{1'b0}};
  assign rd_rl_lock = {BZA_RLOCK_W{1'b0}};
  assign rd_ar_valid = 1'b0;
  assign rd_ar_addr = {BZA_AXI_ADDR_W{1'b0}};
  assign rd_ar_len = {BZA_AXI_LEN_W{1'b0}};
  assign rd_ar_rtag = {BZA_RTAG_W{1'b0}};
  assign rd_sm_old_wr_valid = 1'b0;
  assign rd_sm_old_wr_row = {BZA_ROW_W{1'b0}};
  assign rd_sm_old_wr_data = {BZA_ROW_BITS{1'b0}};
  assign rd_cpl_valid = 1'b0;
  assign rd_cpl_tag = {BZA_HTAG_W{1'b0}};
  assign rd_cpl_status = {3{1'b0}};
  assign rd_cpl_ppas = {BZA_ROW_BITS{1'b0}};
  assign rd_cpl_mask = {BZA_LANES{1'b0}};
  assign rd_cpl_last = 1'b0;
  assign rd_err_axi = 1'b0;
  assign rd_err_tag = {BZA_HTAG_W{1'b0}};

endmodule
