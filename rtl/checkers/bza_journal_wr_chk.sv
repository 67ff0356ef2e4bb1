// Journal writer checker

module bza_journal_wr_chk (
    clk,
    rst_n,
    jw_sm_new_rd_valid,
    sm_jw_new_rd_ready,
    jw_sm_new_rd_row,
    sm_jw_new_rd_data_valid,
    jw_aw_valid,
    ax_jw_aw_ready,
    jw_aw_addr,
    jw_aw_len,
    jw_w_valid,
    ax_jw_w_ready,
    jw_w_data,
    jw_w_last,
    ax_jw_b_valid,
    jw_rl_durable_valid,
    jw_cpl_valid,
    ca_jw_cpl_ready,
    jw_cpl_tag,
    jw_cpl_status,
    jw_ap_valid,
    jw_ap_seq,
    cr_head_seq,
    cr_init,
    rp_init_valid,
    rp_stop_seq,
    jw_durable_seq,
    jw_fatal,
    cs_jw_valid,
    recq_in_ready,
    recq_out_valid,
    push_valid,
    push_burst_end,
    wq_in_ready,
    awq_in_ready,
    cpl_push,
    cplq_in_ready,
    job_push,
    jobq_in_ready,
    durable_q,
    durable_seq_q,
    jw_rel_valid,
    ra_jw_rel_ready,
    jw_rel_ppa,
    jw_rel_reason,
    jw_rel_seq,
    ra_jw_rel_held,
    jw_rel_hold,
    jw_rel_hold_seq,
    jw_pt_retire_pop_valid,
    jw_pt_retire_pop_cnt,
    jw_slot_free_valid,
    pw_freeze,
    jw_idle,
    jw_summary_done,
    jw_cs_ready,
    cr_fatal,
    halt,
    jw_stopped
);

  `include "bza_params.vh"
  `include "bza_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic jw_sm_new_rd_valid;
  input logic sm_jw_new_rd_ready;
  input logic [BZA_ROW_W-1:0] jw_sm_new_rd_row;
  input logic sm_jw_new_rd_data_valid;
  input logic jw_aw_valid;
  input logic ax_jw_aw_ready;
  input logic [BZA_AXI_ADDR_W-1:0] jw_aw_addr;
  input logic [BZA_AXI_LEN_W-1:0] jw_aw_len;
  input logic jw_w_valid;
  input logic ax_jw_w_ready;
  input logic [BZA_AXI_DATA_W-1:0] jw_w_data;
  input logic jw_w_last;
  input logic ax_jw_b_valid;
  input logic jw_rl_durable_valid;
  input logic jw_cpl_valid;
  input logic ca_jw_cpl_ready;
  input logic [BZA_HTAG_W-1:0] jw_cpl_tag;
  input logic [2:0] jw_cpl_status;
  input logic jw_ap_valid;
  input logic [BZA_SEQ_W-1:0] jw_ap_seq;
  input logic [BZA_SEQ_W-1:0] cr_head_seq;
  input logic cr_init;
  input logic rp_init_valid;
  input logic [BZA_SEQ_W-1:0] rp_stop_seq;
  input logic [BZA_SEQ_W-1:0] jw_durable_seq;
  input logic jw_fatal;
  input logic cs_jw_valid;
  input logic recq_in_ready;
  input logic recq_out_valid;
  input logic push_valid;
  input logic push_burst_end;
  input logic wq_in_ready;
  input logic awq_in_ready;
  input logic cpl_push;
  input logic cplq_in_ready;
  input logic job_push;
  input logic jobq_in_ready;
  input logic durable_q;
  input logic [BZA_SEQ_W-1:0] durable_seq_q;
  input logic jw_rel_valid;
  input logic ra_jw_rel_ready;
  input logic [BZA_PPA_W-1:0] jw_rel_ppa;
  input logic [2:0] jw_rel_reason;
  input logic [BZA_SEQ_W-1:0] jw_rel_seq;
  input logic ra_jw_rel_held;
  input logic jw_rel_hold;
  input logic [BZA_SEQ_W-1:0] jw_rel_hold_seq;
  input logic jw_pt_retire_pop_valid;
  input logic [3:0] jw_pt_retire_pop_cnt;
  input logic jw_slot_free_valid;
  input logic pw_freeze;
  input logic jw_idle;
  input logic jw_summary_done;
  input logic jw_cs_ready;
  input logic cr_fatal;
  input logic halt;
  input logic jw_stopped;

  localparam int AW_SLOTS = 64;

  // Held requests
  row_read_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      jw_sm_new_rd_valid && !sm_jw_new_rd_ready |=> jw_sm_new_rd_valid && $stable(
      jw_sm_new_rd_row
  ))
  else $error("new-PPA read withdrawn or changed before it was taken");

  aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      jw_aw_valid && !ax_jw_aw_ready |=> (jw_aw_valid && $stable(
      {jw_aw_addr, jw_aw_len}
  )) || halt)
  else $error("AW withdrawn or changed before it was taken");

  w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      jw_w_valid && !ax_jw_w_ready |=> jw_w_valid && $stable(
      {jw_w_data, jw_w_last}
  ))
  else $error("W withdrawn or changed before it was taken");

  completion_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      jw_cpl_valid && !ca_jw_cpl_ready |=> jw_cpl_valid && $stable(
      {jw_cpl_tag, jw_cpl_status}
  ))
  else $error("completion withdrawn or changed before it was taken");

  row_data_follows_read :
  assert property (@(posedge clk) disable iff (!rst_n) sm_jw_new_rd_data_valid |-> $past(
      jw_sm_new_rd_valid && sm_jw_new_rd_ready
  ))
  else $error("new-PPA data without a read the cycle before");

  // Burst shape
  burst_inside_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
      jw_aw_valid |-> jw_aw_len < 16 && int'(jw_aw_addr[11:4]) + int'(jw_aw_len) < 256 &&
      jw_aw_addr[3:0] == 4'h0)
  else
    $error(
        "journal burst at %h length %0d crosses 4 KiB or exceeds 16 beats",
        jw_aw_addr,
        jw_aw_len + 1
    );

  // W beats against AW lengths
  logic [BZA_AXI_LEN_W-1:0] aw_lens[AW_SLOTS];
  logic [6:0] aw_wr;
  logic [6:0] aw_rd;
  logic [BZA_AXI_LEN_W:0] w_beats;
  wire aw_fire = jw_aw_valid && ax_jw_aw_ready;
  wire w_fire = jw_w_valid && ax_jw_w_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_wr   <= '0;
      aw_rd   <= '0;
      w_beats <= '0;
    end else begin
      if (aw_fire) begin
        aw_lens[aw_wr[5:0]] <= jw_aw_len;
        aw_wr <= aw_wr + 1'b1;
      end
      if (w_fire) begin
        w_beats <= jw_w_last ? '0 : w_beats + 1'b1;
        if (jw_w_last) aw_rd <= aw_rd + 1'b1;
      end
    end
  end

  w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) w_fire |-> aw_wr != aw_rd)
  else $error("W beat without an outstanding AW");

  w_last_matches_len :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_fire |-> jw_w_last == (w_beats == {1'b0, aw_lens[aw_rd[5:0]]}))
  else $error("W last after %0d beats, AW length %0d", w_beats + 1, aw_lens[aw_rd[5:0]] + 1);

  wire [6:0] aw_ahead = aw_wr - aw_rd;

  aw_ahead_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) aw_ahead <= 7'(AW_SLOTS))
  else $error("more AW bursts ahead of W than the checker tracks");

  // Queues never refuse a push
  // The apply backlog limit keeps a free record entry behind every offer
  record_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) cs_jw_valid |-> recq_in_ready)
  else $error("record offered with the record queue full");

  write_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_valid |-> wq_in_ready && (!push_burst_end || awq_in_ready))
  else $error("write or burst queue overflow");

  completion_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_push |-> cplq_in_ready)
  else $error("completion queue overflow");

  job_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) job_push |-> jobq_in_ready)
  else $error("release job queue overflow");

  response_has_record :
  assert property (@(posedge clk) disable iff (!rst_n) ax_jw_b_valid |-> recq_out_valid)
  else $error("write response with no record in flight");

  // Durable sequence numbers rise by exactly one
  logic [BZA_SEQ_W-1:0] last_durable;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) last_durable <= '1;
    else if (rp_init_valid) last_durable <= rp_stop_seq - 1'b1;
    else if (cr_init) last_durable <= cr_head_seq - 1'b1;
    else if (durable_q) last_durable <= durable_seq_q;
  end

  durable_seq_steps_by_one :
  assert property (@(posedge clk) disable iff (!rst_n) durable_q && !$past(
      cr_init || rp_init_valid
  ) |-> durable_seq_q == last_durable + 1'b1)
  else $error("durable sequence %0d after %0d", durable_seq_q, last_durable);

  durable_seq_published :
  assert property (@(posedge clk) disable iff (!rst_n) jw_ap_valid |-> jw_durable_seq == jw_ap_seq)
  else $error("durable sequence register lags the durable record");

  // Releases and frees
  release_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      jw_rel_valid && !ra_jw_rel_ready && !pw_freeze |=> jw_rel_valid && $stable(
      {jw_rel_ppa, jw_rel_reason, jw_rel_seq}
  ) || pw_freeze)
  else $error("release withdrawn or changed before it was taken");

  release_reason_of_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      jw_rel_valid |-> (jw_rel_reason == BZA_REL_RETIRED || jw_rel_reason == BZA_REL_ROLLED_BACK) &&
      jw_rel_ppa != BZA_PPA_NONE && jw_rel_seq <= jw_durable_seq)
  else $error("release of %h reason %0d for record %0d", jw_rel_ppa, jw_rel_reason, jw_rel_seq);

  retire_pop_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      jw_pt_retire_pop_valid |-> jw_pt_retire_pop_cnt != 0 && int'(jw_pt_retire_pop_cnt) <= BZA_RETIRE_DEPTH)
  else $error("retire pop of %0d entries", jw_pt_retire_pop_cnt);

  // Nothing new leaves after the freeze
  frozen_outputs_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      pw_freeze |-> !jw_rel_valid && !jw_slot_free_valid && !job_push && !cpl_push)
  else $error("release, slot free or completion after the freeze");

  summary_done_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) jw_summary_done |=> jw_summary_done)
  else $error("summary done cleared without reset");

  summary_done_not_after_fatal :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(jw_summary_done) |-> !$past(jw_fatal))
  else $error("summary reported done after a write error");

  idle_means_no_record :
  assert property (@(posedge clk) disable iff (!rst_n) jw_idle |-> !ax_jw_b_valid)
  else $error("write response while no record is in flight");

  // Nothing becomes durable once fatal
  fatal_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) jw_fatal |=> jw_fatal)
  else $error("fatal cleared without reset");

  fatal_stops_durability :
  assert property (@(posedge clk) disable iff (!rst_n) jw_fatal || $past(
      cr_fatal
  ) |-> !jw_ap_valid && !jw_rl_durable_valid)
  else $error("record made durable after a fatal error");

  // Take and write nothing new once any unit is fatal
  fatal_takes_no_record :
  assert property (@(posedge clk) disable iff (!rst_n) cr_fatal |-> halt && !jw_cs_ready)
  else $error("record taken after a fatal error");

  fatal_starts_no_burst :
  assert property (@(posedge clk) disable iff (!rst_n) halt |-> !jw_aw_valid)
  else $error("journal burst offered after a fatal error");

  stopped_is_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) jw_stopped |-> !jw_aw_valid && !jw_w_valid)
  else $error("journal writer reported stopped with a burst still to send");

  stopped_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) jw_stopped |=> jw_stopped)
  else $error("journal writer stopped state cleared without reset");

  // Hold the pointer until the port takes every release
  // An older record whose last releases still wait at the port may hold it
  // while the next job offers its own.
  release_offer_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      jw_rel_valid && !pw_freeze |-> jw_rel_hold && (jw_rel_hold_seq <= jw_rel_seq))
  else $error("release offered for a record the pointer does not wait at");

  release_output_held :
  assert property (@(posedge clk) disable iff (!rst_n) ra_jw_rel_held && !pw_freeze |-> jw_rel_hold)
  else $error("pointer hold dropped while a release waits at the port");

endmodule

bind bza_journal_wr bza_journal_wr_chk u_journal_wr_chk (.*);
