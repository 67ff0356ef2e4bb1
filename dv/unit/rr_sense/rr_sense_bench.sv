// Sense buffer and loader bench

module rr_sense_bench (
    clk,
    rst_n,
    rd_valid,
    rd_ready,
    rd_tag,
    rd_data,
    rd_last,
    rd_status,
    fl_idle,
    sns_fl_seen,
    seq_issue_valid,
    seq_issue_tag,
    seq_issue_soft,
    seq_issue_first,
    seq_issue_set_reads,
    sns_set_valid,
    sns_set_job,
    sns_set_fail,
    sns_ev_stray_beat,
    sns_ev_reset_burst,
    sns_log_valid,
    sns_log_code,
    sns_log_detail,
    sns_draining,
    row_take,
    row_take_job,
    row_take_index,
    sns_row_data_valid,
    sns_row_data,
    seq_dq_valid,
    seq_dq_job,
    seq_dq_soft,
    param_write,
    param_job,
    param_llr_row,
    param_hard_mag,
    param_offset,
    param_hard_iter,
    param_soft_iter,
    dec_bank_free,
    ld_claim_valid,
    ld_claim_bank,
    ld_wr_valid,
    ld_wr_bank,
    ld_wr_beat,
    ld_wr_llr,
    ld_wr_hard,
    ld_start_valid,
    dec_start_ready,
    ld_start_bank,
    ld_start_job,
    ld_start_soft,
    ld_start_offset,
    ld_start_iter_limit
);

  `include "bza_rr_params.vh"

  input logic clk;
  input logic rst_n;
  input logic rd_valid;
  output logic rd_ready;
  input logic [BZA_RR_TAG_W-1:0] rd_tag;
  input logic [BZA_RR_DATA_W-1:0] rd_data;
  input logic rd_last;
  input logic rd_status;
  input logic fl_idle;
  output logic sns_fl_seen;
  input logic seq_issue_valid;
  input logic [BZA_RR_TAG_W-1:0] seq_issue_tag;
  input logic seq_issue_soft;
  input logic seq_issue_first;
  input logic [BZA_RR_SOFT_W-1:0] seq_issue_set_reads;
  output logic sns_set_valid;
  output logic [BZA_RR_JOB_W-1:0] sns_set_job;
  output logic sns_set_fail;
  output logic sns_ev_stray_beat;
  output logic sns_ev_reset_burst;
  output logic sns_log_valid;
  output logic [BZA_RR_ERR_W-1:0] sns_log_code;
  output logic [BZA_RR_INFO_W-1:0] sns_log_detail;
  output logic sns_draining;
  output logic row_take;
  output logic [BZA_RR_JOB_W-1:0] row_take_job;
  output logic [BZA_RR_BEAT_W-1:0] row_take_index;
  output logic sns_row_data_valid;
  output logic [BZA_RR_ROW_BITS-1:0] sns_row_data;
  input logic seq_dq_valid;
  input logic [BZA_RR_JOB_W-1:0] seq_dq_job;
  input logic seq_dq_soft;
  input logic param_write;
  input logic [BZA_RR_JOB_W-1:0] param_job;
  input logic [BZA_RR_LLR_ROW_W-1:0] param_llr_row;
  input logic [BZA_RR_HARD_MAG_W-1:0] param_hard_mag;
  input logic [BZA_RR_OFFSET_W-1:0] param_offset;
  input logic [BZA_RR_ITER_W-1:0] param_hard_iter;
  input logic [BZA_RR_ITER_W-1:0] param_soft_iter;
  input logic [BZA_RR_BANKS-1:0] dec_bank_free;
  output logic ld_claim_valid;
  output logic ld_claim_bank;
  output logic ld_wr_valid;
  output logic ld_wr_bank;
  output logic [BZA_RR_BEAT_W-1:0] ld_wr_beat;
  output logic [BZA_RR_BEAT_LLR_BITS-1:0] ld_wr_llr;
  output logic [BZA_RR_DATA_W-1:0] ld_wr_hard;
  output logic ld_start_valid;
  input logic dec_start_ready;
  output logic ld_start_bank;
  output logic [BZA_RR_JOB_W-1:0] ld_start_job;
  output logic ld_start_soft;
  output logic [BZA_RR_OFFSET_W-1:0] ld_start_offset;
  output logic [BZA_RR_ITER_W-1:0] ld_start_iter_limit;

  // Copied job parameters, as the job table holds them
  logic [BZA_RR_LLR_ROW_W-1:0] llr_row[BZA_RR_JOBS];
  logic [BZA_RR_HARD_MAG_W-1:0] hard_mag[BZA_RR_JOBS];
  logic [BZA_RR_OFFSET_W-1:0] offset[BZA_RR_JOBS];
  logic [BZA_RR_ITER_W-1:0] hard_iter[BZA_RR_JOBS];
  logic [BZA_RR_ITER_W-1:0] soft_iter[BZA_RR_JOBS];

  always_ff @(posedge clk) begin
    if (param_write) begin
      llr_row[param_job] <= param_llr_row;
      hard_mag[param_job] <= param_hard_mag;
      offset[param_job] <= param_offset;
      hard_iter[param_job] <= param_hard_iter;
      soft_iter[param_job] <= param_soft_iter;
    end
  end

  logic [BZA_RR_JOB_W-1:0] ld_param_job;
  logic ld_row_valid;
  logic sns_row_ready;
  logic [BZA_RR_JOB_W-1:0] ld_row_job;
  logic [BZA_RR_BEAT_W-1:0] ld_row_index;

  assign row_take = ld_row_valid && sns_row_ready;
  assign row_take_job = ld_row_job;
  assign row_take_index = ld_row_index;

  bza_rr_sense u_sense (
      .clk(clk),
      .rst_n(rst_n),
      .rd_valid(rd_valid),
      .rd_ready(rd_ready),
      .rd_tag(rd_tag),
      .rd_data(rd_data),
      .rd_last(rd_last),
      .rd_status(rd_status),
      .fl_idle(fl_idle),
      .sns_fl_seen(sns_fl_seen),
      .seq_issue_valid(seq_issue_valid),
      .seq_issue_tag(seq_issue_tag),
      .seq_issue_soft(seq_issue_soft),
      .seq_issue_first(seq_issue_first),
      .seq_issue_set_reads(seq_issue_set_reads),
      .sns_set_valid(sns_set_valid),
      .sns_set_job(sns_set_job),
      .sns_set_fail(sns_set_fail),
      .ld_row_valid(ld_row_valid),
      .sns_row_ready(sns_row_ready),
      .ld_row_job(ld_row_job),
      .ld_row_index(ld_row_index),
      .sns_row_data_valid(sns_row_data_valid),
      .sns_row_data(sns_row_data),
      .sns_ev_stray_beat(sns_ev_stray_beat),
      .sns_ev_reset_burst(sns_ev_reset_burst),
      .sns_log_valid(sns_log_valid),
      .sns_log_code(sns_log_code),
      .sns_log_detail(sns_log_detail),
      .sns_draining(sns_draining)
  );

  bza_rr_load u_load (
      .clk(clk),
      .rst_n(rst_n),
      .seq_dq_valid(seq_dq_valid),
      .seq_dq_job(seq_dq_job),
      .seq_dq_soft(seq_dq_soft),
      .ld_param_job(ld_param_job),
      .job_ld_llr_row(llr_row[ld_param_job]),
      .job_ld_hard_mag(hard_mag[ld_param_job]),
      .job_ld_offset(offset[ld_param_job]),
      .job_ld_hard_iter(hard_iter[ld_param_job]),
      .job_ld_soft_iter(soft_iter[ld_param_job]),
      .ld_row_valid(ld_row_valid),
      .sns_row_ready(sns_row_ready),
      .ld_row_job(ld_row_job),
      .ld_row_index(ld_row_index),
      .sns_row_data_valid(sns_row_data_valid),
      .sns_row_data(sns_row_data),
      .dec_bank_free(dec_bank_free),
      .ld_claim_valid(ld_claim_valid),
      .ld_claim_bank(ld_claim_bank),
      .ld_wr_valid(ld_wr_valid),
      .ld_wr_bank(ld_wr_bank),
      .ld_wr_beat(ld_wr_beat),
      .ld_wr_llr(ld_wr_llr),
      .ld_wr_hard(ld_wr_hard),
      .ld_start_valid(ld_start_valid),
      .dec_start_ready(dec_start_ready),
      .ld_start_bank(ld_start_bank),
      .ld_start_job(ld_start_job),
      .ld_start_soft(ld_start_soft),
      .ld_start_offset(ld_start_offset),
      .ld_start_iter_limit(ld_start_iter_limit)
  );

endmodule
