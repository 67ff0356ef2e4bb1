// Intake checker

module bza_intake_chk (
    clk,
    rst_n,
    desc_valid,
    desc_ready,
    desc_opcode,
    desc_invalid,
    cr_intake_en,
    cr_fatal,
    pw_freeze,
    in_cpl_valid,
    ca_in_cpl_ready,
    in_cpl_tag,
    in_cpl_opcode,
    in_cpl_status,
    in_rd_valid,
    rd_in_ready,
    in_rd_tag,
    in_rd_lpn,
    in_rd_count,
    in_rl_valid,
    rl_in_ready,
    in_rl_slot,
    in_rl_chunk,
    in_rl_mask,
    pt_job_ready,
    rd_pf_ready,
    sm_row_avail,
    in_row_pop,
    in_alloc_valid,
    in_alloc_slot,
    in_alloc_lpn,
    in_alloc_count,
    in_alloc_mask,
    ap_slot_free_valid,
    ap_slot_free_slot,
    jw_slot_free_valid,
    jw_slot_free_slot,
    slot_busy,
    in_slots_used,
    sm_rows_free,
    queue_count,
    cmd_valid,
    cmd_write,
    slot_avail,
    write_claims,
    rows_owed
);

  `include "bza_params.vh"
  `include "bza_defs.vh"

  // Two queue entries and the command stage hold writes
  localparam integer CLAIM_W = $clog2(BZA_SLOTS + 1);
  localparam integer OWED_W = $clog2(3 * BZA_GROUPS + 1);

  input logic clk;
  input logic rst_n;
  input logic desc_valid;
  input logic desc_ready;
  input logic desc_opcode;
  input logic desc_invalid;
  input logic cr_intake_en;
  input logic cr_fatal;
  input logic pw_freeze;
  input logic in_cpl_valid;
  input logic ca_in_cpl_ready;
  input logic [BZA_HTAG_W-1:0] in_cpl_tag;
  input logic in_cpl_opcode;
  input logic [2:0] in_cpl_status;
  input logic in_rd_valid;
  input logic rd_in_ready;
  input logic [BZA_HTAG_W-1:0] in_rd_tag;
  input logic [BZA_LPN_W-1:0] in_rd_lpn;
  input logic [BZA_COUNT_W-1:0] in_rd_count;
  input logic in_rl_valid;
  input logic rl_in_ready;
  input logic [BZA_SLOT_W-1:0] in_rl_slot;
  input logic [BZA_CHUNK_W-1:0] in_rl_chunk;
  input logic [BZA_CHUNK_MUS-1:0] in_rl_mask;
  input logic pt_job_ready;
  input logic rd_pf_ready;
  input logic sm_row_avail;
  input logic in_row_pop;
  input logic in_alloc_valid;
  input logic [BZA_SLOT_W-1:0] in_alloc_slot;
  input logic [BZA_LPN_W-1:0] in_alloc_lpn;
  input logic [BZA_COUNT_W-1:0] in_alloc_count;
  input logic [BZA_CHUNK_MUS-1:0] in_alloc_mask;
  input logic ap_slot_free_valid;
  input logic [BZA_SLOT_W-1:0] ap_slot_free_slot;
  input logic jw_slot_free_valid;
  input logic [BZA_SLOT_W-1:0] jw_slot_free_slot;
  input logic [BZA_SLOTS-1:0] slot_busy;
  input logic [6:0] in_slots_used;
  input logic [BZA_ROWCNT_W-1:0] sm_rows_free;
  input logic [1:0] queue_count;
  input logic cmd_valid;
  input logic cmd_write;
  input logic slot_avail;
  input logic [CLAIM_W-1:0] write_claims;
  input logic [OWED_W-1:0] rows_owed;

  // The disable conditions sample rst_n on the clock
  /* verilator lint_off SYNCASYNCNET */

  // Descriptor port
  closed_when_disabled :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_ready |-> cr_intake_en && !cr_fatal && !pw_freeze)
  else $error("descriptor accepted while intake is closed");

  // Output streams hold until taken
  // The freeze may withdraw a request, because nothing is handed on after it.
  completion_stable :
  assert property (@(posedge clk) disable iff (!rst_n || pw_freeze)
      in_cpl_valid && !ca_in_cpl_ready |=> in_cpl_valid &&
      $stable(
      {in_cpl_tag, in_cpl_opcode, in_cpl_status}
  ))
  else $error("completion withdrawn or changed before it was taken");

  read_stable :
  assert property (@(posedge clk) disable iff (!rst_n || pw_freeze)
      in_rd_valid && !rd_in_ready |=> in_rd_valid && $stable(
      {in_rd_tag, in_rd_lpn, in_rd_count}
  ))
  else $error("read withdrawn or changed before it was taken");

  lock_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n || pw_freeze)
      in_rl_valid && !rl_in_ready |=> in_rl_valid &&
      $stable(
      {in_rl_slot, in_rl_chunk, in_rl_mask}
  ))
  else $error("range lock request withdrawn or changed before it was taken");

  lock_request_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) in_rl_valid |-> pt_job_ready && rd_pf_ready)
  else $error("allocation requested without tracker or prefetch room");

  // Rows and slots
  row_pop_when_available :
  assert property (@(posedge clk) disable iff (!rst_n) in_row_pop |-> sm_row_avail)
  else $error("row popped from an empty free list");

  allocated_slot_was_free :
  assert property (@(posedge clk) disable iff (!rst_n) in_alloc_valid |-> !slot_busy[in_alloc_slot])
  else $error("slot %0d allocated while busy", in_alloc_slot);

  mask_matches_count :
  assert property (@(posedge clk) disable iff (!rst_n) in_alloc_valid |-> $countones(
      in_alloc_mask
  ) == int'(in_alloc_count) && in_alloc_mask[in_alloc_lpn[BZA_MU_OFF_W-1:0]] &&
      in_alloc_lpn[BZA_LPN_W-1:BZA_MU_OFF_W] == in_rl_chunk)
  else $error("allocation mask or chunk disagrees with LPN and count");

  applied_slot_was_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      ap_slot_free_valid |-> slot_busy[ap_slot_free_slot])
  else $error("apply freed idle slot %0d", ap_slot_free_slot);

  rolled_back_slot_was_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      jw_slot_free_valid |-> slot_busy[jw_slot_free_slot] &&
      !(ap_slot_free_valid && ap_slot_free_slot == jw_slot_free_slot))
  else $error("journal writer freed idle slot %0d", jw_slot_free_slot);

  slot_count_matches :
  assert property (@(posedge clk) disable iff (!rst_n) int'(in_slots_used) == $countones(slot_busy))
  else $error("slots in use %0d disagree with the busy vector", in_slots_used);

  // Claims of held writes
  open_only_with_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_valid && desc_ready && (desc_opcode == BZA_OP_WRITE) && !desc_invalid |->
      int'(write_claims) < BZA_SLOTS &&
      int'(sm_rows_free) >= int'(rows_owed) + BZA_GROUPS)
  else
    $error(
        "write accepted with %0d writes claimed and %0d rows free for %0d owed",
        write_claims,
        sm_rows_free,
        rows_owed
    );

  claims_cover_slots :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(write_claims) <= BZA_SLOTS && in_slots_used <= write_claims)
  else $error("%0d writes claimed against %0d slots in use", write_claims, in_slots_used);

  claims_settle_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_count == 2'd0 && !cmd_valid |-> int'(write_claims) == int'(in_slots_used) &&
      rows_owed == '0)
  else $error("idle intake still claims %0d writes and owes %0d rows", write_claims, rows_owed);

  // A held write never waits for a slot or rows
  held_write_has_slot :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_write |-> slot_avail)
  else $error("write held in the intake without a free slot");

  held_writes_have_rows :
  assert property (@(posedge clk) disable iff (!rst_n) int'(rows_owed) <= int'(sm_rows_free))
  else $error("intake owes %0d rows with %0d free", rows_owed, sm_rows_free);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind bza_intake bza_intake_chk u_intake_chk (.*);
