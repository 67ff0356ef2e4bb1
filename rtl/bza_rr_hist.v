// Read-level history table

module bza_rr_hist (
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

  input wire clk;
  input wire rst_n;
  input wire [BZA_RR_HIST_W-1:0] job_hist_index;
  output wire [BZA_RR_STEP_W-1:0] hist_lookup_step;
  input wire seq_hist_valid;
  input wire [BZA_RR_HIST_W-1:0] seq_hist_index;
  input wire [BZA_RR_STEP_W-1:0] seq_hist_step;
  input wire [BZA_RR_HIST_W-1:0] csr_hist_index;
  input wire csr_hist_write;
  input wire [BZA_RR_STEP_W-1:0] csr_hist_wdata;
  input wire csr_hist_clear;
  output wire [BZA_RR_STEP_W-1:0] hist_cpu_rdata;

  reg [BZA_RR_STEP_W-1:0] hist_step[0:ENTRIES-1];

  // Write the entries
  // Firmware wins over a job's update of the same entry in the same cycle,
  // and a clear wins over both, so the table is empty after every clear.
  genvar entry;
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_entry
      wire cpu_hit = csr_hist_write && csr_hist_index == entry[BZA_RR_HIST_W-1:0];
      wire seq_hit = seq_hist_valid && seq_hist_index == entry[BZA_RR_HIST_W-1:0];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          hist_step[entry] <= {BZA_RR_STEP_W{1'b0}};
        end else if (csr_hist_clear) begin
          hist_step[entry] <= {BZA_RR_STEP_W{1'b0}};
        end else if (cpu_hit) begin
          hist_step[entry] <= csr_hist_wdata;
        end else if (seq_hit) begin
          hist_step[entry] <= seq_hist_step;
        end
      end
    end
  endgenerate

  // Read ports
  assign hist_lookup_step = hist_step[job_hist_index];
  assign hist_cpu_rdata   = hist_step[csr_hist_index];

endmodule
