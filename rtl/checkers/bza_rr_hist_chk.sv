// Read-level history checker

module bza_rr_hist_chk (
    clk,
    rst_n,
    job_hist_index,
    hist_lookup_step,
    seq_hist_valid,
    seq_hist_index,
    seq_hist_step,
    csr_hist_index,
    csr_hist_write,
    csr_hist_wdata,
    csr_hist_clear,
    hist_cpu_rdata
);

  `include "bza_rr_params.vh"

  localparam integer ENTRIES = BZA_RR_HIST_ENTRIES;

  input logic clk;
  input logic rst_n;
  input logic [BZA_RR_HIST_W-1:0] job_hist_index;
  input logic [BZA_RR_STEP_W-1:0] hist_lookup_step;
  input logic seq_hist_valid;
  input logic [BZA_RR_HIST_W-1:0] seq_hist_index;
  input logic [BZA_RR_STEP_W-1:0] seq_hist_step;
  input logic [BZA_RR_HIST_W-1:0] csr_hist_index;
  input logic csr_hist_write;
  input logic [BZA_RR_STEP_W-1:0] csr_hist_wdata;
  input logic csr_hist_clear;
  input logic [BZA_RR_STEP_W-1:0] hist_cpu_rdata;

  // The checker samples rst_n on the clock
  /* verilator lint_off SYNCASYNCNET */

  // Shadow table
  // The checker keeps its own table with the documented order: a clear
  // wins over a firmware write, which wins over a job's update.
  logic [BZA_RR_STEP_W-1:0] shadow[ENTRIES];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        shadow[entry] <= '0;
      end
    end else if (csr_hist_clear) begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        shadow[entry] <= '0;
      end
    end else begin
      if (seq_hist_valid && !(csr_hist_write && csr_hist_index == seq_hist_index)) begin
        shadow[seq_hist_index] <= seq_hist_step;
      end
      if (csr_hist_write) begin
        shadow[csr_hist_index] <= csr_hist_wdata;
      end
    end
  end

  // Reads match the shadow
  lookup_matches :
  assert property (@(posedge clk) disable iff (!rst_n) hist_lookup_step == shadow[job_hist_index])
  else
    $error(
        "history lookup of entry %0d gave %0d, expected %0d",
        job_hist_index,
        hist_lookup_step,
        shadow[job_hist_index]
    );

  cpu_read_matches :
  assert property (@(posedge clk) disable iff (!rst_n) hist_cpu_rdata == shadow[csr_hist_index])
  else
    $error(
        "history read of entry %0d gave %0d, expected %0d",
        csr_hist_index,
        hist_cpu_rdata,
        shadow[csr_hist_index]
    );

  // Races worth seeing
  cover property (@(posedge clk) disable iff (!rst_n)
      seq_hist_valid && csr_hist_write && csr_hist_index == seq_hist_index);
  cover property (@(posedge clk) disable iff (!rst_n) seq_hist_valid && csr_hist_clear);
  cover property (@(posedge clk) disable iff (!rst_n)
      seq_hist_valid && job_hist_index == seq_hist_index);

endmodule

bind bza_rr_hist bza_rr_hist_chk u_hist_chk (.*);
