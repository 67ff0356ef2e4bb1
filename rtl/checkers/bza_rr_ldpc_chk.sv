// LDPC decoder checker

module bza_rr_ldpc_chk (
    clk,
    rst_n,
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
    dec_verdict_valid,
    dec_verdict_job,
    dec_verdict_bank,
    dec_verdict_success,
    dec_verdict_iter,
    out_rd_valid,
    out_rd_bank,
    dec_rd_valid,
    out_release_valid,
    out_release_bank,
    bank_owner,
    start_take,
    run,
    run_bank,
    post_rd_en,
    post_rd_col,
    post_wr_en,
    post_wr_col,
    load_wr,
    dec_wr,
    dec_rd,
    out_rd,
    bank_wr_en,
    bank_rd_en
);

  `include "bza_rr_params.vh"
  `include "bza_rr_defs.vh"
  `include "bza_rr_code.vh"

  localparam integer BANKS = BZA_RR_BANKS;
  localparam integer SETS = 2 * BANKS;
  localparam integer COLS = BZA_RR_CODE_COLS;
  localparam integer COL_W = BZA_RR_ENTRY_COL_W;

  // Cycles a decode may take: the specification's 480 an iteration, and the
  // fill and drain of the pipeline once
  localparam integer ITER_BUDGET = 480;
  localparam integer DRAIN_BUDGET = 64;

  input logic clk;
  input logic rst_n;
  input logic [BANKS-1:0] dec_bank_free;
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
  input logic dec_verdict_valid;
  input logic [BZA_RR_JOB_W-1:0] dec_verdict_job;
  input logic dec_verdict_bank;
  input logic dec_verdict_success;
  input logic [BZA_RR_ITER_W-1:0] dec_verdict_iter;
  input logic out_rd_valid;
  input logic out_rd_bank;
  input logic dec_rd_valid;
  input logic out_release_valid;
  input logic out_release_bank;
  input logic [2*BANKS-1:0] bank_owner;
  input logic start_take;
  input logic run;
  input logic run_bank;
  input logic post_rd_en;
  input logic [COL_W-1:0] post_rd_col;
  input logic post_wr_en;
  input logic [COL_W-1:0] post_wr_col;
  input logic [SETS-1:0] load_wr;
  input logic [SETS-1:0] dec_wr;
  input logic [SETS-1:0] dec_rd;
  input logic [SETS-1:0] out_rd;
  input logic [SETS-1:0] bank_wr_en;
  input logic [SETS-1:0] bank_rd_en;

  // The checker samples rst_n on the clock to check reset behaviour
  /* verilator lint_off SYNCASYNCNET */

  function automatic logic [1:0] owner_of(input logic bank);
    owner_of = bank ? bank_owner[3:2] : bank_owner[1:0];
  endfunction

  // Quiet in reset
  always @(posedge clk) begin
    if (!rst_n) begin
      quiet_in_reset :
      assert (!dec_start_ready && !dec_verdict_valid && !dec_rd_valid)
      else $error("decoder ready or valid high in reset");
    end
  end

  // Bank ownership: each request finds the owner it needs
  claim_free :
  assert property (@(posedge clk) disable iff (!rst_n) ld_claim_valid |-> owner_of(
      ld_claim_bank
  ) == BZA_RR_OWN_FREE && dec_bank_free[ld_claim_bank])
  else $error("claim of bank %0d, which is not free", ld_claim_bank);

  load_owner :
  assert property (@(posedge clk) disable iff (!rst_n) ld_wr_valid |-> owner_of(
      ld_wr_bank
  ) == BZA_RR_OWN_LOAD && int'(ld_wr_beat) < BZA_RR_BEATS)
  else $error("loader write to bank %0d, which it does not own", ld_wr_bank);

  start_owner :
  assert property (@(posedge clk) disable iff (!rst_n) ld_start_valid |-> owner_of(
      ld_start_bank
  ) == BZA_RR_OWN_LOAD && ld_start_iter_limit != 0)
  else $error("start of bank %0d, not loaded or with no iterations", ld_start_bank);

  out_owner :
  assert property (@(posedge clk) disable iff (!rst_n) out_rd_valid |-> owner_of(
      out_rd_bank
  ) == BZA_RR_OWN_OUT)
  else $error("output read of bank %0d, which it does not own", out_rd_bank);

  release_owner :
  assert property (@(posedge clk) disable iff (!rst_n) out_release_valid |-> owner_of(
      out_release_bank
  ) == BZA_RR_OWN_OUT)
  else $error("release of bank %0d, which the output does not own", out_release_bank);

  decoder_owner :
  assert property (@(posedge clk) disable iff (!rst_n) post_rd_en || post_wr_en |-> run && owner_of(
      run_bank
  ) == BZA_RR_OWN_DEC)
  else $error("decoder access to bank %0d, which it does not own", run_bank);

  // Only the owner's port reaches a memory
  genvar set;
  generate
    for (set = 0; set < SETS; set = set + 1) begin : g_set
      wire [1:0] set_owner = bank_owner[2*(set/2)+:2];

      one_writer :
      assert property (@(posedge clk) disable iff (!rst_n)
          bank_wr_en[set] |-> (load_wr[set] && set_owner == BZA_RR_OWN_LOAD && !dec_wr[set]) ||
          (dec_wr[set] && set_owner == BZA_RR_OWN_DEC && !load_wr[set]))
      else $error("memory set %0d written by a port that does not own it", set);

      one_reader :
      assert property (@(posedge clk) disable iff (!rst_n)
          bank_rd_en[set] |-> (dec_rd[set] && set_owner == BZA_RR_OWN_DEC && !out_rd[set]) ||
          (out_rd[set] && set_owner == BZA_RR_OWN_OUT && !dec_rd[set]))
      else $error("memory set %0d read by a port that does not own it", set);
    end
  endgenerate

  // Start and verdict handshakes
  start_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      ld_start_valid && !dec_start_ready |=> ld_start_valid && $stable(
      {ld_start_bank, ld_start_job, ld_start_offset, ld_start_iter_limit}
  ))
  else $error("start request changed while waiting");

  read_latency :
  assert property (@(posedge clk) disable iff (!rst_n) dec_rd_valid == $past(out_rd_valid, 2))
  else $error("output read data not two cycles after the read");

  // Follow the decode in flight
  logic active;
  logic active_bank;
  logic [BZA_RR_JOB_W-1:0] active_job;
  logic [BZA_RR_ITER_W-1:0] active_limit;
  logic active_soft;
  int active_cycles;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= 1'b0;
      active_cycles <= 0;
    end else begin
      if (dec_verdict_valid) begin
        active <= 1'b0;
      end
      if (start_take) begin
        active <= 1'b1;
        active_bank <= ld_start_bank;
        active_job <= ld_start_job;
        active_limit <= ld_start_iter_limit;
        active_soft <= ld_start_soft;
        active_cycles <= 0;
      end else if (active) begin
        active_cycles <= active_cycles + 1;
      end
    end
  end

  start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start_take |-> (!active || dec_verdict_valid) && !run)
  else $error("decode started while another runs");

  verdict_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_verdict_valid |-> active && dec_verdict_bank == active_bank && dec_verdict_job == active_job &&
      owner_of(
      dec_verdict_bank
  ) == BZA_RR_OWN_DEC)
  else
    $error(
        "verdict for bank %0d job %0d, which is not decoding", dec_verdict_bank, dec_verdict_job
    );

  verdict_iterations :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_verdict_valid |-> dec_verdict_iter != 0 && dec_verdict_iter <= active_limit &&
      (dec_verdict_success || dec_verdict_iter == active_limit))
  else $error("verdict after %0d iterations with limit %0d", dec_verdict_iter, active_limit);

  decode_within_budget :
  assert property (@(posedge clk) disable iff (!rst_n)
      active |-> active_cycles <= ITER_BUDGET * int'(active_limit) + DRAIN_BUDGET)
  else $error("decode ran %0d cycles with limit %0d", active_cycles, active_limit);

  // Read after write: a phase-1 read of a column waits for the phase-2 write
  // that an earlier read of it owes, and every write answers a read
  logic [COLS-1:0] owed;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed <= '0;
    end else if (start_take) begin
      owed <= '0;
    end else begin
      if (post_wr_en) begin
        write_owed :
        assert (owed[post_wr_col])
        else $error("phase-2 write of column %0d that no read is owed", post_wr_col);
        owed[post_wr_col] <= 1'b0;
      end
      if (post_rd_en) begin
        read_after_write :
        assert (!owed[post_rd_col] && !(post_wr_en && post_wr_col == post_rd_col))
        else $error("phase-1 read of column %0d with its write pending", post_rd_col);
        owed[post_rd_col] <= 1'b1;
      end
    end
  end

  // The same rule as concurrent properties, as the formal harness proves it
  read_waits_for_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      post_rd_en && !start_take |-> !owed[post_rd_col] && !(post_wr_en && post_wr_col == post_rd_col))
  else $error("phase-1 read of column %0d with its write pending", post_rd_col);

  write_pays_read :
  assert property (@(posedge clk) disable iff (!rst_n) post_wr_en && !start_take |-> owed[post_wr_col])
  else $error("phase-2 write of column %0d that no read is owed", post_wr_col);

  // The decoder owns exactly the bank it runs on, up to its verdict
  genvar owned;
  generate
    for (owned = 0; owned < BANKS; owned = owned + 1) begin : g_run_bank
      decoder_owns_run_bank :
      assert property (@(posedge clk) disable iff (!rst_n) (owner_of(
          1'(owned)
      ) == BZA_RR_OWN_DEC) == ((run || dec_verdict_valid) && run_bank == 1'(owned)))
      else $error("bank %0d owned by the decoder without its decode", owned);
    end
  endgenerate

  // Next phase-1 entry in table order
  logic [BZA_RR_ENTRY_W-1:0] next_entry;
  wire [COL_W-1:0] next_col = COL_W'(bza_rr_code_entry(next_entry) >> BZA_RR_ENTRY_COL_LSB);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_entry <= '0;
    end else if (start_take) begin
      next_entry <= '0;
    end else if (post_rd_en) begin
      next_entry <= (int'(next_entry) == BZA_RR_ENTRIES - 1) ? '0 : next_entry + 1'b1;
    end
  end

  // Coverage
  // The decoder forwards nothing, so a read of a pending column is seen as a
  // wait that ends in the cycle after the column's write.
  c_pending_stall :
  cover property (@(posedge clk) disable iff (!rst_n)
      run && !post_rd_en && owed[next_col] && post_wr_en && post_wr_col == next_col ##1
      post_rd_en && post_rd_col == next_col);
  c_hard_iter_limit :
  cover property (@(posedge clk) disable iff (!rst_n)
      dec_verdict_valid && !dec_verdict_success && dec_verdict_iter == active_limit && !active_soft);
  c_soft_iter_limit :
  cover property (@(posedge clk) disable iff (!rst_n)
      dec_verdict_valid && !dec_verdict_success && dec_verdict_iter == active_limit && active_soft);

endmodule

bind bza_rr_ldpc bza_rr_ldpc_chk u_ldpc_chk (.*);
