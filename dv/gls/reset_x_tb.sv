// Netlist reset from unknown state

`timescale 1ns / 1ps

module reset_x_tb;

  localparam realtime PERIOD = 10ns;
  localparam int RESET_CYCLES = 8;
  localparam int REPORT_LIMIT = 20;

  // Declare the ports, RUN_CYCLES and the top of the block under test
  `include "top_ports.svh"

  localparam int SAMPLES = 2 * (RESET_CYCLES + RUN_CYCLES) + 1;

  int unknown = 0;
  int high = 0;
  int samples = 0;
  int reset_samples = 0;

  `RESET_X_TOP dut (.*);

  // Check the control outputs once
  task automatic take_sample(input int cycle, input string phase);
    check_controls(cycle, phase, unknown);
    if (rst_n === 1'b0) begin
      check_low_in_reset(cycle, phase, high);
      reset_samples++;
    end
    samples++;
  endtask

  // Sample in both clock phases
  // The first sample comes before any clock edge, so a control flop that
  // lacks its asynchronous reset shows as unknown even where its next value
  // is known. rst_n is released on a falling edge after RESET_CYCLES.
  initial begin
    $display("reset-x: checking %0d control outputs: %s", CONTROL_OUTPUTS, CONTROL_NAMES);
    clk   = 1'b0;
    rst_n = 1'b0;
    drive_idle();
    #(PERIOD / 4) take_sample(0, "before the first edge");
    #(PERIOD / 4);
    for (int cycle = 0; cycle < RESET_CYCLES + RUN_CYCLES; cycle++) begin
      clk = 1'b1;
      #(PERIOD / 4) take_sample(cycle, "high");
      #(PERIOD / 4) clk = 1'b0;
      if (cycle == RESET_CYCLES - 1) begin
        rst_n = 1'b1;
        $display("reset-x: released rst_n after cycle %0d", cycle);
      end
      #(PERIOD / 4) take_sample(cycle, "low");
      #(PERIOD / 4);
    end

    // Report the result
    if (unknown != 0 || high != 0 || samples != SAMPLES || reset_samples != 2 * RESET_CYCLES) begin
      $error("reset-x: FAIL, %0d unknown and %0d not low in reset, in %0d samples", unknown, high,
             samples);
    end else begin
      $display(
          "reset-x: PASS, %0d control outputs known in all %0d samples (%0d cycles in reset, %0d after)",
          CONTROL_OUTPUTS, samples, RESET_CYCLES, RUN_CYCLES);
    end
    $finish;
  end

endmodule
