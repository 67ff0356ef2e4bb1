// Range lock

module bza_range_lock (
    clk,
    rst_n,
    in_rl_valid,
    rl_in_ready,
    in_rl_slot,
    in_rl_chunk,
    in_rl_mask,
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
    rl_ap_rsp_win,
    rl_ap_rsp_stale,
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
    rl_pf_vec
);


  // The shared include files hold constants for every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "bza_params.vh"
  `include "bza_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter integer SLOTS = BZA_SLOTS;

  input wire clk;
  input wire rst_n;
  input wire in_rl_valid;
  output wire rl_in_ready;
  input wire [BZA_SLOT_W-1:0] in_rl_slot;
  input wire [BZA_CHUNK_W-1:0] in_rl_chunk;
  input wire [BZA_CHUNK_MUS-1:0] in_rl_mask;
  input wire rd_rl_valid;
  output wire rl_rd_ready;
  input wire rd_rl_unlock;
  input wire rd_rl_class;
  input wire [BZA_SLOT_W-1:0] rd_rl_slot;
  input wire [BZA_CHUNK_W-1:0] rd_rl_chunk;
  input wire [BZA_CHUNK_MUS-1:0] rd_rl_mask;
  input wire [BZA_RLOCK_W-1:0] rd_rl_lock;
  output wire rl_rd_rsp_valid;
  output wire rl_rd_rsp_grant;
  output wire [BZA_RLOCK_W-1:0] rl_rd_rsp_lock;
  input wire ap_rl_valid;
  output wire rl_ap_ready;
  input wire ap_rl_unlock;
  input wire ap_rl_gc;
  input wire [BZA_SLOT_W-1:0] ap_rl_slot;
  input wire [BZA_CHUNK_W-1:0] ap_rl_chunk;
  input wire [BZA_CHUNK_MUS-1:0] ap_rl_mask;
  input wire [BZA_WIN_W-1:0] ap_rl_win;
  output wire rl_ap_rsp_valid;
  output wire rl_ap_rsp_grant;
  output wire [BZA_WIN_W-1:0] rl_ap_rsp_win;
  output wire [BZA_CHUNK_MUS-1:0] rl_ap_rsp_stale;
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
  output wire [BZA_SLOTS-1:0] rl_ready_vec;
  output wire [BZA_SLOTS-1:0] rl_pf_vec;

  // Requesters
  localparam integer REQ_INTAKE = 0;
  localparam integer REQ_READER = 1;
  localparam integer REQ_APPLY = 2;

  // Request kinds
  localparam [2:0] KIND_IDLE = 3'd0;
  localparam [2:0] KIND_ALLOC = 3'd1;
  localparam [2:0] KIND_READ_LOCK = 3'd2;
  localparam [2:0] KIND_READ_UNLOCK = 3'd3;
  localparam [2:0] KIND_WINDOW = 3'd4;
  localparam [2:0] KIND_WINDOW_UNLOCK = 3'd5;

  genvar i;
  integer k;

  // Slot table
  wire [SLOTS-1:0] slot_valid;
  wire [SLOTS-1:0] slot_seqd;
  wire [SLOTS-1:0] slot_durable;
  wire [SLOTS-1:0] slot_applying;
  wire [SLOTS-1:0] slot_pfdone;
  wire [SLOTS*BZA_CHUNK_W-1:0] slot_chunk;
  wire [SLOTS*BZA_CHUNK_MUS-1:0] slot_mask;
  wire [SLOTS*BZA_CHUNK_MUS-1:0] slot_stale;
  wire [SLOTS-1:0] durable_hit;
  wire [SLOTS-1:0] free_hit;
  wire [SLOTS-1:0] slot_ready;

  // Read locks, apply window and waiting apply
  reg [BZA_RLOCKS-1:0] lock_valid;
  reg [BZA_RLOCKS-1:0] lock_class;
  reg [BZA_RLOCKS*BZA_CHUNK_W-1:0] lock_chunk;
  reg [BZA_RLOCKS*BZA_CHUNK_MUS-1:0] lock_mask;
  reg [BZA_RLOCKS*BZA_SLOT_W-1:0] lock_slot;
  reg [BZA_WINDOWS-1:0] window_valid;
  reg [BZA_WINDOWS*BZA_CHUNK_W-1:0] window_chunk;
  reg [BZA_WINDOWS*BZA_CHUNK_MUS-1:0] window_mask;
  reg wait_valid;
  reg [BZA_CHUNK_W-1:0] wait_chunk;
  reg [BZA_CHUNK_MUS-1:0] wait_mask;

  // Arbiter
  reg [2:0] last_grant;
  reg [2:0] grant;
  wire [2:0] request = {ap_rl_valid, rd_rl_valid, in_rl_valid};

  // Stage 1 request
  reg [2:0] kind_s1;
  wire [BZA_CHUNK_W-1:0] chunk_s1;
  wire [BZA_CHUNK_MUS-1:0] mask_s1;
  wire [BZA_SLOT_W-1:0] slot_s1;
  wire [SLOTS-1:0] slot_chunk_eq_s1;
  wire [BZA_RLOCKS-1:0] lock_chunk_eq_s1;
  wire [BZA_WINDOWS-1:0] window_chunk_eq_s1;
  wire wait_chunk_eq_s1;
  wire ahead_chunk_eq_s1;

  // Stage 2 request
  reg [2:0] kind_s2;
  reg [BZA_CHUNK_W-1:0] chunk_s2;
  reg [BZA_CHUNK_MUS-1:0] mask_s2;
  reg [BZA_SLOT_W-1:0] slot_s2;
  reg class_s2;
  reg gc_s2;
  reg [BZA_RLOCK_W-1:0] lock_s2;
  reg [BZA_WIN_W-1:0] win_s2;
  reg [SLOTS-1:0] slot_chunk_eq_s2;
  reg [BZA_RLOCKS-1:0] lock_chunk_eq_s2;
  reg [BZA_WINDOWS-1:0] window_chunk_eq_s2;
  reg wait_chunk_eq_s2;
  reg ahead_chunk_eq_s2;

  // Entries written by the request one stage ahead
  reg [SLOTS-1:0] ahead_slot_s2;
  reg [BZA_RLOCKS-1:0] ahead_lock_s2;
  reg [BZA_WINDOWS-1:0] ahead_window_s2;
  reg ahead_wait_s2;

  // Stage 2 decision
  wire [SLOTS-1:0] slot_select_s2;
  wire [SLOTS-1:0] slot_eq_s2;
  wire [BZA_RLOCKS-1:0] lock_eq_s2;
  wire [BZA_WINDOWS-1:0] window_eq_s2;
  wire wait_eq_s2;
  wire [SLOTS-1:0] slot_live_s2;
  wire [SLOTS-1:0] slot_hit_s2;
  wire [BZA_RLOCKS-1:0] lock_hit_s2;
  wire [BZA_WINDOWS-1:0] window_hit_s2;
  wire wait_hit_s2;
  reg [BZA_RLOCK_W-1:0] lock_free_s2;
  reg [BZA_WIN_W-1:0] window_free_s2;
  reg [BZA_CHUNK_MUS-1:0] own_stale_s2;
  wire alloc_s2;
  wire read_lock_s2;
  wire read_unlock_s2;
  wire window_s2;
  wire window_unlock_s2;
  wire host_blocked_s2;
  wire read_lock_grant_s2;
  wire window_grant_s2;
  wire window_deny_s2;
  wire commit_grant_s2;
  wire [SLOTS-1:0] alloc_deps_s2;
  wire [SLOTS-1:0] stale_mark_s2;
  wire pfdone_set_s2;
  wire [BZA_SLOT_W-1:0] pfdone_slot_s2;

  // Responses
  reg rd_rsp_valid;
  reg rd_rsp_grant;
  reg [BZA_RLOCK_W-1:0] rd_rsp_lock;
  reg ap_rsp_valid;
  reg ap_rsp_grant;
  reg [BZA_WIN_W-1:0] ap_rsp_win;
  reg [BZA_CHUNK_MUS-1:0] ap_rsp_stale;

  // Pick the requester after the last winner
  // Every ready is held low in reset, so no transfer is taken while the tables clear.
  always @(*) begin
    grant = 3'b000;
    if (last_grant[REQ_INTAKE]) begin
      if (request[REQ_READER]) grant[REQ_READER] = 1'b1;
      else if (request[REQ_APPLY]) grant[REQ_APPLY] = 1'b1;
      else grant[REQ_INTAKE] = request[REQ_INTAKE];
    end else if (last_grant[REQ_READER]) begin
      if (request[REQ_APPLY]) grant[REQ_APPLY] = 1'b1;
      else if (request[REQ_INTAKE]) grant[REQ_INTAKE] = 1'b1;
      else grant[REQ_READER] = request[REQ_READER];
    end else begin
      if (request[REQ_INTAKE]) grant[REQ_INTAKE] = 1'b1;
      else if (request[REQ_READER]) grant[REQ_READER] = 1'b1;
      else grant[REQ_APPLY] = request[REQ_APPLY];
    end
    grant = grant & {3{rst_n}};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_grant <= 3'b100;
    end else if (grant != 3'b000) begin
      last_grant <= grant;
    end
  end

  assign rl_in_ready = grant[REQ_INTAKE];
  assign rl_rd_ready = grant[REQ_READER];
  assign rl_ap_ready = grant[REQ_APPLY];

  // Select the granted request
  always @(*) begin
    kind_s1 = KIND_IDLE;
    if (grant[REQ_INTAKE]) kind_s1 = KIND_ALLOC;
    else if (grant[REQ_READER]) kind_s1 = rd_rl_unlock ? KIND_READ_UNLOCK : KIND_READ_LOCK;
    else if (grant[REQ_APPLY]) kind_s1 = ap_rl_unlock ? KIND_WINDOW_UNLOCK : KIND_WINDOW;
  end

  assign chunk_s1 = ({BZA_CHUNK_W{grant[REQ_INTAKE]}} & in_rl_chunk) |
      ({BZA_CHUNK_W{grant[REQ_READER]}} & rd_rl_chunk) |
      ({BZA_CHUNK_W{grant[REQ_APPLY]}} & ap_rl_chunk);
  assign mask_s1 = ({BZA_CHUNK_MUS{grant[REQ_INTAKE]}} & in_rl_mask) |
      ({BZA_CHUNK_MUS{grant[REQ_READER]}} & rd_rl_mask) |
      ({BZA_CHUNK_MUS{grant[REQ_APPLY]}} & ap_rl_mask);
  assign slot_s1 = ({BZA_SLOT_W{grant[REQ_INTAKE]}} & in_rl_slot) |
      ({BZA_SLOT_W{grant[REQ_READER]}} & rd_rl_slot) |
      ({BZA_SLOT_W{grant[REQ_APPLY]}} & ap_rl_slot);

  // Compare chunk numbers
  generate
    for (i = 0; i < SLOTS; i = i + 1) begin : g_slot_eq
      assign slot_chunk_eq_s1[i] = slot_chunk[i*BZA_CHUNK_W+:BZA_CHUNK_W] == chunk_s1;
    end
    for (i = 0; i < BZA_RLOCKS; i = i + 1) begin : g_lock_eq
      assign lock_chunk_eq_s1[i] = lock_chunk[i*BZA_CHUNK_W+:BZA_CHUNK_W] == chunk_s1;
    end
    for (i = 0; i < BZA_WINDOWS; i = i + 1) begin : g_window_eq
      assign window_chunk_eq_s1[i] = window_chunk[i*BZA_CHUNK_W+:BZA_CHUNK_W] == chunk_s1;
    end
  endgenerate

  assign wait_chunk_eq_s1  = wait_chunk == chunk_s1;
  assign ahead_chunk_eq_s1 = chunk_s2 == chunk_s1;

  // Register stage 1
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kind_s2 <= KIND_IDLE;
    end else begin
      kind_s2 <= kind_s1;
    end
  end

  always @(posedge clk) begin
    chunk_s2 <= chunk_s1;
    mask_s2 <= mask_s1;
    slot_s2 <= slot_s1;
    class_s2 <= rd_rl_class;
    gc_s2 <= ap_rl_gc;
    lock_s2 <= rd_rl_lock;
    win_s2 <= ap_rl_win;
    slot_chunk_eq_s2 <= slot_chunk_eq_s1;
    lock_chunk_eq_s2 <= lock_chunk_eq_s1;
    window_chunk_eq_s2 <= window_chunk_eq_s1;
    wait_chunk_eq_s2 <= wait_chunk_eq_s1;
    ahead_chunk_eq_s2 <= ahead_chunk_eq_s1;
  end

  // Decode stage 2 request
  assign alloc_s2 = kind_s2 == KIND_ALLOC;
  assign read_lock_s2 = kind_s2 == KIND_READ_LOCK;
  assign read_unlock_s2 = kind_s2 == KIND_READ_UNLOCK;
  assign window_s2 = kind_s2 == KIND_WINDOW;
  assign window_unlock_s2 = kind_s2 == KIND_WINDOW_UNLOCK;

  generate
    for (i = 0; i < SLOTS; i = i + 1) begin : g_slot_select
      localparam [BZA_SLOT_W-1:0] INDEX = i;
      assign slot_select_s2[i] = slot_s2 == INDEX;
    end
  endgenerate

  // Patch the entry written one request ahead
  // Its chunk was loaded after the stage 1 compare, so the request-to-request compare stands in.
  assign slot_eq_s2 = (slot_chunk_eq_s2 & ~ahead_slot_s2) |
      ({SLOTS{ahead_chunk_eq_s2}} & ahead_slot_s2);
  assign lock_eq_s2 = (lock_chunk_eq_s2 & ~ahead_lock_s2) |
      ({BZA_RLOCKS{ahead_chunk_eq_s2}} & ahead_lock_s2);
  assign window_eq_s2 = (window_chunk_eq_s2 & ~ahead_window_s2) |
      ({BZA_WINDOWS{ahead_chunk_eq_s2}} & ahead_window_s2);
  assign wait_eq_s2 = ahead_wait_s2 ? ahead_chunk_eq_s2 : wait_chunk_eq_s2;

  // Intersect masks
  assign slot_live_s2 = slot_valid & ~free_hit;

  generate
    for (i = 0; i < SLOTS; i = i + 1) begin : g_slot_hit
      assign slot_hit_s2[i] = slot_eq_s2[i] && slot_live_s2[i] &&
          |(slot_mask[i*BZA_CHUNK_MUS+:BZA_CHUNK_MUS] & mask_s2);
    end
    for (i = 0; i < BZA_RLOCKS; i = i + 1) begin : g_lock_hit
      assign lock_hit_s2[i] = lock_eq_s2[i] && lock_valid[i] &&
          |(lock_mask[i*BZA_CHUNK_MUS+:BZA_CHUNK_MUS] & mask_s2);
    end
    for (i = 0; i < BZA_WINDOWS; i = i + 1) begin : g_window_hit
      assign window_hit_s2[i] = window_eq_s2[i] && window_valid[i] &&
          |(window_mask[i*BZA_CHUNK_MUS+:BZA_CHUNK_MUS] & mask_s2);
    end
  endgenerate

  assign wait_hit_s2 = wait_eq_s2 && wait_valid && |(wait_mask & mask_s2);

  // Find the lowest free entries
  always @(*) begin
    lock_free_s2 = {BZA_RLOCK_W{1'b0}};
    for (k = BZA_RLOCKS - 1; k >= 0; k = k - 1) begin
      if (!lock_valid[k]) lock_free_s2 = k[BZA_RLOCK_W-1:0];
    end
  end

  always @(*) begin
    window_free_s2 = {BZA_WIN_W{1'b0}};
    for (k = BZA_WINDOWS - 1; k >= 0; k = k - 1) begin
      if (!window_valid[k]) window_free_s2 = k[BZA_WIN_W-1:0];
    end
  end

  // Decide
  assign host_blocked_s2 = |(slot_hit_s2 & (slot_durable | durable_hit | slot_applying));
  assign read_lock_grant_s2 = read_lock_s2 && lock_valid != {BZA_RLOCKS{1'b1}} &&
      window_hit_s2 == {BZA_WINDOWS{1'b0}} && !wait_hit_s2 &&
      (class_s2 == BZA_RL_PREFETCH || !host_blocked_s2);
  assign window_grant_s2 = window_s2 && window_valid != {BZA_WINDOWS{1'b1}} &&
      lock_hit_s2 == {BZA_RLOCKS{1'b0}} && window_hit_s2 == {BZA_WINDOWS{1'b0}};
  assign window_deny_s2 = window_s2 && !window_grant_s2;
  assign commit_grant_s2 = window_grant_s2 && !gc_s2;

  // Build slot table writes
  assign alloc_deps_s2 = slot_hit_s2 & ~slot_seqd & ~slot_select_s2;
  assign stale_mark_s2 = {SLOTS{window_grant_s2}} & slot_eq_s2 & slot_live_s2 & slot_pfdone &
      ~({SLOTS{!gc_s2}} & slot_select_s2);
  assign pfdone_set_s2 = read_unlock_s2 && lock_valid[lock_s2] && lock_class[lock_s2] == BZA_RL_PREFETCH;
  assign pfdone_slot_s2 = lock_slot[lock_s2*BZA_SLOT_W+:BZA_SLOT_W];

  always @(*) begin
    own_stale_s2 = {BZA_CHUNK_MUS{1'b0}};
    for (k = 0; k < SLOTS; k = k + 1) begin
      own_stale_s2 = own_stale_s2 |
          ({BZA_CHUNK_MUS{slot_select_s2[k]}} & slot_stale[k*BZA_CHUNK_MUS+:BZA_CHUNK_MUS]);
    end
  end

  bza_rl_slot_table #(
      .SLOTS(SLOTS)
  ) u_slot_table (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_valid_s2(alloc_s2),
      .alloc_slot_s2(slot_s2),
      .alloc_chunk_s2(chunk_s2),
      .alloc_mask_s2(mask_s2),
      .alloc_deps_s2(alloc_deps_s2),
      .applying_set_s2(commit_grant_s2),
      .applying_slot_s2(slot_s2),
      .stale_mark_s2(stale_mark_s2),
      .stale_mask_s2(mask_s2),
      .pfdone_set_s2(pfdone_set_s2),
      .pfdone_slot_s2(pfdone_slot_s2),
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
      .slot_valid(slot_valid),
      .slot_seqd(slot_seqd),
      .slot_durable(slot_durable),
      .slot_applying(slot_applying),
      .slot_pfdone(slot_pfdone),
      .slot_chunk(slot_chunk),
      .slot_mask(slot_mask),
      .slot_stale(slot_stale),
      .durable_hit(durable_hit),
      .free_hit(free_hit),
      .slot_ready(slot_ready)
  );

  // Update read locks
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_valid <= {BZA_RLOCKS{1'b0}};
      lock_class <= {BZA_RLOCKS{1'b0}};
    end else if (read_lock_grant_s2) begin
      lock_valid[lock_free_s2] <= 1'b1;
      lock_class[lock_free_s2] <= class_s2;
    end else if (read_unlock_s2) begin
      lock_valid[lock_s2] <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (read_lock_grant_s2) begin
      lock_chunk[lock_free_s2*BZA_CHUNK_W+:BZA_CHUNK_W] <= chunk_s2;
      lock_mask[lock_free_s2*BZA_CHUNK_MUS+:BZA_CHUNK_MUS] <= mask_s2;
      lock_slot[lock_free_s2*BZA_SLOT_W+:BZA_SLOT_W] <= slot_s2;
    end
  end

  // Update apply window
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_valid <= {BZA_WINDOWS{1'b0}};
    end else if (window_grant_s2) begin
      window_valid[window_free_s2] <= 1'b1;
    end else if (window_unlock_s2) begin
      window_valid[win_s2] <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (window_grant_s2) begin
      window_chunk[window_free_s2*BZA_CHUNK_W+:BZA_CHUNK_W] <= chunk_s2;
      window_mask[window_free_s2*BZA_CHUNK_MUS+:BZA_CHUNK_MUS] <= mask_s2;
    end
  end

  // Hold a denied window request as the waiting apply
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_valid <= 1'b0;
    end else if (window_s2) begin
      wait_valid <= window_deny_s2;
    end
  end

  always @(posedge clk) begin
    if (window_deny_s2) begin
      wait_chunk <= chunk_s2;
      wait_mask  <= mask_s2;
    end
  end

  // Remember the entry written this cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ahead_slot_s2   <= {SLOTS{1'b0}};
      ahead_lock_s2   <= {BZA_RLOCKS{1'b0}};
      ahead_window_s2 <= {BZA_WINDOWS{1'b0}};
      ahead_wait_s2   <= 1'b0;
    end else begin
      ahead_slot_s2   <= {SLOTS{alloc_s2}} & slot_select_s2;
      ahead_lock_s2   <= {BZA_RLOCKS{read_lock_grant_s2}} & (1 << lock_free_s2);
      ahead_window_s2 <= {BZA_WINDOWS{window_grant_s2}} & (1 << window_free_s2);
      ahead_wait_s2   <= window_deny_s2;
    end
  end

  // Register responses
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_rsp_valid <= 1'b0;
      rd_rsp_grant <= 1'b0;
      rd_rsp_lock  <= {BZA_RLOCK_W{1'b0}};
      ap_rsp_valid <= 1'b0;
      ap_rsp_grant <= 1'b0;
      ap_rsp_win   <= {BZA_WIN_W{1'b0}};
      ap_rsp_stale <= {BZA_CHUNK_MUS{1'b0}};
    end else begin
      rd_rsp_valid <= read_lock_s2;
      rd_rsp_grant <= read_lock_grant_s2;
      rd_rsp_lock  <= read_lock_grant_s2 ? lock_free_s2 : {BZA_RLOCK_W{1'b0}};
      ap_rsp_valid <= window_s2;
      ap_rsp_grant <= window_grant_s2;
      ap_rsp_win   <= window_grant_s2 ? window_free_s2 : {BZA_WIN_W{1'b0}};
      ap_rsp_stale <= commit_grant_s2 ? own_stale_s2 : {BZA_CHUNK_MUS{1'b0}};
    end
  end

  assign rl_rd_rsp_valid = rd_rsp_valid;
  assign rl_rd_rsp_grant = rd_rsp_grant;
  assign rl_rd_rsp_lock  = rd_rsp_lock;
  assign rl_ap_rsp_valid = ap_rsp_valid;
  assign rl_ap_rsp_grant = ap_rsp_grant;
  assign rl_ap_rsp_win   = ap_rsp_win;
  assign rl_ap_rsp_stale = ap_rsp_stale;

  // Pad the ready vector
  generate
    if (SLOTS < BZA_SLOTS) begin : g_ready_pad
      assign rl_ready_vec = {{(BZA_SLOTS - SLOTS) {1'b0}}, slot_ready};
      assign rl_pf_vec = {{(BZA_SLOTS - SLOTS) {1'b0}}, slot_pfdone};
    end else begin : g_ready_full
      assign rl_ready_vec = slot_ready;
      assign rl_pf_vec = slot_pfdone;
    end
  endgenerate

endmodule
