// Read-retry sequencer

module bza_rr_seq (
    clk,
    rst_n,
    fl_seen,
    sns_draining,
    job_start_valid,
    job_start_id,
    seq_walk_job,
    job_walk_flags,
    job_walk_hist_step,
    job_walk_hist_index,
    job_walk_soft_reads,
    job_walk_retry_max,
    job_walk_retry_steps,
    seq_issue_job,
    job_issue_addr,
    job_issue_page,
    job_issue_deltas,
    seq_tbl_page,
    seq_tbl_step,
    csr_tbl_offsets,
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
    seq_end_iter
);

  `include "bza_rr_params.vh"
  `include "bza_rr_defs.vh"

  // Jobs, cut down only by the formal harnesses
  parameter integer JOBS = BZA_RR_JOBS;

  localparam integer JOB_W = BZA_RR_JOB_W;
  localparam integer STEP_W = BZA_RR_STEP_W;
  localparam integer SOFT_W = BZA_RR_SOFT_W;
  localparam integer READ_W = BZA_RR_READ_W;
  localparam integer READS_W = BZA_RR_READS_W;
  localparam integer SYND_W = BZA_RR_SYND_W;
  localparam integer ITER_W = BZA_RR_ITER_W;
  localparam integer OFS_W = BZA_RR_OFS_W;
  localparam integer DELTA_W = BZA_RR_DELTA_W;
  localparam integer LANES = BZA_RR_OFFSETS_W / BZA_RR_OFS_W;
  localparam integer CMD_W = BZA_RR_TAG_W + BZA_RR_ADDR_W + BZA_RR_PAGE_W + BZA_RR_OFFSETS_W +
      2 + SOFT_W;

  // Job states
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_ISSUE = 3'd1;
  localparam [2:0] ST_READ = 3'd2;
  localparam [2:0] ST_DECODE = 3'd3;
  localparam [2:0] ST_END = 3'd4;

  input wire clk;
  input wire rst_n;
  input wire fl_seen;
  input wire sns_draining;
  input wire job_start_valid;
  input wire [JOB_W-1:0] job_start_id;
  output wire [JOB_W-1:0] seq_walk_job;
  input wire [BZA_RR_FLAGS_W-1:0] job_walk_flags;
  input wire [STEP_W-1:0] job_walk_hist_step;
  input wire [BZA_RR_HIST_W-1:0] job_walk_hist_index;
  input wire [SOFT_W-1:0] job_walk_soft_reads;
  input wire [BZA_RR_RETRY_MAX_W-1:0] job_walk_retry_max;
  input wire [BZA_RR_STEPS_W-1:0] job_walk_retry_steps;
  output wire [JOB_W-1:0] seq_issue_job;
  input wire [BZA_RR_ADDR_W-1:0] job_issue_addr;
  input wire [BZA_RR_PAGE_W-1:0] job_issue_page;
  input wire [BZA_RR_DELTAS_W-1:0] job_issue_deltas;
  output wire [BZA_RR_PAGE_W-1:0] seq_tbl_page;
  output wire [STEP_W-1:0] seq_tbl_step;
  input wire [BZA_RR_OFFSETS_W-1:0] csr_tbl_offsets;
  output wire cmd_valid;
  input wire cmd_ready;
  output wire [BZA_RR_TAG_W-1:0] cmd_tag;
  output wire [BZA_RR_ADDR_W-1:0] cmd_addr;
  output wire [BZA_RR_PAGE_W-1:0] cmd_page;
  output wire [BZA_RR_OFFSETS_W-1:0] cmd_offsets;
  output wire seq_issue_valid;
  output wire [BZA_RR_TAG_W-1:0] seq_issue_tag;
  output wire seq_issue_soft;
  output wire seq_issue_first;
  output wire [SOFT_W-1:0] seq_issue_set_reads;
  input wire sns_set_valid;
  input wire [JOB_W-1:0] sns_set_job;
  input wire sns_set_fail;
  output wire seq_dq_valid;
  output wire [JOB_W-1:0] seq_dq_job;
  output wire seq_dq_soft;
  input wire dec_verdict_valid;
  input wire [JOB_W-1:0] dec_verdict_job;
  input wire dec_verdict_success;
  input wire [ITER_W-1:0] dec_verdict_iter;
  input wire [SYND_W-1:0] dec_verdict_synd;
  output wire seq_hist_valid;
  output wire [BZA_RR_HIST_W-1:0] seq_hist_index;
  output wire [STEP_W-1:0] seq_hist_step;
  output wire seq_end_valid;
  output wire [JOB_W-1:0] seq_end_job;
  output wire [1:0] seq_end_status;
  output wire [READS_W-1:0] seq_end_reads;
  output wire [STEP_W-1:0] seq_end_step;
  output wire [ITER_W-1:0] seq_end_iter;

  integer step_job;
  integer pick_index;
  integer wait_index;
  integer job;
  integer data_job;

  // Walk state of every job
  reg [2:0] job_state[0:JOBS-1];
  reg job_soft[0:JOBS-1];
  reg [STEP_W-1:0] job_pos[0:JOBS-1];
  reg [SOFT_W-1:0] job_sidx[0:JOBS-1];
  reg [STEP_W-1:0] job_cur[0:JOBS-1];
  reg [STEP_W-1:0] job_best[0:JOBS-1];
  reg [SYND_W-1:0] job_best_synd[0:JOBS-1];
  reg [ITER_W-1:0] job_iter[0:JOBS-1];
  reg [1:0] job_end_status[0:JOBS-1];

  // Walk limits derived at the start
  reg [STEP_W-1:0] job_hard_reads[0:JOBS-1];
  reg [STEP_W-1:0] job_hist_step[0:JOBS-1];
  reg [SOFT_W-1:0] job_soft_reads[0:JOBS-1];
  reg job_hist_update[0:JOBS-1];
  reg [BZA_RR_HIST_W-1:0] job_hist_index[0:JOBS-1];

  // Derive the walk limits of a new job
  // The job reads min(RETRY_MAX, RETRY_STEPS - 1) steps, and its history
  // entry is used only when it is a step of its table other than 0.
  wire [BZA_RR_STEPS_W-1:0] start_steps_left = (job_walk_retry_steps == {BZA_RR_STEPS_W{1'b0}}) ?
      {BZA_RR_STEPS_W{1'b0}} : job_walk_retry_steps - 1'b1;
  wire [BZA_RR_STEPS_W-1:0] start_retry_max = {1'b0, job_walk_retry_max};
  wire [STEP_W-1:0] start_hard_reads = (start_retry_max < start_steps_left) ?
      job_walk_retry_max : start_steps_left[STEP_W-1:0];
  wire start_hist_ok = job_walk_hist_step != {STEP_W{1'b0}} &&
      {1'b0, job_walk_hist_step} < job_walk_retry_steps;
  wire [STEP_W-1:0] start_hist_step = start_hist_ok ? job_walk_hist_step : {STEP_W{1'b0}};
  wire [SOFT_W-1:0] start_soft_reads = job_walk_flags[BZA_RR_FLAG_NO_SOFT] ?
      {SOFT_W{1'b0}} : job_walk_soft_reads;
  wire start_no_read = start_hard_reads == {STEP_W{1'b0}} && start_soft_reads == {SOFT_W{1'b0}};

  assign seq_walk_job = job_start_id;

  // Step of each job's next hard read
  // Position k of the walk reads the history step first, then steps 1 up
  // with the history step skipped, so it is k + 1, or h, k or k + 1 when a
  // history step h is in use.
  reg [STEP_W-1:0] next_step[0:JOBS-1];

  always @(*) begin
    for (step_job = 0; step_job < JOBS; step_job = step_job + 1) begin
      if (job_hist_step[step_job] == {STEP_W{1'b0}}) begin
        next_step[step_job] = job_pos[step_job] + 1'b1;
      end else if (job_pos[step_job] == {STEP_W{1'b0}}) begin
        next_step[step_job] = job_hist_step[step_job];
      end else if (job_pos[step_job] < job_hist_step[step_job]) begin
        next_step[step_job] = job_pos[step_job];
      end else begin
        next_step[step_job] = job_pos[step_job] + 1'b1;
      end
    end
  end

  // Round robin over the jobs with a command to issue
  reg [ JOBS-1:0] pick_request;
  reg [ JOBS-1:0] pick_above;
  reg [JOB_W-1:0] pick_last;
  reg [JOB_W-1:0] pick_job;

  always @(*) begin
    for (pick_index = 0; pick_index < JOBS; pick_index = pick_index + 1) begin
      pick_request[pick_index] = job_state[pick_index] == ST_ISSUE;
      pick_above[pick_index]   = pick_request[pick_index] && pick_index > pick_last;
    end
    pick_job = {JOB_W{1'b0}};
    for (pick_index = JOBS - 1; pick_index >= 0; pick_index = pick_index - 1) begin
      if (pick_request[pick_index]) begin
        pick_job = pick_index[JOB_W-1:0];
      end
    end
    for (pick_index = JOBS - 1; pick_index >= 0; pick_index = pick_index - 1) begin
      if (pick_above[pick_index]) begin
        pick_job = pick_index[JOB_W-1:0];
      end
    end
  end

  // Issue stage between the pick and the command slice
  reg iss_valid;
  reg [JOB_W-1:0] iss_job;
  reg [STEP_W-1:0] iss_step;
  reg iss_soft;
  reg [READ_W-1:0] iss_index;
  reg [SOFT_W-1:0] iss_set_reads;
  reg [BZA_RR_PAGE_W-1:0] iss_page;
  wire slice_ready;

  wire iss_advance = !iss_valid || slice_ready;
  wire pick_take = fl_seen && !sns_draining && iss_advance && pick_request != {JOBS{1'b0}};
  wire pick_soft = job_soft[pick_job];
  wire [SOFT_W-1:0] pick_sidx = job_sidx[pick_job];
  wire pick_soft_last = pick_sidx + 1'b1 == job_soft_reads[pick_job];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_last <= {JOB_W{1'b0}};
      iss_valid <= 1'b0;
      iss_job <= {JOB_W{1'b0}};
      iss_step <= {STEP_W{1'b0}};
      iss_soft <= 1'b0;
      iss_index <= {READ_W{1'b0}};
      iss_set_reads <= {SOFT_W{1'b0}};
      iss_page <= {BZA_RR_PAGE_W{1'b0}};
    end else begin
      if (pick_take) begin
        pick_last <= pick_job;
        iss_page  <= job_hist_index[pick_job][BZA_RR_PAGE_W-1:0];
      end
      if (iss_advance) begin
        iss_valid <= pick_take;
        iss_job   <= pick_job;
        iss_soft  <= pick_soft;
        if (pick_soft) begin
          iss_step <= job_best[pick_job];
          iss_index <= pick_sidx;
          iss_set_reads <= job_soft_reads[pick_job];
        end else begin
          iss_step <= next_step[pick_job];
          iss_index <= {READ_W{1'b0}};
          iss_set_reads <= {{(SOFT_W - 1) {1'b0}}, 1'b1};
        end
      end
    end
  end

  // Read the retry table and shift the soft offsets
  // Read r of a soft set moves every offset by 0, +D1, -D1, +D2, -D2, +D3
  // or -D3, saturated to the signed 8-bit range. The table takes the page
  // from this stage's own register, the low bits of the history index,
  // because the page through the job table's mux left no time for the table
  // read and the add.
  assign seq_issue_job = iss_job;
  assign seq_tbl_page  = iss_page;
  assign seq_tbl_step  = iss_step;

  reg [DELTA_W-1:0] iss_delta;
  reg iss_negate;
  reg [BZA_RR_OFFSETS_W-1:0] iss_offsets;
  reg [OFS_W:0] lane_sum;
  integer lane;

  always @(*) begin
    case (iss_index)
      3'd1, 3'd2: iss_delta = job_issue_deltas[0*DELTA_W+:DELTA_W];
      3'd3, 3'd4: iss_delta = job_issue_deltas[1*DELTA_W+:DELTA_W];
      3'd5, 3'd6: iss_delta = job_issue_deltas[2*DELTA_W+:DELTA_W];
      default: iss_delta = {DELTA_W{1'b0}};
    endcase
    iss_negate = iss_index != {READ_W{1'b0}} && !iss_index[0];
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (iss_negate) begin
        lane_sum = {csr_tbl_offsets[lane*OFS_W+OFS_W-1], csr_tbl_offsets[lane*OFS_W+:OFS_W]} -
            {2'b00, iss_delta};
      end else begin
        lane_sum = {csr_tbl_offsets[lane*OFS_W+OFS_W-1], csr_tbl_offsets[lane*OFS_W+:OFS_W]} +
            {2'b00, iss_delta};
      end
      if (lane_sum[OFS_W] != lane_sum[OFS_W-1]) begin
        iss_offsets[lane*OFS_W+:OFS_W] = {lane_sum[OFS_W], {(OFS_W - 1) {!lane_sum[OFS_W]}}};
      end else begin
        iss_offsets[lane*OFS_W+:OFS_W] = lane_sum[OFS_W-1:0];
      end
    end
  end

  // Command slice
  wire [CMD_W-1:0] slice_in = {
    iss_job,
    iss_index,
    job_issue_addr,
    job_issue_page,
    iss_offsets,
    iss_soft,
    iss_index == {READ_W{1'b0}},
    iss_set_reads
  };
  wire [CMD_W-1:0] slice_out;

  bza_reg_slice #(
      .WIDTH(CMD_W)
  ) u_cmd_slice (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(iss_valid),
      .in_ready(slice_ready),
      .in_data(slice_in),
      .out_valid(cmd_valid),
      .out_ready(cmd_ready),
      .out_data(slice_out)
  );

  assign {cmd_tag, cmd_addr, cmd_page, cmd_offsets, seq_issue_soft, seq_issue_first,
          seq_issue_set_reads} = slice_out;
  assign seq_issue_valid = cmd_valid && cmd_ready;
  assign seq_issue_tag = cmd_tag;

  // Read set completion
  wire set_act = sns_set_valid && job_state[sns_set_job] == ST_READ;

  // Verdict
  // A failed hard decode makes its step the best one when its syndrome
  // weight is strictly lower, so the earliest step wins a tie.
  wire [JOB_W-1:0] vd_job = dec_verdict_job;
  wire vd_act = dec_verdict_valid && job_state[vd_job] == ST_DECODE;
  wire vd_soft = job_soft[vd_job];
  wire vd_better = !vd_soft && dec_verdict_synd < job_best_synd[vd_job];
  wire [STEP_W-1:0] vd_best = vd_better ? job_cur[vd_job] : job_best[vd_job];
  wire vd_more_hard = job_pos[vd_job] < job_hard_reads[vd_job];
  wire vd_to_soft = !vd_soft && !vd_more_hard && job_soft_reads[vd_job] != {SOFT_W{1'b0}};
  wire vd_end = dec_verdict_success || vd_soft || (!vd_more_hard && !vd_to_soft);
  wire vd_end_act = vd_act && vd_end;
  wire [STEP_W-1:0] vd_step = (dec_verdict_success && !vd_soft) ? job_cur[vd_job] : vd_best;
  wire [1:0] vd_status = !dec_verdict_success ? BZA_RR_UNCORRECTABLE :
      vd_soft ? BZA_RR_SOFT_OK : BZA_RR_RETRY_OK;

  // Pick a waiting end record
  // Ends at a verdict leave at once, so successes keep the verdict order.
  // Read failures and jobs with nothing to read wait for a cycle without one,
  // taken round robin so that jobs which end and restart at once cannot hold
  // back a higher job for ever.
  reg [JOBS-1:0] wait_request;
  reg [JOBS-1:0] wait_above;
  reg [JOB_W-1:0] wait_last;
  reg [JOB_W-1:0] wait_job;
  reg wait_any;

  always @(*) begin
    for (wait_index = 0; wait_index < JOBS; wait_index = wait_index + 1) begin
      wait_request[wait_index] = job_state[wait_index] == ST_END;
      wait_above[wait_index]   = wait_request[wait_index] && wait_index > wait_last;
    end
    wait_any = wait_request != {JOBS{1'b0}};
    wait_job = {JOB_W{1'b0}};
    for (wait_index = JOBS - 1; wait_index >= 0; wait_index = wait_index - 1) begin
      if (wait_request[wait_index]) begin
        wait_job = wait_index[JOB_W-1:0];
      end
    end
    for (wait_index = JOBS - 1; wait_index >= 0; wait_index = wait_index - 1) begin
      if (wait_above[wait_index]) begin
        wait_job = wait_index[JOB_W-1:0];
      end
    end
  end

  wire wait_send = wait_any && !vd_end_act;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_last <= {JOB_W{1'b0}};
    end else if (wait_send) begin
      wait_last <= wait_job;
    end
  end

  // Update every job
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (job = 0; job < JOBS; job = job + 1) begin
        job_state[job] <= ST_IDLE;
        job_soft[job] <= 1'b0;
        job_pos[job] <= {STEP_W{1'b0}};
        job_sidx[job] <= {SOFT_W{1'b0}};
        job_end_status[job] <= BZA_RR_UNCORRECTABLE;
      end
    end else begin
      for (job = 0; job < JOBS; job = job + 1) begin

        // Start the walk
        if (job_start_valid && job_start_id == job[JOB_W-1:0]) begin
          job_soft[job] <= start_hard_reads == {STEP_W{1'b0}};
          job_pos[job] <= {STEP_W{1'b0}};
          job_sidx[job] <= {SOFT_W{1'b0}};
          job_end_status[job] <= BZA_RR_UNCORRECTABLE;
          job_state[job] <= start_no_read ? ST_END : ST_ISSUE;
        end

        // Issue a command
        if (pick_take && pick_job == job[JOB_W-1:0]) begin
          if (job_soft[job]) begin
            job_sidx[job] <= job_sidx[job] + 1'b1;
            if (pick_soft_last) begin
              job_state[job] <= ST_READ;
            end
          end else begin
            job_pos[job]   <= job_pos[job] + 1'b1;
            job_state[job] <= ST_READ;
          end
        end

        // Queue the set for decoding or end on a failed read
        if (set_act && sns_set_job == job[JOB_W-1:0]) begin
          if (sns_set_fail) begin
            job_end_status[job] <= BZA_RR_READ_FAIL;
            job_state[job] <= ST_END;
          end else begin
            job_state[job] <= ST_DECODE;
          end
        end

        // Take the verdict
        if (vd_act && vd_job == job[JOB_W-1:0]) begin
          if (vd_end) begin
            job_state[job] <= ST_IDLE;
          end else begin
            job_state[job] <= ST_ISSUE;
          end
          if (vd_to_soft) begin
            job_soft[job] <= 1'b1;
          end
        end

        // Send a waiting end record
        if (wait_send && wait_job == job[JOB_W-1:0]) begin
          job_state[job] <= ST_IDLE;
        end
      end
    end
  end

  // Keep the walk data
  // These are written at the start before any state reads them.
  always @(posedge clk) begin
    for (data_job = 0; data_job < JOBS; data_job = data_job + 1) begin
      if (job_start_valid && job_start_id == data_job[JOB_W-1:0]) begin
        job_hard_reads[data_job] <= start_hard_reads;
        job_hist_step[data_job] <= start_hist_step;
        job_soft_reads[data_job] <= start_soft_reads;
        job_hist_update[data_job] <= !job_walk_flags[BZA_RR_FLAG_NO_HISTORY_UPDATE];
        job_hist_index[data_job] <= job_walk_hist_index;
        job_best[data_job] <= {STEP_W{1'b0}};
        job_best_synd[data_job] <= {SYND_W{1'b1}};
        job_iter[data_job] <= {ITER_W{1'b0}};
      end
      if (pick_take && pick_job == data_job[JOB_W-1:0] && !job_soft[data_job]) begin
        job_cur[data_job] <= next_step[data_job];
      end
      if (vd_act && vd_job == data_job[JOB_W-1:0]) begin
        job_iter[data_job] <= dec_verdict_iter;
        if (vd_better) begin
          job_best[data_job] <= job_cur[data_job];
          job_best_synd[data_job] <= dec_verdict_synd;
        end
      end
    end
  end

  // Decode queue, history and end records
  reg dq_valid;
  reg [JOB_W-1:0] dq_job;
  reg dq_soft;
  reg hist_valid;
  reg [BZA_RR_HIST_W-1:0] hist_index;
  reg [STEP_W-1:0] hist_step;
  reg end_valid;
  reg [JOB_W-1:0] end_job;
  reg [1:0] end_status;
  reg [READS_W-1:0] end_reads;
  reg [STEP_W-1:0] end_step;
  reg [ITER_W-1:0] end_iter;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dq_valid <= 1'b0;
      dq_job <= {JOB_W{1'b0}};
      dq_soft <= 1'b0;
      hist_valid <= 1'b0;
      hist_index <= {BZA_RR_HIST_W{1'b0}};
      hist_step <= {STEP_W{1'b0}};
      end_valid <= 1'b0;
      end_job <= {JOB_W{1'b0}};
      end_status <= BZA_RR_RETRY_OK;
      end_reads <= {READS_W{1'b0}};
      end_step <= {STEP_W{1'b0}};
      end_iter <= {ITER_W{1'b0}};
    end else begin
      dq_valid <= set_act && !sns_set_fail;
      if (set_act) begin
        dq_job  <= sns_set_job;
        dq_soft <= job_soft[sns_set_job];
      end

      hist_valid <= vd_act && dec_verdict_success && job_hist_update[vd_job];
      if (vd_act) begin
        hist_index <= job_hist_index[vd_job];
        hist_step  <= vd_step;
      end

      end_valid <= vd_end_act || wait_send;
      if (vd_end_act) begin
        end_job <= vd_job;
        end_status <= vd_status;
        end_reads <= {1'b0, job_pos[vd_job]} + {2'b00, job_sidx[vd_job]};
        end_step <= vd_step;
        end_iter <= dec_verdict_iter;
      end else if (wait_send) begin
        end_job <= wait_job;
        end_status <= job_end_status[wait_job];
        end_reads <= {1'b0, job_pos[wait_job]} + {2'b00, job_sidx[wait_job]};
        end_step <= job_best[wait_job];
        end_iter <= job_iter[wait_job];
      end
    end
  end

  assign seq_dq_valid = dq_valid;
  assign seq_dq_job = dq_job;
  assign seq_dq_soft = dq_soft;
  assign seq_hist_valid = hist_valid;
  assign seq_hist_index = hist_index;
  assign seq_hist_step = hist_step;
  assign seq_end_valid = end_valid;
  assign seq_end_job = end_job;
  assign seq_end_status = end_status;
  assign seq_end_reads = end_reads;
  assign seq_end_step = end_step;
  assign seq_end_iter = end_iter;

endmodule
