// L2P reader

module bza_l2p_read (
    clk,
    rst_n,
    in_rd_valid,
    rd_in_ready,
    in_rd_tag,
    in_rd_lpn,
    in_rd_count,
    in_alloc_valid,
    in_alloc_slot,
    in_alloc_lpn,
    in_alloc_count,
    in_alloc_rows,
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
    ax_rd_r_data,
    ax_rd_r_resp,
    ax_rd_r_last,
    ax_rd_r_rtag,
    ax_rd_ar_sent,
    ax_rd_ar_sent_rtag,
    rd_sm_old_wr_valid,
    rd_sm_old_wr_row,
    rd_sm_old_wr_data,
    rd_cpl_valid,
    ca_rd_cpl_ready,
    rd_cpl_tag,
    rd_cpl_status,
    rd_cpl_ppas,
    rd_cpl_mask,
    rd_cpl_last,
    cr_l2p_base,
    pw_freeze,
    cr_fatal,
    rd_err_axi,
    rd_fatal,
    rd_stopped,
    rd_err_tag
);

  `include "bza_params.vh"
  `include "bza_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire in_rd_valid;
  output wire rd_in_ready;
  input wire [BZA_HTAG_W-1:0] in_rd_tag;
  input wire [BZA_LPN_W-1:0] in_rd_lpn;
  input wire [BZA_COUNT_W-1:0] in_rd_count;
  input wire in_alloc_valid;
  input wire [BZA_SLOT_W-1:0] in_alloc_slot;
  input wire [BZA_LPN_W-1:0] in_alloc_lpn;
  input wire [BZA_COUNT_W-1:0] in_alloc_count;
  input wire [BZA_ROWLIST_W-1:0] in_alloc_rows;
  output wire rd_pf_ready;
  output wire rd_rl_valid;
  input wire rl_rd_ready;
  output wire rd_rl_unlock;
  output wire rd_rl_class;
  output wire [BZA_SLOT_W-1:0] rd_rl_slot;
  output wire [BZA_CHUNK_W-1:0] rd_rl_chunk;
  output wire [BZA_CHUNK_MUS-1:0] rd_rl_mask;
  output wire [BZA_RLOCK_W-1:0] rd_rl_lock;
  input wire rl_rd_rsp_valid;
  input wire rl_rd_rsp_grant;
  input wire [BZA_RLOCK_W-1:0] rl_rd_rsp_lock;
  output wire rd_ar_valid;
  input wire ax_rd_ar_ready;
  output wire [BZA_AXI_ADDR_W-1:0] rd_ar_addr;
  output wire [BZA_AXI_LEN_W-1:0] rd_ar_len;
  output wire [BZA_RTAG_W-1:0] rd_ar_rtag;
  input wire ax_rd_r_valid;
  input wire [BZA_AXI_DATA_W-1:0] ax_rd_r_data;
  input wire [1:0] ax_rd_r_resp;
  input wire ax_rd_r_last;
  input wire [BZA_RTAG_W-1:0] ax_rd_r_rtag;
  input wire ax_rd_ar_sent;
  input wire [BZA_RTAG_W-1:0] ax_rd_ar_sent_rtag;
  output wire rd_sm_old_wr_valid;
  output wire [BZA_ROW_W-1:0] rd_sm_old_wr_row;
  output wire [BZA_ROW_BITS-1:0] rd_sm_old_wr_data;
  output wire rd_cpl_valid;
  input wire ca_rd_cpl_ready;
  output wire [BZA_HTAG_W-1:0] rd_cpl_tag;
  output wire [2:0] rd_cpl_status;
  output wire [BZA_ROW_BITS-1:0] rd_cpl_ppas;
  output wire [BZA_LANES-1:0] rd_cpl_mask;
  output wire rd_cpl_last;
  input wire [BZA_AXI_ADDR_W-1:0] cr_l2p_base;
  input wire pw_freeze;
  input wire cr_fatal;
  output wire rd_err_axi;
  output wire rd_fatal;
  output wire rd_stopped;
  output wire [BZA_HTAG_W-1:0] rd_err_tag;

  localparam integer PF_DEPTH = BZA_SLOTS;
  localparam integer HOST_DEPTH = 2;
  localparam integer CPL_DEPTH = 3;
  localparam integer BUF_DEPTH = BZA_RLOCKS * BZA_GROUPS;
  localparam integer RANGE_BITS = BZA_CHUNK_W + 2 * BZA_GROUP_W + BZA_CHUNK_MUS;
  localparam integer PF_BITS = BZA_SLOT_W + BZA_ROWLIST_W + RANGE_BITS;
  localparam integer HOST_BITS = BZA_HTAG_W + RANGE_BITS;
  localparam integer DONE_BITS = BZA_RLOCK_W + BZA_HTAG_W + 2 * BZA_GROUP_W + BZA_CHUNK_MUS;
  localparam integer CPL_BITS = BZA_HTAG_W + 3 + BZA_ROW_BITS + BZA_LANES + 1;
  localparam integer RETRY_W = $clog2(BZA_READ_RETRY);
  localparam [BZA_RLOCK_W:0] LOCKS_ALL = BZA_RLOCKS[BZA_RLOCK_W:0];

  localparam [1:0] LK_IDLE = 2'd0;
  localparam [1:0] LK_QUEUED = 2'd1;
  localparam [1:0] LK_WAIT = 2'd2;

  integer i;

  // Range of a descriptor
  // Packs {chunk, first group, beats - 1, MU mask} for one LPN and count. A
  // count of 32 wraps to 0 in the last-MU sum, which still gives MU 31.
  /* verilator lint_off UNUSEDSIGNAL */
  function [RANGE_BITS-1:0] range_of;
    input [BZA_LPN_W-1:0] lpn;
    input [BZA_COUNT_W-1:0] count;
    reg [BZA_COUNT_W:0] stop;
    reg [BZA_MU_OFF_W-1:0] last_mu;
    reg [BZA_CHUNK_MUS-1:0] mask;
    reg [BZA_GROUP_W-1:0] first_group;
    reg [BZA_GROUP_W-1:0] last_group;
    integer b;
    begin
      stop = {2'b00, lpn[BZA_MU_OFF_W-1:0]} + {1'b0, count};
      last_mu = lpn[BZA_MU_OFF_W-1:0] + count[BZA_MU_OFF_W-1:0] - 1'b1;
      first_group = lpn[BZA_MU_OFF_W-1:2];
      last_group = last_mu[BZA_MU_OFF_W-1:2];
      for (b = 0; b < BZA_CHUNK_MUS; b = b + 1) begin
        mask[b] = (b[BZA_COUNT_W:0] >= {2'b00, lpn[BZA_MU_OFF_W-1:0]}) && (b[BZA_COUNT_W:0] < stop);
      end
      range_of = {lpn[BZA_LPN_W-1:BZA_MU_OFF_W], first_group, last_group - first_group, mask};
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Prefetch job queue, one entry per slot
  wire pf_valid;
  wire pf_pop;
  wire [PF_BITS-1:0] pf_head;
  wire [$clog2(PF_DEPTH + 1)-1:0] pf_count;

  bza_fifo #(
      .WIDTH(PF_BITS),
      .DEPTH(PF_DEPTH)
  ) u_pf_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_alloc_valid),
      .in_ready(rd_pf_ready),
      .in_data({in_alloc_slot, in_alloc_rows, range_of(in_alloc_lpn, in_alloc_count)}),
      .out_valid(pf_valid),
      .out_ready(pf_pop),
      .out_data(pf_head),
      .count(pf_count)
  );

  wire [BZA_SLOT_W-1:0] pf_slot = pf_head[PF_BITS-1-:BZA_SLOT_W];
  wire [BZA_ROWLIST_W-1:0] pf_rows = pf_head[RANGE_BITS+:BZA_ROWLIST_W];
  wire [RANGE_BITS-1:0] pf_range = pf_head[RANGE_BITS-1:0];

  // Host read queue
  wire host_valid;
  wire host_pop;
  wire [HOST_BITS-1:0] host_head;
  wire [1:0] host_count;

  bza_fifo #(
      .WIDTH(HOST_BITS),
      .DEPTH(HOST_DEPTH)
  ) u_host_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_rd_valid),
      .in_ready(rd_in_ready),
      .in_data({in_rd_tag, range_of(in_rd_lpn, in_rd_count)}),
      .out_valid(host_valid),
      .out_ready(host_pop),
      .out_data(host_head),
      .count(host_count)
  );

  wire [BZA_HTAG_W-1:0] host_tag = host_head[HOST_BITS-1-:BZA_HTAG_W];
  wire [RANGE_BITS-1:0] host_range = host_head[RANGE_BITS-1:0];

  // Lock contexts
  reg ctx_class[0:BZA_RLOCKS-1];
  reg [BZA_SLOT_W-1:0] ctx_slot[0:BZA_RLOCKS-1];
  reg [BZA_ROWLIST_W-1:0] ctx_rows[0:BZA_RLOCKS-1];
  reg [BZA_HTAG_W-1:0] ctx_tag[0:BZA_RLOCKS-1];
  reg [RANGE_BITS-1:0] ctx_range[0:BZA_RLOCKS-1];
  reg [BZA_GROUP_W-1:0] beat_count[0:BZA_RLOCKS-1];
  reg [BZA_RLOCKS-1:0] err_seen;
  reg [BZA_RLOCKS-1:0] ar_pend;
  reg [BZA_RLOCKS-1:0] unlock_pend;
  reg [BZA_RLOCKS-1:0] post_busy;
  reg [BZA_RLOCKS-1:0] ar_unsent;
  reg [BZA_RLOCKS-1:0] read_drop;
  reg freeze_seen;

  // Lock request state
  reg [1:0] pf_lock_state;
  reg [1:0] host_lock_state;
  reg oldest_host;
  reg last_lock_host;
  reg host_from_retry;
  reg [RETRY_W-1:0] host_entry;
  reg [BZA_RLOCK_W:0] locks_held;

  // Retry buffer
  reg [BZA_READ_RETRY-1:0] retry_valid;
  reg [BZA_HTAG_W-1:0] retry_tag[0:BZA_READ_RETRY-1];
  reg [RANGE_BITS-1:0] retry_range[0:BZA_READ_RETRY-1];
  reg [RETRY_W-1:0] retry_next;

  // Range lock request register
  reg rl_valid;
  reg rl_unlock;
  reg rl_class;
  reg [BZA_SLOT_W-1:0] rl_slot;
  reg [BZA_CHUNK_W-1:0] rl_chunk;
  reg [BZA_CHUNK_MUS-1:0] rl_mask;
  reg [BZA_RLOCK_W-1:0] rl_lock;

  wire rl_accept = rl_valid && rl_rd_ready;
  wire rl_load_en = !rl_valid || rl_rd_ready;

  // Pick next unlock
  reg [BZA_RLOCK_W-1:0] unlock_pick;
  always @(*) begin
    unlock_pick = {BZA_RLOCK_W{1'b0}};
    for (i = BZA_RLOCKS - 1; i >= 0; i = i - 1) begin
      if (unlock_pend[i]) begin
        unlock_pick = i[BZA_RLOCK_W-1:0];
      end
    end
  end

  // Pick next retry entry
  reg [RETRY_W-1:0] retry_pick;
  reg [RETRY_W-1:0] retry_probe;
  always @(*) begin
    retry_pick  = retry_next;
    retry_probe = retry_next;
    for (i = BZA_READ_RETRY - 1; i >= 0; i = i - 1) begin
      retry_probe = retry_next + i[RETRY_W-1:0];
      if (retry_valid[retry_probe]) begin
        retry_pick = retry_probe;
      end
    end
  end

  // Find a free retry entry
  reg [RETRY_W-1:0] retry_free;
  always @(*) begin
    retry_free = {RETRY_W{1'b0}};
    for (i = BZA_READ_RETRY - 1; i >= 0; i = i - 1) begin
      if (!retry_valid[i]) begin
        retry_free = i[RETRY_W-1:0];
      end
    end
  end

  // Choose the host read to ask for
  // A fresh read is asked for only while a retry entry is free to take it on a
  // deny. A host read is asked for only while a read lock is free after the
  // prefetch request in flight, so a deny means a range conflict and not a
  // shortage of locks.
  wire fresh_ok = host_valid && !(&retry_valid);
  wire retry_ok = |retry_valid;
  wire pf_busy = pf_lock_state != LK_IDLE;
  wire lock_free = (locks_held + {{BZA_RLOCK_W{1'b0}}, pf_busy}) < LOCKS_ALL;
  wire pick_retry = retry_ok && (!fresh_ok || !host_from_retry);
  wire [BZA_CHUNK_W-1:0] pick_chunk = pick_retry ? retry_range[retry_pick][RANGE_BITS-1-:BZA_CHUNK_W] : host_range[RANGE_BITS-1-:BZA_CHUNK_W];
  wire [BZA_CHUNK_MUS-1:0] pick_mask = pick_retry ? retry_range[retry_pick][BZA_CHUNK_MUS-1:0] : host_range[BZA_CHUNK_MUS-1:0];

  // Pick next lock request
  // Unlocks go first because they free entries that other requests wait for.
  wire pf_want = pf_valid && (pf_lock_state == LK_IDLE) && !pw_freeze;
  wire host_want = (fresh_ok || retry_ok) && (host_lock_state == LK_IDLE) && lock_free && !pw_freeze;
  wire load_unlock = rl_load_en && (|unlock_pend);
  wire load_host = rl_load_en && !(|unlock_pend) && host_want && (!pf_want || !last_lock_host);
  wire load_pf = rl_load_en && !(|unlock_pend) && pf_want && !load_host;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rl_valid <= 1'b0;
      rl_unlock <= 1'b0;
      rl_class <= BZA_RL_HOST;
      rl_slot <= {BZA_SLOT_W{1'b0}};
      rl_chunk <= {BZA_CHUNK_W{1'b0}};
      rl_mask <= {BZA_CHUNK_MUS{1'b0}};
      rl_lock <= {BZA_RLOCK_W{1'b0}};
      last_lock_host <= 1'b0;
      host_from_retry <= 1'b0;
      host_entry <= {RETRY_W{1'b0}};
      retry_next <= {RETRY_W{1'b0}};
    end else if (rl_load_en) begin
      rl_valid <= load_unlock || load_host || load_pf;
      if (load_unlock) begin
        rl_unlock <= 1'b1;
        rl_class  <= ctx_class[unlock_pick];
        rl_slot   <= ctx_slot[unlock_pick];
        rl_chunk  <= ctx_range[unlock_pick][RANGE_BITS-1-:BZA_CHUNK_W];
        rl_mask   <= ctx_range[unlock_pick][BZA_CHUNK_MUS-1:0];
        rl_lock   <= unlock_pick;
      end else if (load_host) begin
        rl_unlock <= 1'b0;
        rl_class <= BZA_RL_HOST;
        rl_slot <= {BZA_SLOT_W{1'b0}};
        rl_chunk <= pick_chunk;
        rl_mask <= pick_mask;
        rl_lock <= {BZA_RLOCK_W{1'b0}};
        last_lock_host <= 1'b1;
        host_from_retry <= pick_retry;
        host_entry <= pick_retry ? retry_pick : retry_free;
        if (pick_retry) begin
          retry_next <= retry_pick + 1'b1;
        end
      end else if (load_pf) begin
        rl_unlock <= 1'b0;
        rl_class <= BZA_RL_PREFETCH;
        rl_slot <= pf_slot;
        rl_chunk <= pf_range[RANGE_BITS-1-:BZA_CHUNK_W];
        rl_mask <= pf_range[BZA_CHUNK_MUS-1:0];
        rl_lock <= {BZA_RLOCK_W{1'b0}};
        last_lock_host <= 1'b0;
      end
    end
  end

  assign rd_rl_valid  = rl_valid;
  assign rd_rl_unlock = rl_unlock;
  assign rd_rl_class  = rl_class;
  assign rd_rl_slot   = rl_slot;
  assign rd_rl_chunk  = rl_chunk;
  assign rd_rl_mask   = rl_mask;
  assign rd_rl_lock   = rl_lock;

  // Route lock responses
  // At most one request per queue waits, and answers return in request order.
  wire lock_accept_pf = rl_accept && !rl_unlock && (rl_class == BZA_RL_PREFETCH);
  wire lock_accept_host = rl_accept && !rl_unlock && (rl_class == BZA_RL_HOST);
  wire rsp_host = (host_lock_state == LK_WAIT) && ((pf_lock_state != LK_WAIT) || oldest_host);
  wire rsp_pf = (pf_lock_state == LK_WAIT) && !rsp_host;
  wire grant_pf = rl_rd_rsp_valid && rsp_pf && rl_rd_rsp_grant;
  wire grant_host = rl_rd_rsp_valid && rsp_host && rl_rd_rsp_grant;
  wire deny_host = rl_rd_rsp_valid && rsp_host && !rl_rd_rsp_grant;
  wire [BZA_RLOCK_W-1:0] grant_lock = rl_rd_rsp_lock;
  wire step_aside = deny_host && !host_from_retry;
  wire retry_granted = grant_host && host_from_retry;

  assign pf_pop   = grant_pf;
  assign host_pop = (grant_host || deny_host) && !host_from_retry;

  reg [1:0] pf_lock_next;
  reg [1:0] host_lock_next;

  always @(*) begin
    pf_lock_next = pf_lock_state;
    if (load_pf) begin
      pf_lock_next = LK_QUEUED;
    end else if (lock_accept_pf) begin
      pf_lock_next = LK_WAIT;
    end else if (rl_rd_rsp_valid && rsp_pf) begin
      pf_lock_next = LK_IDLE;
    end
    host_lock_next = host_lock_state;
    if (load_host) begin
      host_lock_next = LK_QUEUED;
    end else if (lock_accept_host) begin
      host_lock_next = LK_WAIT;
    end else if (rl_rd_rsp_valid && rsp_host) begin
      host_lock_next = LK_IDLE;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pf_lock_state <= LK_IDLE;
      host_lock_state <= LK_IDLE;
      oldest_host <= 1'b0;
    end else begin
      pf_lock_state   <= pf_lock_next;
      host_lock_state <= host_lock_next;
      if ((host_lock_next == LK_WAIT) && (pf_lock_next != LK_WAIT)) begin
        oldest_host <= 1'b1;
      end else if ((pf_lock_next == LK_WAIT) && (host_lock_next != LK_WAIT)) begin
        oldest_host <= 1'b0;
      end
    end
  end

  // Count held read locks
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      locks_held <= {(BZA_RLOCK_W + 1) {1'b0}};
    end else if ((grant_pf || grant_host) && !(rl_accept && rl_unlock)) begin
      locks_held <= locks_held + 1'b1;
    end else if (!(grant_pf || grant_host) && rl_accept && rl_unlock) begin
      locks_held <= locks_held - 1'b1;
    end
  end

  // Step aside or leave the retry buffer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retry_valid <= {BZA_READ_RETRY{1'b0}};
    end else if (step_aside) begin
      retry_valid[host_entry] <= 1'b1;
    end else if (retry_granted) begin
      retry_valid[host_entry] <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (step_aside) begin
      retry_tag[host_entry]   <= host_tag;
      retry_range[host_entry] <= host_range;
    end
  end

  // Pick next AR
  // A host read waits for its lock's buffer to drain before it reads. After
  // the freeze a host read that has not read yet is ended instead, so that no
  // lock waits for the host to take completions.
  reg [ BZA_RLOCKS-1:0] ar_ok;
  reg [ BZA_RLOCKS-1:0] read_end;
  reg [BZA_RLOCK_W-1:0] ar_pick;
  always @(*) begin
    ar_pick = {BZA_RLOCK_W{1'b0}};
    for (i = 0; i < BZA_RLOCKS; i = i + 1) begin
      ar_ok[i] = ar_pend[i] && ((ctx_class[i] == BZA_RL_PREFETCH) || (!post_busy[i] && !pw_freeze));
      read_end[i] = ar_pend[i] && (ctx_class[i] == BZA_RL_HOST) && pw_freeze;
    end
    for (i = BZA_RLOCKS - 1; i >= 0; i = i - 1) begin
      if (ar_ok[i]) begin
        ar_pick = i[BZA_RLOCK_W-1:0];
      end
    end
  end

  // AR request register
  reg ar_valid;
  reg [BZA_AXI_ADDR_W-1:0] ar_addr;
  reg [BZA_GROUP_W-1:0] ar_len;
  reg [BZA_RLOCK_W-1:0] ar_lock;
  wire halt;
  wire ar_load_en = !ar_valid || ax_rd_ar_ready;
  wire ar_load = ar_load_en && (|ar_ok) && !halt;
  wire [BZA_CHUNK_W+2*BZA_GROUP_W-1:0] ar_place = ctx_range[ar_pick][RANGE_BITS-1:BZA_CHUNK_MUS];
  wire [BZA_AXI_ADDR_W-1:0] ar_offset = {
    {(BZA_AXI_ADDR_W - BZA_CHUNK_W - BZA_GROUP_W - 4) {1'b0}},
    ar_place[BZA_CHUNK_W+2*BZA_GROUP_W-1:BZA_GROUP_W],
    4'b0000
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid <= 1'b0;
      ar_addr  <= {BZA_AXI_ADDR_W{1'b0}};
      ar_len   <= {BZA_GROUP_W{1'b0}};
      ar_lock  <= {BZA_RLOCK_W{1'b0}};
    end else if (ar_load_en) begin
      ar_valid <= ar_load;
      if (ar_load) begin
        ar_addr <= cr_l2p_base + ar_offset;
        ar_len  <= ar_place[BZA_GROUP_W-1:0];
        ar_lock <= ar_pick;
      end
    end
  end

  assign rd_ar_valid = ar_valid;
  assign rd_ar_addr  = ar_addr;
  assign rd_ar_len   = {{(BZA_AXI_LEN_W - BZA_GROUP_W) {1'b0}}, ar_len};
  assign rd_ar_rtag  = {{(BZA_RTAG_W - BZA_RLOCK_W) {1'b0}}, ar_lock};

  // Beat lookup
  wire [BZA_RLOCK_W-1:0] beat_lock = ax_rd_r_rtag[BZA_RLOCK_W-1:0];
  wire beat_host = (ctx_class[beat_lock] == BZA_RL_HOST);
  wire [BZA_GROUP_W-1:0] beat_index = beat_count[beat_lock];
  wire [2*BZA_GROUP_W+BZA_CHUNK_MUS-1:0] beat_range = ctx_range[beat_lock][2*BZA_GROUP_W+BZA_CHUNK_MUS-1:0];
  wire [BZA_GROUP_W-1:0] beat_group = beat_range[BZA_CHUNK_MUS+BZA_GROUP_W+:BZA_GROUP_W] + beat_index;
  wire [BZA_ROWLIST_W-1:0] beat_rows = ctx_rows[beat_lock];
  wire beat_err = err_seen[beat_lock] || (ax_rd_r_resp != BZA_AXI_OKAY);
  wire host_beat = ax_rd_r_valid && beat_host;
  wire host_done = host_beat && ax_rd_r_last && !read_drop[beat_lock];

  // Context and pending bits
  wire [BZA_RLOCKS-1:0] grant_onehot = (grant_pf || grant_host) ? ({{(BZA_RLOCKS - 1) {1'b0}}, 1'b1} << grant_lock) : {BZA_RLOCKS{1'b0}};
  wire post_done;
  wire [BZA_RLOCK_W-1:0] post_lock;

  // Drop host reads whose AR is still inside the block at the take
  // An AR already handed to the memory port cannot be withdrawn, so the read
  // keeps its lock until RLAST and its beats are thrown away. This makes the
  // AR handshake at the take edge, as seen on the AXI port, the boundary
  // between reads that complete and reads that are ended.
  wire [BZA_RLOCKS-1:0] ar_load_onehot = ar_load ? ({{(BZA_RLOCKS - 1) {1'b0}}, 1'b1} << ar_pick) : {BZA_RLOCKS{1'b0}};
  wire [BZA_RLOCKS-1:0] ar_sent_onehot = ax_rd_ar_sent ?
      ({{(BZA_RLOCKS - 1) {1'b0}}, 1'b1} << ax_rd_ar_sent_rtag[BZA_RLOCK_W-1:0]) : {BZA_RLOCKS{1'b0}};
  reg [BZA_RLOCKS-1:0] host_mask;
  always @(*) begin
    for (i = 0; i < BZA_RLOCKS; i = i + 1) begin
      host_mask[i] = (ctx_class[i] == BZA_RL_HOST);
    end
  end
  wire freeze_first = pw_freeze && !freeze_seen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_unsent   <= {BZA_RLOCKS{1'b0}};
      read_drop   <= {BZA_RLOCKS{1'b0}};
      freeze_seen <= 1'b0;
    end else begin
      freeze_seen <= pw_freeze;
      ar_unsent <= (ar_unsent & ~ar_sent_onehot) | ar_load_onehot;
      read_drop <= (read_drop & ~grant_onehot) | (freeze_first ? (ar_unsent & host_mask) : {BZA_RLOCKS{1'b0}});
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_pend <= {BZA_RLOCKS{1'b0}};
      unlock_pend <= {BZA_RLOCKS{1'b0}};
      post_busy <= {BZA_RLOCKS{1'b0}};
      err_seen <= {BZA_RLOCKS{1'b0}};
      for (i = 0; i < BZA_RLOCKS; i = i + 1) begin
        ctx_class[i]  <= BZA_RL_HOST;
        beat_count[i] <= {BZA_GROUP_W{1'b0}};
      end
    end else begin
      ar_pend <= (ar_pend | grant_onehot) & ~read_end &
          ~((ar_load ? {{(BZA_RLOCKS - 1) {1'b0}}, 1'b1} << ar_pick : {BZA_RLOCKS{1'b0}}));
      unlock_pend <= unlock_pend | read_end;
      if (grant_pf || grant_host) begin
        ctx_class[grant_lock]  <= grant_pf ? BZA_RL_PREFETCH : BZA_RL_HOST;
        beat_count[grant_lock] <= {BZA_GROUP_W{1'b0}};
        err_seen[grant_lock]   <= 1'b0;
      end
      if (ax_rd_r_valid) begin
        beat_count[beat_lock] <= beat_index + 1'b1;
        if (beat_host) begin
          err_seen[beat_lock] <= beat_err;
        end
        if (ax_rd_r_last) begin
          unlock_pend[beat_lock] <= 1'b1;
        end
      end
      if (load_unlock) begin
        unlock_pend[unlock_pick] <= 1'b0;
      end
      if (host_done) begin
        post_busy[beat_lock] <= 1'b1;
      end
      if (post_done) begin
        post_busy[post_lock] <= 1'b0;
      end
    end
  end

  // Context payload
  always @(posedge clk) begin
    if (grant_pf) begin
      ctx_slot[grant_lock]  <= pf_slot;
      ctx_rows[grant_lock]  <= pf_rows;
      ctx_range[grant_lock] <= pf_range;
    end
    if (grant_host) begin
      ctx_slot[grant_lock]  <= {BZA_SLOT_W{1'b0}};
      ctx_tag[grant_lock]   <= host_from_retry ? retry_tag[host_entry] : host_tag;
      ctx_range[grant_lock] <= host_from_retry ? retry_range[host_entry] : host_range;
    end
  end

  // Old-PPA row write
  reg old_wr_valid;
  reg [BZA_ROW_W-1:0] old_wr_row;
  reg [BZA_ROW_BITS-1:0] old_wr_data;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      old_wr_valid <= 1'b0;
      old_wr_row   <= {BZA_ROW_W{1'b0}};
    end else begin
      old_wr_valid <= ax_rd_r_valid && !beat_host;
      if (ax_rd_r_valid && !beat_host) begin
        old_wr_row <= beat_rows[beat_group*BZA_ROW_W+:BZA_ROW_W];
      end
    end
  end

  always @(posedge clk) begin
    if (ax_rd_r_valid && !beat_host) begin
      old_wr_data <= ax_rd_r_data;
    end
  end

  assign rd_sm_old_wr_valid = old_wr_valid;
  assign rd_sm_old_wr_row   = old_wr_row;
  assign rd_sm_old_wr_data  = old_wr_data;

  // Host beat buffer
  reg [BUF_DEPTH-1:0] beat_err_flag;
  wire post_issue;
  wire [BZA_GROUP_W-1:0] post_beat;
  wire [BZA_ROW_BITS-1:0] buf_rd_data;

  bza_ram_1r1w #(
      .DEPTH(BUF_DEPTH),
      .WIDTH(BZA_ROW_BITS),
      .LANES(1)
  ) u_beat_buf (
      .clk(clk),
      .wr_en(host_beat),
      .wr_addr({beat_lock, beat_index}),
      .wr_lane_en(1'b1),
      .wr_data(ax_rd_r_data),
      .rd_en(post_issue),
      .rd_addr({post_lock, post_beat}),
      .rd_data(buf_rd_data)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_err_flag <= {BUF_DEPTH{1'b0}};
    end else if (host_beat) begin
      beat_err_flag[{beat_lock, beat_index}] <= beat_err;
    end
  end

  // Read error report
  reg err_axi;
  reg [BZA_HTAG_W-1:0] err_tag;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_axi <= 1'b0;
      err_tag <= {BZA_HTAG_W{1'b0}};
    end else begin
      err_axi <= host_done && beat_err;
      if (host_done && beat_err) begin
        err_tag <= ctx_tag[beat_lock];
      end
    end
  end

  assign rd_err_axi = err_axi;
  assign rd_err_tag = err_tag;

  // Prefetch read error
  // A prefetch has no completion to carry the error, and a wrong old PPA
  // would later be released while mapped, so the error is fatal.
  reg pf_fatal;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pf_fatal <= 1'b0;
    end else if (ax_rd_r_valid && !beat_host && (ax_rd_r_resp != BZA_AXI_OKAY)) begin
      pf_fatal <= 1'b1;
    end
  end

  assign rd_fatal = pf_fatal;

  // Stop reading after a fatal error
  // No AR is loaded once the block is fatal. The reader has stopped when every
  // AR it loaded has also passed the AXI port.
  assign halt = cr_fatal;
  assign rd_stopped = halt && (ar_unsent == {BZA_RLOCKS{1'b0}});

  // Finished reads in completion order
  wire done_valid;
  wire done_in_ready;
  wire [DONE_BITS-1:0] done_head;
  wire [BZA_RLOCK_W:0] done_count;

  bza_fifo #(
      .WIDTH(DONE_BITS),
      .DEPTH(BZA_RLOCKS)
  ) u_done_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(host_done),
      .in_ready(done_in_ready),
      .in_data({
        beat_lock,
        ctx_tag[beat_lock],
        beat_range[BZA_CHUNK_MUS+:2*BZA_GROUP_W],
        beat_range[BZA_CHUNK_MUS-1:0]
      }),
      .out_valid(done_valid),
      .out_ready(post_done),
      .out_data(done_head),
      .count(done_count)
  );

  assign post_lock = done_head[DONE_BITS-1-:BZA_RLOCK_W];
  wire [BZA_HTAG_W-1:0] post_tag = done_head[DONE_BITS-BZA_RLOCK_W-1-:BZA_HTAG_W];
  wire [BZA_GROUP_W-1:0] post_first = done_head[BZA_CHUNK_MUS+BZA_GROUP_W+:BZA_GROUP_W];
  wire [BZA_GROUP_W-1:0] post_len = done_head[BZA_CHUNK_MUS+:BZA_GROUP_W];
  wire [BZA_CHUNK_MUS-1:0] post_mask = done_head[BZA_CHUNK_MUS-1:0];

  // Completion beat issue
  // A buffer read is issued only when the output queue has room for it.
  reg [BZA_GROUP_W-1:0] post_beat_q;
  reg side_valid;
  reg [BZA_HTAG_W-1:0] side_tag;
  reg [BZA_LANES-1:0] side_mask;
  reg side_last;
  reg side_err;
  wire cpl_valid;
  wire cpl_in_ready;
  wire [CPL_BITS-1:0] cpl_head;
  wire [1:0] cpl_count;
  wire [2:0] cpl_room = {1'b0, cpl_count} + {2'b00, side_valid};
  wire [BZA_GROUP_W-1:0] post_group = post_first + post_beat_q;
  wire post_last = (post_beat_q == post_len);

  assign post_beat  = post_beat_q;
  assign post_issue = done_valid && (cpl_room < CPL_DEPTH[2:0]);
  assign post_done  = post_issue && post_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      post_beat_q <= {BZA_GROUP_W{1'b0}};
      side_valid <= 1'b0;
      side_tag <= {BZA_HTAG_W{1'b0}};
      side_mask <= {BZA_LANES{1'b0}};
      side_last <= 1'b0;
      side_err <= 1'b0;
    end else begin
      side_valid <= post_issue;
      if (post_issue) begin
        post_beat_q <= post_last ? {BZA_GROUP_W{1'b0}} : post_beat_q + 1'b1;
        side_tag <= post_tag;
        side_mask <= post_mask[post_group*BZA_LANES+:BZA_LANES];
        side_last <= post_last;
        side_err <= beat_err_flag[{post_lock, post_beat_q}];
      end
    end
  end

  // Completion output queue
  bza_fifo #(
      .WIDTH(CPL_BITS),
      .DEPTH(CPL_DEPTH)
  ) u_cpl_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(side_valid),
      .in_ready(cpl_in_ready),
      .in_data({
        side_tag, side_err ? BZA_CPL_READ_ERROR : BZA_CPL_OK, buf_rd_data, side_mask, side_last
      }),
      .out_valid(cpl_valid),
      .out_ready(ca_rd_cpl_ready),
      .out_data(cpl_head),
      .count(cpl_count)
  );

  assign rd_cpl_valid = cpl_valid;
  assign rd_cpl_tag = cpl_head[CPL_BITS-1-:BZA_HTAG_W];
  assign rd_cpl_status = cpl_head[CPL_BITS-BZA_HTAG_W-1-:3];
  assign rd_cpl_ppas = cpl_head[BZA_LANES+1+:BZA_ROW_BITS];
  assign rd_cpl_mask = cpl_head[1+:BZA_LANES];
  assign rd_cpl_last = cpl_head[0];

  // Unused status
  // Queue levels and the spare tag bit are watched by the bound checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_status = (^pf_count) ^ (^host_count) ^ (^done_count) ^ done_in_ready ^ cpl_in_ready ^
      (^ax_rd_r_rtag) ^ (^ax_rd_ar_sent_rtag);
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
