// Read lock release proof harness

module bza_l2p_read_release_formal (
    clk,
    rst_n,
    in_rd_valid,
    in_rd_tag,
    in_rd_lpn,
    in_rd_count,
    in_alloc_valid,
    in_alloc_slot,
    in_alloc_lpn,
    in_alloc_count,
    in_alloc_rows,
    rl_rd_ready,
    rl_rd_rsp_grant,
    rl_rd_rsp_lock,
    ax_rd_ar_ready,
    ax_rd_r_valid,
    ax_rd_r_data,
    ax_rd_r_resp,
    ax_rd_r_rtag,
    ca_rd_cpl_ready,
    cr_l2p_base,
    pw_freeze
);

  `include "bza_params.vh"
  `include "bza_defs.vh"

  // Memory bound A
  parameter integer ACCEPT_BOUND = 2;

  // Proved memory port wait of an AR, and the range lock's
  localparam integer AR_WAIT = 3 * ACCEPT_BOUND - 1;
  localparam integer LOCK_WAIT = 2;

  // Gaps between handshakes while work is pending
  localparam integer AR_GAP = AR_WAIT + 2;
  localparam integer UNLOCK_GAP = 2 * (LOCK_WAIT + 1);

  localparam integer CNT_W = 6;

  input logic clk;
  input logic rst_n;
  input logic in_rd_valid;
  input logic [BZA_HTAG_W-1:0] in_rd_tag;
  input logic [BZA_LPN_W-1:0] in_rd_lpn;
  input logic [BZA_COUNT_W-1:0] in_rd_count;
  input logic in_alloc_valid;
  input logic [BZA_SLOT_W-1:0] in_alloc_slot;
  input logic [BZA_LPN_W-1:0] in_alloc_lpn;
  input logic [BZA_COUNT_W-1:0] in_alloc_count;
  input logic [BZA_ROWLIST_W-1:0] in_alloc_rows;
  input logic rl_rd_ready;
  input logic rl_rd_rsp_grant;
  input logic [BZA_RLOCK_W-1:0] rl_rd_rsp_lock;
  input logic ax_rd_ar_ready;
  input logic ax_rd_r_valid;
  input logic [BZA_AXI_DATA_W-1:0] ax_rd_r_data;
  input logic [1:0] ax_rd_r_resp;
  input logic [BZA_RTAG_W-1:0] ax_rd_r_rtag;
  input logic ca_rd_cpl_ready;
  input logic [BZA_AXI_ADDR_W-1:0] cr_l2p_base;
  input logic pw_freeze;

  wire rd_in_ready;
  wire rd_pf_ready;
  wire rd_rl_valid;
  wire rd_rl_unlock;
  wire rd_rl_class;
  wire [BZA_SLOT_W-1:0] rd_rl_slot;
  wire [BZA_CHUNK_W-1:0] rd_rl_chunk;
  wire [BZA_CHUNK_MUS-1:0] rd_rl_mask;
  wire [BZA_RLOCK_W-1:0] rd_rl_lock;
  wire rd_ar_valid;
  wire [BZA_AXI_ADDR_W-1:0] rd_ar_addr;
  wire [BZA_AXI_LEN_W-1:0] rd_ar_len;
  wire [BZA_RTAG_W-1:0] rd_ar_rtag;
  wire rd_sm_old_wr_valid;
  wire [BZA_ROW_W-1:0] rd_sm_old_wr_row;
  wire [BZA_ROW_BITS-1:0] rd_sm_old_wr_data;
  wire rd_cpl_valid;
  wire [BZA_HTAG_W-1:0] rd_cpl_tag;
  wire [2:0] rd_cpl_status;
  wire [BZA_ROW_BITS-1:0] rd_cpl_ppas;
  wire [BZA_LANES-1:0] rd_cpl_mask;
  wire rd_cpl_last;
  wire rd_err_axi;
  wire rd_fatal;
  wire [BZA_HTAG_W-1:0] rd_err_tag;
  logic rl_rd_rsp_valid;
  logic ax_rd_r_last;

  bza_l2p_read u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .in_rd_valid(in_rd_valid),
      .rd_in_ready(rd_in_ready),
      .in_rd_tag(in_rd_tag),
      .in_rd_lpn(in_rd_lpn),
      .in_rd_count(in_rd_count),
      .in_alloc_valid(in_alloc_valid),
      .in_alloc_slot(in_alloc_slot),
      .in_alloc_lpn(in_alloc_lpn),
      .in_alloc_count(in_alloc_count),
      .in_alloc_rows(in_alloc_rows),
      .rd_pf_ready(rd_pf_ready),
      .rd_rl_valid(rd_rl_valid),
      .rl_rd_ready(rl_rd_ready),
      .rd_rl_unlock(rd_rl_unlock),
      .rd_rl_class(rd_rl_class),
      .rd_rl_slot(rd_rl_slot),
      .rd_rl_chunk(rd_rl_chunk),
      .rd_rl_mask(rd_rl_mask),
      .rd_rl_lock(rd_rl_lock),
      .rl_rd_rsp_valid(rl_rd_rsp_valid),
      .rl_rd_rsp_grant(rl_rd_rsp_grant),
      .rl_rd_rsp_lock(rl_rd_rsp_lock),
      .rd_ar_valid(rd_ar_valid),
      .ax_rd_ar_ready(ax_rd_ar_ready),
      .rd_ar_addr(rd_ar_addr),
      .rd_ar_len(rd_ar_len),
      .rd_ar_rtag(rd_ar_rtag),
      .ax_rd_r_valid(ax_rd_r_valid),
      .ax_rd_r_data(ax_rd_r_data),
      .ax_rd_r_resp(ax_rd_r_resp),
      .ax_rd_r_last(ax_rd_r_last),
      .ax_rd_r_rtag(ax_rd_r_rtag),
      .ax_rd_ar_sent(rd_ar_valid && ax_rd_ar_ready),
      .ax_rd_ar_sent_rtag(rd_ar_rtag),
      .rd_sm_old_wr_valid(rd_sm_old_wr_valid),
      .rd_sm_old_wr_row(rd_sm_old_wr_row),
      .rd_sm_old_wr_data(rd_sm_old_wr_data),
      .rd_cpl_valid(rd_cpl_valid),
      .ca_rd_cpl_ready(ca_rd_cpl_ready),
      .rd_cpl_tag(rd_cpl_tag),
      .rd_cpl_status(rd_cpl_status),
      .rd_cpl_ppas(rd_cpl_ppas),
      .rd_cpl_mask(rd_cpl_mask),
      .rd_cpl_last(rd_cpl_last),
      .cr_l2p_base(cr_l2p_base),
      .pw_freeze(pw_freeze),
      .cr_fatal(1'b0),
      .rd_err_axi(rd_err_axi),
      .rd_fatal(rd_fatal),
      .rd_stopped(),
      .rd_err_tag(rd_err_tag)
  );

  // Start in reset
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // Range lock
  // A lock request is answered two cycles after its handshake, and a grant
  // names an entry that the reader does not hold.
  wire rl_accept = rd_rl_valid && rl_rd_ready;
  wire unlock_accept = rl_accept && rd_rl_unlock;
  logic [1:0] answer_q;
  logic [1:0] answer_host_q;
  logic [BZA_RLOCKS-1:0] held;
  logic [BZA_RLOCKS-1:0] held_host;
  logic [CNT_W-1:0] rl_waited;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answer_q <= '0;
      answer_host_q <= '0;
      held <= '0;
      held_host <= '0;
      rl_waited <= '0;
    end else begin
      answer_q <= {answer_q[0], rl_accept && !rd_rl_unlock};
      answer_host_q <= {answer_host_q[0], rd_rl_class == BZA_RL_HOST};
      if (rl_rd_rsp_valid && rl_rd_rsp_grant) held_host[rl_rd_rsp_lock] <= answer_host_q[1];
      held <= (held | ((rl_rd_rsp_valid && rl_rd_rsp_grant) ? (BZA_RLOCKS'(1) << rl_rd_rsp_lock) : '0))
          & ~(unlock_accept ? (BZA_RLOCKS'(1) << rd_rl_lock) : '0);
      rl_waited <= (rd_rl_valid && !rl_rd_ready) ? rl_waited + 1'b1 : '0;
    end
  end

  assign rl_rd_rsp_valid = answer_q[1];

  always @(*) begin
    if (rst_n && started) begin
      if (rl_rd_rsp_valid && rl_rd_rsp_grant) assume (!held[rl_rd_rsp_lock]);
      if (rd_rl_valid && rl_waited >= CNT_W'(LOCK_WAIT)) assume (rl_rd_ready);
    end
  end

  // Memory port
  // An AR is taken within its proved wait. Beats come only for reads that
  // are open, with the last flag on the last beat.
  wire ar_take = rd_ar_valid && ax_rd_ar_ready;
  wire [BZA_RLOCK_W-1:0] beat_lock = ax_rd_r_rtag[BZA_RLOCK_W-1:0];
  logic [BZA_RLOCKS-1:0] open;
  logic [BZA_GROUP_W:0] beats_left[BZA_RLOCKS];
  logic [CNT_W-1:0] ar_waited;
  integer lock;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open <= '0;
      ar_waited <= '0;
      for (lock = 0; lock < BZA_RLOCKS; lock = lock + 1) beats_left[lock] <= '0;
    end else begin
      ar_waited <= (rd_ar_valid && !ax_rd_ar_ready) ? ar_waited + 1'b1 : '0;
      if (ax_rd_r_valid) beats_left[beat_lock] <= beats_left[beat_lock] - 1'b1;
      if (ax_rd_r_valid && ax_rd_r_last) open[beat_lock] <= 1'b0;
      if (ar_take) begin
        open[rd_ar_rtag[BZA_RLOCK_W-1:0]] <= 1'b1;
        beats_left[rd_ar_rtag[BZA_RLOCK_W-1:0]] <= {1'b0, rd_ar_len[BZA_GROUP_W-1:0]} + 1'b1;
      end
    end
  end

  always @(*) begin
    ax_rd_r_last = beats_left[beat_lock] == (BZA_GROUP_W + 1)'(1);
    if (rst_n && started) begin
      if (rd_ar_valid && ar_waited >= CNT_W'(AR_WAIT)) assume (ax_rd_ar_ready);
      if (ax_rd_r_valid) assume (open[beat_lock] && ax_rd_r_rtag[BZA_RTAG_W-1:BZA_RLOCK_W] == '0);
    end
  end

  // Completion port
  // ca_rd_cpl_ready is left free, so the host may stop taking beats forever.

  // Freeze is sticky
  logic frozen_q;
  logic request_q;
  logic [2:0] grants_after;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frozen_q <= 1'b0;
      request_q <= 1'b0;
      grants_after <= '0;
    end else begin
      frozen_q  <= pw_freeze;
      request_q <= rd_rl_valid && !rd_rl_unlock && !rl_rd_ready;
      if (frozen_q && rl_rd_rsp_valid && rl_rd_rsp_grant && !(&grants_after))
        grants_after <= grants_after + 1'b1;
    end
  end

  always @(*) begin
    if (rst_n && started && frozen_q) assume (pw_freeze);
  end

  // Gaps between handshakes while work is pending
  wire ar_work = rd_ar_valid || (|u_dut.ar_ok);
  wire unlock_work = (|u_dut.unlock_pend) || (rd_rl_valid && rd_rl_unlock);
  logic [CNT_W-1:0] ar_gap;
  logic [CNT_W-1:0] unlock_gap;
  logic [BZA_RLOCKS-1:0] buffer_wait_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_gap <= '0;
      unlock_gap <= '0;
      buffer_wait_q <= '0;
    end else begin
      ar_gap <= (ar_work && !ar_take) ? ar_gap + 1'b1 : '0;
      unlock_gap <= (unlock_work && !unlock_accept) ? unlock_gap + 1'b1 : '0;
      buffer_wait_q <= pw_freeze ? (u_dut.ar_pend & ~u_dut.ar_ok) : '0;
    end
  end

  // Phase of each held lock
  // A held lock waits for its AR, has its AR in the request register, is
  // reading, waits for its unlock or has its unlock in the request register.
  logic [4:0] phase[BZA_RLOCKS];
  integer entry;

  always @(*) begin
    for (entry = 0; entry < BZA_RLOCKS; entry = entry + 1) begin
      phase[entry] = {
        u_dut.ar_pend[entry],
        rd_ar_valid && rd_ar_rtag == BZA_RTAG_W'(entry),
        open[entry],
        u_dut.unlock_pend[entry],
        rd_rl_valid && rd_rl_unlock && rd_rl_lock == BZA_RLOCK_W'(entry)
      };
    end
  end

  // Properties
  always @(*) begin
    if (rst_n && started) begin
      if (frozen_q && rd_rl_valid && !rd_rl_unlock) assert (request_q);
      assert (grants_after <= 3'd2);
      assert (ar_gap < CNT_W'(AR_GAP));
      assert (unlock_gap < CNT_W'(UNLOCK_GAP));

      // No host read is issued after the freeze, and no lock waits for its
      // beat buffer for more than the cycle in which its read is ended
      if (pw_freeze && u_dut.ar_load) assert (!held_host[u_dut.ar_pick]);
      if (pw_freeze) assert ((buffer_wait_q & u_dut.ar_pend & ~u_dut.ar_ok) == '0);

      // Every held lock is in exactly one phase, and a free lock in none
      for (entry = 0; entry < BZA_RLOCKS; entry = entry + 1) begin
        if (held[entry]) assert (phase[entry] != 0 && (phase[entry] & (phase[entry] - 1'b1)) == 0);
        if (!held[entry]) assert (phase[entry] == '0);
      end
    end
  end

  // Helper invariants for the host class and the freeze
  always @(*) begin
    if (rst_n && started) begin
      for (entry = 0; entry < BZA_RLOCKS; entry = entry + 1) begin
        if (held[entry]) assert (held_host[entry] == (u_dut.ctx_class[entry] == BZA_RL_HOST));
      end
      if (!frozen_q) assert (buffer_wait_q == '0);
    end
  end

  // Helper invariants for induction
  always @(*) begin
    if (rst_n && started) begin
      assert (rl_waited <= CNT_W'(LOCK_WAIT));
      assert (ar_waited <= CNT_W'(AR_WAIT));
      assert (rd_ar_valid ? ar_gap <= ar_waited + 1'b1 : ar_gap == '0);
      assert (unlock_gap <= rl_waited + CNT_W'(LOCK_WAIT + 2));

      // Lock requests in the register and waiting for their answers
      assert ((u_dut.pf_lock_state == 2'd1) == (rd_rl_valid && !rd_rl_unlock && rd_rl_class == BZA_RL_PREFETCH));
      assert ((u_dut.host_lock_state == 2'd1) == (rd_rl_valid && !rd_rl_unlock && rd_rl_class == BZA_RL_HOST));
      assert (u_dut.pf_lock_state != 2'd3 && u_dut.host_lock_state != 2'd3);
      assert (2'(answer_q[0]) + 2'(answer_q[1])
          == 2'(u_dut.pf_lock_state == 2'd2) + 2'(u_dut.host_lock_state == 2'd2));
      if (u_dut.pf_lock_state == 2'd2 && u_dut.host_lock_state == 2'd2) assert (answer_q == 2'b11);
      if (!frozen_q) assert (grants_after == '0);
      if (frozen_q)
        assert (3'(grants_after) + 3'(u_dut.pf_lock_state != 2'd0) + 3'(u_dut.host_lock_state != 2'd0) <= 3'd2);
    end
  end

  // Reach each gap
  always @(*) begin
    if (rst_n && started) begin
      cover (frozen_q && rl_rd_rsp_valid && rl_rd_rsp_grant);
      cover (ar_gap == CNT_W'(AR_GAP - 1));
      cover (unlock_gap == CNT_W'(UNLOCK_GAP - 1));
      cover (frozen_q && |(u_dut.ar_pend & ~u_dut.ar_ok) && rd_cpl_valid && !ca_rd_cpl_ready);
    end
  end

endmodule
