// Program tracker checker

module bza_prog_tracker_chk (
    clk,
    rst_n,
    in_alloc_valid,
    in_alloc_slot,
    pt_job_ready,
    prog_req_valid,
    prog_req_ready,
    prog_req_ppa,
    prog_req_lpn,
    prog_req_htag,
    prog_req_offset,
    prog_req_tag,
    reissue_push,
    reissue_ready,
    retire_push,
    retire_used,
    pt_retire_cnt,
    cs_pt_retire_take_valid,
    cs_pt_retire_take_cnt,
    jw_pt_retire_pop_valid,
    jw_pt_retire_pop_cnt,
    job_fire,
    job_slot,
    job_outstanding,
    reissue_drop,
    reissue_outstanding,
    cpl_dec,
    slot_outstanding,
    pt_rl_done_valid,
    pt_rl_done_slot,
    pt_rl_abort_valid,
    pt_rl_abort_slot,
    pt_rollback_vec,
    cs_pt_rollback_take_valid,
    cs_pt_rollback_take_slot,
    job_open
);

  `include "bza_params.vh"

  localparam integer OUT_MAX = BZA_CHUNK_MUS;

  input logic clk;
  input logic rst_n;
  input logic in_alloc_valid;
  input logic [BZA_SLOT_W-1:0] in_alloc_slot;
  input logic pt_job_ready;
  input logic prog_req_valid;
  input logic prog_req_ready;
  input logic [BZA_PPA_W-1:0] prog_req_ppa;
  input logic [BZA_LPN_W-1:0] prog_req_lpn;
  input logic [BZA_HTAG_W-1:0] prog_req_htag;
  input logic [BZA_MU_OFF_W-1:0] prog_req_offset;
  input logic [BZA_PTAG_W-1:0] prog_req_tag;
  input logic reissue_push;
  input logic reissue_ready;
  input logic retire_push;
  input logic [3:0] retire_used;
  input logic [3:0] pt_retire_cnt;
  input logic cs_pt_retire_take_valid;
  input logic [3:0] cs_pt_retire_take_cnt;
  input logic jw_pt_retire_pop_valid;
  input logic [3:0] jw_pt_retire_pop_cnt;
  input logic job_fire;
  input logic [BZA_SLOT_W-1:0] job_slot;
  input logic [BZA_COUNT_W-1:0] job_outstanding;
  input logic reissue_drop;
  input logic [BZA_COUNT_W-1:0] reissue_outstanding;
  input logic cpl_dec;
  input logic [BZA_COUNT_W-1:0] slot_outstanding;
  input logic pt_rl_done_valid;
  input logic [BZA_SLOT_W-1:0] pt_rl_done_slot;
  input logic pt_rl_abort_valid;
  input logic [BZA_SLOT_W-1:0] pt_rl_abort_slot;
  input logic [BZA_SLOTS-1:0] pt_rollback_vec;
  input logic cs_pt_rollback_take_valid;
  input logic [BZA_SLOT_W-1:0] cs_pt_rollback_take_slot;
  input logic [BZA_SLOTS-1:0] job_open;

  // The disable conditions sample rst_n on the clock
  /* verilator lint_off SYNCASYNCNET */

  // Program request stream
  request_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      prog_req_valid && !prog_req_ready |=> prog_req_valid &&
      $stable(
      {prog_req_ppa, prog_req_lpn, prog_req_htag, prog_req_offset, prog_req_tag}
  ))
  else $error("program request withdrawn or changed before it was taken");

  request_tag_matches_offset :
  assert property (@(posedge clk) disable iff (!rst_n)
      prog_req_valid |-> prog_req_tag[1:0] == prog_req_offset[1:0] &&
      prog_req_lpn[BZA_MU_OFF_W-1:0] == prog_req_offset)
  else $error("program request lane, offset and LPN disagree");

  // Queues
  job_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) in_alloc_valid |-> pt_job_ready)
  else $error("job pushed into a full queue");

  job_queue_room_per_slot :
  assert property (@(posedge clk) disable iff (!rst_n) !pt_job_ready |-> &job_open)
  else $error("job refused while a slot has no job queued");

  reissue_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) reissue_push |-> reissue_ready)
  else $error("reissue pushed into a full queue");

  retire_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      retire_push |-> retire_used < 4'(BZA_RETIRE_DEPTH))
  else $error("retire queue overflow");

  retire_take_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      cs_pt_retire_take_valid |-> cs_pt_retire_take_cnt <= pt_retire_cnt)
  else $error("more retire entries taken than are unjournaled");

  retire_pop_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      jw_pt_retire_pop_valid |-> jw_pt_retire_pop_cnt <= retire_used - pt_retire_cnt)
  else $error("more retire entries popped than are journaled");

  // Outstanding counters
  outstanding_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) job_fire |-> int'(job_outstanding) < OUT_MAX)
  else $error("outstanding count of slot %0d overflows", job_slot);

  outstanding_no_underflow_issue :
  assert property (@(posedge clk) disable iff (!rst_n) reissue_drop |-> reissue_outstanding != '0)
  else $error("outstanding count underflows on a dropped reissue");

  outstanding_no_underflow_completion :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_dec |-> slot_outstanding != '0)
  else $error("outstanding count underflows on a completion");

  // Slot events once per allocation
  logic [BZA_SLOTS-1:0] done_seen;
  logic [BZA_SLOTS-1:0] abort_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_seen  <= '0;
      abort_seen <= '0;
    end else begin
      if (pt_rl_done_valid) done_seen[pt_rl_done_slot] <= 1'b1;
      if (pt_rl_abort_valid) abort_seen[pt_rl_abort_slot] <= 1'b1;
      if (in_alloc_valid) begin
        done_seen[in_alloc_slot]  <= 1'b0;
        abort_seen[in_alloc_slot] <= 1'b0;
      end
    end
  end

  done_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      pt_rl_done_valid |-> !done_seen[pt_rl_done_slot] && !abort_seen[pt_rl_done_slot])
  else $error("second done or done after abort for slot %0d", pt_rl_done_slot);

  abort_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      pt_rl_abort_valid |-> !abort_seen[pt_rl_abort_slot] && !done_seen[pt_rl_abort_slot])
  else $error("second abort or abort after done for slot %0d", pt_rl_abort_slot);

  rollback_only_after_abort :
  assert property (@(posedge clk) disable iff (!rst_n) (pt_rollback_vec & ~abort_seen) == '0)
  else $error("rollback offered for a slot that did not abort");

  rollback_after_issue :
  assert property (@(posedge clk) disable iff (!rst_n) (pt_rollback_vec & job_open) == '0)
  else $error("rollback offered while the slot's job is still queued");

  rollback_take_offered :
  assert property (@(posedge clk) disable iff (!rst_n)
      cs_pt_rollback_take_valid |-> pt_rollback_vec[cs_pt_rollback_take_slot])
  else $error("rollback taken for slot %0d that is not offered", cs_pt_rollback_take_slot);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind bza_prog_tracker bza_prog_tracker_chk u_prog_tracker_chk (
    .retire_push(cpl_fail),
    .job_outstanding(u_slots.outstanding[job_slot]),
    .reissue_outstanding(u_slots.outstanding[reissue_slot]),
    .job_open(u_slots.job_open),
    .*
);
