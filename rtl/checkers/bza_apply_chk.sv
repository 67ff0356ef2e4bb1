// Apply engine checker

module bza_apply_chk (
    input logic clk,
    input logic rst_n,
    input logic jw_ap_valid,
    input logic [1:0] jw_ap_type,
    input logic [31:0] jw_ap_mask,
    input logic [63:0] jw_ap_seq,
    input logic ap_rl_valid,
    input logic rl_ap_ready,
    input logic ap_rl_unlock,
    input logic ap_rl_gc,
    input logic [5:0] ap_rl_slot,
    input logic [26:0] ap_rl_chunk,
    input logic [31:0] ap_rl_mask,
    input logic [2:0] ap_rl_win,
    input logic rl_ap_rsp_valid,
    input logic [2:0] rl_ap_rsp_win,
    input logic ap_sm_new_rd_valid,
    input logic sm_ap_new_rd_ready,
    input logic [8:0] ap_sm_new_rd_row,
    input logic sm_ap_new_rd_data_valid,
    input logic ap_sm_old_rd_valid,
    input logic sm_ap_old_rd_data_valid,
    input logic ap_aw_valid,
    input logic ax_ap_aw_ready,
    input logic [39:0] ap_aw_addr,
    input logic [7:0] ap_aw_len,
    input logic ap_w_valid,
    input logic ax_ap_w_ready,
    input logic [127:0] ap_w_data,
    input logic [15:0] ap_w_strb,
    input logic ap_w_last,
    input logic ax_ap_b_valid,
    input logic ap_ar_valid,
    input logic ax_ap_ar_ready,
    input logic [39:0] ap_ar_addr,
    input logic [7:0] ap_ar_len,
    input logic [3:0] ap_ar_rtag,
    input logic ax_ap_r_valid,
    input logic ap_rel_valid,
    input logic ra_ap_rel_ready,
    input logic ra_ap_rel_held,
    input logic [31:0] ap_rel_ppa,
    input logic [2:0] ap_rel_reason,
    input logic [63:0] ap_rel_seq,
    input logic ap_gc_rsp_valid,
    input logic gc_rsp_ready,
    input logic [7:0] ap_gc_rsp_tag,
    input logic [1:0] ap_gc_rsp_result,
    input logic cs_gc_err_valid,
    input logic ap_cs_gc_err_ready,
    input logic [7:0] cs_gc_err_tag,
    input logic ap_err_gc,
    input logic [7:0] ap_err_gc_tag,
    input logic cr_gc_logged,
    input logic log_wait,
    input logic pw_freeze,
    input logic ap_idle,
    input logic ap_fatal,
    input logic gc_beat,
    input logic ap_row_free_valid,
    input logic ap_slot_free_valid,
    input logic ap_applied_valid,
    input logic [63:0] ap_applied_seq,
    input logic ap_paused,
    input logic queue_in_ready,
    input logic grant_in_ready,
    input logic cq_in_ready,
    input logic cq_push,
    input logic lock_granted,
    input logic lock_wait,
    input logic w_in_ready,
    input logic w_push,
    input logic rwait,
    input logic [3:0] cq_count,
    input logic [3:0] ok_count,
    input logic cr_fatal,
    input logic halt,
    input logic read_error,
    input logic grant_valid,
    input logic grant_ready,
    input logic ap_stopped
);

  localparam logic [31:0] PPA_NONE = 32'hFFFF_FFFF;
  localparam logic [1:0] REC_COMMIT = 2'd1;
  localparam logic [1:0] REC_GC = 2'd2;
  localparam logic [1:0] GC_ERROR = 2'd2;
  localparam int WINDOWS = 8;
  localparam int SEQ_TRACK = 32;

  // The disable condition samples rst_n on the clock
  /* verilator lint_off SYNCASYNCNET */
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  // Handshake stability
  a_rl_stable :
  assert property (ap_rl_valid && !rl_ap_ready |=> ap_rl_valid && $stable(
      {ap_rl_unlock, ap_rl_gc, ap_rl_slot, ap_rl_chunk, ap_rl_mask, ap_rl_win}
  ));
  a_new_rd_stable :
  assert property (ap_sm_new_rd_valid && !sm_ap_new_rd_ready |=> ap_sm_new_rd_valid && $stable(
      ap_sm_new_rd_row
  ));
  a_aw_stable :
  assert property (ap_aw_valid && !ax_ap_aw_ready |=> (ap_aw_valid && $stable(
      {ap_aw_addr, ap_aw_len}
  )) || halt);
  a_w_stable :
  assert property (ap_w_valid && !ax_ap_w_ready |=> ap_w_valid && $stable(
      {ap_w_data, ap_w_strb, ap_w_last}
  ));
  a_ar_stable :
  assert property (ap_ar_valid && !ax_ap_ar_ready |=> (ap_ar_valid && $stable(
      {ap_ar_addr, ap_ar_len, ap_ar_rtag}
  )) || halt);
  a_rel_stable :
  assert property (ap_rel_valid && !ra_ap_rel_ready |=> ap_rel_valid && $stable(
      {ap_rel_ppa, ap_rel_reason, ap_rel_seq}
  ));
  a_gc_rsp_stable :
  assert property (ap_gc_rsp_valid && !gc_rsp_ready |=> ap_gc_rsp_valid && $stable(
      {ap_gc_rsp_tag, ap_gc_rsp_result}
  ));

  // Read data returns one cycle after the request
  a_new_data_timing :
  assert property (ap_sm_new_rd_valid && sm_ap_new_rd_ready |=> sm_ap_new_rd_data_valid);
  a_old_data_timing :
  assert property (ap_sm_old_rd_valid |=> sm_ap_old_rd_data_valid);

  // Queue overflow
  a_queue_no_overflow :
  assert property (jw_ap_valid |-> queue_in_ready);
  a_grant_no_overflow :
  assert property (lock_granted |-> grant_in_ready);
  a_cq_no_overflow :
  assert property (cq_push |-> cq_in_ready);
  a_w_no_overflow :
  assert property (w_push |-> w_in_ready);

  // Record types
  a_record_type :
  assert property (jw_ap_valid |-> jw_ap_type == REC_COMMIT || jw_ap_type == REC_GC);
  a_gc_one_mu :
  assert property (jw_ap_valid && jw_ap_type == REC_GC |-> $onehot(jw_ap_mask));
  a_gc_lock_one_mu :
  assert property (ap_rl_valid && !ap_rl_unlock && ap_rl_gc |-> $onehot(ap_rl_mask));
  a_gc_result_known :
  assert property (ap_gc_rsp_valid |-> ap_gc_rsp_result != 2'd3);

  // Releases
  a_release_mapped :
  assert property (ap_rel_valid |-> ap_rel_ppa != PPA_NONE);
  a_release_reason :
  assert property (ap_rel_valid |-> ap_rel_reason == 3'd0 || ap_rel_reason == 3'd3
      || ap_rel_reason == 3'd4);

  // Nothing new after the freeze
  a_no_release_after_freeze :
  assert property ($rose(ap_rel_valid) |-> !$past(pw_freeze));
  a_no_gc_response_after_freeze :
  assert property (ap_gc_rsp_valid && !$past(
      ap_gc_rsp_valid && !gc_rsp_ready
  ) |-> !$past(
      pw_freeze
  ));
  a_no_error_take_after_freeze :
  assert property (pw_freeze |-> !ap_cs_gc_err_ready);
  a_error_logged :
  assert property (cs_gc_err_valid && ap_cs_gc_err_ready |=> ap_err_gc && log_wait
      && ap_err_gc_tag == $past(
      cs_gc_err_tag
  ));
  a_error_after_log :
  assert property (ap_gc_rsp_valid && ap_gc_rsp_result == GC_ERROR && !$past(
      ap_gc_rsp_valid && !gc_rsp_ready
  ) |-> $past(
      log_wait && cr_gc_logged
  ));
  a_error_answered :
  assert property (log_wait && cr_gc_logged && !pw_freeze |=> ap_gc_rsp_valid
      && ap_gc_rsp_result == GC_ERROR && ap_gc_rsp_tag == ap_err_gc_tag);
  // The log settles a GC error within its event queue's drain time
  a_error_settles :
  assert property (ap_err_gc |-> ##[1:40] !log_wait);

  // Idle means nothing on any request port
  a_idle_quiet :
  assert property (ap_idle |-> !ap_rl_valid && !ap_aw_valid && !ap_w_valid && !ap_ar_valid
      && !ap_sm_new_rd_valid);
  a_fatal_sticky :
  assert property (ap_fatal |=> ap_fatal);
  a_fatal_no_new_window :
  assert property (halt && !(ap_rl_valid && !ap_rl_unlock) |=> !(ap_rl_valid && !ap_rl_unlock));

  // Start and issue nothing once any unit is fatal
  a_fatal_halts :
  assert property (cr_fatal |-> halt);
  a_halt_no_start :
  assert property (halt |-> !(grant_valid && grant_ready));
  a_halt_no_burst :
  assert property (halt |-> !ap_aw_valid && !ap_ar_valid);
  a_failed_read_not_written :
  assert property (read_error |-> !cq_push);
  a_stopped_quiet :
  assert property (ap_stopped |-> !ap_aw_valid && !ap_ar_valid && !rwait);
  a_stopped_sticky :
  assert property (ap_stopped |=> ap_stopped);

  // A GC beat never meets a commit beat
  a_gc_beat_alone :
  assert property (!(gc_beat && w_push));

  // Responses only when expected
  a_lock_response_expected :
  assert property (rl_ap_rsp_valid |-> lock_wait);
  a_read_data_expected :
  assert property (ax_ap_r_valid |-> rwait);
  a_write_response_expected :
  assert property (ax_ap_b_valid |-> cq_count > ok_count);

  // Paused means no lock request
  a_paused_quiet :
  assert property (ap_paused |-> !(ap_rl_valid && !ap_rl_unlock));

  // Completion steps never overlap
  a_completion_steps :
  assert property (!(ap_row_free_valid && ap_slot_free_valid)
      && !(ap_slot_free_valid && ap_applied_valid));

  // Window index bookkeeping
  logic [WINDOWS-1:0] window_busy;
  logic [3:0] window_count;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_busy <= '0;
    end else begin
      if (lock_granted) begin
        window_busy[rl_ap_rsp_win] <= 1'b1;
      end
      if (ap_rl_valid && rl_ap_ready && ap_rl_unlock) begin
        window_busy[ap_rl_win] <= 1'b0;
      end
    end
  end
  assign window_count = 4'($countones(window_busy));

  a_grant_free_window :
  assert property (lock_granted |-> !window_busy[rl_ap_rsp_win]);
  a_unlock_held_window :
  assert property (ap_rl_valid && ap_rl_unlock |-> window_busy[ap_rl_win]);
  a_inflight_limit :
  assert property (window_count <= 4'(WINDOWS));

  // In-order completion against the record order
  logic [63:0] seq_track[SEQ_TRACK];
  logic [ 4:0] seq_head;
  logic [ 4:0] seq_tail;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_head <= '0;
      seq_tail <= '0;
    end else begin
      if (jw_ap_valid) begin
        seq_track[seq_tail] <= jw_ap_seq;
        seq_tail <= seq_tail + 1'b1;
      end
      if (ap_applied_valid) begin
        seq_head <= seq_head + 1'b1;
      end
    end
  end

  a_applied_in_order :
  assert property (ap_applied_valid |-> seq_head != seq_tail
      && ap_applied_seq == seq_track[seq_head] + 64'd1);
  // A release offered before the freeze may wait while later records finish.
  a_release_current_record :
  assert property (ap_rel_valid && !pw_freeze |-> seq_head != seq_tail
      && ap_rel_seq == seq_track[seq_head]);

  // Pass a record only after the port has taken its releases
  a_applied_after_releases :
  assert property (ap_applied_valid && !pw_freeze |-> !ap_rel_valid && !ra_ap_rel_held);

  // Supply owed write data
  // A burst whose address the memory port took gets its W beats with gaps of
  // at most two cycles. The bound holds while the shadow map keeps its own
  // guarantee of refusing a new-PPA read at most one cycle in a row, so a
  // gap in which a unit testbench refused longer is not judged.
  int   w_owed;
  int   w_starved;
  logic new_refused;
  logic sm_kept;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_owed <= 0;
      w_starved <= 0;
      new_refused <= 1'b0;
      sm_kept <= 1'b1;
    end else begin
      w_owed <= w_owed + int'(ap_aw_valid && ax_ap_aw_ready)
          - int'(ap_w_valid && ax_ap_w_ready && ap_w_last);
      w_starved <= (w_owed == 0 || ap_w_valid) ? 0 : w_starved + 1;
      new_refused <= ap_sm_new_rd_valid && !sm_ap_new_rd_ready;
      if (new_refused && ap_sm_new_rd_valid && !sm_ap_new_rd_ready) begin
        sm_kept <= 1'b0;
      end else if (w_owed == 0 || ap_w_valid) begin
        sm_kept <= 1'b1;
      end
    end
  end

  a_w_supply_gap :
  assert property (w_starved <= 2 || !sm_kept);

endmodule

bind bza_apply bza_apply_chk u_apply_chk (
    .clk(clk),
    .rst_n(rst_n),
    .jw_ap_valid(jw_ap_valid),
    .jw_ap_type(jw_ap_type),
    .jw_ap_mask(jw_ap_mask),
    .jw_ap_seq(jw_ap_seq),
    .ap_rl_valid(ap_rl_valid),
    .rl_ap_ready(rl_ap_ready),
    .ap_rl_unlock(ap_rl_unlock),
    .ap_rl_gc(ap_rl_gc),
    .ap_rl_slot(ap_rl_slot),
    .ap_rl_chunk(ap_rl_chunk),
    .ap_rl_mask(ap_rl_mask),
    .ap_rl_win(ap_rl_win),
    .rl_ap_rsp_valid(rl_ap_rsp_valid),
    .rl_ap_rsp_win(rl_ap_rsp_win),
    .ap_sm_new_rd_valid(ap_sm_new_rd_valid),
    .sm_ap_new_rd_ready(sm_ap_new_rd_ready),
    .ap_sm_new_rd_row(ap_sm_new_rd_row),
    .sm_ap_new_rd_data_valid(sm_ap_new_rd_data_valid),
    .ap_sm_old_rd_valid(ap_sm_old_rd_valid),
    .sm_ap_old_rd_data_valid(sm_ap_old_rd_data_valid),
    .ap_aw_valid(ap_aw_valid),
    .ax_ap_aw_ready(ax_ap_aw_ready),
    .ap_aw_addr(ap_aw_addr),
    .ap_aw_len(ap_aw_len),
    .ap_w_valid(ap_w_valid),
    .ax_ap_w_ready(ax_ap_w_ready),
    .ap_w_data(ap_w_data),
    .ap_w_strb(ap_w_strb),
    .ap_w_last(ap_w_last),
    .ax_ap_b_valid(ax_ap_b_valid),
    .ap_ar_valid(ap_ar_valid),
    .ax_ap_ar_ready(ax_ap_ar_ready),
    .ap_ar_addr(ap_ar_addr),
    .ap_ar_len(ap_ar_len),
    .ap_ar_rtag(ap_ar_rtag),
    .ax_ap_r_valid(ax_ap_r_valid),
    .ap_rel_valid(ap_rel_valid),
    .ra_ap_rel_ready(ra_ap_rel_ready),
    .ra_ap_rel_held(ra_ap_rel_held),
    .ap_rel_ppa(ap_rel_ppa),
    .ap_rel_reason(ap_rel_reason),
    .ap_rel_seq(ap_rel_seq),
    .ap_gc_rsp_valid(ap_gc_rsp_valid),
    .gc_rsp_ready(gc_rsp_ready),
    .ap_gc_rsp_tag(ap_gc_rsp_tag),
    .ap_gc_rsp_result(ap_gc_rsp_result),
    .cs_gc_err_valid(cs_gc_err_valid),
    .ap_cs_gc_err_ready(ap_cs_gc_err_ready),
    .cs_gc_err_tag(cs_gc_err_tag),
    .ap_err_gc(ap_err_gc),
    .ap_err_gc_tag(ap_err_gc_tag),
    .cr_gc_logged(cr_gc_logged),
    .log_wait(log_wait),
    .pw_freeze(pw_freeze),
    .ap_idle(ap_idle),
    .ap_fatal(ap_fatal),
    .gc_beat(u_issue.gc_beat),
    .ap_row_free_valid(ap_row_free_valid),
    .ap_slot_free_valid(ap_slot_free_valid),
    .ap_applied_valid(ap_applied_valid),
    .ap_applied_seq(ap_applied_seq),
    .ap_paused(ap_paused),
    .queue_in_ready(queue_in_ready),
    .grant_in_ready(grant_in_ready),
    .cq_in_ready(cq_in_ready),
    .cq_push(cq_push),
    .lock_granted(lock_granted),
    .lock_wait(lock_wait),
    .w_in_ready(u_issue.w_in_ready),
    .w_push(u_issue.s1_valid),
    .rwait(u_issue.state == 4'd5),
    .cq_count(cq_count),
    .cr_fatal(cr_fatal),
    .halt(halt),
    .read_error(read_error),
    .grant_valid(grant_valid),
    .grant_ready(grant_ready),
    .ap_stopped(ap_stopped),
    .ok_count(u_complete.ok_count)
);
