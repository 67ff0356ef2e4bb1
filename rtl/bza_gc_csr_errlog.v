// Collector error log

module bza_gc_csr_errlog (
    clk,
    rst_n,
    src_valid,
    src_code,
    src_info,
    log_pop,
    log_clear_overflow,
    log_count,
    log_overflow,
    log_head_code,
    log_head_info,
    log_pushed,
    log_queue_lost,
    log_full_lost
);

  `include "bza_gc_params.vh"

  parameter integer SOURCES = 6;

  localparam integer QUEUE_DEPTH = 2;
  localparam integer QUEUE_CNT_W = 2;
  localparam integer LOG_DEPTH = 16;
  localparam integer STAMP_W = 5;
  localparam integer ENTRY_W = BZA_GC_ERR_W + BZA_GC_INFO_W;
  localparam integer QUEUE_W = STAMP_W + ENTRY_W;

  input wire clk;
  input wire rst_n;
  input wire [SOURCES-1:0] src_valid;
  input wire [SOURCES*BZA_GC_ERR_W-1:0] src_code;
  input wire [SOURCES*BZA_GC_INFO_W-1:0] src_info;
  input wire log_pop;
  input wire log_clear_overflow;
  output wire [4:0] log_count;
  output wire log_overflow;
  output wire [BZA_GC_ERR_W-1:0] log_head_code;
  output wire [BZA_GC_INFO_W-1:0] log_head_info;
  output wire log_pushed;
  output wire [SOURCES-1:0] log_queue_lost;
  output wire log_full_lost;

  integer i;
  integer j;

  // Cycle stamp
  // Queued errors are never older than 12 cycles, so a 5-bit stamp orders
  // them without wrapping ambiguity.
  reg [STAMP_W-1:0] stamp;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stamp <= {STAMP_W{1'b0}};
    end else begin
      stamp <= stamp + 1'b1;
    end
  end

  // Source queues
  wire [SOURCES-1:0] queue_ready;
  wire [SOURCES-1:0] queue_valid;
  wire [SOURCES-1:0] queue_pop;
  wire [SOURCES*QUEUE_W-1:0] queue_head;
  wire [SOURCES*QUEUE_CNT_W-1:0] queue_count;
  wire [SOURCES*STAMP_W-1:0] queue_age;

  genvar source;
  generate
    for (source = 0; source < SOURCES; source = source + 1) begin : g_queue
      bza_fifo #(
          .WIDTH(QUEUE_W),
          .DEPTH(QUEUE_DEPTH)
      ) u_queue (
          .clk(clk),
          .rst_n(rst_n),
          .in_valid(src_valid[source]),
          .in_ready(queue_ready[source]),
          .in_data({
            stamp,
            src_code[source*BZA_GC_ERR_W+:BZA_GC_ERR_W],
            src_info[source*BZA_GC_INFO_W+:BZA_GC_INFO_W]
          }),
          .out_valid(queue_valid[source]),
          .out_ready(queue_pop[source]),
          .out_data(queue_head[source*QUEUE_W+:QUEUE_W]),
          .count(queue_count[source*QUEUE_CNT_W+:QUEUE_CNT_W])
      );

      assign queue_age[source*STAMP_W+:STAMP_W] = stamp - queue_head[source*QUEUE_W+ENTRY_W+:STAMP_W];
    end
  endgenerate

  assign log_queue_lost = src_valid & ~queue_ready;

  // Pick the oldest head
  // Every head is compared with every other one at once. Heads of one cycle
  // go lowest source first.
  reg [SOURCES-1:0] pick;
  reg [ENTRY_W-1:0] pick_entry;
  reg beaten;

  always @(*) begin
    pick = {SOURCES{1'b0}};
    for (i = 0; i < SOURCES; i = i + 1) begin
      beaten = 1'b0;
      for (j = 0; j < SOURCES; j = j + 1) begin
        if (j < i) begin
          if (queue_valid[j] && (queue_age[j*STAMP_W+:STAMP_W] >= queue_age[i*STAMP_W+:STAMP_W])) begin
            beaten = 1'b1;
          end
        end else if (j > i) begin
          if (queue_valid[j] && (queue_age[j*STAMP_W+:STAMP_W] > queue_age[i*STAMP_W+:STAMP_W])) begin
            beaten = 1'b1;
          end
        end
      end
      pick[i] = queue_valid[i] && !beaten;
    end
  end

  always @(*) begin
    pick_entry = {ENTRY_W{1'b0}};
    for (i = 0; i < SOURCES; i = i + 1) begin
      if (pick[i]) begin
        pick_entry = pick_entry | queue_head[i*QUEUE_W+:ENTRY_W];
      end
    end
  end

  assign queue_pop = pick;

  // Log queue
  wire move = |pick;
  wire log_ready;
  wire log_valid;
  wire [ENTRY_W-1:0] log_entry;

  bza_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(LOG_DEPTH)
  ) u_log_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(move),
      .in_ready(log_ready),
      .in_data(pick_entry),
      .out_valid(log_valid),
      .out_ready(log_pop),
      .out_data(log_entry),
      .count(log_count)
  );

  assign log_pushed = move && log_ready;
  assign log_full_lost = move && !log_ready;

  // Overflow
  // A loss in the same cycle as a clear wins.
  reg  overflow;
  wire lost = log_full_lost || (log_queue_lost != {SOURCES{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overflow <= 1'b0;
    end else if (lost) begin
      overflow <= 1'b1;
    end else if (log_clear_overflow) begin
      overflow <= 1'b0;
    end
  end

  assign log_overflow  = overflow;

  // Oldest entry
  assign log_head_code = log_valid ? log_entry[ENTRY_W-1-:BZA_GC_ERR_W] : {BZA_GC_ERR_W{1'b0}};
  assign log_head_info = log_valid ? log_entry[BZA_GC_INFO_W-1:0] : {BZA_GC_INFO_W{1'b0}};

  // Unused queue levels
  // The source queues report their level, which the log does not need.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_levels = ^queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
