// Program tracker

module bza_prog_tracker (
    clk,
    rst_n,
    in_alloc_valid,
    in_alloc_slot,
    in_alloc_lpn,
    in_alloc_count,
    in_alloc_tag,
    in_alloc_rows,
    pt_job_ready,
    grant_valid,
    grant_ready,
    grant_ppa,
    prog_req_valid,
    prog_req_ready,
    prog_req_ppa,
    prog_req_lpn,
    prog_req_htag,
    prog_req_offset,
    prog_req_tag,
    prog_cpl_valid,
    prog_cpl_ready,
    prog_cpl_tag,
    prog_cpl_ppa,
    prog_cpl_status,
    pt_sm_new_wr_valid,
    pt_sm_new_wr_row,
    pt_sm_new_wr_lane,
    pt_sm_new_wr_ppa,
    pt_sm_lookup_valid,
    pt_sm_lookup_tag,
    sm_pt_lookup_state,
    pt_sm_cpl_valid,
    pt_sm_cpl_tag,
    pt_sm_cpl_pass,
    pt_rl_done_valid,
    pt_rl_done_slot,
    pt_rl_abort_valid,
    pt_rl_abort_slot,
    pw_freeze,
    cr_retry_limit,
    pt_retire_cnt,
    pt_retire_ppas,
    cs_pt_retire_take_valid,
    cs_pt_retire_take_cnt,
    jw_pt_retire_pop_valid,
    jw_pt_retire_pop_cnt,
    pt_rollback_vec,
    cs_pt_rollback_take_valid,
    cs_pt_rollback_take_slot,
    pt_err_tag,
    pt_err_tag_value,
    pt_cnt_prog_fail,
    pt_cnt_retire,
    pt_cnt_abort
);

  `include "bza_params.vh"
  `include "bza_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire in_alloc_valid;
  input wire [BZA_SLOT_W-1:0] in_alloc_slot;
  input wire [BZA_LPN_W-1:0] in_alloc_lpn;
  input wire [BZA_COUNT_W-1:0] in_alloc_count;
  input wire [BZA_HTAG_W-1:0] in_alloc_tag;
  input wire [BZA_ROWLIST_W-1:0] in_alloc_rows;
  output wire pt_job_ready;
  input wire grant_valid;
  output wire grant_ready;
  input wire [BZA_PPA_W-1:0] grant_ppa;
  output wire prog_req_valid;
  input wire prog_req_ready;
  output wire [BZA_PPA_W-1:0] prog_req_ppa;
  output wire [BZA_LPN_W-1:0] prog_req_lpn;
  output wire [BZA_HTAG_W-1:0] prog_req_htag;
  output wire [BZA_MU_OFF_W-1:0] prog_req_offset;
  output wire [BZA_PTAG_W-1:0] prog_req_tag;
  input wire prog_cpl_valid;
  output wire prog_cpl_ready;
  input wire [BZA_PTAG_W-1:0] prog_cpl_tag;
  input wire [BZA_PPA_W-1:0] prog_cpl_ppa;
  input wire prog_cpl_status;
  output wire pt_sm_new_wr_valid;
  output wire [BZA_ROW_W-1:0] pt_sm_new_wr_row;
  output wire [1:0] pt_sm_new_wr_lane;
  output wire [BZA_PPA_W-1:0] pt_sm_new_wr_ppa;
  output wire pt_sm_lookup_valid;
  output wire [BZA_PTAG_W-1:0] pt_sm_lookup_tag;
  input wire [1:0] sm_pt_lookup_state;
  output wire pt_sm_cpl_valid;
  output wire [BZA_PTAG_W-1:0] pt_sm_cpl_tag;
  output wire pt_sm_cpl_pass;
  output wire pt_rl_done_valid;
  output wire [BZA_SLOT_W-1:0] pt_rl_done_slot;
  output wire pt_rl_abort_valid;
  output wire [BZA_SLOT_W-1:0] pt_rl_abort_slot;
  input wire pw_freeze;
  input wire [BZA_RETRY_W-1:0] cr_retry_limit;
  output wire [3:0] pt_retire_cnt;
  output wire [255:0] pt_retire_ppas;
  input wire cs_pt_retire_take_valid;
  input wire [3:0] cs_pt_retire_take_cnt;
  input wire jw_pt_retire_pop_valid;
  input wire [3:0] jw_pt_retire_pop_cnt;
  output wire [BZA_SLOTS-1:0] pt_rollback_vec;
  input wire cs_pt_rollback_take_valid;
  input wire [BZA_SLOT_W-1:0] cs_pt_rollback_take_slot;
  output wire pt_err_tag;
  output wire [BZA_PTAG_W-1:0] pt_err_tag_value;
  output wire pt_cnt_prog_fail;
  output wire pt_cnt_retire;
  output wire pt_cnt_abort;

  localparam integer JOB_W = BZA_SLOT_W + BZA_LPN_W + BZA_COUNT_W + BZA_HTAG_W + BZA_ROWLIST_W;
  localparam integer REQ_W = BZA_PPA_W + BZA_LPN_W + BZA_HTAG_W + BZA_MU_OFF_W + BZA_PTAG_W;
  localparam integer REISSUE_W = BZA_SLOT_W + BZA_PTAG_W + BZA_LPN_W + BZA_HTAG_W;
  localparam integer REISSUE_DEPTH = 8;
  localparam integer OWNER_W = BZA_SLOT_W + BZA_GROUP_W;
  localparam integer INFO_W = BZA_CHUNK_W + BZA_HTAG_W;
  localparam integer OUT_DEPTH = 4;
  localparam [3:0] RETIRE_FULL = BZA_RETIRE_DEPTH[3:0];
  localparam [3:0] REISSUE_FULL = REISSUE_DEPTH[3:0];

  // Job queue
  // The queue holds a job for every slot, because a write that waits for its
  // PPAs must not hold the intake and the reads behind it.
  wire job_valid;
  wire job_pop;
  wire [JOB_W-1:0] job_data;

  /* verilator lint_off UNUSEDSIGNAL */
  // The intake raises in_alloc_valid only with pt_job_ready high, so the
  // queue fill is not needed here.
  wire [BZA_SLOT_W:0] job_count;
  /* verilator lint_on UNUSEDSIGNAL */

  bza_fifo #(
      .WIDTH(JOB_W),
      .DEPTH(BZA_SLOTS)
  ) u_job_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_alloc_valid),
      .in_ready(pt_job_ready),
      .in_data({in_alloc_slot, in_alloc_lpn, in_alloc_count, in_alloc_tag, in_alloc_rows}),
      .out_valid(job_valid),
      .out_ready(job_pop),
      .out_data(job_data),
      .count(job_count)
  );

  wire [BZA_SLOT_W-1:0] job_slot = job_data[JOB_W-1-:BZA_SLOT_W];
  wire [BZA_LPN_W-1:0] job_lpn = job_data[BZA_ROWLIST_W+BZA_HTAG_W+BZA_COUNT_W+:BZA_LPN_W];
  wire [BZA_COUNT_W-1:0] job_total = job_data[BZA_ROWLIST_W+BZA_HTAG_W+:BZA_COUNT_W];
  wire [BZA_HTAG_W-1:0] job_htag = job_data[BZA_ROWLIST_W+:BZA_HTAG_W];
  wire [BZA_ROWLIST_W-1:0] job_rows = job_data[BZA_ROWLIST_W-1:0];

  // Walk the mapping units of the head job
  // The first MU takes its offset from the queue and later ones from a
  // register, which keeps an adder off the path into the entry states.
  reg [BZA_COUNT_W-1:0] job_index;
  reg [BZA_MU_OFF_W-1:0] next_offset;
  wire job_first = (job_index == {BZA_COUNT_W{1'b0}});
  wire [BZA_MU_OFF_W-1:0] job_offset = job_first ? job_lpn[BZA_MU_OFF_W-1:0] : next_offset;
  wire [BZA_GROUP_W-1:0] job_group = job_offset[BZA_MU_OFF_W-1:2];
  wire [BZA_ROW_W-1:0] job_row = job_rows[BZA_ROW_W*job_group+:BZA_ROW_W];
  wire job_last = (job_index == job_total - 1'b1);

  // Reissue queue
  wire reissue_valid;
  wire reissue_pop;
  wire reissue_push;

  /* verilator lint_off UNUSEDSIGNAL */
  // Completions are accepted only with a reissue entry reserved, so the queue
  // is never full at a push. The bound checker asserts it.
  wire reissue_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [REISSUE_W-1:0] reissue_in;
  wire [REISSUE_W-1:0] reissue_data;
  wire [3:0] reissue_count;

  bza_fifo #(
      .WIDTH(REISSUE_W),
      .DEPTH(REISSUE_DEPTH)
  ) u_reissue_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(reissue_push),
      .in_ready(reissue_ready),
      .in_data(reissue_in),
      .out_valid(reissue_valid),
      .out_ready(reissue_pop),
      .out_data(reissue_data),
      .count(reissue_count)
  );

  wire [BZA_SLOT_W-1:0] reissue_slot = reissue_data[REISSUE_W-1-:BZA_SLOT_W];
  wire [BZA_PTAG_W-1:0] reissue_tag = reissue_data[BZA_LPN_W+BZA_HTAG_W+:BZA_PTAG_W];
  wire [BZA_LPN_W-1:0] reissue_lpn = reissue_data[BZA_HTAG_W+:BZA_LPN_W];
  wire [BZA_HTAG_W-1:0] reissue_htag = reissue_data[BZA_HTAG_W-1:0];

  // Choose the next program
  // A queued reissue goes ahead of new work. Work of an aborting slot is
  // dropped here without a grant.
  wire reissue_aborting;
  wire job_aborting;
  wire out_ready;
  wire use_reissue = reissue_valid;
  wire reissue_drop = reissue_valid && reissue_aborting;
  wire job_skip = !reissue_valid && job_valid && job_aborting;
  wire issue_live = reissue_valid ? !reissue_aborting : (job_valid && !job_aborting);

  assign grant_ready = rst_n && !pw_freeze && out_ready && issue_live;
  wire grant_fire = grant_valid && grant_ready;
  wire job_fire = grant_fire && !use_reissue;
  wire job_done = job_fire && job_last;

  assign reissue_pop = reissue_drop || (grant_fire && use_reissue);
  assign job_pop = job_done || job_skip;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_index   <= {BZA_COUNT_W{1'b0}};
      next_offset <= {BZA_MU_OFF_W{1'b0}};
    end else if (job_pop) begin
      job_index <= {BZA_COUNT_W{1'b0}};
    end else if (job_fire) begin
      job_index   <= job_index + 1'b1;
      next_offset <= job_offset + 1'b1;
    end
  end

  // Write the granted PPA to its entry
  wire [BZA_PTAG_W-1:0] issue_tag = use_reissue ? reissue_tag : {job_row, job_offset[1:0]};
  wire [BZA_MU_OFF_W-1:0] issue_offset = use_reissue ? reissue_lpn[BZA_MU_OFF_W-1:0] : job_offset;
  wire [BZA_LPN_W-1:0] issue_lpn = use_reissue ? reissue_lpn :
      {job_lpn[BZA_LPN_W-1:BZA_MU_OFF_W], job_offset};
  wire [BZA_HTAG_W-1:0] issue_htag = use_reissue ? reissue_htag : job_htag;

  assign pt_sm_new_wr_valid = grant_fire;
  assign pt_sm_new_wr_row   = issue_tag[BZA_PTAG_W-1:2];
  assign pt_sm_new_wr_lane  = issue_tag[1:0];
  assign pt_sm_new_wr_ppa   = grant_ppa;

  // Program request queue
  wire [REQ_W-1:0] out_data;

  /* verilator lint_off UNUSEDSIGNAL */
  // The grant handshake already waits for room, so the fill is unused.
  wire [2:0] out_count;
  /* verilator lint_on UNUSEDSIGNAL */

  bza_fifo #(
      .WIDTH(REQ_W),
      .DEPTH(OUT_DEPTH)
  ) u_req_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(grant_fire),
      .in_ready(out_ready),
      .in_data({grant_ppa, issue_lpn, issue_htag, issue_offset, issue_tag}),
      .out_valid(prog_req_valid),
      .out_ready(prog_req_ready),
      .out_data(out_data),
      .count(out_count)
  );

  assign prog_req_ppa = out_data[REQ_W-1-:BZA_PPA_W];
  assign prog_req_lpn = out_data[BZA_HTAG_W+BZA_MU_OFF_W+BZA_PTAG_W+:BZA_LPN_W];
  assign prog_req_htag = out_data[BZA_MU_OFF_W+BZA_PTAG_W+:BZA_HTAG_W];
  assign prog_req_offset = out_data[BZA_PTAG_W+:BZA_MU_OFF_W];
  assign prog_req_tag = out_data[BZA_PTAG_W-1:0];

  // Row owner table
  wire [OWNER_W-1:0] owner_data;
  wire cpl_fire;

  bza_ram_1r1w #(
      .DEPTH(BZA_ROWS),
      .WIDTH(OWNER_W),
      .LANES(1)
  ) u_owner_ram (
      .clk(clk),
      .wr_en(job_fire),
      .wr_addr(job_row),
      .wr_lane_en(1'b1),
      .wr_data({job_slot, job_group}),
      .rd_en(cpl_fire),
      .rd_addr(prog_cpl_tag[BZA_PTAG_W-1:2]),
      .rd_data(owner_data)
  );

  // Slot chunk and host tag for reissues
  wire [INFO_W-1:0] info_data;
  wire info_read;
  wire [BZA_SLOT_W-1:0] cpl_slot;

  bza_ram_1r1w #(
      .DEPTH(BZA_SLOTS),
      .WIDTH(INFO_W),
      .LANES(1)
  ) u_info_ram (
      .clk(clk),
      .wr_en(in_alloc_valid),
      .wr_addr(in_alloc_slot),
      .wr_lane_en(1'b1),
      .wr_data({in_alloc_lpn[BZA_LPN_W-1:BZA_MU_OFF_W], in_alloc_tag}),
      .rd_en(info_read),
      .rd_addr(cpl_slot),
      .rd_data(info_data)
  );

  // Accept a completion
  // Room is reserved for the completion in the next stage as well, so a
  // failure always finds a retire and a reissue entry. After the freeze every
  // completion is taken and dropped.
  wire [3:0] retire_used;
  reg cpl_valid_s1;
  reg reissue_valid_s2;
  wire retire_room = (retire_used + {3'd0, cpl_valid_s1}) < RETIRE_FULL;
  wire reissue_room = (reissue_count + {3'd0, cpl_valid_s1} + {3'd0, reissue_valid_s2}) <
      REISSUE_FULL;

  assign prog_cpl_ready = rst_n && (pw_freeze || (retire_room && reissue_room));
  assign cpl_fire = prog_cpl_valid && prog_cpl_ready;
  assign pt_sm_lookup_valid = cpl_fire;
  assign pt_sm_lookup_tag = prog_cpl_tag;

  reg [BZA_PTAG_W-1:0] cpl_tag_s1;
  reg [BZA_PPA_W-1:0] cpl_ppa_s1;
  reg cpl_status_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_valid_s1 <= 1'b0;
    end else begin
      cpl_valid_s1 <= cpl_fire;
    end
  end

  always @(posedge clk) begin
    if (cpl_fire) begin
      cpl_tag_s1 <= prog_cpl_tag;
      cpl_ppa_s1 <= prog_cpl_ppa;
      cpl_status_s1 <= prog_cpl_status;
    end
  end

  // Qualify the completion
  // The lookup misses the state write of the completion one stage ahead, so
  // a duplicate of that tag is caught by comparing with it.
  reg acted_valid;
  reg [BZA_PTAG_W-1:0] acted_tag;
  wire [BZA_GROUP_W-1:0] cpl_group = owner_data[BZA_GROUP_W-1:0];
  wire cpl_act = cpl_valid_s1 && !pw_freeze;
  wire cpl_repeat = acted_valid && (acted_tag == cpl_tag_s1);
  wire cpl_live = cpl_act && (sm_pt_lookup_state == BZA_ENT_PROGRAMMING) && !cpl_repeat;
  wire cpl_stale = cpl_act && !cpl_live;
  wire cpl_pass = cpl_live && (cpl_status_s1 == BZA_PROG_PASS);
  wire cpl_fail = cpl_live && (cpl_status_s1 == BZA_PROG_FAIL);
  assign cpl_slot = owner_data[OWNER_W-1-:BZA_SLOT_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acted_valid <= 1'b0;
      acted_tag   <= {BZA_PTAG_W{1'b0}};
    end else begin
      acted_valid <= cpl_live;
      acted_tag   <= cpl_tag_s1;
    end
  end

  // Decide the slot outcome
  wire [BZA_COUNT_W-1:0] slot_outstanding;
  wire [BZA_RETRY_W-1:0] slot_fails;
  wire slot_aborting;
  wire slot_open;
  wire over_limit = (slot_fails >= cr_retry_limit);
  wire cpl_reissue = cpl_fail && !slot_aborting && !over_limit;
  wire cpl_abort = cpl_fail && !slot_aborting && over_limit;
  wire cpl_dec = cpl_pass || (cpl_fail && !cpl_reissue);
  wire cpl_done = cpl_pass && !slot_aborting && !slot_open &&
      (slot_outstanding == {{(BZA_COUNT_W - 1) {1'b0}}, 1'b1});

  assign pt_sm_cpl_valid = cpl_live;
  assign pt_sm_cpl_tag = cpl_tag_s1;
  assign pt_sm_cpl_pass = (cpl_status_s1 == BZA_PROG_PASS);
  assign info_read = cpl_reissue;

  // Per-slot counters and flags
  bza_pt_slots u_slots (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_valid(in_alloc_valid),
      .alloc_slot(in_alloc_slot),
      .issue_inc(job_fire),
      .issue_dec(reissue_drop),
      .issue_slot(use_reissue ? reissue_slot : job_slot),
      .close_valid(job_pop),
      .close_slot(job_slot),
      .cpl_dec(cpl_dec),
      .cpl_fail(cpl_fail),
      .cpl_abort(cpl_abort),
      .cpl_slot(cpl_slot),
      .cpl_outstanding(slot_outstanding),
      .cpl_fails(slot_fails),
      .cpl_aborting(slot_aborting),
      .cpl_open(slot_open),
      .reissue_slot(reissue_slot),
      .reissue_aborting(reissue_aborting),
      .job_slot(job_slot),
      .job_aborting(job_aborting),
      .take_valid(cs_pt_rollback_take_valid),
      .take_slot(cs_pt_rollback_take_slot),
      .rollback_vec(pt_rollback_vec)
  );

  // Queue the reissue
  reg [ BZA_SLOT_W-1:0] reissue_slot_s2;
  reg [ BZA_PTAG_W-1:0] reissue_tag_s2;
  reg [BZA_GROUP_W-1:0] reissue_group_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reissue_valid_s2 <= 1'b0;
    end else begin
      reissue_valid_s2 <= cpl_reissue;
    end
  end

  always @(posedge clk) begin
    if (cpl_reissue) begin
      reissue_slot_s2  <= cpl_slot;
      reissue_tag_s2   <= cpl_tag_s1;
      reissue_group_s2 <= cpl_group;
    end
  end

  assign reissue_push = reissue_valid_s2 && !pw_freeze;
  assign reissue_in = {
    reissue_slot_s2,
    reissue_tag_s2,
    info_data[INFO_W-1-:BZA_CHUNK_W],
    reissue_group_s2,
    reissue_tag_s2[1:0],
    info_data[BZA_HTAG_W-1:0]
  };

  // Retire queue
  bza_pt_retire u_retire (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(cpl_fail),
      .push_ppa(cpl_ppa_s1),
      .used(retire_used),
      .retire_cnt(pt_retire_cnt),
      .retire_ppas(pt_retire_ppas),
      .take_valid(cs_pt_retire_take_valid),
      .take_cnt(cs_pt_retire_take_cnt),
      .pop_valid(jw_pt_retire_pop_valid),
      .pop_cnt(jw_pt_retire_pop_cnt)
  );

  // Event pulses
  reg done_q;
  reg [BZA_SLOT_W-1:0] done_slot_q;
  reg abort_q;
  reg [BZA_SLOT_W-1:0] abort_slot_q;
  reg err_q;
  reg [BZA_PTAG_W-1:0] err_tag_q;
  reg fail_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= 1'b0;
      done_slot_q <= {BZA_SLOT_W{1'b0}};
      abort_q <= 1'b0;
      abort_slot_q <= {BZA_SLOT_W{1'b0}};
      err_q <= 1'b0;
      err_tag_q <= {BZA_PTAG_W{1'b0}};
      fail_q <= 1'b0;
    end else begin
      done_q  <= cpl_done;
      abort_q <= cpl_abort;
      err_q   <= cpl_stale;
      fail_q  <= cpl_fail;
      if (cpl_done) begin
        done_slot_q <= cpl_slot;
      end
      if (cpl_abort) begin
        abort_slot_q <= cpl_slot;
      end
      if (cpl_stale) begin
        err_tag_q <= cpl_tag_s1;
      end
    end
  end

  assign pt_rl_done_valid = done_q;
  assign pt_rl_done_slot = done_slot_q;
  assign pt_rl_abort_valid = abort_q;
  assign pt_rl_abort_slot = abort_slot_q;
  assign pt_err_tag = err_q;
  assign pt_err_tag_value = err_tag_q;
  assign pt_cnt_prog_fail = fail_q;
  assign pt_cnt_retire = fail_q;
  assign pt_cnt_abort = abort_q;

endmodule
