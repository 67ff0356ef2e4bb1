// Bzura-RR output unit

module bza_rr_out (
    clk,
    rst_n,
    dec_verdict_valid,
    dec_verdict_job,
    dec_verdict_bank,
    dec_verdict_success,
    seq_end_valid,
    seq_end_job,
    seq_end_status,
    seq_end_reads,
    seq_end_step,
    seq_end_iter,
    out_rd_valid,
    out_rd_bank,
    out_rd_beat,
    dec_rd_valid,
    dec_rd_hard,
    dec_rd_chan,
    out_release_valid,
    out_release_bank,
    out_tag_job,
    job_out_host_tag,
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
    out_free_valid,
    out_free_job,
    out_ev_result_valid,
    out_ev_status,
    out_ev_corrected,
    out_log_valid,
    out_log_code,
    out_log_detail
);

  `include "bza_rr_params.vh"
  `include "bza_rr_defs.vh"

  // Queue sizes and record widths
  localparam integer COPY_W = 1 + BZA_RR_JOB_W;
  localparam integer BUF_DEPTH = BZA_RR_BANKS * BZA_RR_USER_BEATS;
  localparam integer BUF_CNT_W = $clog2(BUF_DEPTH + 1);
  localparam integer WORD_DEPTH = 4;
  localparam integer WORD_CNT_W = $clog2(WORD_DEPTH + 1);
  localparam integer WORD_W = BZA_RR_JOB_W + BZA_RR_HOST_TAG_W;
  localparam integer COUNT_DEPTH = 4;
  localparam integer COUNT_CNT_W = $clog2(COUNT_DEPTH + 1);
  localparam integer RES_DEPTH = BZA_RR_JOBS;
  localparam integer RES_CNT_W = $clog2(RES_DEPTH + 1);
  localparam integer RES_W = BZA_RR_HOST_TAG_W + BZA_RR_ITER_W + BZA_RR_STEP_W + BZA_RR_READS_W +
      2 + BZA_RR_JOB_W;

  // Corrected-bit count groups
  localparam integer GROUPS = 8;
  localparam integer GROUP_BITS = BZA_RR_DATA_W / GROUPS;
  localparam integer GROUP_SUM_W = 5;
  localparam integer BEAT_SUM_W = 8;

  // Reads between out_rd and the buffer push, two in the decoder and one here
  localparam integer PENDING_W = 2;
  localparam [BZA_RR_USER_BEAT_W-1:0] LAST_BEAT = {BZA_RR_USER_BEAT_W{1'b1}};

  input wire clk;
  input wire rst_n;

  // Decoder verdicts
  input wire dec_verdict_valid;
  input wire [BZA_RR_JOB_W-1:0] dec_verdict_job;
  input wire dec_verdict_bank;
  input wire dec_verdict_success;

  // End records
  input wire seq_end_valid;
  input wire [BZA_RR_JOB_W-1:0] seq_end_job;
  input wire [1:0] seq_end_status;
  input wire [BZA_RR_READS_W-1:0] seq_end_reads;
  input wire [BZA_RR_STEP_W-1:0] seq_end_step;
  input wire [BZA_RR_ITER_W-1:0] seq_end_iter;

  // Bank reads
  output wire out_rd_valid;
  output wire out_rd_bank;
  output wire [BZA_RR_USER_BEAT_W-1:0] out_rd_beat;
  input wire dec_rd_valid;
  input wire [BZA_RR_DATA_W-1:0] dec_rd_hard;
  input wire [BZA_RR_DATA_W-1:0] dec_rd_chan;
  output wire out_release_valid;
  output wire out_release_bank;

  // Host tag lookup
  output wire [BZA_RR_JOB_W-1:0] out_tag_job;
  input wire [BZA_RR_HOST_TAG_W-1:0] job_out_host_tag;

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

  // Job release, events and log
  output wire out_free_valid;
  output wire [BZA_RR_JOB_W-1:0] out_free_job;
  output wire out_ev_result_valid;
  output wire [1:0] out_ev_status;
  output wire [BZA_RR_CORR_W-1:0] out_ev_corrected;
  output wire out_log_valid;
  output wire [BZA_RR_ERR_W-1:0] out_log_code;
  output wire [BZA_RR_INFO_W-1:0] out_log_detail;

  // Copy queue of successful verdicts
  // Only a bank that the output unit owns is queued, so two entries never
  // overflow.
  wire copy_push = dec_verdict_valid && dec_verdict_success;
  wire copy_in_ready;
  wire copy_valid;
  wire copy_start;
  wire [COPY_W-1:0] copy_head;
  wire [1:0] copy_count;

  bza_fifo #(
      .WIDTH(COPY_W),
      .DEPTH(BZA_RR_BANKS)
  ) u_copy_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(copy_push),
      .in_ready(copy_in_ready),
      .in_data({dec_verdict_bank, dec_verdict_job}),
      .out_valid(copy_valid),
      .out_ready(copy_start),
      .out_data(copy_head),
      .count(copy_count)
  );

  wire copy_head_bank = copy_head[BZA_RR_JOB_W];
  wire [BZA_RR_JOB_W-1:0] copy_head_job = copy_head[BZA_RR_JOB_W-1:0];

  // Share the host tag lookup
  // An end record looks its host tag up in its own cycle, so a copy start
  // waits for a cycle without one.
  assign out_tag_job = seq_end_valid ? seq_end_job : copy_head_job;

  // Queue the job and host tag of every codeword started
  wire word_in_ready;
  wire word_valid;
  wire word_pop;
  wire [WORD_W-1:0] word_head;
  wire [WORD_CNT_W-1:0] word_count;

  bza_fifo #(
      .WIDTH(WORD_W),
      .DEPTH(WORD_DEPTH)
  ) u_word_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(copy_start),
      .in_ready(word_in_ready),
      .in_data({copy_head_job, job_out_host_tag}),
      .out_valid(word_valid),
      .out_ready(word_pop),
      .out_data(word_head),
      .count(word_count)
  );

  // Count room for every codeword started
  // A start reserves its corrected count's entry, which is freed when the
  // result is taken.
  wire count_push;
  wire count_valid;
  wire count_pop;
  wire [BZA_RR_CORR_W-1:0] count_head;
  wire [COUNT_CNT_W-1:0] count_fill;
  reg [COUNT_CNT_W-1:0] uncounted;
  wire count_room = ({1'b0, count_fill} + {1'b0, uncounted}) < COUNT_DEPTH[COUNT_CNT_W:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      uncounted <= {COUNT_CNT_W{1'b0}};
    end else begin
      uncounted <= uncounted + {{(COUNT_CNT_W - 1) {1'b0}}, copy_start} -
          {{(COUNT_CNT_W - 1) {1'b0}}, count_push};
    end
  end

  // Start a copy
  reg issue_active;
  reg issue_bank;
  reg [BZA_RR_USER_BEAT_W-1:0] issue_beat;

  assign copy_start = copy_valid && !issue_active && !seq_end_valid && word_in_ready && count_room;

  // Issue one read a cycle while the buffer has room for its data
  wire [BUF_CNT_W-1:0] buf_fill;
  reg [PENDING_W-1:0] pending;
  wire buf_push;
  wire buf_room = ({1'b0, buf_fill} + {{(BUF_CNT_W + 1 - PENDING_W) {1'b0}}, pending}) <
      BUF_DEPTH[BUF_CNT_W:0];
  wire issue_last = (issue_beat == LAST_BEAT);

  assign out_rd_valid = issue_active && buf_room;
  assign out_rd_bank  = issue_bank;
  assign out_rd_beat  = issue_beat;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_active <= 1'b0;
      issue_bank   <= 1'b0;
      issue_beat   <= {BZA_RR_USER_BEAT_W{1'b0}};
      pending      <= {PENDING_W{1'b0}};
    end else begin
      pending <= pending + {{(PENDING_W - 1) {1'b0}}, out_rd_valid} -
          {{(PENDING_W - 1) {1'b0}}, buf_push};
      if (copy_start) begin
        issue_active <= 1'b1;
        issue_bank   <= copy_head_bank;
        issue_beat   <= {BZA_RR_USER_BEAT_W{1'b0}};
      end else if (out_rd_valid) begin
        issue_active <= !issue_last;
        issue_beat   <= issue_beat + 1'b1;
      end
    end
  end

  // Track reads to their data
  reg [1:0] read_valid;
  reg [1:0] read_bank;
  reg [1:0] read_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid <= 2'b00;
      read_bank  <= 2'b00;
      read_last  <= 2'b00;
    end else begin
      read_valid <= {read_valid[0], out_rd_valid};
      read_bank  <= {read_bank[0], issue_bank};
      read_last  <= {read_last[0], out_rd_valid && issue_last};
    end
  end

  // Release the bank when its last beat arrives
  assign out_release_valid = read_valid[1] && read_last[1];
  assign out_release_bank  = read_bank[1];

  // Take the beat (stage 1)
  reg beat_valid;
  reg beat_last;
  reg [BZA_RR_DATA_W-1:0] beat_data;
  reg [BZA_RR_DATA_W-1:0] beat_diff;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid <= 1'b0;
      beat_last  <= 1'b0;
    end else begin
      beat_valid <= dec_rd_valid;
      beat_last  <= dec_rd_valid && read_last[1];
    end
  end

  always @(posedge clk) begin
    if (dec_rd_valid) begin
      beat_data <= dec_rd_hard;
      beat_diff <= dec_rd_hard ^ dec_rd_chan;
    end
  end

  // Output buffer
  // Two codewords of 64 beats in one RAM, filled and drained in order. The
  // read issue above keeps room for every beat in flight, so a push is never
  // refused.
  wire buf_in_ready;
  wire beat_taken = dout_valid && dout_ready;

  assign buf_push = beat_valid;

  bza_fifo #(
      .WIDTH(BZA_RR_DATA_W),
      .DEPTH(BUF_DEPTH)
  ) u_buffer (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(buf_push),
      .in_ready(buf_in_ready),
      .in_data(beat_data),
      .out_valid(dout_valid),
      .out_ready(dout_ready),
      .out_data(dout_data),
      .count(buf_fill)
  );

  // Count ones in 16 bits
  function [GROUP_SUM_W-1:0] ones16;
    input [GROUP_BITS-1:0] bits;
    integer index;
    begin
      ones16 = {GROUP_SUM_W{1'b0}};
      for (index = 0; index < GROUP_BITS; index = index + 1) begin
        ones16 = ones16 + {{(GROUP_SUM_W - 1) {1'b0}}, bits[index]};
      end
    end
  endfunction

  // Count each group (stage 2)
  reg group_valid;
  reg group_last;
  reg [GROUPS*GROUP_SUM_W-1:0] group_ones;
  integer group;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_valid <= 1'b0;
      group_last  <= 1'b0;
    end else begin
      group_valid <= beat_valid;
      group_last  <= beat_last;
    end
  end

  always @(posedge clk) begin
    if (beat_valid) begin
      for (group = 0; group < GROUPS; group = group + 1) begin
        group_ones[group*GROUP_SUM_W+:GROUP_SUM_W] <=
            ones16(beat_diff[group*GROUP_BITS+:GROUP_BITS]);
      end
    end
  end

  // Add the groups (stage 3)
  reg ones_valid;
  reg ones_last;
  reg [BEAT_SUM_W-1:0] ones_beat;
  reg [BEAT_SUM_W-1:0] ones_sum;
  integer part;

  always @(*) begin
    ones_sum = {BEAT_SUM_W{1'b0}};
    for (part = 0; part < GROUPS; part = part + 1) begin
      ones_sum = ones_sum + {{(BEAT_SUM_W - GROUP_SUM_W) {1'b0}},
                             group_ones[part*GROUP_SUM_W+:GROUP_SUM_W]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ones_valid <= 1'b0;
      ones_last  <= 1'b0;
    end else begin
      ones_valid <= group_valid;
      ones_last  <= group_last;
    end
  end

  always @(posedge clk) begin
    if (group_valid) begin
      ones_beat <= ones_sum;
    end
  end

  // Accumulate the codeword (stage 4)
  reg [BZA_RR_CORR_W-1:0] corr_acc;
  wire [BZA_RR_CORR_W-1:0] corr_total = corr_acc +
      {{(BZA_RR_CORR_W - BEAT_SUM_W) {1'b0}}, ones_beat};
  wire count_in_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_acc <= {BZA_RR_CORR_W{1'b0}};
    end else if (ones_valid) begin
      corr_acc <= ones_last ? {BZA_RR_CORR_W{1'b0}} : corr_total;
    end
  end

  assign count_push = ones_valid && ones_last;

  // Corrected counts in codeword order
  bza_fifo #(
      .WIDTH(BZA_RR_CORR_W),
      .DEPTH(COUNT_DEPTH)
  ) u_count_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(count_push),
      .in_ready(count_in_ready),
      .in_data(corr_total),
      .out_valid(count_valid),
      .out_ready(count_pop),
      .out_data(count_head),
      .count(count_fill)
  );

  // Data stream
  reg [BZA_RR_USER_BEAT_W-1:0] stream_beat;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_beat <= {BZA_RR_USER_BEAT_W{1'b0}};
    end else if (beat_taken) begin
      stream_beat <= stream_beat + 1'b1;
    end
  end

  assign dout_last = (stream_beat == LAST_BEAT);
  assign dout_host_tag = word_head[BZA_RR_HOST_TAG_W-1:0];
  assign word_pop = beat_taken && dout_last;

  // Result queue of end records
  // A job has at most one end record, so 16 entries never overflow.
  wire res_in_ready;
  wire res_head_valid;
  wire [RES_W-1:0] res_head;
  wire [RES_CNT_W-1:0] res_count;

  bza_fifo #(
      .WIDTH(RES_W),
      .DEPTH(RES_DEPTH)
  ) u_result_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(seq_end_valid),
      .in_ready(res_in_ready),
      .in_data({
        job_out_host_tag, seq_end_iter, seq_end_step, seq_end_reads, seq_end_status, seq_end_job
      }),
      .out_valid(res_head_valid),
      .out_ready(res_ready && res_valid),
      .out_data(res_head),
      .count(res_count)
  );

  wire [BZA_RR_JOB_W-1:0] word_job = word_head[WORD_W-1:BZA_RR_HOST_TAG_W];
  wire [BZA_RR_JOB_W-1:0] res_job = res_head[BZA_RR_JOB_W-1:0];
  assign {res_host_tag, res_iterations, res_step, res_reads, res_status} = res_head[RES_W-1:BZA_RR_JOB_W];

  // Codewords whose last beat has left and whose result has not
  reg [COUNT_CNT_W-1:0] sent_words;
  wire res_has_data = (res_status == BZA_RR_RETRY_OK) || (res_status == BZA_RR_SOFT_OK);
  wire res_data_done = count_valid && (sent_words != {COUNT_CNT_W{1'b0}});
  wire res_taken = res_valid && res_ready;

  assign res_valid = res_head_valid && (!res_has_data || res_data_done);
  assign res_corrected = res_has_data ? count_head : {BZA_RR_CORR_W{1'b0}};
  assign count_pop = res_taken && res_has_data;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_words <= {COUNT_CNT_W{1'b0}};
    end else begin
      sent_words <= sent_words + {{(COUNT_CNT_W - 1) {1'b0}}, word_pop} -
          {{(COUNT_CNT_W - 1) {1'b0}}, count_pop};
    end
  end

  // Job release and events
  assign out_free_valid = res_taken;
  assign out_free_job = res_job;
  assign out_ev_result_valid = res_taken;
  assign out_ev_status = res_status;
  assign out_ev_corrected = res_corrected;

  // Log failed jobs
  assign out_log_valid = res_taken && !res_has_data;
  assign out_log_code = (res_status == BZA_RR_READ_FAIL) ? BZA_RR_ERR_READ_FAIL : BZA_RR_ERR_UNCORRECTABLE;
  assign out_log_detail = {
    res_host_tag, {(BZA_RR_INFO_W - BZA_RR_HOST_TAG_W - BZA_RR_JOB_W) {1'b0}}, res_job
  };

  // Queue status and the streamed job, read only by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_status = ^{copy_in_ready, copy_count, word_valid, word_count, word_job, buf_in_ready,
                         count_in_ready, res_in_ready, res_count};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
