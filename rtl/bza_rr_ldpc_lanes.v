// LDPC check-node lane group

module bza_rr_ldpc_lanes (
    clk,
    run_offset,
    p1_signs,
    p2_slot,
    p2_pos,
    p2_zero,
    p3_values,
    p4_valid,
    p4_first,
    p4_pos,
    fq_push,
    fq_push_slot,
    p4_ts,
    p4_hards,
    p4_parity,
    st_land_valid,
    st_land_slot,
    st_land_row,
    st_rd_data,
    wb_slot,
    wb_states,
    q1_ts,
    q1_hards,
    q1_slot,
    q1_pos,
    q3_values,
    q3_flips
);

  `include "bza_rr_params.vh"
  `include "bza_rr_code.vh"

  parameter integer LANES = BZA_RR_CODE_Z / 2;
  parameter integer FIRST_LANE = 0;

  localparam integer APP_W = BZA_RR_APP_W;
  localparam integer POS_W = BZA_RR_POS_W;
  localparam integer STATE_W = 2 * BZA_RR_MAG_W + BZA_RR_POS_W + 1;
  localparam integer FQ_W = BZA_RR_STATE_SLOT_W;
  localparam integer ROW_W = BZA_RR_STATE_ROW_W;
  localparam integer ROW_LANES = BZA_RR_CODE_Z / BZA_RR_STATE_ROWS;
  localparam integer ROW_BITS = ROW_LANES * STATE_W;

  input wire clk;
  input wire [BZA_RR_OFFSET_W-1:0] run_offset;
  input wire [LANES-1:0] p1_signs;
  input wire p2_slot;
  input wire [POS_W-1:0] p2_pos;
  input wire p2_zero;
  input wire [LANES*APP_W-1:0] p3_values;
  input wire p4_valid;
  input wire p4_first;
  input wire [POS_W-1:0] p4_pos;
  input wire fq_push;
  input wire [FQ_W-1:0] fq_push_slot;
  output wire [LANES*APP_W-1:0] p4_ts;
  output wire [LANES-1:0] p4_hards;
  output wire [LANES-1:0] p4_parity;
  input wire st_land_valid;
  input wire st_land_slot;
  input wire [ROW_W-1:0] st_land_row;
  input wire [ROW_BITS-1:0] st_rd_data;
  input wire [FQ_W-1:0] wb_slot;
  output wire [LANES*STATE_W-1:0] wb_states;
  input wire [LANES*APP_W-1:0] q1_ts;
  input wire [LANES-1:0] q1_hards;
  input wire [FQ_W-1:0] q1_slot;
  input wire [POS_W-1:0] q1_pos;
  output wire [LANES*APP_W-1:0] q3_values;
  output wire [LANES-1:0] q3_flips;

  // Check-node lanes
  // A lane takes its old state from the state word that holds its row of
  // lanes, counted over the whole decoder.
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      localparam integer ROW_INDEX = (FIRST_LANE + lane) / ROW_LANES;
      localparam [ROW_W-1:0] ROW = ROW_INDEX[ROW_W-1:0];
      localparam integer ROW_OFFSET = ((FIRST_LANE + lane) % ROW_LANES) * STATE_W;

      bza_rr_ldpc_lane u_lane (
          .clk(clk),
          .run_offset(run_offset),
          .p1_sign(p1_signs[lane]),
          .p2_slot(p2_slot),
          .p2_pos(p2_pos),
          .p2_zero(p2_zero),
          .p3_value(p3_values[lane*APP_W+:APP_W]),
          .p4_valid(p4_valid),
          .p4_first(p4_first),
          .p4_pos(p4_pos),
          .fq_push(fq_push),
          .fq_push_slot(fq_push_slot),
          .p4_t(p4_ts[lane*APP_W+:APP_W]),
          .p4_hard(p4_hards[lane]),
          .p4_parity(p4_parity[lane]),
          .st_land_en(st_land_valid && (st_land_row == ROW)),
          .st_land_slot(st_land_slot),
          .st_land_state(st_rd_data[ROW_OFFSET+:STATE_W]),
          .wb_slot(wb_slot),
          .wb_state(wb_states[lane*STATE_W+:STATE_W]),
          .q1_t(q1_ts[lane*APP_W+:APP_W]),
          .q1_hard(q1_hards[lane]),
          .q1_slot(q1_slot),
          .q1_pos(q1_pos),
          .q3_value(q3_values[lane*APP_W+:APP_W]),
          .q3_flip(q3_flips[lane])
      );
    end
  endgenerate

endmodule
