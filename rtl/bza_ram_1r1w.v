// One-read one-write RAM wrapper

module bza_ram_1r1w (
    clk,
    wr_en,
    wr_addr,
    wr_lane_en,
    wr_data,
    rd_en,
    rd_addr,
    rd_data
);

  parameter integer DEPTH = 16;
  parameter integer WIDTH = 32;
  parameter integer LANES = 1;
  localparam integer ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer LANE_W = WIDTH / LANES;

  input wire clk;
  input wire wr_en;
  input wire [ADDR_W-1:0] wr_addr;
  input wire [LANES-1:0] wr_lane_en;
  input wire [WIDTH-1:0] wr_data;
  input wire rd_en;
  input wire [ADDR_W-1:0] rd_addr;
  output reg [WIDTH-1:0] rd_data;

  // Storage
  // The synthesis view replaces this array with the platform macro where the
  // array is over 4,096 bits. The array holds no control state, so it has no
  // reset and powers up random in simulation.
  reg [WIDTH-1:0] mem[0:DEPTH-1];

  // Write lanes
  integer lane;
  always @(posedge clk) begin
    if (wr_en) begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        if (wr_lane_en[lane]) begin
          mem[wr_addr][lane*LANE_W+:LANE_W] <= wr_data[lane*LANE_W+:LANE_W];
        end
      end
    end
  end

  // Read before write
  always @(posedge clk) begin
    if (rd_en) begin
      rd_data <= mem[rd_addr];
    end
  end

endmodule
