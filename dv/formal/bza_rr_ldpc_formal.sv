// Decoder bank and hazard proof harness

module bza_rr_ldpc_formal (
    clk,
    rst_n,
    ld_claim_valid,
    ld_claim_bank,
    ld_wr_valid,
    ld_wr_bank,
    ld_wr_beat,
    ld_wr_llr,
    ld_wr_hard,
    ld_start_valid,
    ld_start_bank,
    ld_start_job,
    ld_start_soft,
    ld_start_offset,
    ld_start_iter_limit,
    out_rd_valid,
    out_rd_bank,
    out_rd_beat,
    out_release_valid,
    out_release_bank
);

  `include "bza_rr_params.vh"
  `include "bza_rr_defs.vh"
  `include "bza_rr_code.vh"

  // Largest iteration limit of a decode
  parameter integer LIMIT_MAX = 31;

  localparam integer BANKS = BZA_RR_BANKS;
  localparam integer SETS = 2 * BANKS;
  localparam integer COLS = BZA_RR_CODE_COLS;
  localparam integer COL_W = BZA_RR_ENTRY_COL_W;
  localparam integer ITER_W = BZA_RR_ITER_W;

  input logic clk;
  input logic rst_n;
  input logic ld_claim_valid;
  input logic ld_claim_bank;
  input logic ld_wr_valid;
  input logic ld_wr_bank;
  input logic [BZA_RR_BEAT_W-1:0] ld_wr_beat;
  input logic [BZA_RR_BEAT_LLR_BITS-1:0] ld_wr_llr;
  input logic [BZA_RR_DATA_W-1:0] ld_wr_hard;
  input logic ld_start_valid;
  input logic ld_start_bank;
  input logic [BZA_RR_JOB_W-1:0] ld_start_job;
  input logic ld_start_soft;
  input logic [BZA_RR_OFFSET_W-1:0] ld_start_offset;
  input logic [ITER_W-1:0] ld_start_iter_limit;
  input logic out_rd_valid;
  input logic out_rd_bank;
  input logic [BZA_RR_USER_BEAT_W-1:0] out_rd_beat;
  input logic out_release_valid;
  input logic out_release_bank;

  wire [BANKS-1:0] dec_bank_free;
  wire dec_start_ready;
  wire dec_verdict_valid;
  wire [BZA_RR_JOB_W-1:0] dec_verdict_job;
  wire dec_verdict_bank;
  wire dec_verdict_success;
  wire [ITER_W-1:0] dec_verdict_iter;
  wire [BZA_RR_SYND_W-1:0] dec_verdict_synd;
  wire dec_rd_valid;
  wire [BZA_RR_DATA_W-1:0] dec_rd_hard;
  wire [BZA_RR_DATA_W-1:0] dec_rd_chan;

  bza_rr_ldpc u_dut (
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

  // Start in reset
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // Own copy of the bank owners, moved by the events of the ownership table
  logic [1:0] owner[BANKS];
  wire start_take = ld_start_valid && dec_start_ready;
  integer bank;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (bank = 0; bank < BANKS; bank = bank + 1) owner[bank] <= BZA_RR_OWN_FREE;
    end else begin
      if (ld_claim_valid) owner[ld_claim_bank] <= BZA_RR_OWN_LOAD;
      if (start_take) owner[ld_start_bank] <= BZA_RR_OWN_DEC;
      if (dec_verdict_valid) begin
        owner[dec_verdict_bank] <= dec_verdict_success ? BZA_RR_OWN_OUT : BZA_RR_OWN_FREE;
      end
      if (out_release_valid) owner[out_release_bank] <= BZA_RR_OWN_FREE;
    end
  end

  // Loader and output rules
  // They follow the ownership table: a claim takes a free bank, the loader
  // writes and starts only its own bank, the output reads and releases only
  // its own, and a start waits with its payload held.
  logic start_wait_q;
  logic start_bank_q;
  logic [ITER_W-1:0] start_limit_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_wait_q  <= 1'b0;
      start_bank_q  <= 1'b0;
      start_limit_q <= '0;
    end else begin
      start_wait_q  <= ld_start_valid && !dec_start_ready;
      start_bank_q  <= ld_start_bank;
      start_limit_q <= ld_start_iter_limit;
    end
  end

  always @(*) begin
    if (rst_n && started) begin
      if (ld_claim_valid) assume (dec_bank_free[ld_claim_bank]);
      if (ld_wr_valid) assume (owner[ld_wr_bank] == BZA_RR_OWN_LOAD);
      if (ld_start_valid) begin
        assume (owner[ld_start_bank] == BZA_RR_OWN_LOAD);
        assume (ld_start_iter_limit != '0 && ld_start_iter_limit <= ITER_W'(LIMIT_MAX));
      end
      if (start_wait_q) begin
        assume (ld_start_valid && ld_start_bank == start_bank_q);
        assume (ld_start_iter_limit == start_limit_q);
      end
      if (out_rd_valid) assume (owner[out_rd_bank] == BZA_RR_OWN_OUT);
      if (out_release_valid) assume (owner[out_release_bank] == BZA_RR_OWN_OUT);
    end
  end

  // Ownership
  // The decoder's own owners follow the table, the decoder owns exactly the
  // bank it runs on, and every memory set is reached by its owner's port only.
  always @(*) begin
    if (rst_n && started) begin
      for (bank = 0; bank < BANKS; bank = bank + 1) begin
        assert (u_dut.owner[bank] == owner[bank]);
        assert (dec_bank_free[bank] == (owner[bank] == BZA_RR_OWN_FREE));
        assert ((owner[bank] == BZA_RR_OWN_DEC) ==
                ((u_dut.run || dec_verdict_valid) && u_dut.run_bank == 1'(bank)));
      end
      if (start_take) assert (!u_dut.run);
      if (dec_verdict_valid)
        assert (dec_verdict_bank == u_dut.run_bank && owner[dec_verdict_bank] == BZA_RR_OWN_DEC);
      if (u_dut.post_rd_en || u_dut.post_wr_en)
        assert (u_dut.run && owner[u_dut.run_bank] == BZA_RR_OWN_DEC);
      for (int set = 0; set < SETS; set++) begin
        if (u_dut.bank_wr_en[set]) begin
          assert (u_dut.load_wr[set] != u_dut.dec_wr[set]);
          assert (owner[set/2] == (u_dut.load_wr[set] ? BZA_RR_OWN_LOAD : BZA_RR_OWN_DEC));
        end
        if (u_dut.bank_rd_en[set]) begin
          assert (u_dut.dec_rd[set] != u_dut.out_rd[set]);
          assert (owner[set/2] == (u_dut.out_rd[set] ? BZA_RR_OWN_OUT : BZA_RR_OWN_DEC));
        end
      end
    end
  end

  // Read after write
  // A phase-1 read of a column owes its phase-2 write. No read meets a
  // column that is owed or written in the same cycle, and every write pays a
  // read. Entries that a stop kills leave their columns owed, which only the
  // next start clears.
  logic [COLS-1:0] owed;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed <= '0;
    end else if (start_take) begin
      owed <= '0;
    end else begin
      if (u_dut.post_wr_en) owed[u_dut.post_wr_col] <= 1'b0;
      if (u_dut.post_rd_en) owed[u_dut.post_rd_col] <= 1'b1;
    end
  end

`ifdef HAZARD
  always @(*) begin
    if (rst_n && started) begin
      if (u_dut.post_rd_en) begin
        assert (u_dut.post_rd_col < COL_W'(COLS));
        assert (!owed[u_dut.post_rd_col]);
        assert (!(u_dut.post_wr_en && u_dut.post_wr_col == u_dut.post_rd_col));
      end
      if (u_dut.post_wr_en) assert (u_dut.post_wr_col < COL_W'(COLS) && owed[u_dut.post_wr_col]);
    end
  end

  // Helper invariants for the hazard
  // The columns owed are exactly those of the entries that phase 1 has read
  // and phase 2 has not yet issued, which lie between the two phases' entry
  // indexes, and of the phase-2 stages, each column at most once. Phase 2
  // issues only entries whose layer has left phase 1. A stop kills entries,
  // so the window is checked only while no stop is pending.
  localparam integer ENTRIES = BZA_RR_ENTRIES;
  localparam integer POS_W = 8;

  logic [  COL_W-1:0] entry_col  [ENTRIES];
  logic [ENTRIES-1:0] entry_last;

  genvar code_index;
  generate
    for (code_index = 0; code_index < ENTRIES; code_index = code_index + 1) begin : g_code
      localparam [BZA_RR_ENTRY_BITS-1:0] RECORD = bza_rr_code_entry(code_index);
      assign entry_col[code_index]  = RECORD[BZA_RR_ENTRY_SHIFT_W+2+:COL_W];
      assign entry_last[code_index] = RECORD[0];
    end
  endgenerate

  // Position of an entry index in the window, counted from phase 2
  logic [POS_W-1:0] window_start;

  function automatic [POS_W-1:0] window_position(input logic [POS_W-1:0] index);
    window_position = (index >= window_start) ? index - window_start : index + POS_W'(ENTRIES) - window_start;
  endfunction

  logic [4:1] p_valid;
  logic [BZA_RR_ENTRY_W-1:0] p_entry[1:4];
  logic [POS_W-1:0] p_position[1:4];
  logic [POS_W-1:0] in_phase1;
  logic [POS_W-1:0] written;
  logic [POS_W-1:0] layers_ready;
  logic [COL_W-1:0] stage_col[1:5];
  logic [COLS-1:0] window;
  logic [2:0] uses[COLS];
  logic [POS_W-1:0] position;
  integer entry;
  integer stage;

  always @(*) begin
    window_start = (u_dut.u_sched.c2_next == '0) ? POS_W'(ENTRIES - 1) : POS_W'(u_dut.u_sched.c2_next) - 1'b1;
    p_valid = {
      u_dut.u_sched.p4_valid_q,
      u_dut.u_sched.p3_valid,
      u_dut.u_sched.p2_valid,
      u_dut.u_sched.p1_valid
    };
    p_entry[1] = u_dut.u_sched.p1_entry;
    p_entry[2] = u_dut.u_sched.p2_entry;
    p_entry[3] = u_dut.u_sched.p3_entry;
    p_entry[4] = u_dut.u_sched.p4_entry_q;
    for (stage = 1; stage <= 4; stage = stage + 1)
    p_position[stage] = window_position(POS_W'(p_entry[stage]));
    in_phase1 = POS_W'(p_valid[1]) + POS_W'(p_valid[2]) + POS_W'(p_valid[3]) + POS_W'(p_valid[4]);
    written = POS_W'(u_dut.u_sched.tb_count) - in_phase1;
    stage_col[1] = u_dut.u_sched.q1_col;
    stage_col[2] = u_dut.u_sched.q2_col;
    stage_col[3] = u_dut.u_sched.q3_col;
    stage_col[4] = u_dut.u_sched.q4_col;
    stage_col[5] = u_dut.u_sched.q5_col;
    window = '0;
    layers_ready = '0;
    for (entry = 0; entry < COLS; entry = entry + 1) uses[entry] = '0;
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      position = window_position(POS_W'(entry));
      if (position < written && entry_last[entry]) layers_ready = layers_ready + 1'b1;
      if (position < POS_W'(u_dut.u_sched.tb_count)) begin
        window[entry_col[entry]] = 1'b1;
        uses[entry_col[entry]]   = uses[entry_col[entry]] + 1'b1;
      end
    end
    for (stage = 1; stage <= 5; stage = stage + 1) begin
      if (u_dut.u_sched.q_valid[stage]) begin
        window[stage_col[stage]] = 1'b1;
        uses[stage_col[stage]]   = uses[stage_col[stage]] + 1'b1;
      end
    end
  end

  always @(*) begin
    if (rst_n && started) begin
      assert (owed == u_dut.u_sched.pending);
      assert (u_dut.u_sched.tb_count <= 7'd64);
      assert (u_dut.u_sched.c1_index < BZA_RR_ENTRY_W'(ENTRIES) && u_dut.u_sched.c2_next < BZA_RR_ENTRY_W'(ENTRIES));
      for (stage = 1; stage <= 5; stage = stage + 1) begin
        if (u_dut.u_sched.q_valid[stage])
          assert (stage_col[stage] < COL_W'(COLS) && owed[stage_col[stage]]);
      end
      if (u_dut.run) begin
        assert (u_dut.u_sched.c1_entry == bza_rr_code_entry(u_dut.u_sched.c1_index));
        assert (u_dut.u_sched.c1_next == ((u_dut.u_sched.c1_index == BZA_RR_ENTRY_W'(ENTRIES - 1)) ?
                '0 : u_dut.u_sched.c1_index + 1'b1));
        assert (u_dut.u_sched.c2_entry == bza_rr_code_entry(BZA_RR_ENTRY_W'(window_start)));
      end
      if (u_dut.run && !u_dut.u_sched.stopping) begin
        assert (in_phase1 <= POS_W'(u_dut.u_sched.tb_count));
        assert (POS_W'(u_dut.u_sched.fq_count) == layers_ready);
        assert (window_position(
            POS_W'(u_dut.u_sched.c1_index)
        ) == POS_W'(u_dut.u_sched.tb_count) ||
            (u_dut.u_sched.tb_count == 7'd0 &&
             u_dut.u_sched.c1_index == BZA_RR_ENTRY_W'(window_start)));
        for (stage = 1; stage <= 4; stage = stage + 1) begin
          if (p_valid[stage]) begin
            assert (p_entry[stage] < BZA_RR_ENTRY_W'(ENTRIES));
            assert (u_dut.u_sched.p_last[stage-1] == entry_last[p_entry[stage]]);
            assert (p_position[stage] >= written && p_position[stage] < POS_W'(u_dut.u_sched.tb_count));
            for (entry = stage + 1; entry <= 4; entry = entry + 1) begin
              if (p_valid[entry]) assert (p_position[entry] < p_position[stage]);
            end
          end
        end
        assert (u_dut.u_sched.pending == window);
        for (entry = 0; entry < COLS; entry = entry + 1) assert (uses[entry] <= 3'd1);
      end
    end
  end

`endif

  // Decode in flight and its iteration limit
  logic active;
  logic [ITER_W-1:0] active_limit;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= 1'b0;
      active_limit <= '0;
    end else begin
      if (dec_verdict_valid) active <= 1'b0;
      if (start_take) begin
        active <= 1'b1;
        active_limit <= ld_start_iter_limit;
      end
    end
  end

  always @(*) begin
    if (rst_n && started) begin
      assert (active == (u_dut.run || dec_verdict_valid));
      if (dec_verdict_valid) begin
        assert (dec_verdict_iter != '0 && dec_verdict_iter <= active_limit);
        assert (dec_verdict_success || dec_verdict_iter == active_limit);
      end

      // Every decode starts from the same schedule state
      if (start_take) begin
        assert (u_dut.u_sched.q_valid == '0 && u_dut.u_sched.drain == '0 && !u_dut.u_sched.stopping);
        assert (!u_dut.u_sched.p1_valid && !u_dut.u_sched.p2_valid && !u_dut.u_sched.p3_valid &&
                !u_dut.u_sched.p4_valid_q);
      end
    end
  end

  // Helper invariants for induction
  // Between decodes the schedule is at rest, and a stop drains the last
  // writes in the two cycles before the verdict.
  always @(*) begin
    if (rst_n && started) begin
      if (!u_dut.run) begin
        assert (u_dut.u_sched.q_valid == '0 && u_dut.u_sched.drain == '0 && !u_dut.u_sched.stopping);
        assert (!u_dut.u_sched.p1_valid && !u_dut.u_sched.p2_valid && !u_dut.u_sched.p3_valid &&
                !u_dut.u_sched.p4_valid_q);
      end
      assert (u_dut.u_sched.stopping == (u_dut.u_sched.drain != '0));
      assert (u_dut.u_sched.drain != 2'b11);
      if (u_dut.u_sched.stopping) begin
        assert (!u_dut.u_sched.p1_valid && !u_dut.u_sched.p2_valid && !u_dut.u_sched.p3_valid &&
                !u_dut.u_sched.p4_valid_q);
        assert (u_dut.u_sched.q_valid[3:1] == '0);
      end
      if (u_dut.u_sched.drain[1]) assert (u_dut.u_sched.q_valid[4:1] == '0);
      if (dec_verdict_valid) assert (!u_dut.run);
      if (u_dut.run) begin
        assert (u_dut.out_of_reset && u_dut.u_sched.run_limit == active_limit);
        assert (u_dut.u_sched.p2_iter != '0 && u_dut.u_sched.p2_iter <= active_limit);
      end
      if (u_dut.u_sched.stopping || dec_verdict_valid) begin
        assert (dec_verdict_iter != '0 && dec_verdict_iter <= active_limit);
        assert (dec_verdict_success || dec_verdict_iter == active_limit);
      end
    end
  end


  // Reach both banks busy and a stall on a pending column
  always @(*) begin
    if (rst_n && started) begin
      cover (owner[0] == BZA_RR_OWN_DEC && owner[1] == BZA_RR_OWN_LOAD);
      cover (u_dut.run && !u_dut.post_rd_en && owed[u_dut.u_sched.c1_col]);
    end
  end

endmodule
