// L2P reader checker

module bza_l2p_read_chk (
    clk,
    rst_n,
    in_rd_valid,
    rd_in_ready,
    in_alloc_valid,
    in_alloc_slot,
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
    ax_rd_r_last,
    ax_rd_ar_sent,
    ax_rd_ar_sent_rtag,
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
    cpl_in_ready,
    pw_freeze,
    cr_fatal,
    halt,
    rd_stopped,
    host_valid,
    host_count,
    retry_valid,
    host_from_retry,
    host_entry,
    locks_held,
    grant_host,
    step_aside,
    retry_granted,
    ar_ok,
    ar_pend,
    ar_load,
    ar_pick,
    unlock_pend,
    done_valid,
    post_issue,
    pf_pop,
    pf_slot
);

  `include "bza_params.vh"
  `include "bza_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic in_rd_valid;
  input logic rd_in_ready;
  input logic in_alloc_valid;
  input logic [BZA_SLOT_W-1:0] in_alloc_slot;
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
  input logic ax_rd_r_last;
  input logic ax_rd_ar_sent;
  input logic [BZA_RTAG_W-1:0] ax_rd_ar_sent_rtag;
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
  input logic pw_freeze;
  input logic cr_fatal;
  input logic halt;
  input logic rd_stopped;
  input logic host_valid;
  input logic [1:0] host_count;
  input logic [BZA_READ_RETRY-1:0] retry_valid;
  input logic host_from_retry;
  input logic [$clog2(BZA_READ_RETRY)-1:0] host_entry;
  input logic [BZA_RLOCK_W:0] locks_held;
  input logic grant_host;
  input logic step_aside;
  input logic retry_granted;
  input logic [BZA_RLOCKS-1:0] ar_ok;
  input logic [BZA_RLOCKS-1:0] ar_pend;
  input logic ar_load;
  input logic [BZA_RLOCK_W-1:0] ar_pick;
  input logic [BZA_RLOCKS-1:0] unlock_pend;
  input logic done_valid;
  input logic post_issue;
  input logic pf_pop;
  input logic [BZA_SLOT_W-1:0] pf_slot;

  localparam logic [1:0] LK_IDLE = 2'd0;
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

  // Track the slots with a queued prefetch
  logic [BZA_SLOTS-1:0] pf_queued;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pf_queued <= '0;
    end else begin
      if (pf_pop) pf_queued[pf_slot] <= 1'b0;
      if (in_alloc_valid && rd_pf_ready) pf_queued[in_alloc_slot] <= 1'b1;
    end
  end

  prefetch_once_per_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_alloc_valid |-> !pf_queued[in_alloc_slot] || (pf_pop && pf_slot == in_alloc_slot))
  else $error("second prefetch queued for slot %0d", in_alloc_slot);

  prefetch_room_per_slot :
  assert property (@(posedge clk) disable iff (!rst_n) !rd_pf_ready |-> &pf_queued)
  else $error("prefetch refused while a slot has none queued");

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

  // Read lock budget
  int held_count;
  int retry_count;
  assign held_count  = $countones(held);
  assign retry_count = $countones(retry_valid);

  lock_count_matches :
  assert property (@(posedge clk) disable iff (!rst_n) int'(locks_held) == held_count)
  else $error("reader counts %0d held locks, %0d are held", locks_held, held_count);

  host_request_with_free_lock :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_rl_valid && rl_rd_ready && !rd_rl_unlock && rd_rl_class == BZA_RL_HOST |->
      held_count + int'(pf_lock_state != LK_IDLE) < BZA_RLOCKS)
  else $error("host lock request with no read lock free");

  // Host reads waiting for a lock
  int reads_waiting;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_waiting <= 0;
    end else begin
      reads_waiting <= reads_waiting + int'(in_rd_valid && rd_in_ready) - int'(grant_host);
    end
  end

  read_held_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      reads_waiting == int'(host_count) + retry_count)
  else
    $error(
        "%0d reads wait for a lock, queue and retry buffer hold %0d and %0d",
        reads_waiting,
        host_count,
        retry_count
    );

  // Retry buffer entries
  step_aside_into_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n) step_aside |-> !retry_valid[host_entry])
  else $error("denied read overwrites retry entry %0d", host_entry);

  retry_grant_of_held_entry :
  assert property (@(posedge clk) disable iff (!rst_n) retry_granted |-> retry_valid[host_entry])
  else $error("grant for empty retry entry %0d", host_entry);

  fresh_request_keeps_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_lock_state != LK_IDLE && !host_from_retry |-> !retry_valid[host_entry])
  else $error("fresh read asked for without a free retry entry");

  retry_request_of_held_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_lock_state != LK_IDLE && host_from_retry |-> retry_valid[host_entry])
  else $error("retry request for empty entry %0d", host_entry);

  // No lock request after the freeze
  no_request_in_freeze :
  assert property (@(posedge clk) disable iff (!rst_n)
      pw_freeze && !(rd_rl_valid && !rl_rd_ready) |=> !(rd_rl_valid && !rd_rl_unlock))
  else $error("lock request made after the freeze");

  // Read locks after the freeze
  // At most the host and the prefetch request made before the freeze are
  // granted after it. Each held lock then moves on at every cycle that the
  // port or the range lock allows, whatever the completion output does.
  logic frozen_q;
  int   grants_after_freeze;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frozen_q <= 1'b0;
      grants_after_freeze <= 0;
    end else begin
      frozen_q <= pw_freeze;
      if (frozen_q && rl_rd_rsp_valid && rl_rd_rsp_grant)
        grants_after_freeze <= grants_after_freeze + 1;
    end
  end

  grants_after_freeze_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) grants_after_freeze <= 2)
  else $error("%0d read locks granted after the freeze", grants_after_freeze);

  // Track which held locks are host reads
  logic [BZA_RLOCKS-1:0] held_host;
  logic [BZA_RLOCKS-1:0] buffer_wait_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_host <= '0;
      buffer_wait_q <= '0;
    end else begin
      if (rl_rd_rsp_valid && rl_rd_rsp_grant) held_host[rl_rd_rsp_lock] <= grant_host;
      buffer_wait_q <= pw_freeze ? (ar_pend & ~ar_ok) : '0;
    end
  end

  no_host_read_in_freeze :
  assert property (@(posedge clk) disable iff (!rst_n) pw_freeze && ar_load |-> !held_host[ar_pick])
  else $error("host read of lock %0d issued after the freeze", ar_pick);

  no_buffer_wait_in_freeze :
  assert property (@(posedge clk) disable iff (!rst_n) pw_freeze |-> (buffer_wait_q & ar_pend & ~ar_ok) == '0)
  else $error("read lock waits for its beat buffer after the freeze");

  // Track host reads whose AR left by the take
  // The take edge is the one where pw_freeze rises, so a handshake seen in
  // the cycle before it still counts.
  logic [BZA_RLOCKS-1:0] sent_by_take;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_by_take <= '0;
    end else begin
      if (ax_rd_ar_sent && !pw_freeze) sent_by_take[ax_rd_ar_sent_rtag[BZA_RLOCK_W-1:0]] <= 1'b1;
      if (rl_rd_rsp_valid && rl_rd_rsp_grant) sent_by_take[rl_rd_rsp_lock] <= 1'b0;
    end
  end

  sent_tag_is_lock :
  assert property (@(posedge clk) disable iff (!rst_n)
      ax_rd_ar_sent |-> ax_rd_ar_sent_rtag < BZA_RTAG_W'(BZA_RLOCKS))
  else $error("memory port reports a reader AR with tag %0d", ax_rd_ar_sent_rtag);

  wire [BZA_RLOCK_W-1:0] r_lock = ax_rd_r_rtag[BZA_RLOCK_W-1:0];
  wire host_last_beat = ax_rd_r_valid && ax_rd_r_last && held_host[r_lock];

  only_reads_sent_by_take_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      pw_freeze && host_done |-> sent_by_take[r_lock])
  else $error("host read of lock %0d completes with its AR sent after the take", r_lock);

  reads_sent_by_take_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_last_beat && sent_by_take[r_lock] |-> host_done)
  else $error("host read of lock %0d with its AR sent by the take not completed", r_lock);

  c_read_dropped_after_take :
  cover property (@(posedge clk) disable iff (!rst_n) pw_freeze && host_last_beat && !host_done);

  ar_issued_at_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|ar_ok) && !rd_ar_valid && !halt |=> rd_ar_valid)
  else $error("read AR ready to issue but not raised");

  // No new read after a fatal error
  no_read_after_fatal :
  assert property (@(posedge clk) disable iff (!rst_n) cr_fatal |-> halt && !ar_load)
  else $error("read AR loaded after a fatal error");

  stopped_is_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) rd_stopped |-> !rd_ar_valid)
  else $error("reader reported stopped with an AR still to send");

  stopped_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) rd_stopped |=> rd_stopped)
  else $error("reader stopped state cleared without reset");

  unlock_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|unlock_pend) && (!rd_rl_valid || rl_rd_ready) |=> rd_rl_valid && rd_rl_unlock)
  else $error("read unlock pending but not requested");

  // Gaps between handshakes while work is pending
  // The AR and unlock gaps are the bounds proved for the reader, judged only
  // while the port takes the AR within 3A - 1 cycles and the range lock takes
  // a request within 2. The posting gap is judged while the completion output
  // takes a beat within P. A gap in which a neighbour was slower is skipped.
  localparam int ACCEPT_BOUND = 8;
  localparam int COMPLETION_WAIT = 3;
  localparam int AR_WAIT = 3 * ACCEPT_BOUND - 1;
  localparam int LOCK_WAIT = 2;
  int   ar_gap;
  int   ar_stall;
  logic ar_late;
  int   unlock_gap;
  int   rl_stall;
  logic rl_late;
  int   post_gap;
  int   cpl_stall;
  logic cpl_late;
  wire  ar_work = rd_ar_valid || (|ar_ok);
  wire  unlock_work = (|unlock_pend) || (rd_rl_valid && rd_rl_unlock);
  wire  ar_take = rd_ar_valid && ax_rd_ar_ready;
  wire  unlock_take = rd_rl_valid && rd_rl_unlock && rl_rd_ready;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_gap <= 0;
      ar_stall <= 0;
      ar_late <= 1'b0;
      unlock_gap <= 0;
      rl_stall <= 0;
      rl_late <= 1'b0;
      post_gap <= 0;
      cpl_stall <= 0;
      cpl_late <= 1'b0;
    end else begin
      ar_stall <= (rd_ar_valid && !ax_rd_ar_ready) ? ar_stall + 1 : 0;
      rl_stall <= (rd_rl_valid && !rl_rd_ready) ? rl_stall + 1 : 0;
      cpl_stall <= (rd_cpl_valid && !ca_rd_cpl_ready) ? cpl_stall + 1 : 0;
      ar_gap <= (ar_work && !ar_take) ? ar_gap + 1 : 0;
      ar_late <= ar_work && !ar_take && (ar_late || ar_stall >= AR_WAIT);
      unlock_gap <= (unlock_work && !unlock_take) ? unlock_gap + 1 : 0;
      rl_late <= unlock_work && !unlock_take && (rl_late || rl_stall >= LOCK_WAIT);
      post_gap <= (done_valid && !post_issue) ? post_gap + 1 : 0;
      cpl_late <= done_valid && !post_issue && (cpl_late || cpl_stall >= COMPLETION_WAIT);
    end
  end

  // A fatal error stops new table reads, so their work waits for reset
  ar_gap_bound :
  assert property (@(posedge clk) disable iff (!rst_n) ar_late || cr_fatal || ar_gap <= AR_WAIT + 1)
  else $error("read AR work waited %0d cycles", ar_gap);

  unlock_gap_bound :
  assert property (@(posedge clk) disable iff (!rst_n) rl_late || unlock_gap <= 2 * LOCK_WAIT + 1)
  else $error("read unlock waited %0d cycles", unlock_gap);

  post_gap_bound :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_late || post_gap <= COMPLETION_WAIT)
  else $error("finished read waited %0d cycles to post a beat", post_gap);

  post_waits_on_completion :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid && !post_issue |-> rd_cpl_valid)
  else $error("finished read waits with the completion output empty");

  // Stepped-aside reads
  c_stepped_aside_then_granted :
  cover property (@(posedge clk) disable iff (!rst_n) step_aside ##[1:$] retry_granted);
  c_fresh_passes_stepped_aside :
  cover property (@(posedge clk) disable iff (!rst_n) grant_host && !host_from_retry && |retry_valid);
  c_retry_full_reads_wait :
  cover property (@(posedge clk) disable iff (!rst_n) &retry_valid && host_valid);
  c_read_ended_in_freeze :
  cover property (@(posedge clk) disable iff (!rst_n) pw_freeze && |(ar_pend & ~ar_ok));

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind bza_l2p_read bza_l2p_read_chk u_l2p_read_chk (.*);
