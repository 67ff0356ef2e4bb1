// One-read one-write RAM wrapper, synthesis view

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

  // Choose the macro tiling
  // Arrays over 4,096 bits are tiled from the platform's 1R1W register-file
  // macros, 128 or 64 words of 64 bits with a bit write mask.
  localparam integer FLOP_LIMIT_BITS = 4096;
  localparam integer USE_MACRO = (DEPTH * WIDTH > FLOP_LIMIT_BITS) ? 1 : 0;
  localparam integer MACRO_DEPTH = (DEPTH >= 128) ? 128 : 64;
  localparam integer MACRO_ADDR_W = (DEPTH >= 128) ? 7 : 6;
  localparam integer MACRO_WIDTH = 64;
  localparam integer ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam integer COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam integer ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam integer EXT_ADDR_W = MACRO_ADDR_W + ROW_W;
  localparam integer PAD_W = COLS * MACRO_WIDTH;

  input wire clk;
  input wire wr_en;
  input wire [ADDR_W-1:0] wr_addr;
  input wire [LANES-1:0] wr_lane_en;
  input wire [WIDTH-1:0] wr_data;
  input wire rd_en;
  input wire [ADDR_W-1:0] rd_addr;
  output wire [WIDTH-1:0] rd_data;

  generate
    if (USE_MACRO == 0) begin : g_flops

      // Hold the words
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_q;

      // Write the enabled lanes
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
          rd_data_q <= mem[rd_addr];
        end
      end

      assign rd_data = rd_data_q;

    end else begin : g_macros

      // Widen addresses to the tile grid
      wire [EXT_ADDR_W-1:0] wr_addr_ext;
      wire [EXT_ADDR_W-1:0] rd_addr_ext;
      if (EXT_ADDR_W > ADDR_W) begin : g_widen
        assign wr_addr_ext = {{(EXT_ADDR_W - ADDR_W) {1'b0}}, wr_addr};
        assign rd_addr_ext = {{(EXT_ADDR_W - ADDR_W) {1'b0}}, rd_addr};
      end else begin : g_same
        assign wr_addr_ext = wr_addr;
        assign rd_addr_ext = rd_addr;
      end

      wire [MACRO_ADDR_W-1:0] wr_word = wr_addr_ext[MACRO_ADDR_W-1:0];
      wire [MACRO_ADDR_W-1:0] rd_word = rd_addr_ext[MACRO_ADDR_W-1:0];
      wire [ROW_W-1:0] wr_row = wr_addr_ext[MACRO_ADDR_W+:ROW_W];
      wire [ROW_W-1:0] rd_row = rd_addr_ext[MACRO_ADDR_W+:ROW_W];

      // Expand lane enables to a bit mask
      wire [PAD_W-1:0] wr_mask_pad;
      wire [PAD_W-1:0] wr_data_pad;
      genvar bit_index;
      for (bit_index = 0; bit_index < PAD_W; bit_index = bit_index + 1) begin : g_mask
        if (bit_index < WIDTH) begin : g_used
          assign wr_mask_pad[bit_index] = wr_lane_en[bit_index/LANE_W];
          assign wr_data_pad[bit_index] = wr_data[bit_index];
        end else begin : g_pad
          assign wr_mask_pad[bit_index] = 1'b0;
          assign wr_data_pad[bit_index] = 1'b0;
        end
      end

      // Remember the row being read
      // The macros hold their read data between reads, so only the row select
      // needs a register to match the flop view.
      reg [ROW_W-1:0] rd_row_q;
      always @(posedge clk) begin
        if (rd_en) begin
          rd_row_q <= rd_row;
        end
      end

      // Tile the macros
      // The row array is padded to a power of two, so the select below never
      // reads past its end.
      wire [PAD_W-1:0] row_data[0:(1<<ROW_W)-1];
      genvar row;
      genvar col;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        localparam [ROW_W-1:0] ROW_ID = row;
        wire row_wr_en = wr_en && (wr_row == ROW_ID);
        wire row_rd_en = rd_en && (rd_row == ROW_ID);
        for (col = 0; col < COLS; col = col + 1) begin : g_col
          if (MACRO_DEPTH == 128) begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rclk(clk),
                .ren_in(row_rd_en),
                .raddr_in(rd_word),
                .rdata_out(row_data[row][col*MACRO_WIDTH+:MACRO_WIDTH]),
                .wclk(clk),
                .wen_in(row_wr_en),
                .waddr_in(wr_word),
                .wdata_in(wr_data_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in(wr_mask_pad[col*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end else begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk(clk),
                .ren_in(row_rd_en),
                .raddr_in(rd_word),
                .rdata_out(row_data[row][col*MACRO_WIDTH+:MACRO_WIDTH]),
                .wclk(clk),
                .wen_in(row_wr_en),
                .waddr_in(wr_word),
                .wdata_in(wr_data_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in(wr_mask_pad[col*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
        end
      end

      // Tie off the spare rows
      genvar spare;
      for (spare = ROWS; spare < (1 << ROW_W); spare = spare + 1) begin : g_spare
        assign row_data[spare] = {PAD_W{1'b0}};
      end

      // Select the row read last
      // Bits above WIDTH come from the padding columns and are never read.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [PAD_W-1:0] rd_data_pad = row_data[rd_row_q];
      /* verilator lint_on UNUSEDSIGNAL */
      assign rd_data = rd_data_pad[WIDTH-1:0];

    end
  endgenerate

endmodule
