// Program tracker slot state

module bza_pt_slots (
    clk,
    rst_n,
    alloc_valid,
    alloc_slot,
    issue_inc,
    issue_dec,
    issue_slot,
    close_valid,
    close_slot,
    cpl_dec,
    cpl_fail,
    cpl_abort,
    cpl_slot,
    cpl_outstanding,
    cpl_fails,
    cpl_aborting,
    cpl_open,
    reissue_slot,
    reissue_aborting,
    job_slot,
    job_aborting,
    take_valid,
    take_slot,
    rollback_vec
);

  `include "bza_params.vh"

  localparam integer OUT_W = BZA_COUNT_W;
  localparam [BZA_RETRY_W-1:0] FAILS_MAX = {BZA_RETRY_W{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire alloc_valid;
  input wire [BZA_SLOT_W-1:0] alloc_slot;
  input wire issue_inc;
  input wire issue_dec;
  input wire [BZA_SLOT_W-1:0] issue_slot;
  input wire close_valid;
  input wire [BZA_SLOT_W-1:0] close_slot;
  input wire cpl_dec;
  input wire cpl_fail;
  input wire cpl_abort;
  input wire [BZA_SLOT_W-1:0] cpl_slot;
  output wire [OUT_W-1:0] cpl_outstanding;
  output wire [BZA_RETRY_W-1:0] cpl_fails;
  output wire cpl_aborting;
  output wire cpl_open;
  input wire [BZA_SLOT_W-1:0] reissue_slot;
  output wire reissue_aborting;
  input wire [BZA_SLOT_W-1:0] job_slot;
  output wire job_aborting;
  input wire take_valid;
  input wire [BZA_SLOT_W-1:0] take_slot;
  output wire [BZA_SLOTS-1:0] rollback_vec;

  // Per-slot state
  // Outstanding counts programs at the flash plus failed entries waiting in
  // the reissue queue, so an aborting slot rolls back only when no queued
  // reissue can still name its rows.
  reg [OUT_W-1:0] outstanding[0:BZA_SLOTS-1];
  reg [BZA_RETRY_W-1:0] fails[0:BZA_SLOTS-1];
  reg [BZA_SLOTS-1:0] aborting;
  reg [BZA_SLOTS-1:0] job_open;
  reg [BZA_SLOTS-1:0] rollback;
  reg [BZA_SLOTS-1:0] taken;

  assign cpl_outstanding = outstanding[cpl_slot];
  assign cpl_fails = fails[cpl_slot];
  assign cpl_aborting = aborting[cpl_slot];
  assign cpl_open = job_open[cpl_slot];
  assign reissue_aborting = aborting[reissue_slot];
  assign job_aborting = aborting[job_slot];
  assign rollback_vec = rollback;

  genvar slot;
  generate
    for (slot = 0; slot < BZA_SLOTS; slot = slot + 1) begin : g_slot
      localparam [BZA_SLOT_W-1:0] SLOT = slot[BZA_SLOT_W-1:0];
      wire alloc_hit = alloc_valid && (alloc_slot == SLOT);
      wire inc_hit = issue_inc && (issue_slot == SLOT);
      wire dec_issue_hit = issue_dec && (issue_slot == SLOT);
      wire dec_cpl_hit = cpl_dec && (cpl_slot == SLOT);
      wire fail_hit = cpl_fail && (cpl_slot == SLOT);
      wire abort_hit = cpl_abort && (cpl_slot == SLOT);
      wire close_hit = close_valid && (close_slot == SLOT);
      wire take_hit = take_valid && (take_slot == SLOT);
      wire [OUT_W-1:0] gain = {{(OUT_W - 1) {1'b0}}, inc_hit};
      wire [OUT_W-1:0] loss = {{(OUT_W - 1) {1'b0}}, dec_issue_hit} +
          {{(OUT_W - 1) {1'b0}}, dec_cpl_hit};
      wire rollback_due = aborting[slot] && !job_open[slot] && !taken[slot] &&
          (outstanding[slot] == {OUT_W{1'b0}});

      // Count outstanding programs
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          outstanding[slot] <= {OUT_W{1'b0}};
        end else if (alloc_hit) begin
          outstanding[slot] <= {OUT_W{1'b0}};
        end else begin
          outstanding[slot] <= outstanding[slot] + gain - loss;
        end
      end

      // Count failures
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fails[slot] <= {BZA_RETRY_W{1'b0}};
        end else if (alloc_hit) begin
          fails[slot] <= {BZA_RETRY_W{1'b0}};
        end else if (fail_hit && (fails[slot] != FAILS_MAX)) begin
          fails[slot] <= fails[slot] + 1'b1;
        end
      end

      // Job, abort and rollback flags
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          aborting[slot] <= 1'b0;
          job_open[slot] <= 1'b0;
          rollback[slot] <= 1'b0;
          taken[slot] <= 1'b0;
        end else if (alloc_hit) begin
          aborting[slot] <= 1'b0;
          job_open[slot] <= 1'b1;
          rollback[slot] <= 1'b0;
          taken[slot] <= 1'b0;
        end else begin
          if (abort_hit) begin
            aborting[slot] <= 1'b1;
          end
          if (close_hit) begin
            job_open[slot] <= 1'b0;
          end
          rollback[slot] <= rollback_due && !take_hit;
          if (take_hit) begin
            taken[slot] <= 1'b1;
          end
        end
      end
    end
  endgenerate

endmodule
