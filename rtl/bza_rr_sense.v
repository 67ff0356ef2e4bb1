// Bzura-RR sense buffer

module bza_rr_sense (
    clk,
    rst_n,
    rd_valid,
    rd_ready,
    rd_tag,
    rd_data,
    rd_last,
    rd_status,
    fl_idle,
    sns_fl_seen,
    seq_issue_valid,
    seq_issue_tag,
    seq_issue_soft,
    seq_issue_first,
    seq_issue_set_reads,
    sns_set_valid,
    sns_set_job,
    sns_set_fail,
    ld_row_valid,
    sns_row_ready,
    ld_row_job,
    ld_row_index,
    sns_row_data_valid,
    sns_row_data,
    sns_ev_stray_beat,
    sns_ev_reset_burst,
    sns_log_valid,
    sns_log_code,
    sns_log_detail,
    sns_draining
);

  `include "bza_rr_params.vh"
  `include "bza_rr_defs.vh"

  // Sizes, cut down only by the formal harnesses
  parameter integer JOBS = BZA_RR_JOBS;
  parameter integer BEATS = BZA_RR_BEATS;

  localparam integer READS = 1 << BZA_RR_READ_W;
  localparam integer TAGS = JOBS * READS;
  localparam integer GROUP_W = BZA_RR_BEAT_W - 2;
  localparam integer ADDR_W = BZA_RR_JOB_W + GROUP_W;
  localparam integer DEPTH = 1 << ADDR_W;
  localparam integer SLOT_W = 3;
  localparam integer SET_DELAY = 2;
  localparam integer BEAT_FIELDS_W = 1 + 1 + 1 + BZA_RR_DATA_W + BZA_RR_TAG_W;
  localparam [BZA_RR_BEAT_W-1:0] ALL_BEATS = BEATS[BZA_RR_BEAT_W-1:0];
  localparam [BZA_RR_BEAT_W-1:0] LAST_BEAT = ALL_BEATS - 1'b1;

  input wire clk;
  input wire rst_n;

  // Read data input
  input wire rd_valid;
  output wire rd_ready;
  input wire [BZA_RR_TAG_W-1:0] rd_tag;
  input wire [BZA_RR_DATA_W-1:0] rd_data;
  input wire rd_last;
  input wire rd_status;
  input wire fl_idle;
  output wire sns_fl_seen;

  // Commands from the sequencer
  input wire seq_issue_valid;
  input wire [BZA_RR_TAG_W-1:0] seq_issue_tag;
  input wire seq_issue_soft;
  input wire seq_issue_first;
  input wire [BZA_RR_SOFT_W-1:0] seq_issue_set_reads;

  // Complete sets
  output wire sns_set_valid;
  output wire [BZA_RR_JOB_W-1:0] sns_set_job;
  output wire sns_set_fail;

  // Loader row port
  input wire ld_row_valid;
  output wire sns_row_ready;
  input wire [BZA_RR_JOB_W-1:0] ld_row_job;
  input wire [BZA_RR_BEAT_W-1:0] ld_row_index;
  output wire sns_row_data_valid;
  output wire [BZA_RR_ROW_BITS-1:0] sns_row_data;

  // Events and log
  output wire sns_ev_stray_beat;
  output wire sns_ev_reset_burst;
  output wire sns_log_valid;
  output wire [BZA_RR_ERR_W-1:0] sns_log_code;
  output wire [BZA_RR_INFO_W-1:0] sns_log_detail;
  output wire sns_draining;

  integer row;
  integer tag;
  integer job;
  integer stage;
  integer pick;
  integer pick_read;

  // Watch for fl_idle
  reg fl_seen_q;
  reg fl_idle_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fl_seen_q <= 1'b0;
      fl_idle_q <= 1'b0;
    end else begin
      fl_seen_q <= fl_seen_q || fl_idle;
      fl_idle_q <= fl_idle;
    end
  end

  assign sns_fl_seen = fl_seen_q;

  // Queue the beats
  // Each beat carries whether fl_idle had been seen when it was taken, so a
  // burst from before the reset is told apart however long it waits here.
  wire head_valid;
  wire head_pop;
  wire [BEAT_FIELDS_W-1:0] head_fields;
  wire [1:0] beat_count;

  bza_fifo #(
      .WIDTH(BEAT_FIELDS_W),
      .DEPTH(2)
  ) u_beats (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(rd_valid),
      .in_ready(rd_ready),
      .in_data({!fl_seen_q, rd_status, rd_last, rd_data, rd_tag}),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data(head_fields),
      .count(beat_count)
  );

  wire head_early = head_fields[BEAT_FIELDS_W-1];
  wire head_status = head_fields[BEAT_FIELDS_W-2];
  wire head_last = head_fields[BEAT_FIELDS_W-3];
  wire [BZA_RR_DATA_W-1:0] head_data = head_fields[BZA_RR_TAG_W+:BZA_RR_DATA_W];
  wire [BZA_RR_TAG_W-1:0] head_tag = head_fields[BZA_RR_TAG_W-1:0];
  wire [BZA_RR_JOB_W-1:0] head_job = head_tag[BZA_RR_TAG_W-1-:BZA_RR_JOB_W];

  // Hold the read and set state
  reg tag_outstanding[0:TAGS-1];
  reg tag_draining[0:TAGS-1];
  reg tag_released[0:TAGS-1];
  reg [BZA_RR_BEAT_W-1:0] tag_beats[0:TAGS-1];
  reg [BZA_RR_SOFT_W-1:0] job_expected[0:JOBS-1];
  reg [BZA_RR_SOFT_W-1:0] job_answered[0:JOBS-1];
  reg job_failed[0:JOBS-1];
  reg job_soft[0:JOBS-1];
  reg [BEATS-1:0] job_written[0:JOBS-1];

  // Classify the head beat
  wire [BZA_RR_BEAT_W-1:0] head_beats = tag_beats[head_tag];
  wire head_at_end = head_beats == LAST_BEAT;
  wire head_outstanding = tag_outstanding[head_tag] && !tag_released[head_tag];
  wire head_known = !head_early && head_outstanding;
  wire head_stray = !head_early && !head_outstanding;
  wire head_live = head_known && !tag_draining[head_tag];
  wire head_fail_status = head_live && head_last && head_status == BZA_RR_RD_FAIL;
  wire head_short = head_live && head_last && head_status == BZA_RR_RD_PASS && !head_at_end;
  wire head_long = head_live && !head_last && head_at_end;
  wire head_write = head_live && !head_fail_status && !head_short && !head_long;
  wire head_answer = head_known && head_last;
  wire head_failed = head_fail_status || head_short || head_long;

  // Choose overwrite or read-modify-write
  // A hard read and the first beat of a set to reach a row overwrite it. The
  // written flags are read through a decoded mux, so a beat count past 71
  // finds no flag instead of reading past the end.
  wire [BEATS-1:0] head_job_written = job_written[head_job];
  reg head_written;

  always @(*) begin
    head_written = 1'b0;
    for (row = 0; row < BEATS; row = row + 1) begin
      if (head_beats == row[BZA_RR_BEAT_W-1:0]) begin
        head_written = head_job_written[row];
      end
    end
  end

  wire head_rmw = job_soft[head_job] && head_written;
  wire [1:0] head_bank = head_beats[1:0];
  wire [ADDR_W-1:0] head_addr = {head_job, head_beats[BZA_RR_BEAT_W-1:2]};

  wire [BZA_RR_SENSE_BANKS-1:0] intake_grant;
  wire head_granted = intake_grant[head_bank];
  assign head_pop = head_valid && (!head_write || head_granted);
  wire head_store = head_valid && head_write && head_granted;

  // Spread the beat into counts
  wire [BZA_RR_ROW_BITS-1:0] head_counts;
  genvar count;
  generate
    for (count = 0; count < BZA_RR_DATA_W; count = count + 1) begin : g_counts
      assign head_counts[count*BZA_RR_COUNT_W+:BZA_RR_COUNT_W] = {
        {(BZA_RR_COUNT_W - 1) {1'b0}}, head_data[count]
      };
    end
  endgenerate

  // End drained reads at fl_idle
  // Beats taken up to the first cycle with fl_idle high may still belong to a
  // drained read, so a fence counts the beats queued then and releases the
  // drained reads as the last of them leaves. A released tag is no longer
  // outstanding for the beats behind the fence, and a stream of strays cannot
  // hold the release back. A released read is answered in a cycle without
  // another answer.
  reg fence_armed_q;
  reg [1:0] fence_q;
  reg [JOBS-1:0] drain_job_found;
  reg [BZA_RR_READ_W-1:0] drain_job_read[0:JOBS-1];
  reg drain_found;
  reg [BZA_RR_TAG_W-1:0] drain_tag;

  wire fence_active = fence_armed_q || fl_idle_q;
  wire [1:0] fence_left = (fence_armed_q ? fence_q : beat_count) - {1'b0, head_pop};
  wire drain_release = fence_active && fence_left == 2'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fence_armed_q <= 1'b0;
      fence_q <= 2'd0;
    end else if (drain_release) begin
      fence_armed_q <= 1'b0;
    end else if (fence_active) begin
      fence_armed_q <= 1'b1;
      fence_q <= fence_left;
    end
  end

  // Find the lowest released tag
  // The search takes the lowest read of each job and then the lowest job,
  // because one loop over all 128 tags synthesized to a chain that missed the
  // clock on its way to the read state.
  always @(*) begin
    for (pick = 0; pick < JOBS; pick = pick + 1) begin
      drain_job_found[pick] = 1'b0;
      drain_job_read[pick]  = {BZA_RR_READ_W{1'b0}};
      for (pick_read = READS - 1; pick_read >= 0; pick_read = pick_read - 1) begin
        if (tag_released[pick*READS+pick_read]) begin
          drain_job_found[pick] = 1'b1;
          drain_job_read[pick]  = pick_read[BZA_RR_READ_W-1:0];
        end
      end
    end
    drain_found = 1'b0;
    drain_tag   = {BZA_RR_TAG_W{1'b0}};
    for (pick = JOBS - 1; pick >= 0; pick = pick - 1) begin
      if (drain_job_found[pick]) begin
        drain_found = 1'b1;
        drain_tag   = {pick[BZA_RR_JOB_W-1:0], drain_job_read[pick]};
      end
    end
  end

  wire drain_end = drain_found && !(head_pop && head_answer);

  // Answer a read
  wire answer_valid = (head_pop && head_answer) || drain_end;
  wire [BZA_RR_TAG_W-1:0] answer_tag = drain_end ? drain_tag : head_tag;
  wire [BZA_RR_JOB_W-1:0] answer_job = answer_tag[BZA_RR_TAG_W-1-:BZA_RR_JOB_W];

  // Count the answer for both candidates
  // The set state of the head beat's job and of the drained read's job is
  // read before the late choice between them, which then only selects the
  // result. Read through the chosen job, the count missed the clock.
  wire [BZA_RR_JOB_W-1:0] drain_job = drain_tag[BZA_RR_TAG_W-1-:BZA_RR_JOB_W];
  wire [BZA_RR_SOFT_W-1:0] head_count = job_answered[head_job] + 1'b1;
  wire [BZA_RR_SOFT_W-1:0] drain_count = job_answered[drain_job] + 1'b1;
  wire head_done = head_count == job_expected[head_job];
  wire drain_done = drain_count == job_expected[drain_job];
  wire [BZA_RR_SOFT_W-1:0] answer_count = drain_end ? drain_count : head_count;
  wire answer_done = drain_end ? drain_done : head_pop && head_answer && head_done;
  wire answer_set_fail = drain_end ? job_failed[drain_job] : job_failed[head_job] || head_failed;

  wire [BZA_RR_JOB_W-1:0] issue_job = seq_issue_tag[BZA_RR_TAG_W-1-:BZA_RR_JOB_W];

  // Update the read state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (tag = 0; tag < TAGS; tag = tag + 1) begin
        tag_outstanding[tag] <= 1'b0;
        tag_draining[tag] <= 1'b0;
        tag_released[tag] <= 1'b0;
        tag_beats[tag] <= {BZA_RR_BEAT_W{1'b0}};
      end
    end else begin
      if (drain_release) begin
        for (tag = 0; tag < TAGS; tag = tag + 1) begin
          if (tag_draining[tag]) begin
            tag_released[tag] <= 1'b1;
          end
        end
      end
      if (head_pop && head_write && !head_last) begin
        tag_beats[head_tag] <= head_beats + 1'b1;
      end
      if (head_pop && head_long) begin
        tag_draining[head_tag] <= 1'b1;
        tag_released[head_tag] <= drain_release;
      end
      if (answer_valid) begin
        tag_outstanding[answer_tag] <= 1'b0;
        tag_draining[answer_tag] <= 1'b0;
        tag_released[answer_tag] <= 1'b0;
      end
      if (seq_issue_valid) begin
        tag_outstanding[seq_issue_tag] <= 1'b1;
        tag_draining[seq_issue_tag] <= 1'b0;
        tag_released[seq_issue_tag] <= 1'b0;
        tag_beats[seq_issue_tag] <= {BZA_RR_BEAT_W{1'b0}};
      end
    end
  end

  // Show a drain to the sequencer
  // The sequencer forms no new command while a read drains, so the flash
  // sequencer runs out of work and raises fl_idle, which ends the drain.
  reg drain_any;
  reg draining_q;
  always @(*) begin
    drain_any = 1'b0;
    for (tag = 0; tag < TAGS; tag = tag + 1) begin
      drain_any = drain_any || tag_draining[tag];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      draining_q <= 1'b0;
    end else begin
      draining_q <= drain_any || (head_pop && head_long);
    end
  end

  assign sns_draining = draining_q;

  // Update the set state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (job = 0; job < JOBS; job = job + 1) begin
        job_expected[job] <= {BZA_RR_SOFT_W{1'b0}};
        job_answered[job] <= {BZA_RR_SOFT_W{1'b0}};
        job_failed[job] <= 1'b0;
        job_soft[job] <= 1'b0;
        job_written[job] <= {BEATS{1'b0}};
      end
    end else begin
      if (head_store) begin
        job_written[head_job][head_beats] <= 1'b1;
      end
      if (head_pop && head_failed) begin
        job_failed[head_job] <= 1'b1;
      end
      if (answer_valid) begin
        job_answered[answer_job] <= answer_count;
      end
      if (seq_issue_valid && seq_issue_first) begin
        job_expected[issue_job] <= seq_issue_set_reads;
        job_answered[issue_job] <= {BZA_RR_SOFT_W{1'b0}};
        job_failed[issue_job] <= 1'b0;
        job_soft[issue_job] <= seq_issue_soft;
        job_written[issue_job] <= {BEATS{1'b0}};
      end
    end
  end

  // Retire the set's writes before reporting it
  // The last write of a set is a write-back in the cycle after its beat
  // leaves the queue, so the report waits two cycles.
  reg [SET_DELAY-1:0] set_valid_q;
  reg [BZA_RR_JOB_W-1:0] set_job_q[0:SET_DELAY-1];
  reg [SET_DELAY-1:0] set_fail_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_valid_q <= {SET_DELAY{1'b0}};
      set_fail_q  <= {SET_DELAY{1'b0}};
      for (stage = 0; stage < SET_DELAY; stage = stage + 1) begin
        set_job_q[stage] <= {BZA_RR_JOB_W{1'b0}};
      end
    end else begin
      set_valid_q  <= {set_valid_q[SET_DELAY-2:0], answer_done};
      set_fail_q   <= {set_fail_q[SET_DELAY-2:0], answer_set_fail};
      set_job_q[0] <= answer_job;
      for (stage = 1; stage < SET_DELAY; stage = stage + 1) begin
        set_job_q[stage] <= set_job_q[stage-1];
      end
    end
  end

  assign sns_set_valid = set_valid_q[SET_DELAY-1];
  assign sns_set_job   = set_job_q[SET_DELAY-1];
  assign sns_set_fail  = set_fail_q[SET_DELAY-1];

  // Count the slots
  reg [SLOT_W-1:0] slot_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q <= {SLOT_W{1'b0}};
    end else begin
      slot_q <= slot_q + 1'b1;
    end
  end

  // Split the buffer into banks by beat index modulo 4
  // Bank k keeps slot 2k for the loader, so a loader reading rows in order
  // meets each bank in its own slot.
  wire [ADDR_W-1:0] loader_addr = {ld_row_job, ld_row_index[BZA_RR_BEAT_W-1:2]};
  wire [1:0] loader_bank = ld_row_index[1:0];
  wire [BZA_RR_SENSE_BANKS-1:0] loader_free;
  wire [BZA_RR_SENSE_BANKS-1:0] loader_grant;
  wire [BZA_RR_SENSE_BANKS-1:0] bank_writeback;
  wire [BZA_RR_SENSE_BANKS*ADDR_W-1:0] bank_writeback_addr;
  wire [BZA_RR_SENSE_BANKS-1:0] bank_slip;
  wire [BZA_RR_SENSE_BANKS*BZA_RR_ROW_BITS-1:0] bank_rd_data;

  genvar bank;
  generate
    for (bank = 0; bank < BZA_RR_SENSE_BANKS; bank = bank + 1) begin : g_bank
      localparam [1:0] BANK_ID = bank;
      localparam [SLOT_W-1:0] LOADER_SLOT = 2 * bank;

      bza_rr_sense_bank #(
          .DEPTH(DEPTH)
      ) u_bank (
          .clk(clk),
          .rst_n(rst_n),
          .reserved(slot_q == LOADER_SLOT),
          .intake_want(head_valid && head_write && head_bank == BANK_ID),
          .intake_rmw(head_rmw),
          .intake_addr(head_addr),
          .intake_wdata(head_counts),
          .intake_bits(head_data),
          .intake_grant(intake_grant[bank]),
          .loader_want(ld_row_valid && loader_bank == BANK_ID),
          .loader_addr(loader_addr),
          .loader_free(loader_free[bank]),
          .loader_grant(loader_grant[bank]),
          .writeback(bank_writeback[bank]),
          .writeback_addr(bank_writeback_addr[bank*ADDR_W+:ADDR_W]),
          .slip(bank_slip[bank]),
          .rd_data(bank_rd_data[bank*BZA_RR_ROW_BITS+:BZA_RR_ROW_BITS])
      );
    end
  endgenerate

  assign sns_row_ready = loader_free[loader_bank];

  // Return rows to the loader
  reg row_read_q;
  reg [1:0] row_bank_q;
  reg row_valid_q;
  reg [BZA_RR_ROW_BITS-1:0] row_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_read_q  <= 1'b0;
      row_bank_q  <= 2'd0;
      row_valid_q <= 1'b0;
    end else begin
      row_read_q  <= ld_row_valid && sns_row_ready;
      row_bank_q  <= loader_bank;
      row_valid_q <= row_read_q;
    end
  end

  always @(posedge clk) begin
    if (row_read_q) begin
      row_data_q <= bank_rd_data[row_bank_q*BZA_RR_ROW_BITS+:BZA_RR_ROW_BITS];
    end
  end

  assign sns_row_data_valid = row_valid_q;
  assign sns_row_data = row_data_q;

  // Count and log dropped beats
  // Bursts from before the reset are counted by their last beats and never
  // logged, so they cannot flood the log.
  reg ev_stray_q;
  reg ev_reset_q;
  reg log_valid_q;
  reg [BZA_RR_ERR_W-1:0] log_code_q;
  reg [BZA_RR_INFO_W-1:0] log_detail_q;

  wire [BZA_RR_BEAT_W-1:0] head_received = head_long ? ALL_BEATS : head_beats + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_stray_q   <= 1'b0;
      ev_reset_q   <= 1'b0;
      log_valid_q  <= 1'b0;
      log_code_q   <= {BZA_RR_ERR_W{1'b0}};
      log_detail_q <= {BZA_RR_INFO_W{1'b0}};
    end else begin
      ev_stray_q  <= head_pop && head_stray;
      ev_reset_q  <= head_pop && head_early && head_last;
      log_valid_q <= head_pop && ((head_stray && head_last) || head_short || head_long);
      if (head_pop) begin
        log_code_q <= head_stray ? BZA_RR_ERR_STRAY : BZA_RR_ERR_LENGTH;
        log_detail_q <= {
          {(BZA_RR_INFO_W - 16) {1'b0}},
          1'b0,
          head_stray ? {BZA_RR_BEAT_W{1'b0}} : head_received,
          1'b0,
          head_tag
        };
      end
    end
  end

  assign sns_ev_stray_beat = ev_stray_q;
  assign sns_ev_reset_burst = ev_reset_q;
  assign sns_log_valid = log_valid_q;
  assign sns_log_code = log_code_q;
  assign sns_log_detail = log_detail_q;

  // Bank and queue state, read only by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_status = (^loader_grant) ^ (^bank_writeback) ^ (^bank_writeback_addr) ^ (^bank_slip);
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
