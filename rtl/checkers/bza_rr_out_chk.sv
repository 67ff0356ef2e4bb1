// Bzura-RR output unit checker

module bza_rr_out_chk (
    clk,
    rst_n,
    dec_verdict_valid,
    dec_verdict_bank,
    dec_verdict_success,
    seq_end_valid,
    seq_end_job,
    out_rd_valid,
    out_rd_bank,
    out_rd_beat,
    dec_rd_valid,
    out_release_valid,
    out_release_bank,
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
    out_log_valid,
    copy_push,
    copy_in_ready,
    copy_start,
    word_in_ready,
    word_valid,
    word_job,
    buf_push,
    buf_in_ready,
    buf_fill,
    count_push,
    count_in_ready,
    res_in_ready,
    res_taken,
    res_has_data,
    res_job
);

  `include "bza_rr_params.vh"
  `include "bza_rr_defs.vh"

  localparam int BUF_CNT_W = $clog2(BZA_RR_BANKS * BZA_RR_USER_BEATS + 1);
  localparam int BEAT_CNT_W = BZA_RR_USER_BEAT_W + 1;
  localparam logic [BUF_CNT_W-1:0] BUF_BEATS = BUF_CNT_W'(BZA_RR_BANKS * BZA_RR_USER_BEATS);
  localparam logic [BUF_CNT_W-1:0] WORD_BEATS = BUF_CNT_W'(BZA_RR_USER_BEATS);
  localparam logic [BEAT_CNT_W-1:0] CODEWORD_BEATS = BEAT_CNT_W'(BZA_RR_USER_BEATS);

  input logic clk;
  input logic rst_n;
  input logic dec_verdict_valid;
  input logic dec_verdict_bank;
  input logic dec_verdict_success;
  input logic seq_end_valid;
  input logic [BZA_RR_JOB_W-1:0] seq_end_job;
  input logic out_rd_valid;
  input logic out_rd_bank;
  input logic [BZA_RR_USER_BEAT_W-1:0] out_rd_beat;
  input logic dec_rd_valid;
  input logic out_release_valid;
  input logic out_release_bank;
  input logic dout_valid;
  input logic dout_ready;
  input logic [BZA_RR_HOST_TAG_W-1:0] dout_host_tag;
  input logic [BZA_RR_DATA_W-1:0] dout_data;
  input logic dout_last;
  input logic res_valid;
  input logic res_ready;
  input logic [BZA_RR_HOST_TAG_W-1:0] res_host_tag;
  input logic [1:0] res_status;
  input logic [BZA_RR_READS_W-1:0] res_reads;
  input logic [BZA_RR_STEP_W-1:0] res_step;
  input logic [BZA_RR_ITER_W-1:0] res_iterations;
  input logic [BZA_RR_CORR_W-1:0] res_corrected;
  input logic out_free_valid;
  input logic [BZA_RR_JOB_W-1:0] out_free_job;
  input logic out_log_valid;
  input logic copy_push;
  input logic copy_in_ready;
  input logic copy_start;
  input logic word_in_ready;
  input logic word_valid;
  input logic [BZA_RR_JOB_W-1:0] word_job;
  input logic buf_push;
  input logic buf_in_ready;
  input logic [BUF_CNT_W-1:0] buf_fill;
  input logic count_push;
  input logic count_in_ready;
  input logic res_in_ready;
  input logic res_taken;
  input logic res_has_data;
  input logic [BZA_RR_JOB_W-1:0] res_job;

  // The checker samples rst_n on the clock to check reset behaviour
  /* verilator lint_off SYNCASYNCNET */

  // Quiet in reset
  always @(posedge clk) begin
    if (!rst_n) begin
      quiet_in_reset :
      assert (!dout_valid && !res_valid && !out_rd_valid && !out_release_valid && !out_free_valid)
      else $error("output unit active in reset");
    end
  end

  // Stream handshakes
  data_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      dout_valid && !dout_ready |=> dout_valid && $stable(
      {dout_host_tag, dout_data, dout_last}
  ))
  else $error("data beat changed before it was taken");

  result_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && !res_ready |=> res_valid && $stable(
      {res_host_tag, res_status, res_reads, res_step, res_iterations, res_corrected}
  ))
  else $error("result changed before it was taken");

  // Queues
  copy_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) copy_push |-> copy_in_ready)
  else $error("copy queue overflow");

  buffer_room :
  assert property (@(posedge clk) disable iff (!rst_n) buf_push |-> buf_in_ready)
  else $error("output buffer overflow");

  buffer_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) buf_fill <= BUF_BEATS)
  else $error("output buffer holds %0d beats", buf_fill);

  count_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) count_push |-> count_in_ready)
  else $error("corrected count queue overflow");

  word_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) copy_start |-> word_in_ready)
  else $error("codeword queue overflow");

  result_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) seq_end_valid |-> res_in_ready)
  else $error("result queue overflow");

  beat_has_word :
  assert property (@(posedge clk) disable iff (!rst_n) dout_valid |-> word_valid)
  else $error("data beat without its codeword record");

  // Bank reads
  logic [1:0] read_delay;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_delay <= '0;
    end else begin
      read_delay <= {read_delay[0], out_rd_valid};
    end
  end

  data_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) dec_rd_valid == read_delay[1])
  else $error("bank data not two cycles after its read");

  // Bank ownership
  // A successful verdict hands its bank over, and the release hands it back.
  // Banks are copied in the order of their verdicts.
  logic [BZA_RR_BANKS-1:0] owned;
  logic copy_bank;
  logic copying;
  logic [BZA_RR_USER_BEAT_W:0] next_beat;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned <= '0;
      copying <= 1'b0;
      next_beat <= '0;
    end else begin
      if (dec_verdict_valid && dec_verdict_success) begin
        verdict_bank_free :
        assert (!owned[dec_verdict_bank])
        else $error("bank %0d handed over twice", dec_verdict_bank);
      end
      if (out_release_valid) begin
        release_owned :
        assert (owned[out_release_bank])
        else $error("bank %0d released without being owned", out_release_bank);
      end
      if (out_rd_valid) begin
        read_owned :
        assert (owned[out_rd_bank])
        else $error("bank %0d read while not owned by the output unit", out_rd_bank);
        read_in_order :
        assert (copying && out_rd_bank == copy_bank && {1'b0, out_rd_beat} == next_beat)
        else $error("bank %0d beat %0d read out of order", out_rd_bank, out_rd_beat);
        next_beat <= next_beat + 1'b1;
        if (out_rd_beat == BZA_RR_USER_BEAT_W'(BZA_RR_USER_BEATS - 1)) begin
          copying <= 1'b0;
        end
      end
      if (copy_start) begin
        copying   <= 1'b1;
        next_beat <= '0;
      end
      for (int bank = 0; bank < BZA_RR_BANKS; bank++) begin
        if (dec_verdict_valid && dec_verdict_success && dec_verdict_bank == bank[0]) begin
          owned[bank] <= 1'b1;
        end else if (out_release_valid && out_release_bank == bank[0]) begin
          owned[bank] <= 1'b0;
        end
      end
    end
  end

  // Copy order
  // The checker keeps the banks of verdicts not yet copied, oldest first.
  logic order[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order.delete();
      copy_bank <= 1'b0;
    end else begin
      if (copy_start) begin
        copy_has_verdict :
        assert (order.size() != 0)
        else $error("copy started without a verdict");
        if (order.size() != 0) begin
          copy_bank <= order.pop_front();
        end
      end
      if (dec_verdict_valid && dec_verdict_success) begin
        order.push_back(dec_verdict_bank);
      end
    end
  end

  // Jobs with an end record whose result has not been taken
  logic [BZA_RR_JOBS-1:0] ended;
  logic [BZA_RR_JOBS*BEAT_CNT_W-1:0] beats;
  logic stream_open;
  logic [BZA_RR_JOB_W-1:0] stream_job;
  logic [BZA_RR_HOST_TAG_W-1:0] stream_tag;
  wire beat_taken = dout_valid && dout_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ended <= '0;
      beats <= '0;
      stream_open <= 1'b0;
      stream_job <= '0;
      stream_tag <= '0;
    end else begin
      if (seq_end_valid) begin
        one_end_record :
        assert (!ended[seq_end_job])
        else $error("second end record for job %0d", seq_end_job);
        ended[seq_end_job] <= 1'b1;
      end

      // One codeword at a time
      if (beat_taken) begin
        if (stream_open) begin
          beats_not_interleaved :
          assert (word_job == stream_job && dout_host_tag == stream_tag)
          else $error("beat of job %0d inside the codeword of job %0d", word_job, stream_job);
        end
        stream_open <= !dout_last;
        stream_job <= word_job;
        stream_tag <= dout_host_tag;
        beats[word_job*BEAT_CNT_W+:BEAT_CNT_W] <= beats[word_job*BEAT_CNT_W+:BEAT_CNT_W] + 1'b1;
        beats_per_job :
        assert (beats[word_job*BEAT_CNT_W+:BEAT_CNT_W] < CODEWORD_BEATS)
        else $error("job %0d sent more than 64 beats", word_job);
        last_on_beat_63 :
        assert (dout_last == (beats[word_job*BEAT_CNT_W+:BEAT_CNT_W] == CODEWORD_BEATS - 1'b1))
        else $error("dout_last wrong for job %0d", word_job);
      end

      // Data before the result, and one result per job
      if (res_taken) begin
        result_has_end :
        assert (ended[res_job])
        else $error("result for job %0d without an end record", res_job);
        data_before_result :
        assert (beats[res_job*BEAT_CNT_W+:BEAT_CNT_W] == (res_has_data ? CODEWORD_BEATS : '0))
        else
          $error(
              "result of job %0d after %0d data beats",
              res_job,
              beats[res_job*BEAT_CNT_W+:BEAT_CNT_W]
          );
        ended[res_job] <= 1'b0;
        beats[res_job*BEAT_CNT_W+:BEAT_CNT_W] <= '0;
      end
    end
  end

  // Results
  free_on_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_free_valid == (res_valid && res_ready) && (!out_free_valid || out_free_job == res_job))
  else $error("out_free differs from the result taken");

  failed_results_logged :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_log_valid == (res_taken && (res_status == BZA_RR_UNCORRECTABLE || res_status == BZA_RR_READ_FAIL)))
  else $error("result log differs from the result taken");

  no_count_without_data :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid && !res_has_data |-> res_corrected == '0)
  else $error("corrected bits on a result without data");

  // Coverage
  c_data_wait :
  cover property (@(posedge clk) disable iff (!rst_n) dout_valid && !dout_ready);
  c_result_wait :
  cover property (@(posedge clk) disable iff (!rst_n) res_valid && !res_ready);
  c_two_codewords :
  cover property (@(posedge clk) disable iff (!rst_n) buf_fill > WORD_BEATS);
  c_buffer_full :
  cover property (@(posedge clk) disable iff (!rst_n) copying && !out_rd_valid);
  c_both_banks :
  cover property (@(posedge clk) disable iff (!rst_n) owned == '1);
  c_end_and_verdict :
  cover property (@(posedge clk) disable iff (!rst_n) seq_end_valid && copy_push);
  c_banks_held_buffer_full :
  cover property (@(posedge clk) disable iff (!rst_n) owned == '1 && buf_fill == BUF_BEATS);
  c_result_retry_ok :
  cover property (@(posedge clk) disable iff (!rst_n) res_taken && res_status == BZA_RR_RETRY_OK);
  c_result_soft_ok :
  cover property (@(posedge clk) disable iff (!rst_n) res_taken && res_status == BZA_RR_SOFT_OK);
  c_result_uncorrectable :
  cover property (@(posedge clk) disable iff (!rst_n) res_taken && res_status == BZA_RR_UNCORRECTABLE);
  c_result_read_fail :
  cover property (@(posedge clk) disable iff (!rst_n) res_taken && res_status == BZA_RR_READ_FAIL);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind bza_rr_out bza_rr_out_chk u_rr_out_chk (.*);
