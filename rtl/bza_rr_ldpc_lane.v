// LDPC check-node lane

module bza_rr_ldpc_lane (
    clk,
    run_offset,
    p1_sign,
    p2_slot,
    p2_pos,
    p2_zero,
    p3_value,
    p4_valid,
    p4_first,
    p4_pos,
    fq_push,
    fq_push_slot,
    p4_t,
    p4_hard,
    p4_parity,
    st_land_en,
    st_land_slot,
    st_land_state,
    wb_slot,
    wb_state,
    q1_t,
    q1_hard,
    q1_slot,
    q1_pos,
    q3_value,
    q3_flip
);

  `include "bza_rr_params.vh"

  localparam integer APP_W = BZA_RR_APP_W;
  localparam integer MSG_W = BZA_RR_MAG_W + 1;
  localparam integer STATE_W = 2 * BZA_RR_MAG_W + BZA_RR_POS_W + 1;
  localparam integer FQ_SLOTS = 4;
  localparam integer FQ_W = BZA_RR_STATE_SLOT_W;

  // State fields
  localparam integer M1_LSB = 0;
  localparam integer M2_LSB = BZA_RR_MAG_W;
  localparam integer IDX_LSB = 2 * BZA_RR_MAG_W;
  localparam integer SP_BIT = STATE_W - 1;

  localparam [BZA_RR_MAG_W-1:0] MAG_MAX = {BZA_RR_MAG_W{1'b1}};
  localparam signed [APP_W:0] APP_MAX = (1 <<< (APP_W - 1)) - 1;
  localparam signed [APP_W:0] APP_MIN = -((1 <<< (APP_W - 1)) - 1);

  input wire clk;
  input wire [BZA_RR_OFFSET_W-1:0] run_offset;
  input wire p1_sign;
  input wire p2_slot;
  input wire [BZA_RR_POS_W-1:0] p2_pos;
  input wire p2_zero;
  input wire [APP_W-1:0] p3_value;
  input wire p4_valid;
  input wire p4_first;
  input wire [BZA_RR_POS_W-1:0] p4_pos;
  input wire fq_push;
  input wire [FQ_W-1:0] fq_push_slot;
  output wire [APP_W-1:0] p4_t;
  output wire p4_hard;
  output wire p4_parity;
  input wire st_land_en;
  input wire st_land_slot;
  input wire [STATE_W-1:0] st_land_state;
  input wire [FQ_W-1:0] wb_slot;
  output wire [STATE_W-1:0] wb_state;
  input wire [APP_W-1:0] q1_t;
  input wire q1_hard;
  input wire [FQ_W-1:0] q1_slot;
  input wire [BZA_RR_POS_W-1:0] q1_pos;
  output wire [APP_W-1:0] q3_value;
  output wire q3_flip;

  // Check message from a compressed state
  function automatic [MSG_W-1:0] check_msg;
    input [STATE_W-1:0] state;
    input sign;
    input [BZA_RR_POS_W-1:0] pos;
    input [BZA_RR_OFFSET_W-1:0] offset;
    reg [BZA_RR_MAG_W-1:0] mag;
    reg [BZA_RR_MAG_W-1:0] reduced;
    begin
      if (pos == state[IDX_LSB+:BZA_RR_POS_W]) begin
        mag = state[M2_LSB+:BZA_RR_MAG_W];
      end else begin
        mag = state[M1_LSB+:BZA_RR_MAG_W];
      end
      if (mag > {{(BZA_RR_MAG_W - BZA_RR_OFFSET_W) {1'b0}}, offset}) begin
        reduced = mag - {{(BZA_RR_MAG_W - BZA_RR_OFFSET_W) {1'b0}}, offset};
      end else begin
        reduced = {BZA_RR_MAG_W{1'b0}};
      end
      if (state[SP_BIT] ^ sign) begin
        check_msg = -{1'b0, reduced};
      end else begin
        check_msg = {1'b0, reduced};
      end
    end
  endfunction

  // Saturate a wide sum to the posterior range
  function automatic [APP_W-1:0] saturate;
    input signed [APP_W:0] sum;
    begin
      if (sum > APP_MAX) begin
        saturate = APP_MAX[APP_W-1:0];
      end else if (sum < APP_MIN) begin
        saturate = APP_MIN[APP_W-1:0];
      end else begin
        saturate = sum[APP_W-1:0];
      end
    end
  endfunction

  // Old and final states
  reg [STATE_W-1:0] old_state[0:1];
  reg [STATE_W-1:0] final_state[0:FQ_SLOTS-1];

  always @(posedge clk) begin
    if (st_land_en) begin
      old_state[st_land_slot] <= st_land_state;
    end
  end

  // P2: old message
  reg sign_p2;
  reg signed [MSG_W-1:0] msg_p3;

  always @(posedge clk) begin
    sign_p2 <= p1_sign;
    if (p2_zero) begin
      msg_p3 <= {MSG_W{1'b0}};
    end else begin
      msg_p3 <= check_msg(old_state[p2_slot], sign_p2, p2_pos, run_offset);
    end
  end

  // P3: subtract and saturate
  wire signed [APP_W:0] diff_p3 = $signed(
      {p3_value[APP_W-1], p3_value}
  ) - $signed(
      {{(APP_W + 1 - MSG_W) {msg_p3[MSG_W-1]}}, msg_p3}
  );
  wire [APP_W-1:0] t_p3 = saturate(diff_p3);
  wire [APP_W-1:0] abs_p3 = t_p3[APP_W-1] ? -t_p3 : t_p3;
  wire [BZA_RR_MAG_W-1:0] mag_p3 = (abs_p3 > {{(APP_W - BZA_RR_MAG_W) {1'b0}}, MAG_MAX}) ?
      MAG_MAX : abs_p3[BZA_RR_MAG_W-1:0];

  reg [APP_W-1:0] t_p4;
  reg [BZA_RR_MAG_W-1:0] mag_p4;
  reg hard_p4;

  always @(posedge clk) begin
    t_p4 <= t_p3;
    mag_p4 <= mag_p3;
    hard_p4 <= p3_value[APP_W-1];
  end

  assign p4_t = t_p4;
  assign p4_hard = hard_p4;

  // P4: running minima, sign product and check parity
  reg [BZA_RR_MAG_W-1:0] acc_m1;
  reg [BZA_RR_MAG_W-1:0] acc_m2;
  reg [BZA_RR_POS_W-1:0] acc_idx;
  reg acc_sp;
  reg acc_parity;
  reg [BZA_RR_MAG_W-1:0] next_m1;
  reg [BZA_RR_MAG_W-1:0] next_m2;
  reg [BZA_RR_POS_W-1:0] next_idx;
  reg next_sp;

  always @(*) begin
    if (p4_first) begin
      next_m1  = mag_p4;
      next_m2  = MAG_MAX;
      next_idx = p4_pos;
      next_sp  = t_p4[APP_W-1];
    end else begin
      next_sp = acc_sp ^ t_p4[APP_W-1];
      if (mag_p4 < acc_m1) begin
        next_m1  = mag_p4;
        next_m2  = acc_m1;
        next_idx = p4_pos;
      end else begin
        next_m1  = acc_m1;
        next_idx = acc_idx;
        next_m2  = (mag_p4 < acc_m2) ? mag_p4 : acc_m2;
      end
    end
  end

  assign p4_parity = p4_first ? hard_p4 : (acc_parity ^ hard_p4);

  always @(posedge clk) begin
    if (p4_valid) begin
      acc_m1 <= next_m1;
      acc_m2 <= next_m2;
      acc_idx <= next_idx;
      acc_sp <= next_sp;
      acc_parity <= p4_parity;
    end
    if (fq_push) begin
      final_state[fq_push_slot] <= {next_sp, next_idx, next_m2, next_m1};
    end
  end

  assign wb_state = final_state[wb_slot];

  // Q1: new message
  reg signed [MSG_W-1:0] msg_q2;
  reg [APP_W-1:0] t_q2;
  reg hard_q2;

  always @(posedge clk) begin
    msg_q2 <= check_msg(final_state[q1_slot], q1_t[APP_W-1], q1_pos, run_offset);
    t_q2 <= q1_t;
    hard_q2 <= q1_hard;
  end

  // Q2: add and saturate
  wire signed [APP_W:0] sum_q2 = $signed(
      {t_q2[APP_W-1], t_q2}
  ) + $signed(
      {{(APP_W + 1 - MSG_W) {msg_q2[MSG_W-1]}}, msg_q2}
  );
  wire [APP_W-1:0] value_q2 = saturate(sum_q2);

  reg [APP_W-1:0] value_q3;
  reg flip_q3;

  always @(posedge clk) begin
    value_q3 <= value_q2;
    flip_q3  <= value_q2[APP_W-1] ^ hard_q2;
  end

  assign q3_value = value_q3;
  assign q3_flip  = flip_q3;

endmodule
