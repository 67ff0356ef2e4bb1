// Bzura-RR event counters

module bza_rr_csr_counters (
    clk,
    rst_n,
    count_clear,
    count_step,
    count_value
);

  parameter integer COUNTERS = 12;
  parameter integer STEP_W = 14;

  localparam integer COUNT_W = 32;

  input wire clk;
  input wire rst_n;
  input wire count_clear;
  input wire [COUNTERS*STEP_W-1:0] count_step;
  output wire [COUNTERS*COUNT_W-1:0] count_value;

  // Register the clear and the events
  // Both are registered to keep the APB decode and the event sources off the
  // adders, so an event lands in its counter one cycle later. The counters
  // read 0 in the cycle after the clear, and the events of the clear's own
  // cycle, which reach the adders in that cycle, are dropped.
  reg clear_q;
  reg [COUNTERS*STEP_W-1:0] step_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_q <= 1'b0;
      step_q  <= {COUNTERS * STEP_W{1'b0}};
    end else begin
      clear_q <= count_clear;
      step_q  <= count_step;
    end
  end

  // Count and wrap
  genvar index;
  generate
    for (index = 0; index < COUNTERS; index = index + 1) begin : g_counter
      reg  [COUNT_W-1:0] count_q;
      wire [COUNT_W-1:0] step = {{(COUNT_W - STEP_W) {1'b0}}, step_q[index*STEP_W+:STEP_W]};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q <= {COUNT_W{1'b0}};
        end else if (clear_q) begin
          count_q <= {COUNT_W{1'b0}};
        end else begin
          count_q <= count_q + step;
        end
      end

      assign count_value[index*COUNT_W+:COUNT_W] = clear_q ? {COUNT_W{1'b0}} : count_q;
    end
  endgenerate

endmodule
