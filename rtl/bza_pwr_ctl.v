// pwr ctl (interface stub)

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

  assign pw_taken = 1'b0;
  assign pw_freeze = 1'b0;
  assign pw_cnt_glitch = 1'b0;
  assign quiesce_done = 1'b0;

endmodule
