// Read-recovery job table

module bza_rr_job (
    clk,
    rst_n,
    req_valid,
    req_ready,
    req_host_tag,
    req_addr,
    req_die,
    req_page,
    req_flags,
    fl_seen,
    csr_enable,
    csr_retry_steps,
    csr_retry_max,
    csr_soft_reads,
    csr_hard_mag,
    csr_offset,
    csr_hard_iter,
    csr_soft_iter,
    csr_deltas,
    csr_llr,
    job_hist_index,
    hist_lookup_step,
    job_start_valid,
    job_start_id,
    seq_walk_job,
    job_walk_flags,
    job_walk_hist_step,
    job_walk_hist_index,
    job_walk_soft_reads,
    job_walk_retry_max,
    job_walk_retry_steps,
    seq_issue_job,
    job_issue_addr,
    job_issue_page,
    job_issue_deltas,
    ld_param_job,
    job_ld_llr_row,
    job_ld_hard_mag,
    job_ld_offset,
    job_ld_hard_iter,
    job_ld_soft_iter,
    out_tag_job,
    job_out_host_tag,
    out_free_valid,
    out_free_job,
    job_in_use_count,
    job_ev_request,
    job_ev_hist_hit
);

  `include "bza_rr_params.vh"

  localparam integer JOBS = BZA_RR_JOBS;
  localparam integer JOB_W = BZA_RR_JOB_W;
  localparam integer CNT_W = BZA_RR_JOB_CNT_W;

  input wire clk;
  input wire rst_n;
  input wire req_valid;
  output wire req_ready;
  input wire [BZA_RR_HOST_TAG_W-1:0] req_host_tag;
  input wire [BZA_RR_ADDR_W-1:0] req_addr;
  input wire [BZA_RR_DIE_W-1:0] req_die;
  input wire [BZA_RR_PAGE_W-1:0] req_page;
  input wire [BZA_RR_FLAGS_W-1:0] req_flags;
  input wire fl_seen;
  input wire csr_enable;
  input wire [BZA_RR_STEPS_W-1:0] csr_retry_steps;
  input wire [BZA_RR_RETRY_MAX_W-1:0] csr_retry_max;
  input wire [BZA_RR_SOFT_W-1:0] csr_soft_reads;
  input wire [BZA_RR_HARD_MAG_W-1:0] csr_hard_mag;
  input wire [BZA_RR_OFFSET_W-1:0] csr_offset;
  input wire [BZA_RR_ITER_W-1:0] csr_hard_iter;
  input wire [BZA_RR_ITER_W-1:0] csr_soft_iter;
  input wire [BZA_RR_PAGES*BZA_RR_DELTAS_W-1:0] csr_deltas;
  input wire [BZA_RR_PAGES*BZA_RR_LLR_ROW_W-1:0] csr_llr;
  output wire [BZA_RR_HIST_W-1:0] job_hist_index;
  input wire [BZA_RR_STEP_W-1:0] hist_lookup_step;
  output wire job_start_valid;
  output wire [JOB_W-1:0] job_start_id;
  input wire [JOB_W-1:0] seq_walk_job;
  output wire [BZA_RR_FLAGS_W-1:0] job_walk_flags;
  output wire [BZA_RR_STEP_W-1:0] job_walk_hist_step;
  output wire [BZA_RR_HIST_W-1:0] job_walk_hist_index;
  output wire [BZA_RR_SOFT_W-1:0] job_walk_soft_reads;
  output wire [BZA_RR_RETRY_MAX_W-1:0] job_walk_retry_max;
  output wire [BZA_RR_STEPS_W-1:0] job_walk_retry_steps;
  input wire [JOB_W-1:0] seq_issue_job;
  output wire [BZA_RR_ADDR_W-1:0] job_issue_addr;
  output wire [BZA_RR_PAGE_W-1:0] job_issue_page;
  output wire [BZA_RR_DELTAS_W-1:0] job_issue_deltas;
  input wire [JOB_W-1:0] ld_param_job;
  output wire [BZA_RR_LLR_ROW_W-1:0] job_ld_llr_row;
  output wire [BZA_RR_HARD_MAG_W-1:0] job_ld_hard_mag;
  output wire [BZA_RR_OFFSET_W-1:0] job_ld_offset;
  output wire [BZA_RR_ITER_W-1:0] job_ld_hard_iter;
  output wire [BZA_RR_ITER_W-1:0] job_ld_soft_iter;
  input wire [JOB_W-1:0] out_tag_job;
  output wire [BZA_RR_HOST_TAG_W-1:0] job_out_host_tag;
  input wire out_free_valid;
  input wire [JOB_W-1:0] out_free_job;
  output wire [CNT_W-1:0] job_in_use_count;
  output wire job_ev_request;
  output wire job_ev_hist_hit;

  integer free_index;
  integer index;

  // Free set and count
  reg [JOBS-1:0] free_set;
  reg [CNT_W-1:0] in_use;
  reg start_valid;
  reg [JOB_W-1:0] start_id;
  reg hist_hit;

  // Copied parameters
  reg [BZA_RR_HOST_TAG_W-1:0] job_host_tag[0:JOBS-1];
  reg [BZA_RR_ADDR_W-1:0] job_addr[0:JOBS-1];
  reg [BZA_RR_HIST_W-1:0] job_hist[0:JOBS-1];
  reg [BZA_RR_FLAGS_W-1:0] job_flags[0:JOBS-1];
  reg [BZA_RR_STEP_W-1:0] job_hist_step[0:JOBS-1];
  reg [BZA_RR_SOFT_W-1:0] job_soft_reads[0:JOBS-1];
  reg [BZA_RR_RETRY_MAX_W-1:0] job_retry_max[0:JOBS-1];
  reg [BZA_RR_STEPS_W-1:0] job_retry_steps[0:JOBS-1];
  reg [BZA_RR_DELTAS_W-1:0] job_deltas[0:JOBS-1];
  reg [BZA_RR_LLR_ROW_W-1:0] job_llr_row[0:JOBS-1];
  reg [BZA_RR_HARD_MAG_W-1:0] job_hard_mag[0:JOBS-1];
  reg [BZA_RR_OFFSET_W-1:0] job_offset[0:JOBS-1];
  reg [BZA_RR_ITER_W-1:0] job_hard_iter[0:JOBS-1];
  reg [BZA_RR_ITER_W-1:0] job_soft_iter[0:JOBS-1];

  // Pick the lowest free job
  reg [JOB_W-1:0] pick_id;

  always @(*) begin
    pick_id = {JOB_W{1'b0}};
    for (free_index = JOBS - 1; free_index >= 0; free_index = free_index - 1) begin
      if (free_set[free_index]) begin
        pick_id = free_index[JOB_W-1:0];
      end
    end
  end

  assign req_ready = (free_set != {JOBS{1'b0}}) && csr_enable && fl_seen;

  wire take = req_valid && req_ready;
  wire [BZA_RR_HIST_W-1:0] req_hist = {req_die, req_page};

  // A history entry is a hit when the job's first read will use it
  wire hist_usable = hist_lookup_step != {BZA_RR_STEP_W{1'b0}} &&
      {1'b0, hist_lookup_step} < csr_retry_steps &&
      csr_retry_max != {BZA_RR_RETRY_MAX_W{1'b0}};

  // Track the free set
  // A job freed by the output unit is free again in the next cycle. A take
  // and a free never name the same job, because a taken job is not free.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_set <= {JOBS{1'b1}};
      in_use <= {CNT_W{1'b0}};
      start_valid <= 1'b0;
      start_id <= {JOB_W{1'b0}};
      hist_hit <= 1'b0;
    end else begin
      for (index = 0; index < JOBS; index = index + 1) begin
        if (take && pick_id == index[JOB_W-1:0]) begin
          free_set[index] <= 1'b0;
        end else if (out_free_valid && out_free_job == index[JOB_W-1:0]) begin
          free_set[index] <= 1'b1;
        end
      end
      case ({
        take, out_free_valid
      })
        2'b10:   in_use <= in_use + 1'b1;
        2'b01:   in_use <= in_use - 1'b1;
        default: in_use <= in_use;
      endcase
      start_valid <= take;
      hist_hit <= take && hist_usable;
      if (take) begin
        start_id <= pick_id;
      end
    end
  end

  // Copy the request and its parameters
  always @(posedge clk) begin
    if (take) begin
      job_host_tag[pick_id] <= req_host_tag;
      job_addr[pick_id] <= req_addr;
      job_hist[pick_id] <= req_hist;
      job_flags[pick_id] <= req_flags;
      job_hist_step[pick_id] <= hist_lookup_step;
      job_soft_reads[pick_id] <= csr_soft_reads;
      job_retry_max[pick_id] <= csr_retry_max;
      job_retry_steps[pick_id] <= csr_retry_steps;
      job_deltas[pick_id] <= csr_deltas[req_page*BZA_RR_DELTAS_W+:BZA_RR_DELTAS_W];
      job_llr_row[pick_id] <= csr_llr[req_page*BZA_RR_LLR_ROW_W+:BZA_RR_LLR_ROW_W];
      job_hard_mag[pick_id] <= csr_hard_mag;
      job_offset[pick_id] <= csr_offset;
      job_hard_iter[pick_id] <= csr_hard_iter;
      job_soft_iter[pick_id] <= csr_soft_iter;
    end
  end

  assign job_hist_index = req_hist;
  assign job_start_valid = start_valid;
  assign job_start_id = start_id;
  assign job_in_use_count = in_use;
  // Pulse the events with the start
  // They come a cycle after the take, because the history lookup leaves too
  // little of the take cycle for the counter increment.
  assign job_ev_request = start_valid;
  assign job_ev_hist_hit = hist_hit;

  // Read ports
  assign job_walk_flags = job_flags[seq_walk_job];
  assign job_walk_hist_step = job_hist_step[seq_walk_job];
  assign job_walk_hist_index = job_hist[seq_walk_job];
  assign job_walk_soft_reads = job_soft_reads[seq_walk_job];
  assign job_walk_retry_max = job_retry_max[seq_walk_job];
  assign job_walk_retry_steps = job_retry_steps[seq_walk_job];
  assign job_issue_addr = job_addr[seq_issue_job];
  assign job_issue_page = job_hist[seq_issue_job][BZA_RR_PAGE_W-1:0];
  assign job_issue_deltas = job_deltas[seq_issue_job];
  assign job_ld_llr_row = job_llr_row[ld_param_job];
  assign job_ld_hard_mag = job_hard_mag[ld_param_job];
  assign job_ld_offset = job_offset[ld_param_job];
  assign job_ld_hard_iter = job_hard_iter[ld_param_job];
  assign job_ld_soft_iter = job_soft_iter[ld_param_job];
  assign job_out_host_tag = job_host_tag[out_tag_job];

endmodule
