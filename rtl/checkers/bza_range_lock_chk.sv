// Range lock checker

module bza_range_lock_chk (
    clk,
    rst_n,
    in_rl_valid,
    rl_in_ready,
    in_rl_slot,
    rd_rl_valid,
    rl_rd_ready,
    rd_rl_unlock,
    rd_rl_lock,
    rl_rd_rsp_valid,
    rl_rd_rsp_grant,
    ap_rl_valid,
    rl_ap_ready,
    ap_rl_unlock,
    ap_rl_gc,
    ap_rl_slot,
    ap_rl_chunk,
    ap_rl_mask,
    ap_rl_win,
    rl_ap_rsp_valid,
    rl_ap_rsp_grant,
    pt_rl_done_valid,
    pt_rl_done_slot,
    pt_rl_abort_valid,
    pt_rl_abort_slot,
    cs_rl_seq_valid,
    cs_rl_seq_slot,
    jw_rl_durable_valid,
    jw_rl_durable_slot,
    ap_slot_free_valid,
    ap_slot_free_slot,
    jw_slot_free_valid,
    jw_slot_free_slot,
    rl_ready_vec,
    slot_valid,
    slot_durable,
    slot_applying,
    slot_chunk,
    slot_mask,
    durable_hit,
    free_hit,
    lock_valid,
    lock_class,
    lock_chunk,
    lock_mask,
    window_valid,
    window_chunk,
    window_mask,
    wait_valid,
    wait_chunk,
    wait_mask,
    chunk_s2,
    mask_s2,
    class_s2,
    read_lock_grant_s2,
    window_grant_s2
);

  // The shared include files hold constants for every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "bza_params.vh"
  `include "bza_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter integer SLOTS = BZA_SLOTS;

  localparam integer CW = BZA_CHUNK_W;
  localparam integer MW = BZA_CHUNK_MUS;

  input wire clk;
  input wire rst_n;
  input wire in_rl_valid;
  input wire rl_in_ready;
  input wire [BZA_SLOT_W-1:0] in_rl_slot;
  input wire rd_rl_valid;
  input wire rl_rd_ready;
  input wire rd_rl_unlock;
  input wire [BZA_RLOCK_W-1:0] rd_rl_lock;
  input wire rl_rd_rsp_valid;
  input wire rl_rd_rsp_grant;
  input wire ap_rl_valid;
  input wire rl_ap_ready;
  input wire ap_rl_unlock;
  input wire ap_rl_gc;
  input wire [BZA_SLOT_W-1:0] ap_rl_slot;
  input wire [CW-1:0] ap_rl_chunk;
  input wire [MW-1:0] ap_rl_mask;
  input wire [BZA_WIN_W-1:0] ap_rl_win;
  input wire rl_ap_rsp_valid;
  input wire rl_ap_rsp_grant;
  input wire pt_rl_done_valid;
  input wire [BZA_SLOT_W-1:0] pt_rl_done_slot;
  input wire pt_rl_abort_valid;
  input wire [BZA_SLOT_W-1:0] pt_rl_abort_slot;
  input wire cs_rl_seq_valid;
  input wire [BZA_SLOT_W-1:0] cs_rl_seq_slot;
  input wire jw_rl_durable_valid;
  input wire [BZA_SLOT_W-1:0] jw_rl_durable_slot;
  input wire ap_slot_free_valid;
  input wire [BZA_SLOT_W-1:0] ap_slot_free_slot;
  input wire jw_slot_free_valid;
  input wire [BZA_SLOT_W-1:0] jw_slot_free_slot;
  input wire [BZA_SLOTS-1:0] rl_ready_vec;
  input wire [SLOTS-1:0] slot_valid;
  input wire [SLOTS-1:0] slot_durable;
  input wire [SLOTS-1:0] slot_applying;
  input wire [SLOTS*CW-1:0] slot_chunk;
  input wire [SLOTS*MW-1:0] slot_mask;
  input wire [SLOTS-1:0] durable_hit;
  input wire [SLOTS-1:0] free_hit;
  input wire [BZA_RLOCKS-1:0] lock_valid;
  input wire [BZA_RLOCKS-1:0] lock_class;
  input wire [BZA_RLOCKS*CW-1:0] lock_chunk;
  input wire [BZA_RLOCKS*MW-1:0] lock_mask;
  input wire [BZA_WINDOWS-1:0] window_valid;
  input wire [BZA_WINDOWS*CW-1:0] window_chunk;
  input wire [BZA_WINDOWS*MW-1:0] window_mask;
  input wire wait_valid;
  input wire [CW-1:0] wait_chunk;
  input wire [MW-1:0] wait_mask;
  input wire [CW-1:0] chunk_s2;
  input wire [MW-1:0] mask_s2;
  input wire class_s2;
  input wire read_lock_grant_s2;
  input wire window_grant_s2;

  function automatic logic overlap(input logic [CW-1:0] chunk_a, input logic [MW-1:0] mask_a,
                                   input logic [CW-1:0] chunk_b, input logic [MW-1:0] mask_b);
    overlap = chunk_a == chunk_b && (mask_a & mask_b) != '0;
  endfunction

  function automatic logic slot_holds_range(
      input logic [BZA_SLOT_W-1:0] slot, input logic [SLOTS-1:0] valid,
      input logic [SLOTS*CW-1:0] chunk, input logic [SLOTS*MW-1:0] mask,
      input logic [CW-1:0] request_chunk, input logic [MW-1:0] request_mask);
    slot_holds_range = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      if (32'(slot) == s && valid[s] && chunk[s*CW+:CW] == request_chunk &&
          mask[s*MW+:MW] == request_mask)
        slot_holds_range = 1'b1;
    end
  endfunction

  function automatic logic slot_is_valid(input logic [BZA_SLOT_W-1:0] slot,
                                         input logic [SLOTS-1:0] valid);
    slot_is_valid = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      if (32'(slot) == s && valid[s]) slot_is_valid = 1'b1;
    end
  endfunction

  // Recompute overlaps from the tables with full compares
  logic window_pair_overlap;
  logic lock_window_overlap;
  logic request_window_overlap;
  logic request_lock_overlap;
  logic request_wait_overlap;
  logic request_slot_blocked;
  logic host_lock_applying_overlap;

  always_comb begin
    window_pair_overlap = 1'b0;
    lock_window_overlap = 1'b0;
    request_window_overlap = 1'b0;
    request_lock_overlap = 1'b0;
    request_slot_blocked = 1'b0;
    for (int w = 0; w < BZA_WINDOWS; w++) begin
      for (int v = w + 1; v < BZA_WINDOWS; v++) begin
        if (window_valid[w] && window_valid[v] && overlap(
                window_chunk[w*CW+:CW],
                window_mask[w*MW+:MW],
                window_chunk[v*CW+:CW],
                window_mask[v*MW+:MW]
            ))
          window_pair_overlap = 1'b1;
      end
      for (int l = 0; l < BZA_RLOCKS; l++) begin
        if (window_valid[w] && lock_valid[l] && overlap(
                window_chunk[w*CW+:CW],
                window_mask[w*MW+:MW],
                lock_chunk[l*CW+:CW],
                lock_mask[l*MW+:MW]
            ))
          lock_window_overlap = 1'b1;
      end
      if (window_valid[w] && overlap(
              window_chunk[w*CW+:CW], window_mask[w*MW+:MW], chunk_s2, mask_s2
          ))
        request_window_overlap = 1'b1;
    end
    for (int l = 0; l < BZA_RLOCKS; l++) begin
      if (lock_valid[l] && overlap(lock_chunk[l*CW+:CW], lock_mask[l*MW+:MW], chunk_s2, mask_s2))
        request_lock_overlap = 1'b1;
    end
    host_lock_applying_overlap = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      for (int l = 0; l < BZA_RLOCKS; l++) begin
        if (slot_valid[s] && slot_applying[s] && lock_valid[l] && lock_class[l] == BZA_RL_HOST &&
            overlap(
                slot_chunk[s*CW+:CW], slot_mask[s*MW+:MW], lock_chunk[l*CW+:CW], lock_mask[l*MW+:MW]
            ))
          host_lock_applying_overlap = 1'b1;
      end
      if (slot_valid[s] && !free_hit[s] && (slot_durable[s] || durable_hit[s] || slot_applying[s]) &&
          overlap(
              slot_chunk[s*CW+:CW], slot_mask[s*MW+:MW], chunk_s2, mask_s2
          ))
        request_slot_blocked = 1'b1;
    end
  end

  // Collect ready bits past the slot count
  logic ready_tail;

  always_comb begin
    ready_tail = 1'b0;
    for (int s = SLOTS; s < BZA_SLOTS; s++) ready_tail = ready_tail | rl_ready_vec[s];
  end

  assign request_wait_overlap = wait_valid && overlap(wait_chunk, wait_mask, chunk_s2, mask_s2);

  // Check whether the waiting apply is clear
  logic wait_lock_overlap;
  logic wait_window_overlap;

  always_comb begin
    wait_lock_overlap   = 1'b0;
    wait_window_overlap = 1'b0;
    for (int l = 0; l < BZA_RLOCKS; l++) begin
      if (lock_valid[l] && overlap(
              lock_chunk[l*CW+:CW], lock_mask[l*MW+:MW], wait_chunk, wait_mask
          ))
        wait_lock_overlap = 1'b1;
    end
    for (int w = 0; w < BZA_WINDOWS; w++) begin
      if (window_valid[w] && overlap(
              window_chunk[w*CW+:CW], window_mask[w*MW+:MW], wait_chunk, wait_mask
          ))
        wait_window_overlap = 1'b1;
    end
  end

  // Grants against the tables
  wire host_grant_conflict = read_lock_grant_s2 && class_s2 == BZA_RL_HOST &&
      (request_window_overlap || request_wait_overlap || request_slot_blocked);
  wire prefetch_grant_conflict = read_lock_grant_s2 && class_s2 == BZA_RL_PREFETCH &&
      (request_window_overlap || request_wait_overlap);
  wire window_grant_conflict = window_grant_s2 && (request_window_overlap || request_lock_overlap);
  wire window_free = window_valid != {BZA_WINDOWS{1'b1}};

  // Event targets
  wire done_on_free = pt_rl_done_valid && !slot_is_valid(pt_rl_done_slot, slot_valid);
  wire abort_on_free = pt_rl_abort_valid && !slot_is_valid(pt_rl_abort_slot, slot_valid);
  wire seq_on_free = cs_rl_seq_valid && !slot_is_valid(cs_rl_seq_slot, slot_valid);
  wire durable_on_free = jw_rl_durable_valid && !slot_is_valid(jw_rl_durable_slot, slot_valid);
  wire ap_free_on_free = ap_slot_free_valid && !slot_is_valid(ap_slot_free_slot, slot_valid);
  wire jw_free_on_free = jw_slot_free_valid && !slot_is_valid(jw_slot_free_slot, slot_valid);
  wire event_on_free_slot = done_on_free || abort_on_free || seq_on_free || durable_on_free ||
      ap_free_on_free || jw_free_on_free;
  wire seq_not_ready = cs_rl_seq_valid && !rl_ready_vec[cs_rl_seq_slot];
  wire unlock_of_free_lock = rd_rl_valid && rl_rd_ready && rd_rl_unlock && !lock_valid[rd_rl_lock];
  wire unlock_of_free_window = ap_rl_valid && rl_ap_ready && ap_rl_unlock && !window_valid[ap_rl_win];
  wire commit_off_range = ap_rl_valid && rl_ap_ready && !ap_rl_unlock && !ap_rl_gc &&
      !slot_holds_range(
      ap_rl_slot, slot_valid, slot_chunk, slot_mask, ap_rl_chunk, ap_rl_mask
  );

  // Slot allocated by the request one stage ahead
  logic alloc_ahead_valid;
  logic [BZA_SLOT_W-1:0] alloc_ahead_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_ahead_valid <= 1'b0;
      alloc_ahead_slot  <= '0;
    end else begin
      alloc_ahead_valid <= in_rl_valid && rl_in_ready;
      alloc_ahead_slot  <= in_rl_slot;
    end
  end

  wire alloc_of_valid_slot = in_rl_valid && rl_in_ready && (slot_is_valid(
      in_rl_slot, slot_valid
  ) || (alloc_ahead_valid && alloc_ahead_slot == in_rl_slot));

  // Assertions are disabled by the asynchronous reset, which Verilator sees as a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  // Exclusion invariants
  a_window_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !window_pair_overlap);
  a_lock_window_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !lock_window_overlap);
  a_host_grant_clear :
  assert property (@(posedge clk) disable iff (!rst_n) !host_grant_conflict);
  a_prefetch_grant_clear :
  assert property (@(posedge clk) disable iff (!rst_n) !prefetch_grant_conflict);
  a_window_grant_clear :
  assert property (@(posedge clk) disable iff (!rst_n) !window_grant_conflict);
  a_host_lock_clear_of_applying :
  assert property (@(posedge clk) disable iff (!rst_n) !host_lock_applying_overlap);
  a_ready_tail_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !ready_tail);

  // Neighbour rules, assumed in formal runs
`ifdef FORMAL
  logic formal_started = 1'b0;

  always_ff @(posedge clk) formal_started <= 1'b1;

  m_reset_first :
  assume property (@(posedge clk) formal_started || !rst_n);
  m_event_on_valid_slot :
  assume property (@(posedge clk) disable iff (!rst_n) !event_on_free_slot);
  m_seq_only_ready :
  assume property (@(posedge clk) disable iff (!rst_n) !seq_not_ready);
  m_unlock_held_lock :
  assume property (@(posedge clk) disable iff (!rst_n) !unlock_of_free_lock);
  m_unlock_held_window :
  assume property (@(posedge clk) disable iff (!rst_n) !unlock_of_free_window);
  m_commit_own_range :
  assume property (@(posedge clk) disable iff (!rst_n) !commit_off_range);
  m_alloc_free_slot :
  assume property (@(posedge clk) disable iff (!rst_n) !alloc_of_valid_slot);
