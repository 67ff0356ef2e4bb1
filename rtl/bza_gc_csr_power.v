// Collector power-fail input

module bza_gc_csr_power (
    clk,
    rst_n,
    power_fail_n,
    debounce,
    power_take,
    power_taken,
    power_glitch
);

  `include "bza_gc_params.vh"

  input wire clk;
  input wire rst_n;
  input wire power_fail_n;
  input wire [BZA_GC_DEBOUNCE_W-1:0] debounce;
  output wire power_take;
  output wire power_taken;
  output wire power_glitch;

  // Synchronize the comparator
  wire power_good;

  bza_sync #(
      .RESET_VALUE(1'b1)
  ) u_power_sync (
      .clk(clk),
      .rst_n(rst_n),
      .d(power_fail_n),
      .q(power_good)
  );

  // Debounce
  // A low run is taken on its debounce-th cycle. A run that ends earlier is
  // reported as a glitch a cycle after it ends.
  reg [BZA_GC_DEBOUNCE_W-1:0] low_count;
  reg taken;
  reg glitch;
  wire [BZA_GC_DEBOUNCE_W:0] low_next = {1'b0, low_count} + 1'b1;
  wire take = !taken && !power_good && (low_next >= {1'b0, debounce});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_count <= {BZA_GC_DEBOUNCE_W{1'b0}};
      taken <= 1'b0;
      glitch <= 1'b0;
    end else begin
      glitch <= 1'b0;
      if (!taken) begin
        if (!power_good) begin
          low_count <= low_next[BZA_GC_DEBOUNCE_W-1:0];
          taken <= take;
        end else begin
          low_count <= {BZA_GC_DEBOUNCE_W{1'b0}};
          glitch <= (low_count != {BZA_GC_DEBOUNCE_W{1'b0}});
        end
      end
    end
  end

  assign power_take   = take;
  assign power_taken  = taken;
  assign power_glitch = glitch;

endmodule
