// L2P reader checker

module bza_l2p_read_chk (
    clk,
    rst_n,
    rd_in_ready,
    in_alloc_valid,
    rd_pf_ready,
    rd_rl_valid,
    rl_rd_ready,
    rd_rl_unlock,
    rd_rl_class,
    rd_rl_slot,
    rd_rl_chunk,
    rd_rl_mask,
    rd_rl_lock,
    rl_rd_rsp_valid,
    rl_rd_rsp_grant,
    rl_rd_rsp_lock,
    rd_ar_valid,
    ax_rd_ar_ready,
    rd_ar_addr,
    rd_ar_len,
    rd_ar_rtag,
    ax_rd_r_valid,
    ax_rd_r_rtag,
    rd_cpl_valid,
    ca_rd_cpl_ready,
    rd_cpl_tag,
    rd_cpl_status,
    rd_cpl_ppas,
    rd_cpl_mask,
    rd_cpl_last,
    rd_sm_old_wr_valid,
    pf_lock_state,
    host_lock_state,
    host_done,
    done_in_ready,
    side_valid,
    cpl_in_ready
);

  `include "bza_params.vh"

  input logic clk;
  input logic rst_n;
  input logic rd_in_ready;
  input logic in_alloc_valid;
  input logic rd_pf_ready;
  input logic rd_rl_valid;
  input logic rl_rd_ready;
  input logic rd_rl_unlock;
  input logic rd_rl_class;
  input logic [BZA_SLOT_W-1:0] rd_rl_slot;
  input logic [BZA_CHUNK_W-1:0] rd_rl_chunk;
  input logic [BZA_CHUNK_MUS-1:0] rd_rl_mask;
  input logic [BZA_RLOCK_W-1:0] rd_rl_lock;
  input logic rl_rd_rsp_valid;
  input logic rl_rd_rsp_grant;
  input logic [BZA_RLOCK_W-1:0] rl_rd_rsp_lock;
  input logic rd_ar_valid;
  input logic ax_rd_ar_ready;
  input logic [BZA_AXI_ADDR_W-1:0] rd_ar_addr;
  input logic [BZA_AXI_LEN_W-1:0] rd_ar_len;
  input logic [BZA_RTAG_W-1:0] rd_ar_rtag;
  input logic ax_rd_r_valid;
  input logic [BZA_RTAG_W-1:0] ax_rd_r_rtag;
  input logic rd_cpl_valid;
  input logic ca_rd_cpl_ready;
  input logic [BZA_HTAG_W-1:0] rd_cpl_tag;
  input logic [2:0] rd_cpl_status;
  input logic [BZA_ROW_BITS-1:0] rd_cpl_ppas;
  input logic [BZA_LANES-1:0] rd_cpl_mask;
  input logic rd_cpl_last;
  input logic rd_sm_old_wr_valid;
  input logic [1:0] pf_lock_state;
  input logic [1:0] host_lock_state;
  input logic host_done;
  input logic done_in_ready;
  input logic side_valid;
  input logic cpl_in_ready;

  localparam logic [1:0] LK_WAIT = 2'd2;

  // The checker samples rst_n on the clock to check reset behaviour
  /* verilator lint_off SYNCASYNCNET */

  // Quiet in reset
  always @(posedge clk) begin
    if (!rst_n) begin
      quiet_in_reset :
      assert (!rd_in_ready && !rd_pf_ready && !rd_rl_valid && !rd_ar_valid && !rd_cpl_valid &&
          !rd_sm_old_wr_valid)
      else $error("reader valid or ready high in reset");
    end
  end

  // Requests hold until taken
  lock_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_rl_valid && !rl_rd_ready |=> rd_rl_valid && $stable(
      {rd_rl_unlock, rd_rl_class, rd_rl_slot, rd_rl_chunk, rd_rl_mask, rd_rl_lock}
  ))
  else $error("range lock request changed while waiting");

  ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_ar_valid && !ax_rd_ar_ready |=> rd_ar_valid && $stable(
      {rd_ar_addr, rd_ar_len, rd_ar_rtag}
  ))
  else $error("AR request changed while waiting");

  completion_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_cpl_valid && !ca_rd_cpl_ready |=> rd_cpl_valid &&
      $stable(
      {rd_cpl_tag, rd_cpl_status, rd_cpl_ppas, rd_cpl_mask, rd_cpl_last}
  ))
  else $error("completion beat changed while waiting");

  // Prefetch room
  prefetch_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) in_alloc_valid |-> rd_pf_ready)
  else $error("prefetch job broadcast without queue room");

  // Lock protocol
  answer_two_cycles :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_rl_valid && rl_rd_ready && !rd_rl_unlock |-> ##2 rl_rd_rsp_valid)
  else $error("lock answer not two cycles after the request");

  answer_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      rl_rd_rsp_valid |-> pf_lock_state == LK_WAIT || host_lock_state == LK_WAIT)
  else $error("lock answer with no request waiting");

  ar_only_with_lock :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_ar_valid |-> rd_ar_rtag < BZA_RTAG_W'(BZA_RLOCKS) && rd_ar_len < BZA_AXI_LEN_W'(BZA_GROUPS))
  else $error("AR tag %0d or length %0d out of range", rd_ar_rtag, rd_ar_len);

  // Internal queues
  done_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) host_done |-> done_in_ready)
  else $error("finished-read queue overflow");

  completion_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) side_valid |-> cpl_in_ready)
  else $error("completion queue overflow");

  // Lock ownership
  logic [BZA_RLOCKS-1:0] held;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      if (rl_rd_rsp_valid && rl_rd_rsp_grant) begin
        grant_of_free_lock :
        assert (!held[rl_rd_rsp_lock])
        else $error("lock %0d granted twice", rl_rd_rsp_lock);
        held[rl_rd_rsp_lock] <= 1'b1;
      end
      if (rd_rl_valid && rl_rd_ready && rd_rl_unlock) begin
        unlock_of_held_lock :
        assert (held[rd_rl_lock])
        else $error("unlock of lock %0d not held", rd_rl_lock);
        held[rd_rl_lock] <= 1'b0;
      end
      if (ax_rd_r_valid) begin
        beat_for_held_lock :
        assert (ax_rd_r_rtag < BZA_RTAG_W'(BZA_RLOCKS) && held[ax_rd_r_rtag[BZA_RLOCK_W-1:0]])
        else $error("R beat for lock %0d not held", ax_rd_r_rtag);
      end
    end
  end

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind bza_l2p_read bza_l2p_read_chk u_l2p_read_chk (.*);
