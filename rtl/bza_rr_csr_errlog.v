// Bzura-RR error log

module bza_rr_csr_errlog (
    clk,
    rst_n,
    src_valid,
    src_code,
    src_detail,
    log_pop,
    log_clear_overflow,
    log_count,
    log_overflow,
    log_head_code,
    log_head_detail,
    log_pushed,
    log_lost
);

  `include "bza_rr_params.vh"

  localparam integer SOURCES = 2;
  localparam integer LOG_DEPTH = 16;
  localparam integer HALF_DEPTH = LOG_DEPTH / 2;
  localparam integer HALF_CNT_W = $clog2(HALF_DEPTH + 1);
  localparam integer COUNT_W = $clog2(LOG_DEPTH + 1);
  localparam integer ENTRY_W = BZA_RR_ERR_W + BZA_RR_INFO_W;

  input wire clk;
  input wire rst_n;
  input wire [SOURCES-1:0] src_valid;
  input wire [SOURCES*BZA_RR_ERR_W-1:0] src_code;
  input wire [SOURCES*BZA_RR_INFO_W-1:0] src_detail;
  input wire log_pop;
  input wire log_clear_overflow;
  output wire [COUNT_W-1:0] log_count;
  output wire log_overflow;
  output wire [BZA_RR_ERR_W-1:0] log_head_code;
  output wire [BZA_RR_INFO_W-1:0] log_head_detail;
  output wire log_pushed;
  output wire log_lost;

  // Order the entries of this cycle
  // Source 0 goes first when both report, which the log allows.
  wire [ENTRY_W-1:0] entry0 = {src_code[0+:BZA_RR_ERR_W], src_detail[0+:BZA_RR_INFO_W]};
  wire [ENTRY_W-1:0] entry1 = {
    src_code[BZA_RR_ERR_W+:BZA_RR_ERR_W], src_detail[BZA_RR_INFO_W+:BZA_RR_INFO_W]
  };
  wire first_valid = src_valid[0] || src_valid[1];
  wire second_valid = src_valid[0] && src_valid[1];
  wire [ENTRY_W-1:0] first_entry = src_valid[0] ? entry0 : entry1;

  // Two halves take alternate entries
  // Entry k of the log sits in half (oldest half + k) mod 2, so two entries
  // can be written and one read in every cycle. The halves never differ by
  // more than one entry, so the log is full when the half due next is.
  reg wr_half;
  reg rd_half;
  wire [1:0] half_in_valid;
  wire [1:0] half_in_ready;
  wire [2*ENTRY_W-1:0] half_in_data;
  wire [1:0] half_out_valid;
  wire [1:0] half_out_ready;
  wire [2*ENTRY_W-1:0] half_out_data;
  wire [2*HALF_CNT_W-1:0] half_count;

  wire first_push = first_valid && half_in_ready[wr_half];
  wire second_push = second_valid && first_push && half_in_ready[!wr_half];
  wire head_valid = half_out_valid[rd_half];
  wire pop = log_pop && head_valid;

  genvar half;
  generate
    for (half = 0; half < 2; half = half + 1) begin : g_half
      wire due = (wr_half == half[0]);

      assign half_in_valid[half] = due ? first_valid : second_push;
      assign half_in_data[half*ENTRY_W+:ENTRY_W] = due ? first_entry : entry1;
      assign half_out_ready[half] = pop && (rd_half == half[0]);

      bza_fifo #(
          .WIDTH(ENTRY_W),
          .DEPTH(HALF_DEPTH)
      ) u_half (
          .clk(clk),
          .rst_n(rst_n),
          .in_valid(half_in_valid[half]),
          .in_ready(half_in_ready[half]),
          .in_data(half_in_data[half*ENTRY_W+:ENTRY_W]),
          .out_valid(half_out_valid[half]),
          .out_ready(half_out_ready[half]),
          .out_data(half_out_data[half*ENTRY_W+:ENTRY_W]),
          .count(half_count[half*HALF_CNT_W+:HALF_CNT_W])
      );
    end
  endgenerate

  // Move the half pointers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_half <= 1'b0;
      rd_half <= 1'b0;
    end else begin
      wr_half <= wr_half ^ (first_push && !second_push);
      rd_half <= rd_half ^ pop;
    end
  end

  assign log_count = {1'b0, half_count[0+:HALF_CNT_W]} + {1'b0, half_count[HALF_CNT_W+:HALF_CNT_W]};
  assign log_pushed = first_push;
  assign log_lost = (first_valid && !first_push) || (second_valid && !second_push);

  // Overflow
  // A loss in the same cycle as a clear wins.
  reg overflow;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overflow <= 1'b0;
    end else if (log_lost) begin
      overflow <= 1'b1;
    end else if (log_clear_overflow) begin
      overflow <= 1'b0;
    end
  end

  assign log_overflow = overflow;

  // Oldest entry
  wire [ENTRY_W-1:0] head_entry = half_out_data[rd_half*ENTRY_W+:ENTRY_W];
  assign log_head_code   = head_valid ? head_entry[ENTRY_W-1-:BZA_RR_ERR_W] : {BZA_RR_ERR_W{1'b0}};
  assign log_head_detail = head_valid ? head_entry[BZA_RR_INFO_W-1:0] : {BZA_RR_INFO_W{1'b0}};

endmodule
