// LDPC check-node datapath

module bza_rr_ldpc_core (
    clk,
    run_offset,
    post_rd_data,
    sign_rd_en,
    sign_rd_addr,
    p1_shift,
    p2_slot,
    p2_pos,
    p2_zero,
    p4_valid,
    p4_first,
    p4_pos,
    p4_entry,
    tb_wr_addr,
    fq_push,
    fq_push_slot,
    p4_parity,
    st_rd_en,
    st_rd_addr,
    st_land_valid,
    st_land_slot,
    st_land_row,
    st_wr_en,
    st_wr_addr,
    wb_slot,
    wb_row,
    tb_rd_en,
    tb_rd_addr,
    q1_slot,
    q1_pos,
    q3_shift,
    q3_flip_any,
    q5_data
);

  `include "bza_rr_params.vh"
  `include "bza_rr_code.vh"

  localparam integer Z = BZA_RR_CODE_Z;
  localparam integer APP_W = BZA_RR_APP_W;
  localparam integer COL_BITS = Z * APP_W;
  localparam integer ENTRY_W = BZA_RR_ENTRY_W;
  localparam integer SHIFT_W = BZA_RR_ENTRY_SHIFT_W;
  localparam integer POS_W = BZA_RR_POS_W;
  localparam integer STATE_W = 2 * BZA_RR_MAG_W + BZA_RR_POS_W + 1;
  localparam integer FQ_W = BZA_RR_STATE_SLOT_W;

  // Memory shapes
  // The compressed state of a layer is four rows of a quarter of the lanes,
  // so the state memory is 64 words of 224 bits. The value buffer keeps each
  // entry's phase-1 value and its old hard decision for 64 entries.
  localparam integer STATE_ROWS = BZA_RR_STATE_ROWS;
  localparam integer ROW_W = BZA_RR_STATE_ROW_W;
  localparam integer ROW_LANES = Z / STATE_ROWS;
  localparam integer ROW_BITS = ROW_LANES * STATE_W;
  localparam integer ST_DEPTH = BZA_RR_CODE_LAYERS * STATE_ROWS;
  localparam integer ST_ADDR_W = BZA_RR_ENTRY_LAYER_W + ROW_W;
  localparam integer TB_DEPTH = BZA_RR_VALUE_DEPTH;
  localparam integer TB_W = BZA_RR_VALUE_ADDR_W;
  localparam integer TB_BITS = COL_BITS + Z;
  localparam integer SIGN_DEPTH = 1 << ENTRY_W;

  input wire clk;
  input wire [BZA_RR_OFFSET_W-1:0] run_offset;
  input wire [COL_BITS-1:0] post_rd_data;
  input wire sign_rd_en;
  input wire [ENTRY_W-1:0] sign_rd_addr;
  input wire [SHIFT_W-1:0] p1_shift;
  input wire p2_slot;
  input wire [POS_W-1:0] p2_pos;
  input wire p2_zero;
  input wire p4_valid;
  input wire p4_first;
  input wire [POS_W-1:0] p4_pos;
  input wire [ENTRY_W-1:0] p4_entry;
  input wire [TB_W-1:0] tb_wr_addr;
  input wire fq_push;
  input wire [FQ_W-1:0] fq_push_slot;
  output wire [Z-1:0] p4_parity;
  input wire st_rd_en;
  input wire [ST_ADDR_W-1:0] st_rd_addr;
  input wire st_land_valid;
  input wire st_land_slot;
  input wire [ROW_W-1:0] st_land_row;
  input wire st_wr_en;
  input wire [ST_ADDR_W-1:0] st_wr_addr;
  input wire [FQ_W-1:0] wb_slot;
  input wire [ROW_W-1:0] wb_row;
  input wire tb_rd_en;
  input wire [TB_W-1:0] tb_rd_addr;
  input wire [FQ_W-1:0] q1_slot;
  input wire [POS_W-1:0] q1_pos;
  input wire [SHIFT_W-1:0] q3_shift;
  output wire q3_flip_any;
  output wire [COL_BITS-1:0] q5_data;

  // Lane buses
  wire [COL_BITS-1:0] p3_values;
  wire [COL_BITS-1:0] p4_ts;
  wire [Z-1:0] p4_hards;
  wire [Z-1:0] sign_rd_data;
  wire [ROW_BITS-1:0] st_rd_data;
  wire [Z*STATE_W-1:0] wb_states;
  wire [TB_BITS-1:0] tb_rd_data;
  wire [COL_BITS-1:0] q3_values;
  wire [Z-1:0] q3_flips;
  wire [Z-1:0] p4_signs;

  // Rotate each column into check order
  bza_rr_ldpc_rot #(
      .LANES  (Z),
      .WIDTH  (APP_W),
      .SHIFT_W(SHIFT_W)
  ) u_rot_read (
      .clk(clk),
      .in_data(post_rd_data),
      .in_shift(p1_shift),
      .out_data(p3_values)
  );

  // Per-entry signs
  bza_ram_1r1w #(
      .DEPTH(SIGN_DEPTH),
      .WIDTH(Z),
      .LANES(1)
  ) u_sign_ram (
      .clk(clk),
      .wr_en(p4_valid),
      .wr_addr(p4_entry),
      .wr_lane_en(1'b1),
      .wr_data(p4_signs),
      .rd_en(sign_rd_en),
      .rd_addr(sign_rd_addr),
      .rd_data(sign_rd_data)
  );

  // Compressed layer state
  reg [ROW_BITS-1:0] st_wr_data;

  bza_ram_1r1w #(
      .DEPTH(ST_DEPTH),
      .WIDTH(ROW_BITS),
      .LANES(1)
  ) u_state_ram (
      .clk(clk),
      .wr_en(st_wr_en),
      .wr_addr(st_wr_addr),
      .wr_lane_en(1'b1),
      .wr_data(st_wr_data),
      .rd_en(st_rd_en),
      .rd_addr(st_rd_addr),
      .rd_data(st_rd_data)
  );

  always @(*) begin
    st_wr_data = wb_states[wb_row*ROW_BITS+:ROW_BITS];
  end

  // Phase-1 values between the phases
  bza_ram_1r1w #(
      .DEPTH(TB_DEPTH),
      .WIDTH(TB_BITS),
      .LANES(1)
  ) u_value_ram (
      .clk(clk),
      .wr_en(p4_valid),
      .wr_addr(tb_wr_addr),
      .wr_lane_en(1'b1),
      .wr_data({p4_hards, p4_ts}),
      .rd_en(tb_rd_en),
      .rd_addr(tb_rd_addr),
      .rd_data(tb_rd_data)
  );

  // Check-node lanes, in two groups that can be laid out apart
  localparam integer LANE_GROUPS = 2;
  localparam integer GROUP_LANES = Z / LANE_GROUPS;
  localparam integer GROUP_BITS = GROUP_LANES * APP_W;

  genvar group;
  genvar lane;
  generate
    for (group = 0; group < LANE_GROUPS; group = group + 1) begin : g_group
      bza_rr_ldpc_lanes #(
          .LANES(GROUP_LANES),
          .FIRST_LANE(group * GROUP_LANES)
      ) u_lanes (
          .clk(clk),
          .run_offset(run_offset),
          .p1_signs(sign_rd_data[group*GROUP_LANES+:GROUP_LANES]),
          .p2_slot(p2_slot),
          .p2_pos(p2_pos),
          .p2_zero(p2_zero),
          .p3_values(p3_values[group*GROUP_BITS+:GROUP_BITS]),
          .p4_valid(p4_valid),
          .p4_first(p4_first),
          .p4_pos(p4_pos),
          .fq_push(fq_push),
          .fq_push_slot(fq_push_slot),
          .p4_ts(p4_ts[group*GROUP_BITS+:GROUP_BITS]),
          .p4_hards(p4_hards[group*GROUP_LANES+:GROUP_LANES]),
          .p4_parity(p4_parity[group*GROUP_LANES+:GROUP_LANES]),
          .st_land_valid(st_land_valid),
          .st_land_slot(st_land_slot),
          .st_land_row(st_land_row),
          .st_rd_data(st_rd_data),
          .wb_slot(wb_slot),
          .wb_states(wb_states[group*GROUP_LANES*STATE_W+:GROUP_LANES*STATE_W]),
          .q1_ts(tb_rd_data[group*GROUP_BITS+:GROUP_BITS]),
          .q1_hards(tb_rd_data[COL_BITS+group*GROUP_LANES+:GROUP_LANES]),
          .q1_slot(q1_slot),
          .q1_pos(q1_pos),
          .q3_values(q3_values[group*GROUP_BITS+:GROUP_BITS]),
          .q3_flips(q3_flips[group*GROUP_LANES+:GROUP_LANES])
      );
    end

    // Take each lane's new sign
    for (lane = 0; lane < Z; lane = lane + 1) begin : g_sign
      assign p4_signs[lane] = p4_ts[lane*APP_W+APP_W-1];
    end
  endgenerate

  assign q3_flip_any = |q3_flips;

  // Rotate each column back into bit order
  bza_rr_ldpc_rot #(
      .LANES  (Z),
      .WIDTH  (APP_W),
      .SHIFT_W(SHIFT_W)
  ) u_rot_write (
      .clk(clk),
      .in_data(q3_values),
      .in_shift(q3_shift),
      .out_data(q5_data)
  );

endmodule
