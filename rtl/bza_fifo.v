// Valid/ready FIFO

module bza_fifo (
    clk,
    rst_n,
    in_valid,
    in_ready,
    in_data,
    out_valid,
    out_ready,
    out_data,
    count
);

  parameter integer WIDTH = 8;
  parameter integer DEPTH = 4;
  localparam integer PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer CNT_W = $clog2(DEPTH + 1);
  localparam integer SLOTS = 1 << PTR_W;

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  output wire in_ready;
  input wire [WIDTH-1:0] in_data;
  output wire out_valid;
  input wire out_ready;
  output wire [WIDTH-1:0] out_data;
  output wire [CNT_W-1:0] count;

  // Storage and pointers
  // The array is rounded up to a power of two so that no pointer value can
  // address past its end.
  reg [WIDTH-1:0] mem[0:SLOTS-1];
  reg [PTR_W-1:0] wr_ptr;
  reg [PTR_W-1:0] rd_ptr;
  reg [CNT_W-1:0] fill;

  wire push = in_valid && in_ready;
  wire pop = out_valid && out_ready;

  assign in_ready = (fill != DEPTH[CNT_W-1:0]) && rst_n;
  assign out_valid = (fill != {CNT_W{1'b0}});
  assign out_data = mem[rd_ptr];
  assign count = fill;

  // Data write
  always @(posedge clk) begin
    if (push) begin
      mem[wr_ptr] <= in_data;
    end
  end

  // Pointer and fill update
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= {PTR_W{1'b0}};
      rd_ptr <= {PTR_W{1'b0}};
      fill   <= {CNT_W{1'b0}};
    end else begin
      if (push) begin
        wr_ptr <= (wr_ptr == DEPTH[PTR_W-1:0] - 1'b1) ? {PTR_W{1'b0}} : wr_ptr + 1'b1;
      end
      if (pop) begin
        rd_ptr <= (rd_ptr == DEPTH[PTR_W-1:0] - 1'b1) ? {PTR_W{1'b0}} : rd_ptr + 1'b1;
      end
      case ({
        push, pop
      })
        2'b10:   fill <= fill + 1'b1;
        2'b01:   fill <= fill - 1'b1;
        default: fill <= fill;
      endcase
    end
  end

endmodule
