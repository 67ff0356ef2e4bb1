// LDPC posterior banks

module bza_rr_ldpc_mem (
    clk,
    post_wr_en,
    post_wr_addr,
    post_wr_data,
    post_rd_en,
    post_rd_addr,
    post_rd_data,
    hard_wr_en,
    hard_wr_addr,
    hard_wr_data,
    hard_rd_en,
    hard_rd_addr,
    hard_rd_data
);

  `include "bza_rr_params.vh"

  // Each bank keeps its even and odd columns in separate memories, so a
  // beat of two columns moves in one cycle.
  localparam integer SETS = 2 * BZA_RR_BANKS;
  localparam integer POST_DEPTH = BZA_RR_POST_DEPTH;
  localparam integer POST_ADDR_W = BZA_RR_POST_ADDR_W;
  parameter integer COL_BITS = BZA_RR_COL_BITS;
  localparam integer HARD_DEPTH = BZA_RR_USER_BEATS;
  localparam integer HARD_ADDR_W = BZA_RR_USER_BEAT_W;
  localparam integer HARD_BITS = BZA_RR_DATA_W;

  input wire clk;
  input wire [SETS-1:0] post_wr_en;
  input wire [SETS*POST_ADDR_W-1:0] post_wr_addr;
  input wire [SETS*COL_BITS-1:0] post_wr_data;
  input wire [SETS-1:0] post_rd_en;
  input wire [SETS*POST_ADDR_W-1:0] post_rd_addr;
  output wire [SETS*COL_BITS-1:0] post_rd_data;
  input wire [BZA_RR_BANKS-1:0] hard_wr_en;
  input wire [BZA_RR_BANKS*HARD_ADDR_W-1:0] hard_wr_addr;
  input wire [BZA_RR_BANKS*HARD_BITS-1:0] hard_wr_data;
  input wire [BZA_RR_BANKS-1:0] hard_rd_en;
  input wire [BZA_RR_BANKS*HARD_ADDR_W-1:0] hard_rd_addr;
  output wire [BZA_RR_BANKS*HARD_BITS-1:0] hard_rd_data;

  genvar set;
  genvar bank;
  generate
    // Posterior columns
    for (set = 0; set < SETS; set = set + 1) begin : g_post
      bza_ram_1r1w #(
          .DEPTH(POST_DEPTH),
          .WIDTH(COL_BITS),
          .LANES(1)
      ) u_post_ram (
          .clk(clk),
          .wr_en(post_wr_en[set]),
          .wr_addr(post_wr_addr[set*POST_ADDR_W+:POST_ADDR_W]),
          .wr_lane_en(1'b1),
          .wr_data(post_wr_data[set*COL_BITS+:COL_BITS]),
          .rd_en(post_rd_en[set]),
          .rd_addr(post_rd_addr[set*POST_ADDR_W+:POST_ADDR_W]),
          .rd_data(post_rd_data[set*COL_BITS+:COL_BITS])
      );
    end

    // Channel hard decisions of the user beats
    for (bank = 0; bank < BZA_RR_BANKS; bank = bank + 1) begin : g_hard
      bza_ram_1r1w #(
          .DEPTH(HARD_DEPTH),
          .WIDTH(HARD_BITS),
          .LANES(1)
      ) u_hard_ram (
          .clk(clk),
          .wr_en(hard_wr_en[bank]),
          .wr_addr(hard_wr_addr[bank*HARD_ADDR_W+:HARD_ADDR_W]),
          .wr_lane_en(1'b1),
          .wr_data(hard_wr_data[bank*HARD_BITS+:HARD_BITS]),
          .rd_en(hard_rd_en[bank]),
          .rd_addr(hard_rd_addr[bank*HARD_ADDR_W+:HARD_ADDR_W]),
          .rd_data(hard_rd_data[bank*HARD_BITS+:HARD_BITS])
      );
    end
  endgenerate

endmodule
