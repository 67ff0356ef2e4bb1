// CRC-32C over 128-bit beats

module bza_crc32c (
    clk,
    rst_n,
    in_valid,
    in_first,
    in_last,
    in_data,
    crc_valid,
    crc_value
);

  `include "bza_params.vh"
  `include "bza_defs.vh"

  localparam integer BEAT_BITS = BZA_AXI_DATA_W;
  localparam integer CRC_W = 32;
  localparam [CRC_W-1:0] CRC_POLY = 32'h82F6_3B78;
  localparam [CRC_W-1:0] CRC_INIT = 32'hFFFF_FFFF;

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  input wire in_first;
  input wire in_last;
  input wire [BEAT_BITS-1:0] in_data;
  output wire crc_valid;
  output wire [CRC_W-1:0] crc_value;

  // Remainder left by one set data bit after the rest of the beat
  function [CRC_W-1:0] bit_column;
    input integer position;
    integer step;
    reg [CRC_W-1:0] remainder;
    begin
      remainder = CRC_POLY;
      for (step = position + 1; step < BEAT_BITS; step = step + 1) begin
        remainder = remainder[0] ? ((remainder >> 1) ^ CRC_POLY) : (remainder >> 1);
      end
      bit_column = remainder;
    end
  endfunction

  // Data bits that feed one remainder bit
  function [BEAT_BITS-1:0] row_mask;
    input [4:0] remainder_bit;
    integer position;
    reg [CRC_W-1:0] column;
    begin
      row_mask = {BEAT_BITS{1'b0}};
      for (position = 0; position < BEAT_BITS; position = position + 1) begin
        column = bit_column(position);
        row_mask[position] = column[remainder_bit];
      end
    end
  endfunction

  // Fold of the initial remainder into an empty beat
  function [CRC_W-1:0] init_fold;
    input [CRC_W-1:0] seed;
    integer position;
    begin
      init_fold = {CRC_W{1'b0}};
      for (position = 0; position < CRC_W; position = position + 1) begin
        if (seed[position]) begin
          init_fold = init_fold ^ bit_column(position);
        end
      end
    end
  endfunction

  localparam [CRC_W-1:0] INIT_FOLD = init_fold(CRC_INIT);

  // Stage 1 beat contribution and stage 2 remainder fold
  wire [CRC_W-1:0] beat_part;
  wire [CRC_W-1:0] remainder_fold;
  reg  [CRC_W-1:0] part_s1;
  reg  [CRC_W-1:0] remainder_s2;

  genvar out_bit;
  generate
    for (out_bit = 0; out_bit < CRC_W; out_bit = out_bit + 1) begin : g_matrix
      localparam [BEAT_BITS-1:0] MASK = row_mask(out_bit);
      assign beat_part[out_bit] = ^(in_data & MASK);
      assign remainder_fold[out_bit] = ^(remainder_s2 & MASK[CRC_W-1:0]);
    end
  endgenerate

  // Stage 1 control
  reg valid_s1;
  reg first_s1;
  reg last_s1;
  reg done_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      first_s1 <= 1'b0;
      last_s1  <= 1'b0;
      done_s2  <= 1'b0;
    end else begin
      valid_s1 <= in_valid;
      first_s1 <= in_valid && in_first;
      last_s1  <= in_valid && in_last;
      done_s2  <= valid_s1 && last_s1;
    end
  end

  // Stage 1 data
  always @(posedge clk) begin
    if (in_valid) begin
      part_s1 <= beat_part;
    end
  end

  // Stage 2 fold, the only feedback path
  always @(posedge clk) begin
    if (valid_s1) begin
      remainder_s2 <= part_s1 ^ (first_s1 ? INIT_FOLD : remainder_fold);
    end
  end

  assign crc_valid = done_s2;
  assign crc_value = ~remainder_s2;

endmodule