`else
  a_event_on_valid_slot :
  assert property (@(posedge clk) disable iff (!rst_n) !event_on_free_slot);
  a_seq_only_ready :
  assert property (@(posedge clk) disable iff (!rst_n) !seq_not_ready);
  a_unlock_held_lock :
  assert property (@(posedge clk) disable iff (!rst_n) !unlock_of_free_lock);
  a_unlock_held_window :
  assert property (@(posedge clk) disable iff (!rst_n) !unlock_of_free_window);
  a_commit_own_range :
  assert property (@(posedge clk) disable iff (!rst_n) !commit_off_range);
  a_alloc_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n) !alloc_of_valid_slot);
`endif

  // Handshake history
  logic in_lost_d1;
  logic rd_lost_d1;
  logic ap_lost_d1;
  logic in_lost_d2;
  logic rd_lost_d2;
  logic ap_lost_d2;
  logic rd_asked_d1;
  logic ap_asked_d1;
  logic rd_asked_d2;
  logic ap_asked_d2;

  wire  in_lost = in_rl_valid && !rl_in_ready;
  wire  rd_lost = rd_rl_valid && !rl_rd_ready;
  wire  ap_lost = ap_rl_valid && !rl_ap_ready;
  wire  rd_asked = rd_rl_valid && rl_rd_ready && !rd_rl_unlock;
  wire  ap_asked = ap_rl_valid && rl_ap_ready && !ap_rl_unlock;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      {in_lost_d1, rd_lost_d1, ap_lost_d1, in_lost_d2, rd_lost_d2, ap_lost_d2} <= '0;
      {rd_asked_d1, ap_asked_d1, rd_asked_d2, ap_asked_d2} <= '0;
    end else begin
      {in_lost_d1, rd_lost_d1, ap_lost_d1} <= {in_lost, rd_lost, ap_lost};
      {in_lost_d2, rd_lost_d2, ap_lost_d2} <= {in_lost_d1, rd_lost_d1, ap_lost_d1};
      {rd_asked_d1, ap_asked_d1} <= {rd_asked, ap_asked};
      {rd_asked_d2, ap_asked_d2} <= {rd_asked_d1, ap_asked_d1};
    end
  end

  // Arbiter handshakes
  a_one_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      !((rl_in_ready && rl_rd_ready) || (rl_in_ready && rl_ap_ready) || (rl_rd_ready && rl_ap_ready)));
  a_in_ready_valid :
  assert property (@(posedge clk) disable iff (!rst_n) !rl_in_ready || in_rl_valid);
  a_rd_ready_valid :
  assert property (@(posedge clk) disable iff (!rst_n) !rl_rd_ready || rd_rl_valid);
  a_ap_ready_valid :
  assert property (@(posedge clk) disable iff (!rst_n) !rl_ap_ready || ap_rl_valid);
  a_arbiter_grants :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(in_rl_valid || rd_rl_valid || ap_rl_valid) || rl_in_ready || rl_rd_ready || rl_ap_ready);

  // Nobody loses three times in a row
  a_in_fair :
  assert property (@(posedge clk) disable iff (!rst_n) !(in_lost_d2 && in_lost_d1 && in_lost));
  a_rd_fair :
  assert property (@(posedge clk) disable iff (!rst_n) !(rd_lost_d2 && rd_lost_d1 && rd_lost));
  a_ap_fair :
  assert property (@(posedge clk) disable iff (!rst_n) !(ap_lost_d2 && ap_lost_d1 && ap_lost));

  // Retry of the waiting apply once its range is clear
  // No window request may sit in stage 2 at the take, because it could use
  // the last free entry.
  logic retry_clear_d1;
  logic retry_clear_d2;

  wire  retry_clear = ap_asked && !ap_asked_d1 && wait_valid && ap_rl_chunk == wait_chunk &&
      ap_rl_mask == wait_mask && window_free && !wait_lock_overlap && !wait_window_overlap;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retry_clear_d1 <= 1'b0;
      retry_clear_d2 <= 1'b0;
    end else begin
      retry_clear_d1 <= retry_clear;
      retry_clear_d2 <= retry_clear_d1;
    end
  end

  // Window grants are exact
  a_window_grant_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(ap_asked_d1 && window_free && !request_window_overlap && !request_lock_overlap &&
        !window_grant_s2));
  a_retry_granted :
  assert property (@(posedge clk) disable iff (!rst_n) !retry_clear_d2 || rl_ap_rsp_grant);

  // Responses exactly two cycles after a lock handshake
  a_rd_rsp_timing :
  assert property (@(posedge clk) disable iff (!rst_n) rl_rd_rsp_valid == rd_asked_d2);
  a_ap_rsp_timing :
  assert property (@(posedge clk) disable iff (!rst_n) rl_ap_rsp_valid == ap_asked_d2);
  a_rd_grant_valid :
  assert property (@(posedge clk) disable iff (!rst_n) !rl_rd_rsp_grant || rl_rd_rsp_valid);
  a_ap_grant_valid :
  assert property (@(posedge clk) disable iff (!rst_n) !rl_ap_rsp_grant || rl_ap_rsp_valid);

