// Job table, sequencer and history under test

module bza_rr_seq_unit (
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
    csr_hist_index,
    csr_hist_write,
    csr_hist_wdata,
    csr_hist_clear,
    hist_cpu_rdata,
    seq_tbl_page,
    seq_tbl_step,
    csr_tbl_offsets,
    cmd_valid,
    cmd_ready,
    cmd_tag,
    cmd_addr,
    cmd_page,
    cmd_offsets,
    seq_issue_valid,
    seq_issue_tag,
    seq_issue_soft,
    seq_issue_first,
    seq_issue_set_reads,
    sns_set_valid,
    sns_set_job,
    sns_set_fail,
    seq_dq_valid,
    seq_dq_job,
    seq_dq_soft,
    ld_param_job,
    job_ld_llr_row,
    job_ld_hard_mag,
    job_ld_offset,
    job_ld_hard_iter,
    job_ld_soft_iter,
    dec_verdict_valid,
    dec_verdict_job,
    dec_verdict_success,
    dec_verdict_iter,
    dec_verdict_synd,
    seq_hist_valid,
    seq_hist_index,
    seq_hist_step,
    seq_end_valid,
    seq_end_job,
    seq_end_status,
    seq_end_reads,
    seq_end_step,
    seq_end_iter,
    out_tag_job,
    job_out_host_tag,
    out_free_valid,
    out_free_job,
    job_in_use_count,
    job_ev_request,
    job_ev_hist_hit,
    job_start_valid,
    job_start_id
);

  `include "bza_rr_params.vh"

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
  input wire [BZA_RR_HIST_W-1:0] csr_hist_index;
  input wire csr_hist_write;
  input wire [BZA_RR_STEP_W-1:0] csr_hist_wdata;
  input wire csr_hist_clear;
  output wire [BZA_RR_STEP_W-1:0] hist_cpu_rdata;
  output wire [BZA_RR_PAGE_W-1:0] seq_tbl_page;
  output wire [BZA_RR_STEP_W-1:0] seq_tbl_step;
  input wire [BZA_RR_OFFSETS_W-1:0] csr_tbl_offsets;
  output wire cmd_valid;
  input wire cmd_ready;
  output wire [BZA_RR_TAG_W-1:0] cmd_tag;
  output wire [BZA_RR_ADDR_W-1:0] cmd_addr;
  output wire [BZA_RR_PAGE_W-1:0] cmd_page;
  output wire [BZA_RR_OFFSETS_W-1:0] cmd_offsets;
  output wire seq_issue_valid;
  output wire [BZA_RR_TAG_W-1:0] seq_issue_tag;
  output wire seq_issue_soft;
  output wire seq_issue_first;
  output wire [BZA_RR_SOFT_W-1:0] seq_issue_set_reads;
  input wire sns_set_valid;
  input wire [BZA_RR_JOB_W-1:0] sns_set_job;
  input wire sns_set_fail;
  output wire seq_dq_valid;
  output wire [BZA_RR_JOB_W-1:0] seq_dq_job;
  output wire seq_dq_soft;
  input wire [BZA_RR_JOB_W-1:0] ld_param_job;
  output wire [BZA_RR_LLR_ROW_W-1:0] job_ld_llr_row;
  output wire [BZA_RR_HARD_MAG_W-1:0] job_ld_hard_mag;
  output wire [BZA_RR_OFFSET_W-1:0] job_ld_offset;
  output wire [BZA_RR_ITER_W-1:0] job_ld_hard_iter;
  output wire [BZA_RR_ITER_W-1:0] job_ld_soft_iter;
  input wire dec_verdict_valid;
  input wire [BZA_RR_JOB_W-1:0] dec_verdict_job;
  input wire dec_verdict_success;
  input wire [BZA_RR_ITER_W-1:0] dec_verdict_iter;
  input wire [BZA_RR_SYND_W-1:0] dec_verdict_synd;
  output wire seq_hist_valid;
  output wire [BZA_RR_HIST_W-1:0] seq_hist_index;
  output wire [BZA_RR_STEP_W-1:0] seq_hist_step;
  output wire seq_end_valid;
  output wire [BZA_RR_JOB_W-1:0] seq_end_job;
  output wire [1:0] seq_end_status;
  output wire [BZA_RR_READS_W-1:0] seq_end_reads;
  output wire [BZA_RR_STEP_W-1:0] seq_end_step;
  output wire [BZA_RR_ITER_W-1:0] seq_end_iter;
  input wire [BZA_RR_JOB_W-1:0] out_tag_job;
  output wire [BZA_RR_HOST_TAG_W-1:0] job_out_host_tag;
  input wire out_free_valid;
  input wire [BZA_RR_JOB_W-1:0] out_free_job;
  output wire [BZA_RR_JOB_CNT_W-1:0] job_in_use_count;
  output wire job_ev_request;
  output wire job_ev_hist_hit;
  output wire job_start_valid;
  output wire [BZA_RR_JOB_W-1:0] job_start_id;

  wire [BZA_RR_HIST_W-1:0] job_hist_index;
  wire [BZA_RR_STEP_W-1:0] hist_lookup_step;
  wire [BZA_RR_JOB_W-1:0] seq_walk_job;
  wire [BZA_RR_FLAGS_W-1:0] job_walk_flags;
  wire [BZA_RR_STEP_W-1:0] job_walk_hist_step;
  wire [BZA_RR_HIST_W-1:0] job_walk_hist_index;
  wire [BZA_RR_SOFT_W-1:0] job_walk_soft_reads;
  wire [BZA_RR_RETRY_MAX_W-1:0] job_walk_retry_max;
  wire [BZA_RR_STEPS_W-1:0] job_walk_retry_steps;
  wire [BZA_RR_JOB_W-1:0] seq_issue_job;
  wire [BZA_RR_ADDR_W-1:0] job_issue_addr;
  wire [BZA_RR_PAGE_W-1:0] job_issue_page;
  wire [BZA_RR_DELTAS_W-1:0] job_issue_deltas;

  bza_rr_job u_job (
      .clk(clk),
      .rst_n(rst_n),
      .req_valid(req_valid),
      .req_ready(req_ready),
      .req_host_tag(req_host_tag),
      .req_addr(req_addr),
      .req_die(req_die),
      .req_page(req_page),
      .req_flags(req_flags),
      .fl_seen(fl_seen),
      .csr_enable(csr_enable),
      .csr_retry_steps(csr_retry_steps),
      .csr_retry_max(csr_retry_max),
      .csr_soft_reads(csr_soft_reads),
      .csr_hard_mag(csr_hard_mag),
      .csr_offset(csr_offset),
      .csr_hard_iter(csr_hard_iter),
      .csr_soft_iter(csr_soft_iter),
      .csr_deltas(csr_deltas),
      .csr_llr(csr_llr),
      .job_hist_index(job_hist_index),
      .hist_lookup_step(hist_lookup_step),
      .job_start_valid(job_start_valid),
      .job_start_id(job_start_id),
      .seq_walk_job(seq_walk_job),
      .job_walk_flags(job_walk_flags),
      .job_walk_hist_step(job_walk_hist_step),
      .job_walk_hist_index(job_walk_hist_index),
      .job_walk_soft_reads(job_walk_soft_reads),
      .job_walk_retry_max(job_walk_retry_max),
      .job_walk_retry_steps(job_walk_retry_steps),
      .seq_issue_job(seq_issue_job),
      .job_issue_addr(job_issue_addr),
      .job_issue_page(job_issue_page),
      .job_issue_deltas(job_issue_deltas),
      .ld_param_job(ld_param_job),
      .job_ld_llr_row(job_ld_llr_row),
      .job_ld_hard_mag(job_ld_hard_mag),
      .job_ld_offset(job_ld_offset),
      .job_ld_hard_iter(job_ld_hard_iter),
      .job_ld_soft_iter(job_ld_soft_iter),
      .out_tag_job(out_tag_job),
      .job_out_host_tag(job_out_host_tag),
      .out_free_valid(out_free_valid),
      .out_free_job(out_free_job),
      .job_in_use_count(job_in_use_count),
      .job_ev_request(job_ev_request),
      .job_ev_hist_hit(job_ev_hist_hit)
  );

  bza_rr_hist u_hist (
      .clk(clk),
      .rst_n(rst_n),
      .job_hist_index(job_hist_index),
      .hist_lookup_step(hist_lookup_step),
      .seq_hist_valid(seq_hist_valid),
      .seq_hist_index(seq_hist_index),
      .seq_hist_step(seq_hist_step),
      .csr_hist_index(csr_hist_index),
      .csr_hist_write(csr_hist_write),
      .csr_hist_wdata(csr_hist_wdata),
      .csr_hist_clear(csr_hist_clear),
      .hist_cpu_rdata(hist_cpu_rdata)
  );

  bza_rr_seq u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .fl_seen(fl_seen),
      .sns_draining(1'b0),
      .job_start_valid(job_start_valid),
      .job_start_id(job_start_id),
      .seq_walk_job(seq_walk_job),
      .job_walk_flags(job_walk_flags),
      .job_walk_hist_step(job_walk_hist_step),
      .job_walk_hist_index(job_walk_hist_index),
      .job_walk_soft_reads(job_walk_soft_reads),
      .job_walk_retry_max(job_walk_retry_max),
      .job_walk_retry_steps(job_walk_retry_steps),
      .seq_issue_job(seq_issue_job),
      .job_issue_addr(job_issue_addr),
      .job_issue_page(job_issue_page),
      .job_issue_deltas(job_issue_deltas),
      .seq_tbl_page(seq_tbl_page),
      .seq_tbl_step(seq_tbl_step),
      .csr_tbl_offsets(csr_tbl_offsets),
      .cmd_valid(cmd_valid),
      .cmd_ready(cmd_ready),
      .cmd_tag(cmd_tag),
      .cmd_addr(cmd_addr),
      .cmd_page(cmd_page),
      .cmd_offsets(cmd_offsets),
      .seq_issue_valid(seq_issue_valid),
      .seq_issue_tag(seq_issue_tag),
      .seq_issue_soft(seq_issue_soft),
      .seq_issue_first(seq_issue_first),
      .seq_issue_set_reads(seq_issue_set_reads),
      .sns_set_valid(sns_set_valid),
      .sns_set_job(sns_set_job),
      .sns_set_fail(sns_set_fail),
      .seq_dq_valid(seq_dq_valid),
      .seq_dq_job(seq_dq_job),
      .seq_dq_soft(seq_dq_soft),
      .dec_verdict_valid(dec_verdict_valid),
      .dec_verdict_job(dec_verdict_job),
      .dec_verdict_success(dec_verdict_success),
      .dec_verdict_iter(dec_verdict_iter),
      .dec_verdict_synd(dec_verdict_synd),
      .seq_hist_valid(seq_hist_valid),
      .seq_hist_index(seq_hist_index),
      .seq_hist_step(seq_hist_step),
      .seq_end_valid(seq_end_valid),
      .seq_end_job(seq_end_job),
      .seq_end_status(seq_end_status),
      .seq_end_reads(seq_end_reads),
      .seq_end_step(seq_end_step),
      .seq_end_iter(seq_end_iter)
  );

endmodule
