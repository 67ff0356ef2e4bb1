// Read-recovery job table checker

module bza_rr_job_chk (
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

  input logic clk;
  input logic rst_n;
  input logic req_valid;
  input logic req_ready;
  input logic [BZA_RR_HOST_TAG_W-1:0] req_host_tag;
  input logic [BZA_RR_ADDR_W-1:0] req_addr;
  input logic [BZA_RR_DIE_W-1:0] req_die;
  input logic [BZA_RR_PAGE_W-1:0] req_page;
  input logic [BZA_RR_FLAGS_W-1:0] req_flags;
  input logic fl_seen;
  input logic csr_enable;
  input logic [BZA_RR_STEPS_W-1:0] csr_retry_steps;
  input logic [BZA_RR_RETRY_MAX_W-1:0] csr_retry_max;
  input logic [BZA_RR_SOFT_W-1:0] csr_soft_reads;
  input logic [BZA_RR_HARD_MAG_W-1:0] csr_hard_mag;
  input logic [BZA_RR_OFFSET_W-1:0] csr_offset;
  input logic [BZA_RR_ITER_W-1:0] csr_hard_iter;
  input logic [BZA_RR_ITER_W-1:0] csr_soft_iter;
  input logic [BZA_RR_PAGES*BZA_RR_DELTAS_W-1:0] csr_deltas;
  input logic [BZA_RR_PAGES*BZA_RR_LLR_ROW_W-1:0] csr_llr;
  input logic [BZA_RR_HIST_W-1:0] job_hist_index;
  input logic [BZA_RR_STEP_W-1:0] hist_lookup_step;
  input logic job_start_valid;
  input logic [JOB_W-1:0] job_start_id;
  input logic [JOB_W-1:0] seq_walk_job;
  input logic [BZA_RR_FLAGS_W-1:0] job_walk_flags;
  input logic [BZA_RR_STEP_W-1:0] job_walk_hist_step;
  input logic [BZA_RR_HIST_W-1:0] job_walk_hist_index;
  input logic [BZA_RR_SOFT_W-1:0] job_walk_soft_reads;
  input logic [BZA_RR_RETRY_MAX_W-1:0] job_walk_retry_max;
  input logic [BZA_RR_STEPS_W-1:0] job_walk_retry_steps;
  input logic [JOB_W-1:0] seq_issue_job;
  input logic [BZA_RR_ADDR_W-1:0] job_issue_addr;
  input logic [BZA_RR_PAGE_W-1:0] job_issue_page;
  input logic [BZA_RR_DELTAS_W-1:0] job_issue_deltas;
  input logic [JOB_W-1:0] ld_param_job;
  input logic [BZA_RR_LLR_ROW_W-1:0] job_ld_llr_row;
  input logic [BZA_RR_HARD_MAG_W-1:0] job_ld_hard_mag;
  input logic [BZA_RR_OFFSET_W-1:0] job_ld_offset;
  input logic [BZA_RR_ITER_W-1:0] job_ld_hard_iter;
  input logic [BZA_RR_ITER_W-1:0] job_ld_soft_iter;
  input logic [JOB_W-1:0] out_tag_job;
  input logic [BZA_RR_HOST_TAG_W-1:0] job_out_host_tag;
  input logic out_free_valid;
  input logic [JOB_W-1:0] out_free_job;
  input logic [CNT_W-1:0] job_in_use_count;
  input logic job_ev_request;
  input logic job_ev_hist_hit;

  // The checker samples rst_n on the clock
  /* verilator lint_off SYNCASYNCNET */

  wire take = req_valid && req_ready;

  // Copied parameters of one job
  typedef struct packed {
    logic [BZA_RR_HOST_TAG_W-1:0] host_tag;
    logic [BZA_RR_ADDR_W-1:0] addr;
    logic [BZA_RR_HIST_W-1:0] hist_index;
    logic [BZA_RR_FLAGS_W-1:0] flags;
    logic [BZA_RR_STEP_W-1:0] hist_step;
    logic [BZA_RR_SOFT_W-1:0] soft_reads;
    logic [BZA_RR_RETRY_MAX_W-1:0] retry_max;
    logic [BZA_RR_STEPS_W-1:0] retry_steps;
    logic [BZA_RR_DELTAS_W-1:0] deltas;
    logic [BZA_RR_LLR_ROW_W-1:0] llr_row;
    logic [BZA_RR_HARD_MAG_W-1:0] hard_mag;
    logic [BZA_RR_OFFSET_W-1:0] offset;
    logic [BZA_RR_ITER_W-1:0] hard_iter;
    logic [BZA_RR_ITER_W-1:0] soft_iter;
  } params_t;

  // Shadow of the jobs in use
  // A request's values are held for one cycle and filed under the job that
  // the start pulse names.
  logic [JOBS-1:0] used;
  params_t shadow[JOBS];
  params_t taken;

  wire params_t at_take =
  '{
      host_tag: req_host_tag,
      addr: req_addr,
      hist_index: {req_die, req_page},
      flags: req_flags,
      hist_step: hist_lookup_step,
      soft_reads: csr_soft_reads,
      retry_max: csr_retry_max,
      retry_steps: csr_retry_steps,
      deltas: csr_deltas[req_page*BZA_RR_DELTAS_W+:BZA_RR_DELTAS_W],
      llr_row: csr_llr[req_page*BZA_RR_LLR_ROW_W+:BZA_RR_LLR_ROW_W],
      hard_mag: csr_hard_mag,
      offset: csr_offset,
      hard_iter: csr_hard_iter,
      soft_iter: csr_soft_iter
  }
  ;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used <= '0;
    end else begin
      if (job_start_valid) begin
        used[job_start_id]   <= 1'b1;
        shadow[job_start_id] <= taken;
      end
      if (out_free_valid) begin
        used[out_free_job] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (take) begin
      taken <= at_take;
    end
  end

  // The count includes the job taken in the last cycle, whose start is
  // being shown now.
  wire [CNT_W-1:0] in_use_due = CNT_W'($countones(used)) + CNT_W'(job_start_valid);

  // Expected view of a selected job
  function automatic logic view_valid(input logic [JOB_W-1:0] sel);
    return (job_start_valid && sel == job_start_id) || used[sel];
  endfunction

  function automatic params_t view(input logic [JOB_W-1:0] sel);
    return (job_start_valid && sel == job_start_id) ? taken : shadow[sel];
  endfunction

  // Each port returns only some fields of its view
  /* verilator lint_off UNUSEDSIGNAL */
  params_t walk_view;
  params_t issue_view;
  params_t load_view;
  params_t out_view;
  /* verilator lint_on UNUSEDSIGNAL */

  assign walk_view  = view(seq_walk_job);
  assign issue_view = view(seq_issue_job);
  assign load_view  = view(ld_param_job);
  assign out_view   = view(out_tag_job);

  // Quiet in reset
  always @(posedge clk) begin
    if (!rst_n) begin
      quiet_in_reset :
      assert (!req_ready && !job_start_valid && !job_ev_request && !job_ev_hist_hit &&
          job_in_use_count == '0)
      else $error("job table ready, start or event high in reset");
    end
  end

  // Intake rules
  ready_rules :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_ready |-> fl_seen && csr_enable && in_use_due < CNT_W'(JOBS))
  else
    $error(
        "request ready with %0d jobs in use, enable %0d, flash seen %0d",
        job_in_use_count,
        csr_enable,
        fl_seen
    );

  freed_job_ready :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n && out_free_valid
  ) && csr_enable && fl_seen |-> req_ready)
  else $error("request not ready in the cycle after a job was freed");

  // Events follow the take by one cycle
  logic request_due;
  logic hit_due;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_due <= 1'b0;
      hit_due <= 1'b0;
    end else begin
      request_due <= take;
      hit_due <= take && hist_lookup_step != '0 && {1'b0, hist_lookup_step} < csr_retry_steps &&
          csr_retry_max != '0;
    end
  end

  request_events :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_ev_request == request_due && job_ev_hist_hit == hit_due)
  else
    $error(
        "request event %0d and history hit %0d, expected %0d and %0d",
        job_ev_request,
        job_ev_hist_hit,
        request_due,
        hit_due
    );

  lookup_index :
  assert property (@(posedge clk) disable iff (!rst_n) job_hist_index == {req_die, req_page})
  else
    $error("history lookup of entry %0d for die %0d page %0d", job_hist_index, req_die, req_page);

  // Exactly-once use
  start_after_take :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> job_start_valid == $past(
      take
  ))
  else $error("job start %0d does not follow a request", job_start_valid);

  start_free_job :
  assert property (@(posedge clk) disable iff (!rst_n) job_start_valid |-> !used[job_start_id])
  else $error("job %0d started while in use", job_start_id);

  free_used_job :
  assert property (@(posedge clk) disable iff (!rst_n) out_free_valid |-> used[out_free_job] &&
      !(job_start_valid && job_start_id == out_free_job))
  else $error("job %0d freed while not in use", out_free_job);

  in_use_count :
  assert property (@(posedge clk) disable iff (!rst_n) job_in_use_count == in_use_due)
  else $error("in-use count %0d, expected %0d", job_in_use_count, in_use_due);

  // Read ports return the copied parameters
  walk_port :
  assert property (@(posedge clk) disable iff (!rst_n) view_valid(
      seq_walk_job
  ) |-> job_walk_flags == walk_view.flags && job_walk_hist_step == walk_view.hist_step &&
      job_walk_hist_index == walk_view.hist_index && job_walk_soft_reads == walk_view.soft_reads &&
      job_walk_retry_max == walk_view.retry_max && job_walk_retry_steps == walk_view.retry_steps)
  else $error("walk parameters of job %0d differ from its request", seq_walk_job);

  issue_port :
  assert property (@(posedge clk) disable iff (!rst_n) view_valid(
      seq_issue_job
  ) |-> job_issue_addr == issue_view.addr && job_issue_page ==
      issue_view.hist_index[BZA_RR_PAGE_W-1:0] && job_issue_deltas == issue_view.deltas)
  else $error("issue parameters of job %0d differ from its request", seq_issue_job);

  load_port :
  assert property (@(posedge clk) disable iff (!rst_n) view_valid(
      ld_param_job
  ) |-> job_ld_llr_row == load_view.llr_row && job_ld_hard_mag == load_view.hard_mag &&
      job_ld_offset == load_view.offset && job_ld_hard_iter == load_view.hard_iter &&
      job_ld_soft_iter == load_view.soft_iter)
  else $error("decode parameters of job %0d differ from its request", ld_param_job);

  output_port :
  assert property (@(posedge clk) disable iff (!rst_n) view_valid(
      out_tag_job
  ) |-> job_out_host_tag == out_view.host_tag)
  else $error("host tag of job %0d differs from its request", out_tag_job);

  // Cases worth seeing
  c_table_full :
  cover property (@(posedge clk) disable iff (!rst_n) &used);
  c_take_and_free :
  cover property (@(posedge clk) disable iff (!rst_n) take && out_free_valid);
  c_history_hit :
  cover property (@(posedge clk) disable iff (!rst_n) job_ev_hist_hit);

endmodule

bind bza_rr_job bza_rr_job_chk u_job_chk (.*);
