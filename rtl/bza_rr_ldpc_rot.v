// LDPC circulant rotator

module bza_rr_ldpc_rot (
    clk,
    in_data,
    in_shift,
    out_data
);

  parameter integer LANES = 64;
  parameter integer WIDTH = 8;
  parameter integer SHIFT_W = 6;

  localparam integer LOW_W = SHIFT_W / 2;
  localparam integer HIGH_W = SHIFT_W - LOW_W;
  localparam integer BITS = LANES * WIDTH;

  input wire clk;
  input wire [BITS-1:0] in_data;
  input wire [SHIFT_W-1:0] in_shift;
  output wire [BITS-1:0] out_data;

  // Lane i of the output takes lane (i + shift) mod LANES of the input. The
  // low shift bits rotate in the first cycle and the high bits in the second.
  wire [  BITS-1:0] low_stage [ 0:LOW_W];
  wire [  BITS-1:0] high_stage[0:HIGH_W];
  reg  [  BITS-1:0] mid_data;
  reg  [HIGH_W-1:0] mid_shift;
  reg  [  BITS-1:0] out_q;

  assign low_stage[0] = in_data;

  genvar level;
  genvar lane;
  generate
    for (level = 0; level < LOW_W; level = level + 1) begin : g_low
      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        localparam integer SOURCE = (lane + (1 << level)) % LANES;
        assign low_stage[level+1][lane*WIDTH+:WIDTH] = in_shift[level] ?
            low_stage[level][SOURCE*WIDTH+:WIDTH] : low_stage[level][lane*WIDTH+:WIDTH];
      end
    end

    for (level = 0; level < HIGH_W; level = level + 1) begin : g_high
      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        localparam integer SOURCE = (lane + (1 << (level + LOW_W))) % LANES;
        assign high_stage[level+1][lane*WIDTH+:WIDTH] = mid_shift[level] ?
            high_stage[level][SOURCE*WIDTH+:WIDTH] : high_stage[level][lane*WIDTH+:WIDTH];
      end
    end
  endgenerate

  // Register between the halves
  always @(posedge clk) begin
    mid_data  <= low_stage[LOW_W];
    mid_shift <= in_shift[SHIFT_W-1:LOW_W];
    out_q     <= high_stage[HIGH_W];
  end

  assign high_stage[0] = mid_data;
  assign out_data = out_q;

endmodule
