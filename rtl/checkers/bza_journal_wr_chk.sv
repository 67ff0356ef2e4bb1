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
    jw_durable_seq,
    jw_fatal,
    cs_jw_valid,
    recq_in_ready,
    recq_out_valid,
    beat_push,
    burst_end,
    wq_in_ready,
    awq_in_ready,
    durable_commit_q,
    cplq_in_ready
);

  `include "bza_params.vh"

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
  input logic [BZA_SEQ_W-1:0] jw_durable_seq;
  input logic jw_fatal;
  input logic cs_jw_valid;
  input logic recq_in_ready;
  input logic recq_out_valid;
  input logic beat_push;
  input logic burst_end;
  input logic wq_in_ready;
  input logic awq_in_ready;
  input logic durable_commit_q;
  input logic cplq_in_ready;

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
      jw_aw_valid && !ax_jw_aw_ready |=> jw_aw_valid && $stable(
      {jw_aw_addr, jw_aw_len}
  ))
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

  aw_ahead_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) int'(7'(aw_wr - aw_rd)) <= AW_SLOTS)
  else $error("more AW bursts ahead of W than the checker tracks");

  // Queues never refuse a push
  // The apply backlog limit keeps a free record entry behind every offer
  record_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) cs_jw_valid |-> recq_in_ready)
  else $error("record offered with the record queue full");

  write_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_push |-> wq_in_ready && (!burst_end || awq_in_ready))
  else $error("write or burst queue overflow");

  completion_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) durable_commit_q |-> cplq_in_ready)
  else $error("completion queue overflow");

  response_has_record :
  assert property (@(posedge clk) disable iff (!rst_n) ax_jw_b_valid |-> recq_out_valid)
  else $error("write response with no record in flight");

  // Durable sequence numbers rise by exactly one
  logic [BZA_SEQ_W-1:0] last_durable;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) last_durable <= '1;
    else if (cr_init) last_durable <= cr_head_seq - 1'b1;
    else if (jw_ap_valid) last_durable <= jw_ap_seq;
  end

  durable_seq_steps_by_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      jw_ap_valid && !cr_init |-> jw_ap_seq == last_durable + 1'b1)
  else $error("durable sequence %0d after %0d", jw_ap_seq, last_durable);

  durable_seq_published :
  assert property (@(posedge clk) disable iff (!rst_n) jw_ap_valid |-> jw_durable_seq == jw_ap_seq)
  else $error("durable sequence register lags the durable record");

  // Nothing becomes durable once fatal
  fatal_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) jw_fatal |=> jw_fatal)
  else $error("fatal cleared without reset");

  fatal_stops_durability :
  assert property (@(posedge clk) disable iff (!rst_n)
      jw_fatal |-> !jw_ap_valid && !jw_rl_durable_valid)
  else $error("record made durable after a write error");

endmodule

bind bza_journal_wr bza_journal_wr_chk u_journal_wr_chk (.*);
