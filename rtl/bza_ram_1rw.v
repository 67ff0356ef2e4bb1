// One-port RAM wrapper

module bza_ram_1rw (
    clk,
    en,
    wr_en,
    addr,
    wr_data,
    rd_data
);

  parameter integer DEPTH = 16;
  parameter integer WIDTH = 32;
  localparam integer ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  input wire clk;
  input wire en;
  input wire wr_en;
  input wire [ADDR_W-1:0] addr;
  input wire [WIDTH-1:0] wr_data;
  output reg [WIDTH-1:0] rd_data;

  // Storage
  // The synthesis view replaces this array with the platform macro where the
  // array is over 4,096 bits. The array holds no control state, so it has no
  // reset and powers up random in simulation.
  reg [WIDTH-1:0] mem[0:DEPTH-1];

  // Write or read the word
  // The read data are defined only in the cycle after a read, because the
  // macro gives no promise about its output after a write.
  always @(posedge clk) begin
    if (en) begin
      if (wr_en) begin
        mem[addr] <= wr_data;
      end else begin
        rd_data <= mem[addr];
      end
    end
  end

endmodule
