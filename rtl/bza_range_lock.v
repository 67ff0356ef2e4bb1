// range lock (interface stub)

module bza_range_lock (
    clk,
    rst_n,
    in_rl_valid,
    rl_in_ready,
    in_rl_slot,
    in_rl_chunk,
    in_rl_mask,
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
    pt_rl_done_valid,
    pt_rl_done_slot,
    pt_rl_abort_valid,
    pt_rl_abort_slot,
    cs_rl_seq_valid,
    cs_rl_seq_slot,
    jw_rl_durable_valid,
    jw_rl_durable_slot,
    ap_slot_free_valid,
    ap_slot_free_slot,
    jw_slot_free_valid,
    jw_slot_free_slot,
    rl_ready_vec
);

`include "bza_params.vh"
`include "bza_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire in_rl_valid;
  output wire rl_in_ready;
  input wire [BZA_SLOT_W-1:0] in_rl_slot;
  input wire [BZA_CHUNK_W-1:0] in_rl_chunk;
  input wire [BZA_CHUNK_MUS-1:0] in_rl_mask;
  input wire rd_rl_valid;
  output wire rl_rd_ready;
  input wire rd_rl_unlock;
  input wire rd_rl_class;
  input wire [BZA_SLOT_W-1:0] rd_rl_slot;
  input wire [BZA_CHUNK_W-1:0] rd_rl_chunk;
  input wire [BZA_CHUNK_MUS-1:0] rd_rl_mask;
  input wire [BZA_RLOCK_W-1:0] rd_rl_lock;
  output wire rl_rd_rsp_valid;
  output wire rl_rd_rsp_grant;
  output wire [BZA_RLOCK_W-1:0] rl_rd_rsp_lock;
  input wire ap_rl_valid;
  output wire rl_ap_ready;
  input wire ap_rl_unlock;
  input wire ap_rl_gc;
  input wire [BZA_SLOT_W-1:0] ap_rl_slot;
  input wire [BZA_CHUNK_W-1:0] ap_rl_chunk;
  input wire [BZA_CHUNK_MUS-1:0] ap_rl_mask;
  input wire [BZA_WIN_W-1:0] ap_rl_win;
  output wire rl_ap_rsp_valid;
  output wire rl_ap_rsp_grant;
  output wire [BZA_WIN_W-1:0] rl_ap_rsp_win;
  output wire [BZA_CHUNK_MUS-1:0] rl_ap_rsp_stale;
  input wire pt_rl_done_valid;
  input wire [BZA_SLOT_W-1:0] pt_rl_done_slot;
  input wire pt_rl_abort_valid;
  input wire [BZA_SLOT_W-1:0] pt_rl_abort_slot;
  input wire cs_rl_seq_valid;
  input wire [BZA_SLOT_W-1:0] cs_rl_seq_slot;
  input wire jw_rl_durable_valid;
  input wire [BZA_SLOT_W-1:0] jw_rl_durable_slot;
  input wire ap_slot_free_valid;
  input wire [BZA_SLOT_W-1:0] ap_slot_free_slot;
  input wire jw_slot_free_valid;
  input wire [BZA_SLOT_W-1:0] jw_slot_free_slot;
  output wire [BZA_SLOTS-1:0] rl_ready_vec;

  assign rl_in_ready = 1'b0;
  assign rl_rd_ready = 1'b0;
  assign rl_rd_rsp_valid = 1'b0;
  assign rl_rd_rsp_grant = 1'b0;
  assign rl_rd_rsp_lock = {BZA_RLOCK_W{1'b0}};
  assign rl_ap_ready = 1'b0;
  assign rl_ap_rsp_valid = 1'b0;
  assign rl_ap_rsp_grant = 1'b0;
  assign rl_ap_rsp_win = {BZA_WIN_W{1'b0}};
  assign rl_ap_rsp_stale = {BZA_CHUNK_MUS{1'b0}};
  assign rl_ready_vec = {BZA_SLOTS{1'b0}};

endmodule
