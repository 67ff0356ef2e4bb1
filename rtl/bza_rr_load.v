// Bzura-RR decoder loader

module bza_rr_load (
    clk,
    rst_n,
    seq_dq_valid,
    seq_dq_job,
    seq_dq_soft,
    ld_param_job,
    job_ld_llr_row,
    job_ld_hard_mag,
    job_ld_offset,
    job_ld_hard_iter,
    job_ld_soft_iter,
    ld_row_valid,
    sns_row_ready,
    ld_row_job,
    ld_row_index,
    sns_row_data_valid,
    sns_row_data,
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

  // Sizes, cut down only by the formal harnesses
  parameter integer JOBS = BZA_RR_JOBS;
  parameter integer BEATS = BZA_RR_BEATS;

  localparam integer QUEUE_W = BZA_RR_JOB_W + 1;
  localparam integer QUEUE_CNT_W = $clog2(JOBS + 1);
  localparam [BZA_RR_BEAT_W-1:0] ALL_BEATS = BEATS[BZA_RR_BEAT_W-1:0];
  localparam [BZA_RR_BEAT_W-1:0] LAST_BEAT = ALL_BEATS - 1'b1;

  // Load states
  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_PARAM = 2'd1;
  localparam [1:0] ST_LOAD = 2'd2;
  localparam [1:0] ST_START = 2'd3;

  input wire clk;
  input wire rst_n;

  // Decode queue input
  input wire seq_dq_valid;
  input wire [BZA_RR_JOB_W-1:0] seq_dq_job;
  input wire seq_dq_soft;

  // Job parameters
  output wire [BZA_RR_JOB_W-1:0] ld_param_job;
  input wire [BZA_RR_LLR_ROW_W-1:0] job_ld_llr_row;
  input wire [BZA_RR_HARD_MAG_W-1:0] job_ld_hard_mag;
  input wire [BZA_RR_OFFSET_W-1:0] job_ld_offset;
  input wire [BZA_RR_ITER_W-1:0] job_ld_hard_iter;
  input wire [BZA_RR_ITER_W-1:0] job_ld_soft_iter;

  // Sense buffer rows
  output wire ld_row_valid;
  input wire sns_row_ready;
  output wire [BZA_RR_JOB_W-1:0] ld_row_job;
  output wire [BZA_RR_BEAT_W-1:0] ld_row_index;
  input wire sns_row_data_valid;
  input wire [BZA_RR_ROW_BITS-1:0] sns_row_data;

  // Posterior bank
  input wire [BZA_RR_BANKS-1:0] dec_bank_free;
  output wire ld_claim_valid;
  output wire ld_claim_bank;
  output wire ld_wr_valid;
  output wire ld_wr_bank;
  output wire [BZA_RR_BEAT_W-1:0] ld_wr_beat;
  output wire [BZA_RR_BEAT_LLR_BITS-1:0] ld_wr_llr;
  output wire [BZA_RR_DATA_W-1:0] ld_wr_hard;

  // Decode start
  output wire ld_start_valid;
  input wire dec_start_ready;
  output wire ld_start_bank;
  output wire [BZA_RR_JOB_W-1:0] ld_start_job;
  output wire ld_start_soft;
  output wire [BZA_RR_OFFSET_W-1:0] ld_start_offset;
  output wire [BZA_RR_ITER_W-1:0] ld_start_iter_limit;

  reg [1:0] state_q;

  // Queue the jobs to decode
  // The sequencer queues a job at most once at a time, so the queue of 16
  // never refuses a push.
  wire queue_valid;
  wire queue_in_ready;
  wire [QUEUE_W-1:0] queue_head;
  wire [QUEUE_CNT_W-1:0] queue_count;
  wire claim = state_q == ST_IDLE && queue_valid && dec_bank_free != {BZA_RR_BANKS{1'b0}};

  bza_fifo #(
      .WIDTH(QUEUE_W),
      .DEPTH(JOBS)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(seq_dq_valid),
      .in_ready(queue_in_ready),
      .in_data({seq_dq_soft, seq_dq_job}),
      .out_valid(queue_valid),
      .out_ready(claim),
      .out_data(queue_head),
      .count(queue_count)
  );

  wire [BZA_RR_JOB_W-1:0] queue_job = queue_head[BZA_RR_JOB_W-1:0];
  wire queue_soft = queue_head[BZA_RR_JOB_W];

  // Claim the lower free bank
  wire claim_bank = !dec_bank_free[0];

  // Hold the job being loaded
  reg [BZA_RR_JOB_W-1:0] job_q;
  reg soft_q;
  reg bank_q;
  reg [BZA_RR_LLR_ROW_W-1:0] llr_row_q;
  reg [BZA_RR_HARD_MAG_W-1:0] hard_mag_q;
  reg [BZA_RR_OFFSET_W-1:0] offset_q;
  reg [BZA_RR_ITER_W-1:0] iter_limit_q;
  reg [BZA_RR_BEAT_W-1:0] request_q;
  reg [BZA_RR_BEAT_W-1:0] beat_q;
  reg wr_valid_q;
  reg [BZA_RR_BEAT_W-1:0] wr_beat_q;
  reg [BZA_RR_BEAT_LLR_BITS-1:0] wr_llr_q;
  reg [BZA_RR_DATA_W-1:0] wr_hard_q;

  wire requesting = state_q == ST_LOAD && request_q != ALL_BEATS;
  wire request_taken = requesting && sns_row_ready;
  wire last_written = wr_valid_q && wr_beat_q == LAST_BEAT;
  wire start_taken = state_q == ST_START && dec_start_ready;

  // Step the load
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      job_q <= {BZA_RR_JOB_W{1'b0}};
      soft_q <= 1'b0;
      bank_q <= 1'b0;
      request_q <= {BZA_RR_BEAT_W{1'b0}};
      beat_q <= {BZA_RR_BEAT_W{1'b0}};
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (claim) begin
            state_q <= ST_PARAM;
            job_q   <= queue_job;
            soft_q  <= queue_soft;
            bank_q  <= claim_bank;
          end
        end
        ST_PARAM: begin
          state_q <= ST_LOAD;
          request_q <= {BZA_RR_BEAT_W{1'b0}};
          beat_q <= {BZA_RR_BEAT_W{1'b0}};
        end
        ST_LOAD: begin
          if (request_taken) begin
            request_q <= request_q + 1'b1;
          end
          if (sns_row_data_valid) begin
            beat_q <= beat_q + 1'b1;
          end
          if (last_written) begin
            state_q <= ST_START;
          end
        end
        default: begin
          if (start_taken) begin
            state_q <= ST_IDLE;
          end
        end
      endcase
    end
  end

  // Copy the job's parameters
  always @(posedge clk) begin
    if (state_q == ST_PARAM) begin
      llr_row_q <= job_ld_llr_row;
      hard_mag_q <= job_ld_hard_mag;
      offset_q <= job_ld_offset;
      iter_limit_q <= soft_q ? job_ld_soft_iter : job_ld_hard_iter;
    end
  end

  // Map the counts to channel LLRs
  // A hard count is the sensed bit itself, so only its low bit is read.
  wire [BZA_RR_LLR_W-1:0] hard_pos = {1'b0, hard_mag_q};
  wire [BZA_RR_LLR_W-1:0] hard_neg = ~hard_pos + 1'b1;
  wire [BZA_RR_BEAT_LLR_BITS-1:0] row_llr;
  wire [BZA_RR_DATA_W-1:0] row_hard;

  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < BZA_RR_DATA_W; bit_index = bit_index + 1) begin : g_map
      wire [BZA_RR_COUNT_W-1:0] count = sns_row_data[bit_index*BZA_RR_COUNT_W+:BZA_RR_COUNT_W];
      wire [  BZA_RR_LLR_W-1:0] soft_llr = llr_row_q[count*BZA_RR_LLR_W+:BZA_RR_LLR_W];
      wire [  BZA_RR_LLR_W-1:0] hard_llr = count[0] ? hard_neg : hard_pos;
      wire [  BZA_RR_LLR_W-1:0] llr = soft_q ? soft_llr : hard_llr;
      assign row_llr[bit_index*BZA_RR_APP_W+:BZA_RR_APP_W] = {
        {(BZA_RR_APP_W - BZA_RR_LLR_W) {llr[BZA_RR_LLR_W-1]}}, llr
      };
      assign row_hard[bit_index] = llr[BZA_RR_LLR_W-1];
    end
  endgenerate

  // Write the beat
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_q <= 1'b0;
      wr_beat_q  <= {BZA_RR_BEAT_W{1'b0}};
    end else begin
      wr_valid_q <= sns_row_data_valid;
      if (sns_row_data_valid) begin
        wr_beat_q <= beat_q;
      end
    end
  end

  always @(posedge clk) begin
    if (sns_row_data_valid) begin
      wr_llr_q  <= row_llr;
      wr_hard_q <= row_hard;
    end
  end

  assign ld_param_job = job_q;
  assign ld_row_valid = requesting;
  assign ld_row_job = job_q;
  assign ld_row_index = request_q;
  assign ld_claim_valid = claim;
  assign ld_claim_bank = claim_bank;
  assign ld_wr_valid = wr_valid_q;
  assign ld_wr_bank = bank_q;
  assign ld_wr_beat = wr_beat_q;
  assign ld_wr_llr = wr_llr_q;
  assign ld_wr_hard = wr_hard_q;
  assign ld_start_valid = state_q == ST_START;
  assign ld_start_bank = bank_q;
  assign ld_start_job = job_q;
  assign ld_start_soft = soft_q;
  assign ld_start_offset = offset_q;
  assign ld_start_iter_limit = iter_limit_q;

  // Queue status, read only by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_status = queue_in_ready ^ (^queue_count);
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
