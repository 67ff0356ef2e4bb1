// Decoder loader checker

module bza_rr_load_chk (
    clk,
    rst_n,
    seq_dq_valid,
    seq_dq_job,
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
    ld_start_valid,
    dec_start_ready,
    ld_start_bank,
    ld_start_job,
    ld_start_soft,
    ld_start_offset,
    ld_start_iter_limit,
    queue_in_ready,
    queue_valid,
    queue_job,
    claim
);

  `include "bza_rr_params.vh"

  localparam [BZA_RR_BEAT_W-1:0] LAST_BEAT = BZA_RR_BEAT_W'(BZA_RR_BEATS - 1);

  input logic clk;
  input logic rst_n;
  input logic seq_dq_valid;
  input logic [BZA_RR_JOB_W-1:0] seq_dq_job;
  input logic ld_row_valid;
  input logic sns_row_ready;
  input logic [BZA_RR_JOB_W-1:0] ld_row_job;
  input logic [BZA_RR_BEAT_W-1:0] ld_row_index;
  input logic sns_row_data_valid;
  input logic [BZA_RR_ROW_BITS-1:0] sns_row_data;
  input logic [BZA_RR_BANKS-1:0] dec_bank_free;
  input logic ld_claim_valid;
  input logic ld_claim_bank;
  input logic ld_wr_valid;
  input logic ld_wr_bank;
  input logic [BZA_RR_BEAT_W-1:0] ld_wr_beat;
  input logic ld_start_valid;
  input logic dec_start_ready;
  input logic ld_start_bank;
  input logic [BZA_RR_JOB_W-1:0] ld_start_job;
  input logic ld_start_soft;
  input logic [BZA_RR_OFFSET_W-1:0] ld_start_offset;
  input logic [BZA_RR_ITER_W-1:0] ld_start_iter_limit;
  input logic queue_in_ready;
  input logic queue_valid;
  input logic [BZA_RR_JOB_W-1:0] queue_job;
  input logic claim;

  // The checker samples rst_n on the clock to check reset behaviour
  /* verilator lint_off SYNCASYNCNET */

  // Quiet in reset
  always @(posedge clk) begin
    if (!rst_n) begin
      quiet_in_reset :
      assert (!ld_row_valid && !ld_claim_valid && !ld_wr_valid && !ld_start_valid)
      else $error("loader valid high in reset");
    end
  end

  // Decode queue
  // A job is queued at most once until the loader takes it, so the queue of
  // 16 never overflows.
  logic queued[BZA_RR_JOBS];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int job = 0; job < BZA_RR_JOBS; job++) begin
        queued[job] <= 1'b0;
      end
    end else begin
      if (claim) begin
        queued[queue_job] <= 1'b0;
      end
      if (seq_dq_valid) begin
        queued[seq_dq_job] <= 1'b1;
      end
    end
  end

  queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) seq_dq_valid |-> queue_in_ready)
  else $error("decode queue push while full");

  queue_once :
  assert property (@(posedge clk) disable iff (!rst_n) seq_dq_valid |-> !queued[seq_dq_job])
  else $error("job %0d queued twice", seq_dq_job);

  claim_from_queue :
  assert property (@(posedge clk) disable iff (!rst_n) claim |-> queue_valid && queued[queue_job])
  else $error("claim without a queued job");

  // Bank claim
  // The loader holds at most one bank, from its claim to the start.
  logic holding;
  logic held_bank;
  logic [BZA_RR_BEAT_W-1:0] next_beat;
  logic [BZA_RR_BEAT_W-1:0] next_row;
  logic [BZA_RR_JOB_W-1:0] held_job;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      holding   <= 1'b0;
      held_bank <= 1'b0;
      next_beat <= '0;
      next_row  <= '0;
      held_job  <= '0;
    end else begin
      if (ld_claim_valid) begin
        holding   <= 1'b1;
        held_bank <= ld_claim_bank;
        next_beat <= '0;
        next_row  <= '0;
        held_job  <= queue_job;
      end
      if (ld_wr_valid) begin
        next_beat <= next_beat + 1'b1;
      end
      if (ld_row_valid && sns_row_ready) begin
        next_row <= next_row + 1'b1;
      end
      if (ld_start_valid && dec_start_ready) begin
        holding <= 1'b0;
      end
    end
  end

  claim_free_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      ld_claim_valid |-> dec_bank_free[ld_claim_bank] && !holding)
  else $error("claim of bank %0d, which is not free", ld_claim_bank);

  // Rows and beats in order
  row_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      ld_row_valid |-> holding && ld_row_job == held_job && ld_row_index == next_row &&
      ld_row_index <= LAST_BEAT)
  else $error("row request %0d of job %0d out of order", ld_row_index, ld_row_job);

  beat_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      ld_wr_valid |-> holding && ld_wr_bank == held_bank && ld_wr_beat == next_beat &&
      ld_wr_beat <= LAST_BEAT && !ld_start_valid)
  else $error("beat %0d written out of order or to the wrong bank", ld_wr_beat);

  row_answer_expected :
  assert property (@(posedge clk) disable iff (!rst_n) sns_row_data_valid |-> holding)
  else $error("row answer while no load is running");

  // Start after the last beat, stable until taken
  start_after_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      ld_start_valid |-> holding && next_beat == BZA_RR_BEAT_W'(BZA_RR_BEATS) &&
      ld_start_bank == held_bank && ld_start_job == held_job)
  else $error("start before every beat was written");

  start_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      ld_start_valid && !dec_start_ready |=> ld_start_valid && $stable(
      {ld_start_bank, ld_start_job, ld_start_soft, ld_start_offset, ld_start_iter_limit}
  ))
  else $error("start changed while waiting");

  start_limit :
  assert property (@(posedge clk) disable iff (!rst_n) ld_start_valid |-> ld_start_iter_limit != '0)
  else $error("start with an iteration limit of 0");

  // Hard counts are single bits
  logic [BZA_RR_DATA_W-1:0] high_counts;
  always_comb begin
    for (int count = 0; count < BZA_RR_DATA_W; count++) begin
      high_counts[count] = sns_row_data[count*BZA_RR_COUNT_W+1+:BZA_RR_COUNT_W-1] != '0;
    end
  end

  hard_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
      sns_row_data_valid && !ld_start_soft |-> high_counts == '0)
  else $error("hard row holds a count above 1");

  // A load reaches its start request within LOAD_CYCLES of its claim. The
  // sense buffer gives bank k to the loader in slot 2k of 8, or one cycle
  // later after a write-back, so rows read in order take two cycles each
  // after the first slot of bank 0.
  localparam integer LOAD_CYCLES = 2 * BZA_RR_BEATS + 12;
  logic loading;
  int   load_cycles;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loading <= 1'b0;
      load_cycles <= 0;
    end else if (ld_claim_valid) begin
      loading <= 1'b1;
      load_cycles <= 0;
    end else if (ld_start_valid) begin
      loading <= 1'b0;
    end else if (loading) begin
      load_cycles <= load_cycles + 1;
    end
  end

  load_bound :
  assert property (@(posedge clk) disable iff (!rst_n) load_cycles < LOAD_CYCLES)
  else $error("load ran %0d cycles without its start request", load_cycles);

  // Coverage
  c_load_while_decoding :
  cover property (@(posedge clk) disable iff (!rst_n) ld_wr_valid && dec_bank_free == '0);
  c_start_waits :
  cover property (@(posedge clk) disable iff (!rst_n) ld_start_valid && !dec_start_ready);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind bza_rr_load bza_rr_load_chk u_load_chk (.*);
