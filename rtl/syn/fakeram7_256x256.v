// Behavioral model of the 256x256 one-port RAM macro

module fakeram7_256x256 (
    clk,
    ce_in,
    we_in,
    addr_in,
    wd_in,
    rd_out
);

  localparam integer WORDS = 256;
  localparam integer ADDR_W = 8;
  localparam integer BITS = 256;

  input wire clk;
  input wire ce_in;
  input wire we_in;
  input wire [ADDR_W-1:0] addr_in;
  input wire [BITS-1:0] wd_in;
  output reg [BITS-1:0] rd_out;

  // Hold the words
  reg [BITS-1:0] mem[0:WORDS-1];

  // Write or read one word
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule
