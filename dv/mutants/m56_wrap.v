// Erase-wait head with a sticky freeze

module bza_m56_wrap (
    clk,
    rst_n,
    cr_frozen,
    cr_head_seq,
    floors_ok,
    head_valid,
    head_sb,
    head_snap,
    head_pop,
    req_valid,
    req_op,
    req_state,
    req_grant,
    rsp_valid,
    rsp_ok,
    rsp_state,
    rsp_count,
    fence_ack,
    fence_req,
    er_fl_valid,
    er_fl_sb,
    fl_er_ready,
    fl_er_cpl_valid,
    fl_er_cpl_status,
    evt_erase,
    evt_erase_fail,
    evt_stuck
);

  `include "bza_gc_params.vh"

  localparam integer SH = BZA_GC_SHARDS;
  localparam integer SEQ_W = BZA_GC_SEQ_W;

  input wire clk;
  input wire rst_n;
  input wire cr_frozen;
  input wire [SH*SEQ_W-1:0] cr_head_seq;
  input wire floors_ok;
  input wire head_valid;
  input wire [BZA_GC_SB_W-1:0] head_sb;
  input wire [SH*SEQ_W-1:0] head_snap;
  output wire head_pop;
  output wire req_valid;
  output wire [BZA_GC_OP_W-1:0] req_op;
  output wire [BZA_GC_STATE_W-1:0] req_state;
  input wire req_grant;
  input wire rsp_valid;
  input wire rsp_ok;
  input wire [BZA_GC_STATE_W-1:0] rsp_state;
  input wire [BZA_GC_CNT_W-1:0] rsp_count;
  input wire fence_ack;
  output wire fence_req;
  output wire er_fl_valid;
  output wire [BZA_GC_SB_W-1:0] er_fl_sb;
  input wire fl_er_ready;
  input wire fl_er_cpl_valid;
  input wire [BZA_GC_FSTAT_W-1:0] fl_er_cpl_status;
  output wire evt_erase;
  output wire evt_erase_fail;
  output wire evt_stuck;

  // Hold the freeze until reset
  // The collector's freeze is taken once and never falls, so a free input
  // that drops again would reach states the block cannot enter.
  reg frozen_held;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frozen_held <= 1'b0;
    end else if (cr_frozen) begin
      frozen_held <= 1'b1;
    end
  end

  wire frozen = cr_frozen || frozen_held;

  // Grant only a shown request
  // The table arbiter grants from the open requests alone.
  wire grant = req_grant && req_valid;

  bza_gc_erase_head u_head (
      .clk(clk),
      .rst_n(rst_n),
      .cr_frozen(frozen),
      .cr_head_seq(cr_head_seq),
      .floors_ok(floors_ok),
      .head_valid(head_valid),
      .head_sb(head_sb),
      .head_snap(head_snap),
      .head_pop(head_pop),
      .req_valid(req_valid),
      .req_op(req_op),
      .req_state(req_state),
      .req_grant(grant),
      .rsp_valid(rsp_valid),
      .rsp_ok(rsp_ok),
      .rsp_state(rsp_state),
      .rsp_count(rsp_count),
      .fence_ack(fence_ack),
      .fence_req(fence_req),
      .er_fl_valid(er_fl_valid),
      .er_fl_sb(er_fl_sb),
      .fl_er_ready(fl_er_ready),
      .fl_er_cpl_valid(fl_er_cpl_valid),
      .fl_er_cpl_status(fl_er_cpl_status),
      .evt_erase(evt_erase),
      .evt_erase_fail(evt_erase_fail),
      .evt_stuck(evt_stuck)
  );

endmodule
