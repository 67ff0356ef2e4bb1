// Sense buffer and loader proof harness

module bza_rr_sense_formal (
    clk,
    rst_n,
    rd_valid,
    rd_tag,
    rd_data,
    rd_last,
    rd_status,
    fl_idle,
    seq_issue_valid,
    seq_issue_tag,
    seq_issue_soft,
    seq_issue_first,
    seq_issue_set_reads,
    seq_dq_valid,
    seq_dq_job,
    seq_dq_soft,
    job_ld_llr_row,
    job_ld_hard_mag,
    job_ld_offset,
    job_ld_hard_iter,
    job_ld_soft_iter,
    dec_start_ready,
    dec_done
);

  `include "bza_rr_params.vh"
  `include "bza_rr_defs.vh"

  // Small sizes
  parameter integer JOBS = 4;
  parameter integer BEATS = 8;

  // Cycles a beat may wait at the head of the intake queue
  localparam integer HEAD_WAIT = 4;

  localparam integer TAGS = JOBS << BZA_RR_READ_W;
  localparam integer JOB_W = BZA_RR_JOB_W;
  localparam integer TAG_W = BZA_RR_TAG_W;
  localparam integer ADDR_W = BZA_RR_JOB_W + BZA_RR_BEAT_W - 2;
  localparam integer CNT_W = 8;
  localparam integer QPTR_W = $clog2(JOBS);

  // Set states
  localparam [2:0] SET_IDLE = 3'd0;
  localparam [2:0] SET_ISSUE = 3'd1;
  localparam [2:0] SET_WAIT = 3'd2;
  localparam [2:0] SET_DONE = 3'd3;
  localparam [2:0] SET_QUEUED = 3'd4;

  input logic clk;
  input logic rst_n;
  input logic rd_valid;
  input logic [TAG_W-1:0] rd_tag;
  input logic [BZA_RR_DATA_W-1:0] rd_data;
  input logic rd_last;
  input logic rd_status;
  input logic fl_idle;
  input logic seq_issue_valid;
  input logic [TAG_W-1:0] seq_issue_tag;
  input logic seq_issue_soft;
  input logic seq_issue_first;
  input logic [BZA_RR_SOFT_W-1:0] seq_issue_set_reads;
  input logic seq_dq_valid;
  input logic [JOB_W-1:0] seq_dq_job;
  input logic seq_dq_soft;
  input logic [BZA_RR_LLR_ROW_W-1:0] job_ld_llr_row;
  input logic [BZA_RR_HARD_MAG_W-1:0] job_ld_hard_mag;
  input logic [BZA_RR_OFFSET_W-1:0] job_ld_offset;
  input logic [BZA_RR_ITER_W-1:0] job_ld_hard_iter;
  input logic [BZA_RR_ITER_W-1:0] job_ld_soft_iter;
  input logic dec_start_ready;
  input logic [BZA_RR_BANKS-1:0] dec_done;

  wire rd_ready;
  wire sns_fl_seen;
  wire sns_set_valid;
  wire [JOB_W-1:0] sns_set_job;
  wire sns_set_fail;
  wire ld_row_valid;
  wire sns_row_ready;
  wire [JOB_W-1:0] ld_row_job;
  wire [BZA_RR_BEAT_W-1:0] ld_row_index;
  wire sns_row_data_valid;
  wire [BZA_RR_ROW_BITS-1:0] sns_row_data;
  wire sns_ev_stray_beat;
  wire sns_ev_reset_burst;
  wire sns_log_valid;
  wire [BZA_RR_ERR_W-1:0] sns_log_code;
  wire [BZA_RR_INFO_W-1:0] sns_log_detail;
  wire [JOB_W-1:0] ld_param_job;
  logic [BZA_RR_BANKS-1:0] dec_bank_free;
  wire ld_claim_valid;
  wire ld_claim_bank;
  wire ld_wr_valid;
  wire ld_wr_bank;
  wire [BZA_RR_BEAT_W-1:0] ld_wr_beat;
  wire [BZA_RR_BEAT_LLR_BITS-1:0] ld_wr_llr;
  wire [BZA_RR_DATA_W-1:0] ld_wr_hard;
  wire ld_start_valid;
  wire ld_start_bank;
  wire [JOB_W-1:0] ld_start_job;
  wire ld_start_soft;
  wire [BZA_RR_OFFSET_W-1:0] ld_start_offset;
  wire [BZA_RR_ITER_W-1:0] ld_start_iter_limit;

  bza_rr_sense #(
      .JOBS (JOBS),
      .BEATS(BEATS)
  ) u_sense (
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
      .sns_log_detail(sns_log_detail)
  );

  bza_rr_load #(
      .JOBS (JOBS),
      .BEATS(BEATS)
  ) u_load (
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

  // Start in reset
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // Own record of the reads and sets
  // A set is issued, waits for its answers, is reported, is queued and
  // leaves when its decode starts, after which the sequencer may issue the
  // job's next set.
  logic [TAGS-1:0] open;
  logic [2:0] set_state[JOBS];
  logic [BZA_RR_SOFT_W-1:0] set_reads[JOBS];
  logic [BZA_RR_SOFT_W-1:0] set_issued[JOBS];
  logic [BZA_RR_SOFT_W-1:0] set_answered[JOBS];
  logic [1:0] complete_q;
  logic [JOB_W-1:0] complete_job_q[2];

  wire [JOB_W-1:0] issue_job = seq_issue_tag[TAG_W-1-:JOB_W];
  wire [BZA_RR_READ_W-1:0] issue_read = seq_issue_tag[BZA_RR_READ_W-1:0];
  wire answer = u_sense.answer_valid;
  wire [TAG_W-1:0] answer_tag = u_sense.answer_tag;
  wire [JOB_W-1:0] answer_job = answer_tag[TAG_W-1-:JOB_W];
  wire start_take = ld_start_valid && dec_start_ready;
  wire answer_last = answer && set_state[answer_job] == SET_WAIT &&
      set_answered[answer_job] + 1'b1 == set_reads[answer_job];
  integer job;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open <= '0;
      complete_q <= '0;
      for (job = 0; job < JOBS; job = job + 1) begin
        set_state[job] <= SET_IDLE;
        set_reads[job] <= '0;
        set_issued[job] <= '0;
        set_answered[job] <= '0;
      end
      complete_job_q[0] <= '0;
      complete_job_q[1] <= '0;
    end else begin
      complete_q <= {complete_q[0], answer_last};
      complete_job_q[0] <= answer_job;
      complete_job_q[1] <= complete_job_q[0];
      if (answer) begin
        open[answer_tag] <= 1'b0;
        set_answered[answer_job] <= set_answered[answer_job] + 1'b1;
      end
      if (seq_issue_valid) begin
        open[seq_issue_tag] <= 1'b1;
        if (seq_issue_first) begin
          set_reads[issue_job] <= seq_issue_set_reads;
          set_answered[issue_job] <= '0;
        end
        set_issued[issue_job] <= issue_read + 1'b1;
        set_state[issue_job] <= (issue_read + 1'b1 == (seq_issue_first ? seq_issue_set_reads : set_reads[issue_job])) ?
            SET_WAIT : SET_ISSUE;
      end
      if (sns_set_valid) set_state[sns_set_job] <= sns_set_fail ? SET_IDLE : SET_DONE;
      if (seq_dq_valid) set_state[seq_dq_job] <= SET_QUEUED;
      if (start_take) set_state[ld_start_job] <= SET_IDLE;
    end
  end

  // Sequencer rules
  // A command names a job of the harness and a tag that is not open, and
  // comes only after fl_idle was seen. A set is 1, 3, 5 or 7 reads with
  // indexes in order, and a job is queued once its set is reported good.
  always @(*) begin
    if (rst_n && started) begin
      if (seq_issue_valid) begin
        assume (sns_fl_seen && issue_job < JOB_W'(JOBS) && !open[seq_issue_tag]);
        if (seq_issue_first) begin
          assume (set_state[issue_job] == SET_IDLE && issue_read == '0);
          assume (seq_issue_set_reads == 3'd1 || seq_issue_set_reads == 3'd3 || seq_issue_set_reads == 3'd5 ||
                  seq_issue_set_reads == 3'd7);
        end else begin
          assume (set_state[issue_job] == SET_ISSUE && issue_read == set_issued[issue_job]);
        end
      end
      if (seq_dq_valid) assume (seq_dq_job < JOB_W'(JOBS) && set_state[seq_dq_job] == SET_DONE);
      if (rd_valid) assume (rd_tag[TAG_W-1-:JOB_W] < JOB_W'(JOBS));
    end
  end

  // Decoder rules
  // A bank is free until the loader claims it, is decoded after its start
  // and freed at any later time.
  logic [1:0] bank_state[BZA_RR_BANKS];
  integer bank;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (bank = 0; bank < BZA_RR_BANKS; bank = bank + 1) bank_state[bank] <= BZA_RR_OWN_FREE;
    end else begin
      for (bank = 0; bank < BZA_RR_BANKS; bank = bank + 1) begin
        if (bank_state[bank] == BZA_RR_OWN_DEC && dec_done[bank])
          bank_state[bank] <= BZA_RR_OWN_FREE;
      end
      if (ld_claim_valid) bank_state[ld_claim_bank] <= BZA_RR_OWN_LOAD;
      if (start_take) bank_state[ld_start_bank] <= BZA_RR_OWN_DEC;
    end
  end

  always @(*) begin
    for (bank = 0; bank < BZA_RR_BANKS; bank = bank + 1)
    dec_bank_free[bank] = bank_state[bank] == BZA_RR_OWN_FREE;
  end

  // Reads are answered once and sets reported once
  // A set is reported exactly two cycles after its last answer, and only
  // then.
  always @(*) begin
    if (rst_n && started) begin
      if (answer) begin
        assert (open[answer_tag]);
        assert (set_state[answer_job] == SET_ISSUE || set_state[answer_job] == SET_WAIT);
      end
      assert (sns_set_valid == complete_q[1]);
      if (sns_set_valid) begin
        assert (sns_set_job == complete_job_q[1] && set_state[sns_set_job] == SET_WAIT);
        assert (set_answered[sns_set_job] == set_reads[sns_set_job]);
      end
    end
  end

  // Buffer writes and loader reads
  // A row of the count buffer is written only for a job whose set is open,
  // within the codeword, and the loader reads only a job that is queued.
  logic [ADDR_W-1:0] bank_addr[BZA_RR_SENSE_BANKS];
  logic [BZA_RR_SENSE_BANKS-1:0] bank_write;
  logic [BZA_RR_SENSE_BANKS-1:0] bank_writeback;
  logic [JOB_W-1:0] bank_writeback_job[BZA_RR_SENSE_BANKS];

  always @(*) begin
    bank_addr[0]   = u_sense.g_bank[0].u_bank.ram_addr;
    bank_addr[1]   = u_sense.g_bank[1].u_bank.ram_addr;
    bank_addr[2]   = u_sense.g_bank[2].u_bank.ram_addr;
    bank_addr[3]   = u_sense.g_bank[3].u_bank.ram_addr;
    bank_writeback = u_sense.bank_writeback;
    for (bank = 0; bank < BZA_RR_SENSE_BANKS; bank = bank + 1) begin
      bank_writeback_job[bank] = u_sense.bank_writeback_addr[bank*ADDR_W+ADDR_W-1-:JOB_W];
    end
    bank_write = {
      u_sense.g_bank[3].u_bank.ram_wr_en,
      u_sense.g_bank[2].u_bank.ram_wr_en,
      u_sense.g_bank[1].u_bank.ram_wr_en,
      u_sense.g_bank[0].u_bank.ram_wr_en
    };
  end

  always @(*) begin
    if (rst_n && started) begin
      for (bank = 0; bank < BZA_RR_SENSE_BANKS; bank = bank + 1) begin
        if (bank_write[bank]) begin
          assert (bank_addr[bank][ADDR_W-1-:JOB_W] < JOB_W'(JOBS));
          assert (set_state[bank_addr[bank][ADDR_W-1-:JOB_W]] == SET_ISSUE ||
                  set_state[bank_addr[bank][ADDR_W-1-:JOB_W]] == SET_WAIT);
          assert ({bank_addr[bank][ADDR_W-JOB_W-1:0], 2'(bank)} < BZA_RR_BEAT_W'(BEATS));
        end
      end
      if (u_sense.head_store) begin
        assert (open[u_sense.head_tag]);
        assert (u_sense.head_addr[ADDR_W-1-:JOB_W] == u_sense.head_tag[TAG_W-1-:JOB_W]);
      end
      if (ld_row_valid && sns_row_ready) begin
        assert (set_state[ld_row_job] == SET_QUEUED && ld_row_index < BZA_RR_BEAT_W'(BEATS));
      end
    end
  end

  // Progress
  // The head of the intake queue leaves within HEAD_WAIT cycles, so a beat
  // with rd_last answers its read within two such waits of being taken.
  logic [CNT_W-1:0] head_wait;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_wait <= '0;
    end else begin
      head_wait <= (u_sense.head_valid && !u_sense.head_pop) ? head_wait + 1'b1 : '0;
    end
  end

  always @(*) begin
    if (rst_n && started) begin
      assert (head_wait < CNT_W'(HEAD_WAIT));
    end
  end

  // Helper invariants for induction
  // The harness's open tags and set counts are the unit's own, a report in
  // flight closes a set with no open tag, and every job in the decode queue
  // or the loader is queued.
  logic [3:0] open_count[JOBS];
  logic [3:0] queued_count;
  integer tag;
  integer slot;

  function automatic [JOB_W-1:0] queue_job(input integer position);
    queue_job = u_load.u_queue.g_flops.mem[QPTR_W'(u_load.u_queue.g_flops.rd_ptr + position)][JOB_W-1:0];
  endfunction

  always @(*) begin
    queued_count = '0;
    for (job = 0; job < JOBS; job = job + 1) begin
      queued_count = queued_count + 4'(set_state[job] == SET_QUEUED);
      open_count[job] = '0;
      for (tag = 0; tag < (1 << BZA_RR_READ_W); tag = tag + 1) begin
        open_count[job] = open_count[job] + 4'(open[(job<<BZA_RR_READ_W)+tag]);
      end
    end
  end

`ifndef COVER_ONLY
  always @(*) begin
    if (rst_n && started) begin
      for (tag = 0; tag < TAGS; tag = tag + 1) begin
        assert (u_sense.tag_beats[tag] < BZA_RR_BEAT_W'(BEATS));
        assert (u_sense.tag_outstanding[tag] == open[tag]);
        if (!open[tag]) assert (!u_sense.tag_draining[tag] && !u_sense.tag_released[tag]);
      end
      for (job = 0; job < JOBS; job = job + 1) begin
        if (set_state[job] == SET_ISSUE || set_state[job] == SET_WAIT) begin
          assert (u_sense.job_expected[job] == set_reads[job]);
          assert (u_sense.job_answered[job] == set_answered[job]);
          assert (set_issued[job] <= set_reads[job] && set_answered[job] <= set_issued[job]);
          assert (open_count[job] == 4'(set_issued[job]) - 4'(set_answered[job]));
          if (set_state[job] == SET_WAIT) assert (set_issued[job] == set_reads[job]);
          if (set_state[job] == SET_ISSUE) assert (set_issued[job] < set_reads[job]);
        end else begin
          assert (open_count[job] == '0);
        end
      end
      assert (u_sense.u_beats.fill <= 2'd2);
      assert (u_sense.u_beats.wr_ptr == 1'(u_sense.u_beats.g_flops.rd_ptr + u_sense.u_beats.fill));
      for (slot = 0; slot < 2; slot = slot + 1) begin
        if (slot < u_sense.u_beats.fill) begin
          assert (u_sense.u_beats.g_flops.mem[1'(u_sense.u_beats.g_flops.rd_ptr + slot)][TAG_W-1-:JOB_W] <
                  JOB_W'(JOBS));
        end
      end
      assert (complete_q == u_sense.set_valid_q);
      for (slot = 0; slot < 2; slot = slot + 1) begin
        if (complete_q[slot]) begin
          assert (complete_job_q[slot] == u_sense.set_job_q[slot] && complete_job_q[slot] < JOB_W'(JOBS));
          assert (set_state[complete_job_q[slot]] == SET_WAIT && open_count[complete_job_q[slot]] == '0);
          assert (set_answered[complete_job_q[slot]] == set_reads[complete_job_q[slot]]);
        end
      end
      if (complete_q == 2'b11) assert (complete_job_q[0] != complete_job_q[1]);
      for (bank = 0; bank < BZA_RR_SENSE_BANKS; bank = bank + 1) begin
        if (bank_writeback[bank]) begin
          assert (bank_writeback_job[bank] < JOB_W'(JOBS));
          assert ({u_sense.bank_writeback_addr[bank*ADDR_W+:ADDR_W-JOB_W], 2'(bank)} < BZA_RR_BEAT_W'(BEATS));
          assert (set_state[bank_writeback_job[bank]] == SET_ISSUE || set_state[bank_writeback_job[bank]] == SET_WAIT);
          if (complete_q[1]) assert (complete_job_q[1] != bank_writeback_job[bank]);
        end
      end
      if (u_load.state_q != 2'd0)
        assert (u_load.job_q < JOB_W'(JOBS) && set_state[u_load.job_q] == SET_QUEUED);
      assert (u_load.request_q <= BZA_RR_BEAT_W'(BEATS) && u_load.beat_q <= u_load.request_q);
      if (u_load.state_q == 2'd2) begin
        assert (u_load.request_q - u_load.beat_q ==
                BZA_RR_BEAT_W'(u_sense.row_read_q) + BZA_RR_BEAT_W'(u_sense.row_valid_q));
      end else begin
        assert (!u_sense.row_read_q && !u_sense.row_valid_q);
      end
      assert (u_load.u_queue.fill <= 4'(JOBS));
      assert (u_load.u_queue.wr_ptr == QPTR_W'(u_load.u_queue.g_flops.rd_ptr + u_load.u_queue.fill));
      assert (queued_count == 4'(u_load.u_queue.fill) + 4'(u_load.state_q != 2'd0));
      for (slot = 0; slot < JOBS; slot = slot + 1) begin
        if (slot < u_load.u_queue.fill) begin
          assert (queue_job(slot) < JOB_W'(JOBS) && set_state[queue_job(slot)] == SET_QUEUED);
          if (u_load.state_q != 2'd0) assert (queue_job(slot) != u_load.job_q);
          for (tag = 0; tag < slot; tag = tag + 1) assert (queue_job(slot) != queue_job(tag));
        end
      end
    end
  end
`endif

`ifdef LOAD_BOUND
  // Load bound
  // The loader meets bank k in its reserved slot 2k, or in the next cycle
  // when a write-back took that slot, and reads its rows in order. So row i
  // is taken at the latest one cycle after the slot of bank i mod 4 that
  // comes 2i cycles after the first slot of bank 0 in the load, and the last
  // row reaches the start request 4 cycles later. The count matches the
  // loader checker's, from the claim to the first cycle of the start request.
  localparam integer LOAD_CYCLES = 2 * BEATS + 12;

  logic loading;
  logic [CNT_W-1:0] load_cycles;
  logic [2:0] claim_slot;
  logic [CNT_W-1:0] first_slot;
  logic [CNT_W-1:0] load_now;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loading <= 1'b0;
      load_cycles <= '0;
      claim_slot <= '0;
    end else if (ld_claim_valid) begin
      loading <= 1'b1;
      load_cycles <= '0;
      claim_slot <= u_sense.slot_q;
    end else if (ld_start_valid) begin
      loading <= 1'b0;
    end else if (loading) begin
      load_cycles <= load_cycles + 1'b1;
    end
  end

  assign first_slot = CNT_W'(3'(3'd6 - claim_slot)) + CNT_W'(2);
  assign load_now   = load_cycles + 1'b1;

  always @(*) begin
    if (rst_n && started) begin
      if (loading) assert (load_cycles < CNT_W'(LOAD_CYCLES));
      if (u_load.state_q == 2'd1 || u_load.state_q == 2'd2) assert (loading);
      if (u_load.state_q == 2'd0) assert (!loading);
      if (loading) assert (u_sense.slot_q == 3'(claim_slot + load_now));
      if (u_load.state_q == 2'd1) assert (load_cycles == '0);
      if (u_load.state_q == 2'd2 && u_load.request_q < BZA_RR_BEAT_W'(BEATS)) begin
        assert (load_now <= first_slot + CNT_W'(2) * CNT_W'(u_load.request_q) + CNT_W'(1));
        if (load_now == first_slot + CNT_W'(2) * CNT_W'(u_load.request_q) + CNT_W'(1))
          assert (u_sense.bank_slip[u_load.request_q[1:0]]);
      end
      if (u_load.state_q == 2'd2 && u_load.request_q == BZA_RR_BEAT_W'(BEATS)) begin
        if (u_sense.row_read_q) begin
          assert (load_now <= first_slot + CNT_W'(2 * BEATS));
        end else if (u_sense.row_valid_q) begin
          assert (load_now <= first_slot + CNT_W'(2 * BEATS + 1));
        end else begin
          assert (load_now <= first_slot + CNT_W'(2 * BEATS + 2));
        end
      end
      if (u_load.state_q == 2'd2 && u_load.beat_q == BZA_RR_BEAT_W'(BEATS))
        assert (u_load.wr_valid_q && u_load.wr_beat_q == BZA_RR_BEAT_W'(BEATS - 1));
      if (u_load.state_q == 2'd3 && loading)
        assert (load_now <= first_slot + CNT_W'(2 * BEATS + 3));
    end
  end
`endif

`ifdef DRAIN_BOUND
  // Drain bound
  // The fence set at fl_idle waits for at most two queued beats, each of which
  // leaves within HEAD_WAIT cycles, so drained reads are released within
  // FENCE_WAIT cycles. While a released read waits, a read is answered in
  // every cycle, and the sequencer, which picks nothing while sns_draining is
  // high, still sends the at most DRAIN_ISSUES commands it had picked. So a
  // released read waits fewer than ANSWER_WAIT cycles.
  localparam integer FENCE_WAIT = 2 * HEAD_WAIT;
  localparam integer DRAIN_ISSUES = 3;
  localparam integer ANSWER_WAIT = TAGS + DRAIN_ISSUES;

  logic [CNT_W-1:0] fence_wait;
  logic [CNT_W-1:0] release_wait;
  logic [1:0] drain_issued;
  logic [CNT_W-1:0] outstanding_count;
  logic drain_tags_any;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fence_wait   <= '0;
      release_wait <= '0;
      drain_issued <= '0;
    end else begin
      fence_wait   <= u_sense.fence_armed_q ? fence_wait + 1'b1 : '0;
      release_wait <= u_sense.drain_found ? release_wait + 1'b1 : '0;
      drain_issued <= u_sense.draining_q ? drain_issued + 2'(seq_issue_valid) : '0;
    end
  end

  always @(*) begin
    outstanding_count = '0;
    drain_tags_any = 1'b0;
    for (tag = 0; tag < TAGS; tag = tag + 1) begin
      outstanding_count = outstanding_count + CNT_W'(u_sense.tag_outstanding[tag]);
      drain_tags_any = drain_tags_any || u_sense.tag_draining[tag];
    end
  end

  always @(*) begin
    if (rst_n && started) begin
      if (seq_issue_valid && u_sense.draining_q) assume (drain_issued < 2'(DRAIN_ISSUES));
      assert (fence_wait < CNT_W'(FENCE_WAIT));
      if (u_sense.drain_found) assert (release_wait < CNT_W'(ANSWER_WAIT));
      if (u_sense.fence_armed_q) begin
        assert (u_sense.fence_q != '0 && u_sense.fence_q <= u_sense.u_beats.fill);
        assert (fence_wait <= CNT_W'(2 - u_sense.fence_q) * CNT_W'(HEAD_WAIT) + head_wait);
      end
      if (drain_tags_any) assert (u_sense.draining_q);
      for (tag = 0; tag < TAGS; tag = tag + 1) begin
        if (u_sense.tag_released[tag]) assert (u_sense.tag_draining[tag]);
      end
      if (u_sense.drain_found)
        assert (release_wait + outstanding_count + CNT_W'(2'(DRAIN_ISSUES) - drain_issued) <= CNT_W'(ANSWER_WAIT));
    end
  end
`endif

  // Reach good and failed reports, a read-modify-write and a stray beat
  // The cover task holds the read data at 0, which no property reads, and
  // leaves out the helper invariants, to keep the solver fast.
  always @(*) begin
    if (rst_n && started) begin
`ifdef QUIET_DATA
      assume (rd_data == '0);
`endif
      cover (sns_set_valid && !sns_set_fail);
      cover (sns_set_valid && sns_set_fail);
      cover (|bank_writeback);
      cover (sns_ev_stray_beat);
    end
  end

endmodule
