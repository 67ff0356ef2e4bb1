// One-port RAM wrapper, synthesis view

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

  // Choose the macro tiling
  // Arrays over 4,096 bits are tiled from the platform's one-port macro of
  // 256 words of 256 bits, which has no write mask.
  localparam integer FLOP_LIMIT_BITS = 4096;
  localparam integer USE_MACRO = (DEPTH * WIDTH > FLOP_LIMIT_BITS) ? 1 : 0;
  localparam integer MACRO_DEPTH = 256;
  localparam integer MACRO_ADDR_W = 8;
  localparam integer MACRO_WIDTH = 256;
  localparam integer ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam integer COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam integer ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam integer EXT_ADDR_W = MACRO_ADDR_W + ROW_W;
  localparam integer PAD_W = COLS * MACRO_WIDTH;

  input wire clk;
  input wire en;
  input wire wr_en;
  input wire [ADDR_W-1:0] addr;
  input wire [WIDTH-1:0] wr_data;
  output wire [WIDTH-1:0] rd_data;

  generate
    if (USE_MACRO == 0) begin : g_flops

      // Hold the words
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_q;

      // Write or read the word
      always @(posedge clk) begin
        if (en) begin
          if (wr_en) begin
            mem[addr] <= wr_data;
          end else begin
            rd_data_q <= mem[addr];
          end
        end
      end

      assign rd_data = rd_data_q;

    end else begin : g_macros

      // Widen the address to the tile grid
      wire [EXT_ADDR_W-1:0] addr_ext;
      if (EXT_ADDR_W > ADDR_W) begin : g_widen
        assign addr_ext = {{(EXT_ADDR_W - ADDR_W) {1'b0}}, addr};
      end else begin : g_same
        assign addr_ext = addr;
      end

      wire [MACRO_ADDR_W-1:0] word = addr_ext[MACRO_ADDR_W-1:0];
      wire [ROW_W-1:0] row_select = addr_ext[MACRO_ADDR_W+:ROW_W];

      // Pad the write data to whole macros
      wire [PAD_W-1:0] wr_data_pad;
      if (PAD_W > WIDTH) begin : g_pad
        assign wr_data_pad = {{(PAD_W - WIDTH) {1'b0}}, wr_data};
      end else begin : g_full
        assign wr_data_pad = wr_data;
      end

      // Remember the row being read
      reg [ROW_W-1:0] rd_row_q;
      always @(posedge clk) begin
        if (en && !wr_en) begin
          rd_row_q <= row_select;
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
        wire row_en = en && (row_select == ROW_ID);
        for (col = 0; col < COLS; col = col + 1) begin : g_col
          fakeram7_256x256 u_macro (
              .clk(clk),
              .ce_in(row_en),
              .we_in(wr_en),
              .addr_in(word),
              .wd_in(wr_data_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out(row_data[row][col*MACRO_WIDTH+:MACRO_WIDTH])
          );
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
