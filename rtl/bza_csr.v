// csr (interface stub)

module bza_csr (
    clk,
    rst_n,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pprot,
    pready,
    prdata,
    pslverr,
    irq,
    cr_intake_en,
    cr_apply_pause,
    cr_init,
    cr_replay_start,
    cr_fatal,
    cr_l2p_base,
    cr_jnl_base,
    cr_head_off,
    cr_head_seq,
    cr_retry_limit,
    cr_debounce,
    cs_tail,
    cs_next_seq,
    cs_backlog,
    jw_durable_seq,
    jw_durable_off,
    ap_applied_valid,
    ap_applied_seq,
    ap_applied_off,
    ap_paused,
    in_slots_used,
    sm_rows_free,
    pw_taken,
    quiesce_done,
    ax_rd_outstanding,
    ax_wr_outstanding,
    ax_wr_err,
    ax_wr_err_id,
    jw_fatal,
    in_cnt_write,
    in_cnt_read,
    in_err_invalid,
    in_err_tag,
    jw_cnt_commit,
    pt_cnt_prog_fail,
    pt_cnt_retire,
    pt_cnt_abort,
    pt_err_tag,
    pt_err_tag_value,
    sm_err_dfree,
    sm_err_dfree_row,
    rd_err_axi,
    rd_err_tag,
    ap_cnt_fwd,
    ap_cnt_reread,
    cs_cnt_ring_stall,
    pw_cnt_glitch
);

`include "bza_params.vh"
`include "bza_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [BZA_APB_ADDR_W-1:0] paddr;
  input wire [BZA_APB_DATA_W-1:0] pwdata;
  input wire [3:0] pstrb;
  input wire [2:0] pprot;
  output wire pready;
  output wire [BZA_APB_DATA_W-1:0] prdata;
  output wire pslverr;
  output wire irq;
  output wire cr_intake_en;
  output wire cr_apply_pause;
  output wire cr_init;
  output wire cr_replay_start;
  output wire cr_fatal;
  output wire [BZA_AXI_ADDR_W-1:0] cr_l2p_base;
  output wire [BZA_AXI_ADDR_W-1:0] cr_jnl_base;
  output wire [BZA_RING_OFF_W-1:0] cr_head_off;
  output wire [BZA_SEQ_W-1:0] cr_head_seq;
  output wire [BZA_RETRY_W-1:0] cr_retry_limit;
  output wire [BZA_DEBOUNCE_W-1:0] cr_debounce;
  input wire [BZA_RING_OFF_W-1:0] cs_tail;
  input wire [BZA_SEQ_W-1:0] cs_next_seq;
  input wire [4:0] cs_backlog;
  input wire [BZA_SEQ_W-1:0] jw_durable_seq;
  input wire [BZA_RING_OFF_W-1:0] jw_durable_off;
  input wire ap_applied_valid;
  input wire [BZA_SEQ_W-1:0] ap_applied_seq;
  input wire [BZA_RING_OFF_W-1:0] ap_applied_off;
  input wire ap_paused;
  input wire [6:0] in_slots_used;
  input wire [BZA_ROWCNT_W-1:0] sm_rows_free;
  input wire pw_taken;
  input wire quiesce_done;
  input wire [4:0] ax_rd_outstanding;
  input wire [4:0] ax_wr_outstanding;
  input wire ax_wr_err;
  input wire [BZA_AXI_ID_W-1:0] ax_wr_err_id;
  input wire jw_fatal;
  input wire in_cnt_write;
  input wire in_cnt_read;
  input wire in_err_invalid;
  input wire [BZA_HTAG_W-1:0] in_err_tag;
  input wire jw_cnt_commit;
  input wire pt_cnt_prog_fail;
  input wire pt_cnt_retire;
  input wire pt_cnt_abort;
  input wire pt_err_tag;
  input wire [BZA_PTAG_W-1:0] pt_err_tag_value;
  input wire sm_err_dfree;
  input wire [BZA_ROW_W-1:0] sm_err_dfree_row;
  input wire rd_err_axi;
  input wire [BZA_HTAG_W-1:0] rd_err_tag;
  input wire ap_cnt_fwd;
  input wire ap_cnt_reread;
  input wire cs_cnt_ring_stall;
  input wire pw_cnt_glitch;

  assign pready = 1'b0;
  assign prdata = {BZA_APB_DATA_W{1'b0}};
  assign pslverr = 1'b0;
  assign irq = 1'b0;
  assign cr_intake_en = 1'b0;
  assign cr_apply_pause = 1'b0;
  assign cr_init = 1'b0;
  assign cr_replay_start = 1'b0;
  assign cr_fatal = 1'b0;
  assign cr_l2p_base = {BZA_AXI_ADDR_W{1'b0}};
  assign cr_jnl_base = {BZA_AXI_ADDR_W{1'b0}};
  assign cr_head_off = {BZA_RING_OFF_W{1'b0}};
  assign cr_head_seq = {BZA_SEQ_W{1'b0}};
  assign cr_retry_limit = {BZA_RETRY_W{1'b0}};
  assign cr_debounce = {BZA_DEBOUNCE_W{1'b0}};

endmodule