`ifndef FORMAL
  a_rd_rsp_follows :
  assert property (@(posedge clk) disable iff (!rst_n) rd_asked |-> ##2 rl_rd_rsp_valid);
  a_ap_rsp_follows :
  assert property (@(posedge clk) disable iff (!rst_n) ap_asked |-> ##2 rl_ap_rsp_valid);
  a_retry_granted_seq :
  assert property (@(posedge clk) disable iff (!rst_n) retry_clear |-> ##2 rl_ap_rsp_grant);
  a_in_fair_seq :
  assert property (@(posedge clk) disable iff (!rst_n) in_lost ##1 in_lost |=> !in_lost);
`endif

  // Races worth seeing
  c_host_denied_by_durable_event :
  cover property (@(posedge clk) disable iff (!rst_n)
      jw_rl_durable_valid && rd_asked_d1 && !read_lock_grant_s2);
  c_window_denied :
  cover property (@(posedge clk) disable iff (!rst_n) rl_ap_rsp_valid && !rl_ap_rsp_grant);
  c_waiting_apply_held :
  cover property (@(posedge clk) disable iff (!rst_n) wait_valid && rl_rd_rsp_valid && !rl_rd_rsp_grant);
  c_all_windows_held :
  cover property (@(posedge clk) disable iff (!rst_n) &window_valid);
  c_all_locks_held :
  cover property (@(posedge clk) disable iff (!rst_n) &lock_valid);
  c_retry_granted :
  cover property (@(posedge clk) disable iff (!rst_n) retry_clear_d2);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind bza_range_lock bza_range_lock_chk #(
    .SLOTS(SLOTS)
) u_range_lock_chk (
    .clk(clk),
    .rst_n(rst_n),
    .in_rl_valid(in_rl_valid),
    .rl_in_ready(rl_in_ready),
    .in_rl_slot(in_rl_slot),
    .rd_rl_valid(rd_rl_valid),
    .rl_rd_ready(rl_rd_ready),
    .rd_rl_unlock(rd_rl_unlock),
    .rd_rl_lock(rd_rl_lock),
    .rl_rd_rsp_valid(rl_rd_rsp_valid),
    .rl_rd_rsp_grant(rl_rd_rsp_grant),
    .ap_rl_valid(ap_rl_valid),
    .rl_ap_ready(rl_ap_ready),
    .ap_rl_unlock(ap_rl_unlock),
    .ap_rl_gc(ap_rl_gc),
    .ap_rl_slot(ap_rl_slot),
    .ap_rl_chunk(ap_rl_chunk),
    .ap_rl_mask(ap_rl_mask),
    .ap_rl_win(ap_rl_win),
    .rl_ap_rsp_valid(rl_ap_rsp_valid),
    .rl_ap_rsp_grant(rl_ap_rsp_grant),
    .pt_rl_done_valid(pt_rl_done_valid),
    .pt_rl_done_slot(pt_rl_done_slot),
    .pt_rl_abort_valid(pt_rl_abort_valid),
    .pt_rl_abort_slot(pt_rl_abort_slot),
    .cs_rl_seq_valid(cs_rl_seq_valid),
    .cs_rl_seq_slot(cs_rl_seq_slot),
    .jw_rl_durable_valid(jw_rl_durable_valid),
    .jw_rl_durable_slot(jw_rl_durable_slot),
    .ap_slot_free_valid(ap_slot_free_valid),
    .ap_slot_free_slot(ap_slot_free_slot),
    .jw_slot_free_valid(jw_slot_free_valid),
    .jw_slot_free_slot(jw_slot_free_slot),
    .rl_ready_vec(rl_ready_vec),
    .slot_valid(slot_valid),
    .slot_durable(slot_durable),
    .slot_applying(slot_applying),
    .slot_chunk(slot_chunk),
    .slot_mask(slot_mask),
    .durable_hit(durable_hit),
    .free_hit(free_hit),
    .lock_valid(lock_valid),
    .lock_class(lock_class),
    .lock_chunk(lock_chunk),
    .lock_mask(lock_mask),
    .window_valid(window_valid),
    .window_chunk(window_chunk),
    .window_mask(window_mask),
    .wait_valid(wait_valid),
    .wait_chunk(wait_chunk),
    .wait_mask(wait_mask),
    .chunk_s2(chunk_s2),
    .mask_s2(mask_s2),
    .class_s2(class_s2),
    .read_lock_grant_s2(read_lock_grant_s2),
    .window_grant_s2(window_grant_s2)
);
