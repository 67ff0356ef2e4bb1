// Bzura-RR top

module bza_rr_top (
    clk,
    rst_n,
    req_valid,
    req_ready,
    req_host_tag,
    req_addr,
    req_die,
    req_page,
    req_flags,
    cmd_valid,
    cmd_ready,
    cmd_tag,
    cmd_addr,
    cmd_page,
    cmd_offsets,
    rd_valid,
    rd_ready,
    rd_tag,
    rd_data,
    rd_last,
    rd_status,
    fl_idle,
    dout_valid,
    dout_ready,
    dout_host_tag,
    dout_data,
    dout_last,
    res_valid,
    res_ready,
    res_host_tag,
    res_status,
    res_reads,
    res_step,
    res_iterations,
    res_corrected,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pprot,
    prdata,
    pready,
    pslverr,
    irq
);

  `include "bza_rr_params.vh"

  input wire clk;
  input wire rst_n;

  // Request input
  input wire req_valid;
  output wire req_ready;
  input wire [BZA_RR_HOST_TAG_W-1:0] req_host_tag;
  input wire [BZA_RR_ADDR_W-1:0] req_addr;
  input wire [BZA_RR_DIE_W-1:0] req_die;
  input wire [BZA_RR_PAGE_W-1:0] req_page;
  input wire [BZA_RR_FLAGS_W-1:0] req_flags;

  // Read command output
  output wire cmd_valid;
  input wire cmd_ready;
  output wire [BZA_RR_TAG_W-1:0] cmd_tag;
  output wire [BZA_RR_ADDR_W-1:0] cmd_addr;
  output wire [BZA_RR_PAGE_W-1:0] cmd_page;
  output wire [BZA_RR_OFFSETS_W-1:0] cmd_offsets;

  // Read data input
  input wire rd_valid;
  output wire rd_ready;
  input wire [BZA_RR_TAG_W-1:0] rd_tag;
  input wire [BZA_RR_DATA_W-1:0] rd_data;
  input wire rd_last;
  input wire rd_status;
  input wire fl_idle;

  // Data output
  output wire dout_valid;
  input wire dout_ready;
  output wire [BZA_RR_HOST_TAG_W-1:0] dout_host_tag;
  output wire [BZA_RR_DATA_W-1:0] dout_data;
  output wire dout_last;

  // Result output
  output wire res_valid;
  input wire res_ready;
  output wire [BZA_RR_HOST_TAG_W-1:0] res_host_tag;
  output wire [1:0] res_status;
  output wire [BZA_RR_READS_W-1:0] res_reads;
  output wire [BZA_RR_STEP_W-1:0] res_step;
  output wire [BZA_RR_ITER_W-1:0] res_iterations;
  output wire [BZA_RR_CORR_W-1:0] res_corrected;

  // APB4 slave
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [11:0] paddr;
  input wire [31:0] pwdata;
  input wire [3:0] pstrb;
  input wire [2:0] pprot;
  output wire [31:0] prdata;
  output wire pready;
  output wire pslverr;
  output wire irq;

  // Configuration
  wire csr_enable;
  wire [BZA_RR_STEPS_W-1:0] csr_retry_steps;
  wire [BZA_RR_RETRY_MAX_W-1:0] csr_retry_max;
  wire [BZA_RR_SOFT_W-1:0] csr_soft_reads;
  wire [BZA_RR_HARD_MAG_W-1:0] csr_hard_mag;
  wire [BZA_RR_OFFSET_W-1:0] csr_offset;
  wire [BZA_RR_ITER_W-1:0] csr_hard_iter;
  wire [BZA_RR_ITER_W-1:0] csr_soft_iter;
  wire [BZA_RR_PAGES*BZA_RR_DELTAS_W-1:0] csr_deltas;
  wire [BZA_RR_PAGES*BZA_RR_LLR_ROW_W-1:0] csr_llr;
  wire [BZA_RR_OFFSETS_W-1:0] csr_tbl_offsets;

  // History access
  wire [BZA_RR_HIST_W-1:0] csr_hist_index;
  wire csr_hist_write;
  wire [BZA_RR_STEP_W-1:0] csr_hist_wdata;
  wire csr_hist_clear;
  wire [BZA_RR_STEP_W-1:0] hist_cpu_rdata;
  wire [BZA_RR_STEP_W-1:0] hist_lookup_step;

  // Job table
  wire job_start_valid;
  wire [BZA_RR_JOB_W-1:0] job_start_id;
  wire [BZA_RR_HIST_W-1:0] job_hist_index;
  wire [BZA_RR_FLAGS_W-1:0] job_walk_flags;
  wire [BZA_RR_STEP_W-1:0] job_walk_hist_step;
  wire [BZA_RR_HIST_W-1:0] job_walk_hist_index;
  wire [BZA_RR_SOFT_W-1:0] job_walk_soft_reads;
  wire [BZA_RR_RETRY_MAX_W-1:0] job_walk_retry_max;
  wire [BZA_RR_STEPS_W-1:0] job_walk_retry_steps;
  wire [BZA_RR_ADDR_W-1:0] job_issue_addr;
  wire [BZA_RR_PAGE_W-1:0] job_issue_page;
  wire [BZA_RR_DELTAS_W-1:0] job_issue_deltas;
  wire [BZA_RR_LLR_ROW_W-1:0] job_ld_llr_row;
  wire [BZA_RR_HARD_MAG_W-1:0] job_ld_hard_mag;
  wire [BZA_RR_OFFSET_W-1:0] job_ld_offset;
  wire [BZA_RR_ITER_W-1:0] job_ld_hard_iter;
  wire [BZA_RR_ITER_W-1:0] job_ld_soft_iter;
  wire [BZA_RR_HOST_TAG_W-1:0] job_out_host_tag;
  wire [BZA_RR_JOB_CNT_W-1:0] job_in_use_count;
  wire job_ev_request;
  wire job_ev_hist_hit;

  // Retry sequencer
  wire [BZA_RR_JOB_W-1:0] seq_walk_job;
  wire [BZA_RR_JOB_W-1:0] seq_issue_job;
  wire [BZA_RR_PAGE_W-1:0] seq_tbl_page;
  wire [BZA_RR_STEP_W-1:0] seq_tbl_step;
  wire seq_issue_valid;
  wire [BZA_RR_TAG_W-1:0] seq_issue_tag;
  wire seq_issue_soft;
  wire seq_issue_first;
  wire [BZA_RR_SOFT_W-1:0] seq_issue_set_reads;
  wire seq_dq_valid;
  wire [BZA_RR_JOB_W-1:0] seq_dq_job;
  wire seq_dq_soft;
  wire seq_hist_valid;
  wire [BZA_RR_HIST_W-1:0] seq_hist_index;
  wire [BZA_RR_STEP_W-1:0] seq_hist_step;
  wire seq_end_valid;
  wire [BZA_RR_JOB_W-1:0] seq_end_job;
  wire [1:0] seq_end_status;
  wire [BZA_RR_READS_W-1:0] seq_end_reads;
  wire [BZA_RR_STEP_W-1:0] seq_end_step;
  wire [BZA_RR_ITER_W-1:0] seq_end_iter;

  // Sense buffer
  wire sns_fl_seen;
  wire sns_draining;
  wire sns_set_valid;
  wire [BZA_RR_JOB_W-1:0] sns_set_job;
  wire sns_set_fail;
  wire sns_row_ready;
  wire sns_row_data_valid;
  wire [BZA_RR_ROW_BITS-1:0] sns_row_data;
  wire sns_ev_stray_beat;
  wire sns_ev_reset_burst;
  wire sns_log_valid;
  wire [BZA_RR_ERR_W-1:0] sns_log_code;
  wire [BZA_RR_INFO_W-1:0] sns_log_detail;

  // Decoder loader
  wire [BZA_RR_JOB_W-1:0] ld_param_job;
  wire ld_row_valid;
  wire [BZA_RR_JOB_W-1:0] ld_row_job;
  wire [BZA_RR_BEAT_W-1:0] ld_row_index;
  wire ld_claim_valid;
  wire ld_claim_bank;
  wire ld_wr_valid;
  wire ld_wr_bank;
  wire [BZA_RR_BEAT_W-1:0] ld_wr_beat;
  wire [BZA_RR_BEAT_LLR_BITS-1:0] ld_wr_llr;
  wire [BZA_RR_DATA_W-1:0] ld_wr_hard;
  wire ld_start_valid;
  wire ld_start_bank;
  wire [BZA_RR_JOB_W-1:0] ld_start_job;
  wire ld_start_soft;
  wire [BZA_RR_OFFSET_W-1:0] ld_start_offset;
  wire [BZA_RR_ITER_W-1:0] ld_start_iter_limit;

  // LDPC decoder
  wire [BZA_RR_BANKS-1:0] dec_bank_free;
  wire dec_start_ready;
  wire dec_verdict_valid;
  wire [BZA_RR_JOB_W-1:0] dec_verdict_job;
  wire dec_verdict_bank;
  wire dec_verdict_success;
  wire [BZA_RR_ITER_W-1:0] dec_verdict_iter;
  wire [BZA_RR_SYND_W-1:0] dec_verdict_synd;
  wire dec_rd_valid;
  wire [BZA_RR_DATA_W-1:0] dec_rd_hard;
  wire [BZA_RR_DATA_W-1:0] dec_rd_chan;

  // Output
  wire [BZA_RR_JOB_W-1:0] out_tag_job;
  wire out_rd_valid;
  wire out_rd_bank;
  wire [BZA_RR_USER_BEAT_W-1:0] out_rd_beat;
  wire out_release_valid;
  wire out_release_bank;
  wire out_free_valid;
  wire [BZA_RR_JOB_W-1:0] out_free_job;
  wire out_ev_result_valid;
  wire [1:0] out_ev_status;
  wire [BZA_RR_CORR_W-1:0] out_ev_corrected;
  wire out_log_valid;
  wire [BZA_RR_ERR_W-1:0] out_log_code;
  wire [BZA_RR_INFO_W-1:0] out_log_detail;

  // Job table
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
      .fl_seen(sns_fl_seen),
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

  // Read-level history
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

  // Retry sequencer
  bza_rr_seq u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .fl_seen(sns_fl_seen),
      .sns_draining(sns_draining),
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

  // Sense buffer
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

  // Decoder loader
  bza_rr_load u_load (
      .clk(clk),
      .rst_n(rst_n),
      .seq_dq_valid(seq_dq_valid),
      .seq_dq_job(seq_dq_job),
      .seq_dq_soft(seq_dq_soft),
      .ld_param_job(ld_param_job),
      .job_ld_llr_row(job_ld_llr_row),
      .job_ld_hard_mag(job_ld_hard_mag),
      .job_ld_offset(job_ld_offset),
      .job_ld_hard_iter(job_ld_hard_iter),
      .job_ld_soft_iter(job_ld_soft_iter),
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

  // LDPC decoder
  bza_rr_ldpc u_ldpc (
      .clk(clk),
      .rst_n(rst_n),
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
      .ld_start_iter_limit(ld_start_iter_limit),
      .dec_verdict_valid(dec_verdict_valid),
      .dec_verdict_job(dec_verdict_job),
      .dec_verdict_bank(dec_verdict_bank),
      .dec_verdict_success(dec_verdict_success),
      .dec_verdict_iter(dec_verdict_iter),
      .dec_verdict_synd(dec_verdict_synd),
      .out_rd_valid(out_rd_valid),
      .out_rd_bank(out_rd_bank),
      .out_rd_beat(out_rd_beat),
      .dec_rd_valid(dec_rd_valid),
      .dec_rd_hard(dec_rd_hard),
      .dec_rd_chan(dec_rd_chan),
      .out_release_valid(out_release_valid),
      .out_release_bank(out_release_bank)
  );

  // Output
  bza_rr_out u_out (
      .clk(clk),
      .rst_n(rst_n),
      .dec_verdict_valid(dec_verdict_valid),
      .dec_verdict_job(dec_verdict_job),
      .dec_verdict_bank(dec_verdict_bank),
      .dec_verdict_success(dec_verdict_success),
      .seq_end_valid(seq_end_valid),
      .seq_end_job(seq_end_job),
      .seq_end_status(seq_end_status),
      .seq_end_reads(seq_end_reads),
      .seq_end_step(seq_end_step),
      .seq_end_iter(seq_end_iter),
      .out_rd_valid(out_rd_valid),
      .out_rd_bank(out_rd_bank),
      .out_rd_beat(out_rd_beat),
      .dec_rd_valid(dec_rd_valid),
      .dec_rd_hard(dec_rd_hard),
      .dec_rd_chan(dec_rd_chan),
      .out_release_valid(out_release_valid),
      .out_release_bank(out_release_bank),
      .out_tag_job(out_tag_job),
      .job_out_host_tag(job_out_host_tag),
      .dout_valid(dout_valid),
      .dout_ready(dout_ready),
      .dout_host_tag(dout_host_tag),
      .dout_data(dout_data),
      .dout_last(dout_last),
      .res_valid(res_valid),
      .res_ready(res_ready),
      .res_host_tag(res_host_tag),
      .res_status(res_status),
      .res_reads(res_reads),
      .res_step(res_step),
      .res_iterations(res_iterations),
      .res_corrected(res_corrected),
      .out_free_valid(out_free_valid),
      .out_free_job(out_free_job),
      .out_ev_result_valid(out_ev_result_valid),
      .out_ev_status(out_ev_status),
      .out_ev_corrected(out_ev_corrected),
      .out_log_valid(out_log_valid),
      .out_log_code(out_log_code),
      .out_log_detail(out_log_detail)
  );

  // Registers
  bza_rr_csr u_csr (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq),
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
      .seq_tbl_page(seq_tbl_page),
      .seq_tbl_step(seq_tbl_step),
      .csr_tbl_offsets(csr_tbl_offsets),
      .csr_hist_index(csr_hist_index),
      .csr_hist_write(csr_hist_write),
      .csr_hist_wdata(csr_hist_wdata),
      .csr_hist_clear(csr_hist_clear),
      .hist_cpu_rdata(hist_cpu_rdata),
      .fl_seen(sns_fl_seen),
      .job_in_use_count(job_in_use_count),
      .job_ev_request(job_ev_request),
      .job_ev_hist_hit(job_ev_hist_hit),
      .seq_ev_read(seq_issue_valid),
      .dec_ev_decode(dec_verdict_valid),
      .dec_ev_iter(dec_verdict_iter),
      .out_ev_result_valid(out_ev_result_valid),
      .out_ev_status(out_ev_status),
      .out_ev_corrected(out_ev_corrected),
      .sns_ev_stray_beat(sns_ev_stray_beat),
      .sns_ev_reset_burst(sns_ev_reset_burst),
      .sns_log_valid(sns_log_valid),
      .sns_log_code(sns_log_code),
      .sns_log_detail(sns_log_detail),
      .out_log_valid(out_log_valid),
      .out_log_code(out_log_code),
      .out_log_detail(out_log_detail)
  );

endmodule
