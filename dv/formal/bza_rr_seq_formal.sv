// Retry sequencer proof harness

module bza_rr_seq_formal (
    clk,
    rst_n,
    fl_seen,
    sns_draining,
    job_start_valid,
    job_start_id,
    job_walk_flags,
    job_walk_hist_step,
    job_walk_hist_index,
    job_walk_soft_reads,
    job_walk_retry_max,
    job_walk_retry_steps,
    job_issue_addr,
    job_issue_page,
    job_issue_deltas,
    csr_tbl_offsets,
    cmd_ready,
    sns_set_valid,
    sns_set_job,
    sns_set_fail,
    dec_verdict_valid,
    dec_verdict_job,
    dec_verdict_success,
    dec_verdict_iter,
    dec_verdict_synd
);

  `include "bza_rr_params.vh"
  `include "bza_rr_defs.vh"

  // Small size, and the cycles a command may wait for cmd_ready
  parameter integer JOBS = 4;
  parameter integer CMD_WAIT = 2;

  // Cycles a job may wait for its pick
  localparam integer ISSUE_WAIT = JOBS * (CMD_WAIT + 1) + 3;

  localparam integer JOB_W = BZA_RR_JOB_W;
  localparam integer TAG_W = BZA_RR_TAG_W;
  localparam integer READ_W = BZA_RR_READ_W;
  localparam integer SOFT_W = BZA_RR_SOFT_W;
  localparam integer TAGS = JOBS << READ_W;
  localparam integer CNT_W = 6;

  input logic clk;
  input logic rst_n;
  input logic fl_seen;
  input logic sns_draining;
  input logic job_start_valid;
  input logic [JOB_W-1:0] job_start_id;
  input logic [BZA_RR_FLAGS_W-1:0] job_walk_flags;
  input logic [BZA_RR_STEP_W-1:0] job_walk_hist_step;
  input logic [BZA_RR_HIST_W-1:0] job_walk_hist_index;
  input logic [SOFT_W-1:0] job_walk_soft_reads;
  input logic [BZA_RR_RETRY_MAX_W-1:0] job_walk_retry_max;
  input logic [BZA_RR_STEPS_W-1:0] job_walk_retry_steps;
  input logic [BZA_RR_ADDR_W-1:0] job_issue_addr;
  input logic [BZA_RR_PAGE_W-1:0] job_issue_page;
  input logic [BZA_RR_DELTAS_W-1:0] job_issue_deltas;
  input logic [BZA_RR_OFFSETS_W-1:0] csr_tbl_offsets;
  input logic cmd_ready;
  input logic sns_set_valid;
  input logic [JOB_W-1:0] sns_set_job;
  input logic sns_set_fail;
  input logic dec_verdict_valid;
  input logic [JOB_W-1:0] dec_verdict_job;
  input logic dec_verdict_success;
  input logic [BZA_RR_ITER_W-1:0] dec_verdict_iter;
  input logic [BZA_RR_SYND_W-1:0] dec_verdict_synd;

  wire [JOB_W-1:0] seq_walk_job;
  wire [JOB_W-1:0] seq_issue_job;
  wire [BZA_RR_PAGE_W-1:0] seq_tbl_page;
  wire [BZA_RR_STEP_W-1:0] seq_tbl_step;
  wire cmd_valid;
  wire [TAG_W-1:0] cmd_tag;
  wire [BZA_RR_ADDR_W-1:0] cmd_addr;
  wire [BZA_RR_PAGE_W-1:0] cmd_page;
  wire [BZA_RR_OFFSETS_W-1:0] cmd_offsets;
  wire seq_issue_valid;
  wire [TAG_W-1:0] seq_issue_tag;
  wire seq_issue_soft;
  wire seq_issue_first;
  wire [SOFT_W-1:0] seq_issue_set_reads;
  wire seq_dq_valid;
  wire [JOB_W-1:0] seq_dq_job;
  wire seq_dq_soft;
  wire seq_hist_valid;
  wire [BZA_RR_HIST_W-1:0] seq_hist_index;
  wire [BZA_RR_STEP_W-1:0] seq_hist_step;
  wire seq_end_valid;
  wire [JOB_W-1:0] seq_end_job;
  wire [1:0] seq_end_status;
  wire [BZA_RR_READS_W-1:0] seq_end_reads;
  wire [BZA_RR_STEP_W-1:0] seq_end_step;
  wire [BZA_RR_ITER_W-1:0] seq_end_iter;

  bza_rr_seq #(
      .JOBS(JOBS)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .fl_seen(fl_seen),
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

  // Start in reset
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // Own record of the jobs
  // A job is active from its start to its end record. Its set is open from
  // its first command to its report, and it is queued from the decode queue
  // push to its verdict.
  logic [JOBS-1:0] active;
  logic [JOBS-1:0] queued;
  logic [JOBS-1:0] set_open;
  logic [SOFT_W-1:0] set_reads[JOBS];
  logic [SOFT_W-1:0] set_issued[JOBS];
  logic [TAGS-1:0] tag_open;
  logic good_set_q;
  logic [JOB_W-1:0] good_set_job_q;
  logic verdict_q;

  wire [JOB_W-1:0] issue_job = seq_issue_tag[TAG_W-1-:JOB_W];
  wire [READ_W-1:0] issue_read = seq_issue_tag[READ_W-1:0];
  integer job;
  integer read;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= '0;
      queued <= '0;
      set_open <= '0;
      tag_open <= '0;
      good_set_q <= 1'b0;
      good_set_job_q <= '0;
      verdict_q <= 1'b0;
      for (job = 0; job < JOBS; job = job + 1) begin
        set_reads[job]  <= '0;
        set_issued[job] <= '0;
      end
    end else begin
      good_set_q <= sns_set_valid && !sns_set_fail;
      good_set_job_q <= sns_set_job;
      verdict_q <= dec_verdict_valid;
      if (job_start_valid) active[job_start_id] <= 1'b1;
      if (seq_end_valid) active[seq_end_job] <= 1'b0;
      if (seq_issue_valid) begin
        tag_open[seq_issue_tag] <= 1'b1;
        set_open[issue_job] <= 1'b1;
        set_issued[issue_job] <= issue_read + 1'b1;
        if (seq_issue_first) set_reads[issue_job] <= seq_issue_set_reads;
      end
      if (sns_set_valid) begin
        set_open[sns_set_job] <= 1'b0;
        for (read = 0; read < (1 << READ_W); read = read + 1) begin
          tag_open[{sns_set_job, READ_W'(read)}] <= 1'b0;
        end
      end
      if (seq_dq_valid) queued[seq_dq_job] <= 1'b1;
      if (dec_verdict_valid) queued[dec_verdict_job] <= 1'b0;
    end
  end

  // Neighbour rules
  // A start names a job that is not active, with table sizes the registers
  // accept. A set is reported once all its commands are taken, a verdict
  // comes for a queued job and never in two cycles in a row, fl_seen holds,
  // and a command waits at most CMD_WAIT cycles for cmd_ready.
  logic fl_seen_q;
  logic [CNT_W-1:0] cmd_waited;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fl_seen_q  <= 1'b0;
      cmd_waited <= '0;
    end else begin
      fl_seen_q  <= fl_seen;
      cmd_waited <= (cmd_valid && !cmd_ready) ? cmd_waited + 1'b1 : '0;
    end
  end

  always @(*) begin
    if (rst_n && started) begin
      if (fl_seen_q) assume (fl_seen);
      if (job_start_valid) begin
        assume (job_start_id < JOB_W'(JOBS) && !active[job_start_id]);
        assume (job_walk_retry_steps != '0 && job_walk_retry_steps <= 5'd16);
        assume (job_walk_soft_reads == 3'd0 || job_walk_soft_reads == 3'd3 || job_walk_soft_reads == 3'd5 ||
                job_walk_soft_reads == 3'd7);
      end
      if (sns_set_valid) begin
        assume (sns_set_job < JOB_W'(JOBS) && set_open[sns_set_job]);
        assume (set_issued[sns_set_job] == set_reads[sns_set_job]);
      end
      if (dec_verdict_valid)
        assume (dec_verdict_job < JOB_W'(JOBS) && queued[dec_verdict_job] && !verdict_q);
      if (cmd_valid && cmd_waited >= CNT_W'(CMD_WAIT)) assume (cmd_ready);
    end
  end

  // Commands, queue pushes and end records
  // A command belongs to an active job, never reuses an open tag and keeps
  // its set in read index order. A job is queued once per good set, the
  // cycle after its report, and every active job sends one end record.
  always @(*) begin
    if (rst_n && started) begin
      if (seq_issue_valid) begin
        assert (issue_job < JOB_W'(JOBS) && active[issue_job] && !tag_open[seq_issue_tag]);
        assert (!queued[issue_job]);
        if (seq_issue_first) begin
          assert (!set_open[issue_job] && issue_read == '0);
          assert (seq_issue_set_reads == (seq_issue_soft ? u_dut.job_soft_reads[issue_job] : 3'd1));
        end else begin
          assert (set_open[issue_job] && issue_read == set_issued[issue_job]);
          assert (set_issued[issue_job] < set_reads[issue_job]);
        end
      end
      assert (seq_dq_valid == good_set_q);
      if (seq_dq_valid) assert (seq_dq_job == good_set_job_q && !queued[seq_dq_job]);
      if (seq_end_valid) begin
        assert (seq_end_job < JOB_W'(JOBS) && active[seq_end_job]);
        assert (!set_open[seq_end_job] && !queued[seq_end_job]);
      end
      if (seq_hist_valid) assert (seq_end_valid);
    end
  end

  // Pick wait
  // A job with a command to issue is picked within ISSUE_WAIT cycles. The
  // count stops while fl_idle has not been seen or a read drains, because no
  // job is picked then. The proof of this bound has a task of its own.
  logic [CNT_W-1:0] issue_wait[JOBS];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (job = 0; job < JOBS; job = job + 1) issue_wait[job] <= '0;
    end else begin
      for (job = 0; job < JOBS; job = job + 1) begin
        issue_wait[job] <= (u_dut.job_state[job] == 3'd1 && fl_seen && !sns_draining &&
                            !(u_dut.pick_take && u_dut.pick_job == JOB_W'(job))) ? issue_wait[job] + 1'b1 : '0;
      end
    end
  end

`ifdef ISSUE_WAIT_BOUND
  always @(*) begin
    if (rst_n && started) begin
      for (job = 0; job < JOBS; job = job + 1) assert (issue_wait[job] < CNT_W'(ISSUE_WAIT));
    end
  end
`endif

  // End record wait
  // A job in END is sent within JOBS sends, because the pick is round robin,
  // and a verdict end takes the slot at most every other cycle, so it waits
  // fewer than END_WAIT cycles. The helpers count the sends that went to
  // other jobs and the cycles a verdict end took, and bound the first by the
  // distance from the last job sent to the waiting one.
  localparam integer END_WAIT = 2 * JOBS;

  logic [CNT_W-1:0] end_lost[JOBS];
  logic [CNT_W-1:0] end_blocked[JOBS];
  logic [JOB_W:0] end_distance[JOBS];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (job = 0; job < JOBS; job = job + 1) begin
        end_lost[job] <= '0;
        end_blocked[job] <= '0;
      end
    end else begin
      for (job = 0; job < JOBS; job = job + 1) begin
        if (u_dut.job_state[job] != 3'd4 || (u_dut.wait_send && u_dut.wait_job == JOB_W'(job))) begin
          end_lost[job] <= '0;
          end_blocked[job] <= '0;
        end else if (u_dut.wait_send) begin
          end_lost[job] <= end_lost[job] + 1'b1;
        end else begin
          end_blocked[job] <= end_blocked[job] + 1'b1;
        end
      end
    end
  end

  always @(*) begin
    for (job = 0; job < JOBS; job = job + 1) begin
      end_distance[job] = JOB_W'(job) > u_dut.wait_last ? (JOB_W + 1)'(job) - u_dut.wait_last :
          (JOB_W + 1)'(job + JOBS) - u_dut.wait_last;
    end
  end

`ifdef END_WAIT_BOUND
  always @(*) begin
    if (rst_n && started) begin
      assert (u_dut.wait_last < JOB_W'(JOBS));
      for (job = 0; job < JOBS; job = job + 1) begin
        assert (end_lost[job] + end_blocked[job] < CNT_W'(END_WAIT));
        if (u_dut.job_state[job] == 3'd4) begin
          assert (CNT_W'(end_lost[job]) + CNT_W'(end_distance[job]) <= CNT_W'(JOBS));
          assert (end_blocked[job] <= end_lost[job] + CNT_W'(verdict_q));
        end else begin
          assert (end_lost[job] == '0 && end_blocked[job] == '0);
        end
      end
    end
  end
`endif

  // Helper invariants for induction
  // Commands picked but not yet taken sit in the issue stage or in the two
  // entries of the command slice, oldest first. Every job's picks are its
  // taken commands plus these, and its state matches the harness's record.
  localparam integer CMD_W = TAG_W + BZA_RR_ADDR_W + BZA_RR_PAGE_W + BZA_RR_OFFSETS_W + 2 + SOFT_W;

  logic [2:0] stage_valid;
  logic [JOB_W-1:0] stage_job[3];
  logic [READ_W-1:0] stage_read[3];
  logic stage_soft[3];
  logic stage_first[3];
  logic [SOFT_W-1:0] stage_reads[3];
  logic [1:0] picked[JOBS];
  integer stage;

  always @(*) begin
    stage_valid = {u_dut.iss_valid, u_dut.u_cmd_slice.skid_valid, u_dut.u_cmd_slice.main_valid};
    {stage_job[0], stage_read[0]} = u_dut.u_cmd_slice.main_data[CMD_W-1-:TAG_W];
    {stage_soft[0], stage_first[0], stage_reads[0]} = u_dut.u_cmd_slice.main_data[SOFT_W+1:0];
    {stage_job[1], stage_read[1]} = u_dut.u_cmd_slice.skid_data[CMD_W-1-:TAG_W];
    {stage_soft[1], stage_first[1], stage_reads[1]} = u_dut.u_cmd_slice.skid_data[SOFT_W+1:0];
    stage_job[2] = u_dut.iss_job;
    stage_read[2] = u_dut.iss_index;
    stage_soft[2] = u_dut.iss_soft;
    stage_first[2] = u_dut.iss_index == '0;
    stage_reads[2] = u_dut.iss_set_reads;
    for (job = 0; job < JOBS; job = job + 1) begin
      picked[job] = '0;
      for (stage = 0; stage < 3; stage = stage + 1) begin
        if (stage_valid[stage] && stage_job[stage] == JOB_W'(job)) picked[job] = picked[job] + 1'b1;
      end
    end
  end

  always @(*) begin
    if (rst_n && started) begin
      assert (cmd_waited <= CNT_W'(CMD_WAIT));
      if (u_dut.u_cmd_slice.skid_valid)
        assert (u_dut.u_cmd_slice.main_valid && !u_dut.u_cmd_slice.ready_q);
      if (!fl_seen_q) assert (stage_valid == '0);
      for (stage = 0; stage < 3; stage = stage + 1) begin
        if (stage_valid[stage]) begin
          assert (stage_job[stage] < JOB_W'(JOBS) && active[stage_job[stage]]);
          assert (stage_first[stage] == (stage_read[stage] == '0));
          assert (stage_reads[stage] == (stage_soft[stage] ? u_dut.job_soft_reads[stage_job[stage]] : 3'd1));
          assert (stage_soft[stage] == u_dut.job_soft[stage_job[stage]]);
          assert (stage_read[stage] < stage_reads[stage]);
          assert (!tag_open[{stage_job[stage], stage_read[stage]}]);
        end
      end
      if (stage_valid[0] && stage_valid[1] && stage_job[0] == stage_job[1])
        assert (stage_read[1] == stage_read[0] + 1'b1);
      if (stage_valid[0] && stage_valid[2] && !stage_valid[1] && stage_job[0] == stage_job[2])
        assert (stage_read[2] == stage_read[0] + 1'b1);
      if (stage_valid[1] && stage_valid[2] && stage_job[1] == stage_job[2])
        assert (stage_read[2] == stage_read[1] + 1'b1);
      for (stage = 0; stage < 3; stage = stage + 1) begin
        if (stage_valid[stage] && set_open[stage_job[stage]])
          assert (stage_read[stage] >= set_issued[stage_job[stage]]);
      end
      if (stage_valid[0])
        assert (stage_read[0] == (set_open[stage_job[0]] ? set_issued[stage_job[0]] : 3'd0));
      if (stage_valid[1] && !(stage_valid[0] && stage_job[0] == stage_job[1])) begin
        assert (stage_read[1] == (set_open[stage_job[1]] ? set_issued[stage_job[1]] : 3'd0));
      end
      if (stage_valid[2] && !(stage_valid[0] && stage_job[0] == stage_job[2]) &&
          !(stage_valid[1] && stage_job[1] == stage_job[2])) begin
        assert (stage_read[2] == (set_open[stage_job[2]] ? set_issued[stage_job[2]] : 3'd0));
      end
      assert (seq_dq_valid == good_set_q);
      if (u_dut.end_valid) assert (active[u_dut.end_job]);
      for (job = 0; job < JOBS; job = job + 1) begin
        if (queued[job]) assert (u_dut.job_state[job] == 3'd3);
        if (!active[job])
          assert (u_dut.job_state[job] == 3'd0 && !set_open[job] && !queued[job] && picked[job] == '0);
        if (active[job] && u_dut.job_state[job] == 3'd0)
          assert (u_dut.end_valid && u_dut.end_job == JOB_W'(job));
        if (!set_open[job]) begin
          for (read = 0; read < (1 << READ_W); read = read + 1)
          assert (!tag_open[{JOB_W'(job), READ_W'(read)}]);
        end else begin
          assert (set_reads[job] == (u_dut.job_soft[job] ? u_dut.job_soft_reads[job] : 3'd1));
          assert (set_issued[job] != '0);
          for (read = 0; read < (1 << READ_W); read = read + 1) begin
            assert (tag_open[{JOB_W'(job), READ_W'(read)}] == (READ_W'(read) < set_issued[job]));
          end
        end
        if (u_dut.job_state[job] != 3'd0 && u_dut.job_state[job] != 3'd4 && u_dut.job_soft[job]) begin
          assert (u_dut.job_soft_reads[job] != '0 && u_dut.job_sidx[job] <= u_dut.job_soft_reads[job]);
          if (u_dut.job_state[job] == 3'd3)
            assert (u_dut.job_sidx[job] == u_dut.job_soft_reads[job]);
        end
        if (u_dut.job_state[job] != 3'd0 && u_dut.job_state[job] != 3'd4 && !u_dut.job_soft[job]) begin
          assert (u_dut.job_sidx[job] == '0 && u_dut.job_pos[job] <= u_dut.job_hard_reads[job]);
          if (u_dut.job_state[job] == 3'd1) assert (u_dut.job_pos[job] < u_dut.job_hard_reads[job]);
        end
        case (u_dut.job_state[job])
          3'd1: begin
            assert (!queued[job] && !(seq_dq_valid && seq_dq_job == JOB_W'(job)));
            if (u_dut.job_soft[job]) begin
              assert (u_dut.job_sidx[job] == (set_open[job] ? set_issued[job] : 3'd0) + 3'(picked[job]));
              assert (u_dut.job_sidx[job] < u_dut.job_soft_reads[job]);
            end else begin
              assert (!set_open[job] && picked[job] == '0);
            end
          end
          3'd2: begin
            assert (!queued[job]);
            if (u_dut.job_soft[job]) begin
              assert (u_dut.job_sidx[job] == u_dut.job_soft_reads[job]);
              assert (u_dut.job_sidx[job] == (set_open[job] ? set_issued[job] : 3'd0) + 3'(picked[job]));
            end else begin
              assert (3'(picked[job]) + (set_open[job] ? set_issued[job] : 3'd0) == 3'd1);
            end
          end
          3'd3: begin
            assert (!set_open[job] && picked[job] == '0);
            assert (queued[job] != (seq_dq_valid && seq_dq_job == JOB_W'(job)));
          end
          3'd4: assert (!set_open[job] && picked[job] == '0 && !queued[job]);
          default: assert (picked[job] == '0 && !set_open[job] && !queued[job]);
        endcase
      end
    end
  end

  // Reach a soft set, a read failure and a second hard read
  always @(*) begin
    if (rst_n && started) begin
      cover (seq_issue_valid && seq_issue_soft && !seq_issue_first);
      cover (seq_end_valid && seq_end_status == BZA_RR_READ_FAIL);
      cover (seq_issue_valid && !seq_issue_soft && u_dut.job_pos[issue_job] == 4'd2);
      cover (seq_end_valid && seq_end_status == BZA_RR_SOFT_OK);
    end
  end

endmodule
