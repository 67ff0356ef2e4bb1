// Read-retry sequencer checker

module bza_rr_seq_chk (
    clk,
    rst_n,
    fl_seen,
    job_start_valid,
    job_start_id,
    seq_walk_job,
    job_walk_flags,
    job_walk_hist_step,
    job_walk_hist_index,
    job_walk_soft_reads,
    job_walk_retry_max,
    job_walk_retry_steps,
    seq_tbl_step,
    cmd_valid,
    cmd_ready,
    cmd_tag,
    cmd_addr,
    cmd_page,
    cmd_offsets,
    seq_issue_valid,
    seq_issue_tag,
    seq_issue_soft,
    seq_issue_first,
    seq_issue_set_reads,
    sns_set_valid,
    sns_set_job,
    sns_set_fail,
    seq_dq_valid,
    seq_dq_job,
    seq_dq_soft,
    dec_verdict_valid,
    dec_verdict_job,
    dec_verdict_success,
    dec_verdict_iter,
    dec_verdict_synd,
    seq_hist_valid,
    seq_hist_index,
    seq_hist_step,
    seq_end_valid,
    seq_end_job,
    seq_end_status,
    seq_end_reads,
    seq_end_step,
    seq_end_iter,
    iss_valid,
    iss_job,
    iss_soft,
    slice_ready,
    sns_draining,
    pick_request,
    pick_take,
    pick_job,
    wait_request,
    wait_send,
    wait_job
);

  `include "bza_rr_params.vh"
  `include "bza_rr_defs.vh"

  localparam integer JOBS = BZA_RR_JOBS;
  localparam integer JOB_W = BZA_RR_JOB_W;
  localparam integer STEPS = BZA_RR_STEPS;
  localparam integer STEP_W = BZA_RR_STEP_W;
  localparam integer TAGS = 1 << BZA_RR_TAG_W;
  localparam integer READ_W = BZA_RR_READ_W;

  input logic clk;
  input logic rst_n;
  input logic fl_seen;
  input logic job_start_valid;
  input logic [JOB_W-1:0] job_start_id;
  input logic [JOB_W-1:0] seq_walk_job;
  input logic [BZA_RR_FLAGS_W-1:0] job_walk_flags;
  input logic [STEP_W-1:0] job_walk_hist_step;
  input logic [BZA_RR_HIST_W-1:0] job_walk_hist_index;
  input logic [BZA_RR_SOFT_W-1:0] job_walk_soft_reads;
  input logic [BZA_RR_RETRY_MAX_W-1:0] job_walk_retry_max;
  input logic [BZA_RR_STEPS_W-1:0] job_walk_retry_steps;
  input logic [STEP_W-1:0] seq_tbl_step;
  input logic cmd_valid;
  input logic cmd_ready;
  input logic [BZA_RR_TAG_W-1:0] cmd_tag;
  input logic [BZA_RR_ADDR_W-1:0] cmd_addr;
  input logic [BZA_RR_PAGE_W-1:0] cmd_page;
  input logic [BZA_RR_OFFSETS_W-1:0] cmd_offsets;
  input logic seq_issue_valid;
  input logic [BZA_RR_TAG_W-1:0] seq_issue_tag;
  input logic seq_issue_soft;
  input logic seq_issue_first;
  input logic [BZA_RR_SOFT_W-1:0] seq_issue_set_reads;
  input logic sns_set_valid;
  input logic [JOB_W-1:0] sns_set_job;
  input logic sns_set_fail;
  input logic seq_dq_valid;
  input logic [JOB_W-1:0] seq_dq_job;
  input logic seq_dq_soft;
  input logic dec_verdict_valid;
  input logic [JOB_W-1:0] dec_verdict_job;
  input logic dec_verdict_success;
  input logic [BZA_RR_ITER_W-1:0] dec_verdict_iter;
  input logic [BZA_RR_SYND_W-1:0] dec_verdict_synd;
  input logic seq_hist_valid;
  input logic [BZA_RR_HIST_W-1:0] seq_hist_index;
  input logic [STEP_W-1:0] seq_hist_step;
  input logic seq_end_valid;
  input logic [JOB_W-1:0] seq_end_job;
  input logic [1:0] seq_end_status;
  input logic [BZA_RR_READS_W-1:0] seq_end_reads;
  input logic [STEP_W-1:0] seq_end_step;
  input logic [BZA_RR_ITER_W-1:0] seq_end_iter;
  input logic iss_valid;
  input logic [JOB_W-1:0] iss_job;
  input logic iss_soft;
  input logic slice_ready;
  input logic sns_draining;
  input logic [JOBS-1:0] pick_request;
  input logic pick_take;
  input logic [JOB_W-1:0] pick_job;
  input logic [JOBS-1:0] wait_request;
  input logic wait_send;
  input logic [JOB_W-1:0] wait_job;

  // The checker samples rst_n on the clock
  /* verilator lint_off SYNCASYNCNET */

  wire [JOB_W-1:0] issue_job = seq_issue_tag[BZA_RR_TAG_W-1-:JOB_W];
  wire [READ_W-1:0] issue_read = seq_issue_tag[READ_W-1:0];
  wire handoff = iss_valid && slice_ready;
  wire handoff_hard = handoff && !iss_soft;

  // Shadow of every job
  // The limits are taken from the walk port at the start. The checker then
  // follows each job from the port events alone.
  logic [JOBS-1:0] active;
  logic [JOBS-1:0] hist_use;
  logic [JOBS-1:0] hist_keep;
  logic [JOBS-1:0] decoding;
  logic [JOBS-1:0] dq_due;
  logic [JOBS-1:0] dq_due_soft;
  logic [JOBS-1:0] in_soft;
  logic [JOBS-1:0] hard_busy;
  logic [TAGS-1:0] tag_out;
  logic [STEPS-1:0] tried[JOBS];
  logic [4:0] retry_steps[JOBS];
  logic [4:0] hard_limit[JOBS];
  logic [3:0] soft_limit[JOBS];
  logic [STEP_W-1:0] hist_step[JOBS];
  logic [BZA_RR_HIST_W-1:0] hist_index[JOBS];
  logic [4:0] hard_given[JOBS];
  logic [5:0] reads[JOBS];
  logic [3:0] set_given[JOBS];
  logic [3:0] set_size[JOBS];
  logic [STEP_W-1:0] last_step[JOBS];
  logic [STEP_W-1:0] best[JOBS];
  logic [BZA_RR_SYND_W:0] best_synd[JOBS];
  logic [BZA_RR_ITER_W-1:0] last_iter[JOBS];
  logic [1:0] end_kind[JOBS];
  logic [JOB_W-1:0] success_order[$];
  logic hist_due;
  logic [BZA_RR_HIST_W-1:0] hist_due_index;
  logic [STEP_W-1:0] hist_due_step;

  // Expected step of the next hard read
  // The checker searches for the lowest untried step, which the design
  // computes from the walk position instead.
  function automatic logic [STEP_W-1:0] expected_step(input logic [JOB_W-1:0] job);
    if (hard_given[job] == 5'd0 && hist_use[job]) begin
      return hist_step[job];
    end
    for (int step = 1; step < STEPS; step++) begin
      if (!tried[job][step] && !(hist_use[job] && hist_step[job] == STEP_W'(step))) begin
        return STEP_W'(step);
      end
    end
    return '0;
  endfunction

  wire [4:0] start_steps_left = job_walk_retry_steps == 5'd0 ? 5'd0 : job_walk_retry_steps - 5'd1;
  wire [4:0] start_hard_limit = {1'b0, job_walk_retry_max} < start_steps_left ?
      {1'b0, job_walk_retry_max} : start_steps_left;
  wire [3:0] start_soft_limit = job_walk_flags[BZA_RR_FLAG_NO_SOFT] ? 4'd0 :
      {1'b0, job_walk_soft_reads};
  wire [1:0] verdict_kind = in_soft[dec_verdict_job] ? BZA_RR_SOFT_OK : BZA_RR_RETRY_OK;
  wire verdict_better = !in_soft[dec_verdict_job] &&
      {1'b0, dec_verdict_synd} < best_synd[dec_verdict_job];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= '0;
      decoding <= '0;
      dq_due <= '0;
      in_soft <= '0;
      hard_busy <= '0;
      tag_out <= '0;
      hist_due <= 1'b0;
      success_order.delete();
    end else begin

      // End
      if (seq_end_valid) begin
        active[seq_end_job] <= 1'b0;
        if (seq_end_status == BZA_RR_RETRY_OK || seq_end_status == BZA_RR_SOFT_OK) begin
          void'(success_order.pop_front());
        end
      end

      // Start
      if (job_start_valid) begin
        active[job_start_id] <= 1'b1;
        in_soft[job_start_id] <= 1'b0;
        hard_busy[job_start_id] <= 1'b0;
        tried[job_start_id] <= '0;
        retry_steps[job_start_id] <= job_walk_retry_steps;
        hard_limit[job_start_id] <= start_hard_limit;
        soft_limit[job_start_id] <= start_soft_limit;
        hist_step[job_start_id] <= job_walk_hist_step;
        hist_use[job_start_id] <= job_walk_hist_step != '0 &&
            {1'b0, job_walk_hist_step} < job_walk_retry_steps;
        hist_keep[job_start_id] <= !job_walk_flags[BZA_RR_FLAG_NO_HISTORY_UPDATE];
        hist_index[job_start_id] <= job_walk_hist_index;
        hard_given[job_start_id] <= '0;
        reads[job_start_id] <= '0;
        set_given[job_start_id] <= '0;
        best[job_start_id] <= '0;
        best_synd[job_start_id] <= '1;
        last_iter[job_start_id] <= '0;
        end_kind[job_start_id] <= BZA_RR_UNCORRECTABLE;
      end

      // Hard step handed to the command slice
      if (handoff_hard) begin
        tried[iss_job][seq_tbl_step] <= 1'b1;
        hard_given[iss_job] <= hard_given[iss_job] + 5'd1;
        last_step[iss_job] <= seq_tbl_step;
      end

      // Command taken
      if (seq_issue_valid) begin
        tag_out[seq_issue_tag] <= 1'b1;
        reads[issue_job] <= reads[issue_job] + 6'd1;
        if (seq_issue_first) begin
          set_given[issue_job] <= 4'd1;
          set_size[issue_job]  <= {1'b0, seq_issue_set_reads};
        end else begin
          set_given[issue_job] <= set_given[issue_job] + 4'd1;
        end
        if (!seq_issue_soft) begin
          hard_busy[issue_job] <= 1'b1;
        end else begin
          in_soft[issue_job] <= 1'b1;
        end
      end

      // Set answered
      if (sns_set_valid) begin
        for (int read = 0; read < (1 << READ_W); read++) begin
          tag_out[{sns_set_job, READ_W'(read)}] <= 1'b0;
        end
        if (sns_set_fail) begin
          end_kind[sns_set_job]  <= BZA_RR_READ_FAIL;
          hard_busy[sns_set_job] <= 1'b0;
        end else begin
          dq_due[sns_set_job] <= 1'b1;
          dq_due_soft[sns_set_job] <= in_soft[sns_set_job];
        end
      end

      // Queued for decoding
      if (seq_dq_valid) begin
        dq_due[seq_dq_job]   <= 1'b0;
        decoding[seq_dq_job] <= 1'b1;
      end

      // Verdict
      hist_due <= 1'b0;
      if (dec_verdict_valid) begin
        decoding[dec_verdict_job]  <= 1'b0;
        hard_busy[dec_verdict_job] <= 1'b0;
        last_iter[dec_verdict_job] <= dec_verdict_iter;
        if (verdict_better) begin
          best[dec_verdict_job] <= last_step[dec_verdict_job];
          best_synd[dec_verdict_job] <= {1'b0, dec_verdict_synd};
        end
        if (dec_verdict_success) begin
          end_kind[dec_verdict_job] <= verdict_kind;
          success_order.push_back(dec_verdict_job);
          hist_due <= hist_keep[dec_verdict_job];
          hist_due_index <= hist_index[dec_verdict_job];
          hist_due_step <= in_soft[dec_verdict_job] ? best[dec_verdict_job] :
              last_step[dec_verdict_job];
        end
      end
    end
  end

  // Quiet in reset
  always @(posedge clk) begin
    if (!rst_n) begin
      quiet_in_reset :
      assert (!cmd_valid && !seq_issue_valid && !seq_dq_valid && !seq_hist_valid && !seq_end_valid)
      else $error("sequencer valid high in reset");
    end
  end

  // Command port
  no_command_before_flash :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid |-> fl_seen)
  else $error("command offered before the flash was seen idle");

  command_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && !cmd_ready |=> cmd_valid && $stable(
      {cmd_tag, cmd_addr, cmd_page, cmd_offsets}
  ))
  else $error("command changed while waiting");

  issue_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_issue_valid == (cmd_valid && cmd_ready) && seq_issue_tag == cmd_tag)
  else $error("issue pulse does not match the command handshake");

  // Jobs start and end once
  walk_port_select :
  assert property (@(posedge clk) disable iff (!rst_n) job_start_valid |-> seq_walk_job == job_start_id)
  else $error("walk port not on the starting job");

  start_idle_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_start_valid |-> !active[job_start_id] || (seq_end_valid && seq_end_job == job_start_id))
  else $error("job %0d started twice", job_start_id);

  end_active_job :
  assert property (@(posedge clk) disable iff (!rst_n) seq_end_valid |-> active[seq_end_job])
  else $error("end record of job %0d, which is not running", seq_end_job);

  end_quiet_job :
  assert property (@(posedge clk) disable iff (!rst_n) seq_end_valid |->
      !decoding[seq_end_job] && !dq_due[seq_end_job] &&
      tag_out[{seq_end_job, 3'd0}+:8] == 8'd0)
  else $error("job %0d ended with a read or a decode open", seq_end_job);

  // Tags are used once per set
  tag_not_open :
  assert property (@(posedge clk) disable iff (!rst_n) seq_issue_valid |-> !tag_out[seq_issue_tag])
  else $error("tag %0h issued again before its set completed", seq_issue_tag);

  issue_active_job :
  assert property (@(posedge clk) disable iff (!rst_n) seq_issue_valid |->
      active[issue_job] && !decoding[issue_job] && !dq_due[issue_job])
  else $error("command of job %0d while it is idle or decoding", issue_job);

  set_complete :
  assert property (@(posedge clk) disable iff (!rst_n) sns_set_valid |->
      active[sns_set_job] && set_given[sns_set_job] == set_size[sns_set_job] &&
      set_size[sns_set_job] != 4'd0)
  else $error("set of job %0d reported before all its reads were issued", sns_set_job);

  // One hard read at a time
  one_hard_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_issue_valid && !seq_issue_soft |-> !hard_busy[issue_job] && !in_soft[issue_job] &&
      issue_read == '0 && seq_issue_first && seq_issue_set_reads == 3'd1)
  else $error("hard read of job %0d issued with one outstanding", issue_job);

  // The walk
  hard_step_range :
  assert property (@(posedge clk) disable iff (!rst_n) handoff_hard |->
      seq_tbl_step != '0 && {1'b0, seq_tbl_step} < retry_steps[iss_job])
  else $error("job %0d reads step %0d with %0d steps", iss_job, seq_tbl_step, retry_steps[iss_job]);

  hard_step_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      handoff_hard |-> seq_tbl_step == expected_step(
      iss_job
  ) && !tried[iss_job][seq_tbl_step])
  else
    $error("job %0d reads step %0d, expected %0d", iss_job, seq_tbl_step, expected_step(iss_job));

  hard_read_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      handoff_hard |-> hard_given[iss_job] < hard_limit[iss_job] && !in_soft[iss_job])
  else $error("job %0d reads past its hard limit of %0d", iss_job, hard_limit[iss_job]);

  soft_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      handoff && iss_soft |-> seq_tbl_step == best[iss_job])
  else
    $error("soft read of job %0d at step %0d, best step %0d", iss_job, seq_tbl_step, best[iss_job]);

  soft_order :
  assert property (@(posedge clk) disable iff (!rst_n) seq_issue_valid && seq_issue_soft |->
      {1'b0, seq_issue_set_reads} == soft_limit[issue_job] &&
      hard_given[issue_job] == hard_limit[issue_job] && !hard_busy[issue_job] &&
      seq_issue_first == (issue_read == '0) &&
      (seq_issue_first || {1'b0, issue_read} == set_given[issue_job]))
  else $error("soft read %0d of job %0d out of order", issue_read, issue_job);

  reads_limit :
  assert property (@(posedge clk) disable iff (!rst_n) seq_issue_valid |->
      reads[issue_job] < {1'b0, hard_limit[issue_job]} + {2'b00, soft_limit[issue_job]})
  else $error("job %0d issues more than RETRY_MAX + SOFT_READS reads", issue_job);

  // Decode queue
  queue_after_set :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_dq_valid |-> dq_due[seq_dq_job] && seq_dq_soft == dq_due_soft[seq_dq_job])
  else $error("job %0d queued for decoding without a complete set", seq_dq_job);

  verdict_expected :
  assert property (@(posedge clk) disable iff (!rst_n) dec_verdict_valid |-> decoding[dec_verdict_job])
  else $error("verdict for job %0d, which is not decoding", dec_verdict_job);

  // History update and end records
  history_update :
  assert property (@(posedge clk) disable iff (!rst_n) seq_hist_valid == hist_due &&
      (!seq_hist_valid || (seq_hist_index == hist_due_index && seq_hist_step == hist_due_step)))
  else
    $error(
        "history update %0d of entry %0d step %0d, expected %0d of entry %0d step %0d",
        seq_hist_valid,
        seq_hist_index,
        seq_hist_step,
        hist_due,
        hist_due_index,
        hist_due_step
    );

  end_record :
  assert property (@(posedge clk) disable iff (!rst_n) seq_end_valid |->
      seq_end_status == end_kind[seq_end_job] &&
      {1'b0, seq_end_reads} == reads[seq_end_job] &&
      seq_end_iter == last_iter[seq_end_job] &&
      seq_end_step == (seq_end_status == BZA_RR_RETRY_OK ? last_step[seq_end_job] :
      best[seq_end_job]))
  else
    $error(
        "end record of job %0d: status %0d reads %0d step %0d iterations %0d",
        seq_end_job,
        seq_end_status,
        seq_end_reads,
        seq_end_step,
        seq_end_iter
    );

  uncorrectable_exhausted :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_end_valid && seq_end_status == BZA_RR_UNCORRECTABLE |->
      hard_given[seq_end_job] == hard_limit[seq_end_job] &&
      set_given[seq_end_job] == (in_soft[seq_end_job] ? soft_limit[seq_end_job] : 4'(
      hard_limit[seq_end_job] != 5'd0)))
  else $error("job %0d ended uncorrectable with reads left", seq_end_job);

  success_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) seq_end_valid &&
      (seq_end_status == BZA_RR_RETRY_OK || seq_end_status == BZA_RR_SOFT_OK) |->
      success_order.size() != 0 && success_order[0] == seq_end_job)
  else $error("success of job %0d out of verdict order", seq_end_job);

  // Pick fairness
  // A job with a command to issue is picked within ISSUE_WAIT cycles while
  // the port takes every command within CMD_WAIT cycles. The count restarts
  // when the port holds a command longer.
  localparam integer CMD_WAIT = 2;
  localparam integer ISSUE_WAIT = JOBS * (CMD_WAIT + 1) + 3;
  int cmd_waited;
  int issue_wait [JOBS];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_waited <= 0;
      for (int job = 0; job < JOBS; job++) begin
        issue_wait[job] <= 0;
      end
    end else begin
      cmd_waited <= (cmd_valid && !cmd_ready) ? cmd_waited + 1 : 0;
      for (int job = 0; job < JOBS; job++) begin
        if (cmd_valid && !cmd_ready && cmd_waited >= CMD_WAIT) begin
          issue_wait[job] <= 0;
        end else if (pick_request[job] && fl_seen && !sns_draining &&
                     !(pick_take && pick_job == JOB_W'(job))) begin
          issue_wait[job] <= issue_wait[job] + 1;
        end else begin
          issue_wait[job] <= 0;
        end
      end
    end
  end

  generate
    for (genvar job = 0; job < JOBS; job++) begin : g_issue_wait
      issue_wait_bound :
      assert property (@(posedge clk) disable iff (!rst_n) issue_wait[job] < ISSUE_WAIT)
      else $error("job %0d waited %0d cycles to be picked", job, issue_wait[job]);
    end
  endgenerate

  // End record fairness
  // A job waiting in END is sent within JOBS sends of waiting records. While
  // verdicts never come in two cycles in a row, as the decode length gives,
  // it is sent within END_WAIT cycles. The cycle count restarts when they do.
  localparam integer END_WAIT = 2 * JOBS;
  int verdict_run;
  int end_lost[JOBS];
  int end_wait[JOBS];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verdict_run <= 0;
      for (int job = 0; job < JOBS; job++) begin
        end_lost[job] <= 0;
        end_wait[job] <= 0;
      end
    end else begin
      verdict_run <= dec_verdict_valid ? verdict_run + 1 : 0;
      for (int job = 0; job < JOBS; job++) begin
        if (!wait_request[job] || (wait_send && wait_job == JOB_W'(job))) begin
          end_lost[job] <= 0;
          end_wait[job] <= 0;
        end else begin
          end_lost[job] <= wait_send ? end_lost[job] + 1 : end_lost[job];
          end_wait[job] <= (dec_verdict_valid && verdict_run != 0) ? 0 : end_wait[job] + 1;
        end
      end
    end
  end

  generate
    for (genvar job = 0; job < JOBS; job++) begin : g_end_wait
      end_send_bound :
      assert property (@(posedge clk) disable iff (!rst_n) end_lost[job] < JOBS)
      else $error("job %0d saw %0d end records sent ahead of its own", job, end_lost[job]);

      end_wait_bound :
      assert property (@(posedge clk) disable iff (!rst_n) end_wait[job] < END_WAIT)
      else $error("job %0d waited %0d cycles to send its end record", job, end_wait[job]);
    end
  endgenerate

  // Cases worth seeing
  cover property (@(posedge clk) disable iff (!rst_n) cmd_valid && !cmd_ready);
  cover property (@(posedge clk) disable iff (!rst_n) seq_end_valid && seq_end_status == BZA_RR_SOFT_OK);
  cover property (@(posedge clk) disable iff (!rst_n) seq_end_valid && dec_verdict_valid);
  cover property (@(posedge clk) disable iff (!rst_n) sns_set_valid && dec_verdict_valid);

endmodule

bind bza_rr_seq bza_rr_seq_chk u_seq_chk (.*);
