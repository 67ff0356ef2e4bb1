// Bzura-GC table error queue

module bza_gc_table_errq (
    clk,
    rst_n,
    push_valid,
    push_code,
    push_info,
    push_limit,
    push_sb,
    level,
    err_valid,
    err_code,
    err_info
);

  `include "bza_gc_params.vh"
  `include "bza_gc_defs.vh"

  parameter integer DEPTH = 8;
  localparam integer LEVEL_W = $clog2(DEPTH + 1);
  localparam integer ENTRY_W = BZA_GC_ERR_W + BZA_GC_INFO_W + 1 + BZA_GC_SB_W;
  localparam [BZA_GC_ERR_W-1:0] NO_ERROR = {BZA_GC_ERR_W{1'b0}};

  input wire clk;
  input wire rst_n;
  input wire push_valid;
  input wire [BZA_GC_ERR_W-1:0] push_code;
  input wire [BZA_GC_INFO_W-1:0] push_info;
  input wire push_limit;
  input wire [BZA_GC_SB_W-1:0] push_sb;
  output wire [LEVEL_W-1:0] level;
  output wire err_valid;
  output wire [BZA_GC_ERR_W-1:0] err_code;
  output wire [BZA_GC_INFO_W-1:0] err_info;

  // One entry per update
  // An entry carries the update's state error and its count-limit flag, so
  // an update that raises both takes one push and two cycles at the output.
  wire head_valid;
  wire head_pop;
  wire [ENTRY_W-1:0] head;

  /* verilator lint_off UNUSEDSIGNAL */
  // The queue never fills, because the pipeline stops choosing updates while
  // it lacks room for every update in flight.
  wire push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  bza_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(DEPTH)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(push_valid),
      .in_ready(push_ready),
      .in_data({push_code, push_info, push_limit, push_sb}),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data(head),
      .count(level)
  );

  // Split the head entry
  wire [BZA_GC_ERR_W-1:0] head_code = head[ENTRY_W-1-:BZA_GC_ERR_W];
  wire [BZA_GC_INFO_W-1:0] head_info = head[BZA_GC_SB_W+1+:BZA_GC_INFO_W];
  wire head_limit = head[BZA_GC_SB_W];
  wire [BZA_GC_SB_W-1:0] head_sb = head[BZA_GC_SB_W-1:0];

  reg limit_turn;
  wire head_first = (head_code != NO_ERROR) && !limit_turn;

  assign head_pop = head_valid && !(head_first && head_limit);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limit_turn <= 1'b0;
    end else if (head_valid) begin
      limit_turn <= head_first && head_limit;
    end
  end

  // Drive the log port
  assign err_valid = head_valid;
  assign err_code  = head_first ? head_code : BZA_GC_E_COUNT_LIMIT;
  assign err_info  = head_first ? head_info : {{(BZA_GC_INFO_W - BZA_GC_SB_W) {1'b0}}, head_sb};

endmodule
