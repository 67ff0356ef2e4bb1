// Power-loss controller

module bza_pwr_ctl (
    clk,
    rst_n,
    power_fail_n,
    cr_debounce,
    pw_taken,
    pw_freeze,
    pw_cnt_glitch,
    quiesce_done
);

  `include "bza_params.vh"
  `include "bza_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire power_fail_n;
  input wire [BZA_DEBOUNCE_W-1:0] cr_debounce;
  output wire pw_taken;
  output wire pw_freeze;
  output wire pw_cnt_glitch;
  output wire quiesce_done;

  // Synchronize power_fail_n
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
  // The low run is taken on its cr_debounce-th cycle. A run that ends earlier
  // is counted as a glitch.
  reg [BZA_DEBOUNCE_W-1:0] low_count;
  reg taken;
  reg glitch;
  wire [BZA_DEBOUNCE_W:0] low_next = {1'b0, low_count} + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_count <= {BZA_DEBOUNCE_W{1'b0}};
      taken <= 1'b0;
      glitch <= 1'b0;
    end else begin
      glitch <= 1'b0;
      if (!taken) begin
        if (!power_good) begin
          low_count <= low_next[BZA_DEBOUNCE_W-1:0];
          if (low_next >= {1'b0, cr_debounce}) begin
            taken <= 1'b1;
          end
        end else begin
          low_count <= {BZA_DEBOUNCE_W{1'b0}};
          glitch <= (low_count != {BZA_DEBOUNCE_W{1'b0}});
        end
      end
    end
  end

  assign pw_taken = taken;
  assign pw_freeze = taken;
  assign pw_cnt_glitch = glitch;

  // Quiesce
  assign quiesce_done = 1'b0;

endmodule
