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
  localparam integer ENTRIES = 1 << PTR_W;
  localparam integer FLOP_LIMIT = 4096;
  localparam integer USE_RAM = (WIDTH * ENTRIES > FLOP_LIMIT) ? 1 : 0;

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  output wire in_ready;
  input wire [WIDTH-1:0] in_data;
  output wire out_valid;
  input wire out_ready;
  output wire [WIDTH-1:0] out_data;
  output wire [CNT_W-1:0] count;

  // Occupancy
  reg [CNT_W-1:0] fill;
  reg [PTR_W-1:0] wr_ptr;

  wire push = in_valid && in_ready;
  wire pop = out_valid && out_ready;

  assign in_ready = (fill != DEPTH[CNT_W-1:0]) && rst_n;
  assign count = fill;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= {PTR_W{1'b0}};
      fill   <= {CNT_W{1'b0}};
    end else begin
      if (push) begin
        wr_ptr <= (wr_ptr == DEPTH[PTR_W-1:0] - 1'b1) ? {PTR_W{1'b0}} : wr_ptr + 1'b1;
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

  generate
    if (USE_RAM == 0) begin : g_flops

      // Flop storage
      // The array is rounded up to a power of two so that no pointer value
      // can address past its end.
      reg [WIDTH-1:0] mem[0:ENTRIES-1];
      reg [PTR_W-1:0] rd_ptr;

      always @(posedge clk) begin
        if (push) begin
          mem[wr_ptr] <= in_data;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rd_ptr <= {PTR_W{1'b0}};
        end else if (pop) begin
          rd_ptr <= (rd_ptr == DEPTH[PTR_W-1:0] - 1'b1) ? {PTR_W{1'b0}} : rd_ptr + 1'b1;
        end
      end

      assign out_valid = (fill != {CNT_W{1'b0}});
      assign out_data  = mem[rd_ptr];

    end else begin : g_ram

      // RAM storage with a two-entry output buffer
      // A read is issued only for entries written in an earlier cycle, so it
      // never meets a write to the same address. Two buffer entries cover
      // the read latency, so the FIFO still moves one entry a cycle.
      reg [CNT_W-1:0] ram_fill;
      reg [PTR_W-1:0] rd_ptr;
      reg rd_pending;
      reg [1:0] buf_fill;
      reg [WIDTH-1:0] buf_head;
      reg [WIDTH-1:0] buf_next;
      wire [WIDTH-1:0] ram_data;

      wire [1:0] buf_after_pop = buf_fill - {1'b0, pop};
      wire rd_issue = (ram_fill != {CNT_W{1'b0}}) &&
          ({1'b0, buf_after_pop} + {2'b00, rd_pending} < 3'd2);

      bza_ram_1r1w #(
          .DEPTH(ENTRIES),
          .WIDTH(WIDTH),
          .LANES(1)
      ) u_ram (
          .clk(clk),
          .wr_en(push),
          .wr_addr(wr_ptr),
          .wr_lane_en(1'b1),
          .wr_data(in_data),
          .rd_en(rd_issue),
          .rd_addr(rd_ptr),
          .rd_data(ram_data)
      );

      // Read pointer and RAM occupancy
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ram_fill <= {CNT_W{1'b0}};
          rd_ptr <= {PTR_W{1'b0}};
          rd_pending <= 1'b0;
        end else begin
          ram_fill   <= ram_fill + {{(CNT_W - 1) {1'b0}}, push} - {{(CNT_W - 1) {1'b0}}, rd_issue};
          rd_pending <= rd_issue;
          if (rd_issue) begin
            rd_ptr <= (rd_ptr == DEPTH[PTR_W-1:0] - 1'b1) ? {PTR_W{1'b0}} : rd_ptr + 1'b1;
          end
        end
      end

      // Output buffer fill
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          buf_fill <= 2'd0;
        end else begin
          buf_fill <= buf_after_pop + {1'b0, rd_pending};
        end
      end

      // Output buffer data
      always @(posedge clk) begin
        case ({
          rd_pending, pop, buf_fill
        })
          4'b1000, 4'b1101: buf_head <= ram_data;
          4'b1001: buf_next <= ram_data;
          4'b1110: begin
            buf_head <= buf_next;
            buf_next <= ram_data;
          end
          4'b0110: buf_head <= buf_next;
          default: ;
        endcase
      end

      assign out_valid = (buf_fill != 2'd0);
      assign out_data  = buf_head;

    end
  endgenerate

endmodule
