// L2P apply engine

module bza_apply (
    clk,
    rst_n,
    jw_ap_valid,
    jw_ap_type,
    jw_ap_slot,
    jw_ap_lpn,
    jw_ap_count,
    jw_ap_mask,
    jw_ap_seq,
    jw_ap_end_off,
    jw_ap_gc_src,
    jw_ap_gc_dst,
    jw_ap_gc_tag,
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
    ap_sm_rows_rd_valid,
    ap_sm_rows_rd_slot,
    sm_ap_rows,
    ap_sm_new_rd_valid,
    sm_ap_new_rd_ready,
    ap_sm_new_rd_row,
    sm_ap_new_rd_data_valid,
    sm_ap_new_rd_data,
    ap_sm_old_rd_valid,
    ap_sm_old_rd_row,
    sm_ap_old_rd_data_valid,
    sm_ap_old_rd_data,
    ap_row_free_valid,
    ap_row_free_row,
    ap_aw_valid,
    ax_ap_aw_ready,
    ap_aw_addr,
    ap_aw_len,
    ap_w_valid,
    ax_ap_w_ready,
    ap_w_data,
    ap_w_strb,
    ap_w_last,
    ax_ap_b_valid,
    ax_ap_b_resp,
    ap_ar_valid,
    ax_ap_ar_ready,
    ap_ar_addr,
    ap_ar_len,
    ap_ar_rtag,
    ax_ap_r_valid,
    ax_ap_r_data,
    ax_ap_r_resp,
    ax_ap_r_last,
    ax_ap_r_rtag,
    ap_rel_valid,
    ra_ap_rel_ready,
    ra_ap_rel_held,
    ap_rel_ppa,
    ap_rel_reason,
    ap_rel_seq,
    ap_gc_rsp_valid,
    gc_rsp_ready,
    ap_gc_rsp_tag,
    ap_gc_rsp_result,
    cs_gc_err_valid,
    ap_cs_gc_err_ready,
    cs_gc_err_tag,
    ap_err_gc,
    ap_err_gc_tag,
    cr_gc_logged,
    ap_slot_free_valid,
    ap_slot_free_slot,
    ap_applied_valid,
    ap_applied_seq,
    ap_applied_off,
    cr_l2p_base,
    cr_apply_pause,
    pw_freeze,
    cr_fatal,
    ap_paused,
    ap_idle,
    ap_fatal,
    ap_stopped,
    ap_err_axi,
    ap_cnt_fwd,
    ap_cnt_reread,
    ap_cnt_gc_landed,
    ap_cnt_gc_dropped
);

  `include "bza_params.vh"
  `include "bza_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire jw_ap_valid;
  input wire [1:0] jw_ap_type;
  input wire [BZA_SLOT_W-1:0] jw_ap_slot;
  input wire [BZA_LPN_W-1:0] jw_ap_lpn;
  input wire [BZA_COUNT_W-1:0] jw_ap_count;
  input wire [BZA_CHUNK_MUS-1:0] jw_ap_mask;
  input wire [BZA_SEQ_W-1:0] jw_ap_seq;
  input wire [BZA_RING_OFF_W-1:0] jw_ap_end_off;
  input wire [BZA_PPA_W-1:0] jw_ap_gc_src;
  input wire [BZA_PPA_W-1:0] jw_ap_gc_dst;
  input wire [BZA_GC_TAG_W-1:0] jw_ap_gc_tag;
  output wire ap_rl_valid;
  input wire rl_ap_ready;
  output wire ap_rl_unlock;
  output wire ap_rl_gc;
  output wire [BZA_SLOT_W-1:0] ap_rl_slot;
  output wire [BZA_CHUNK_W-1:0] ap_rl_chunk;
  output wire [BZA_CHUNK_MUS-1:0] ap_rl_mask;
  output wire [BZA_WIN_W-1:0] ap_rl_win;
  input wire rl_ap_rsp_valid;
  input wire rl_ap_rsp_grant;
  input wire [BZA_WIN_W-1:0] rl_ap_rsp_win;
  input wire [BZA_CHUNK_MUS-1:0] rl_ap_rsp_stale;
  output wire ap_sm_rows_rd_valid;
  output wire [BZA_SLOT_W-1:0] ap_sm_rows_rd_slot;
  input wire [BZA_ROWLIST_W-1:0] sm_ap_rows;
  output wire ap_sm_new_rd_valid;
  input wire sm_ap_new_rd_ready;
  output wire [BZA_ROW_W-1:0] ap_sm_new_rd_row;
  input wire [BZA_ROW_BITS-1:0] sm_ap_new_rd_data;
  output wire ap_sm_old_rd_valid;
  output wire [BZA_ROW_W-1:0] ap_sm_old_rd_row;
  input wire [BZA_ROW_BITS-1:0] sm_ap_old_rd_data;
  output wire ap_row_free_valid;
  output wire [BZA_ROW_W-1:0] ap_row_free_row;
  output wire ap_aw_valid;
  input wire ax_ap_aw_ready;
  output wire [BZA_AXI_ADDR_W-1:0] ap_aw_addr;
  output wire [BZA_AXI_LEN_W-1:0] ap_aw_len;
  output wire ap_w_valid;
  input wire ax_ap_w_ready;
  output wire [BZA_AXI_DATA_W-1:0] ap_w_data;
  output wire [BZA_AXI_STRB_W-1:0] ap_w_strb;
  output wire ap_w_last;
  input wire ax_ap_b_valid;
  input wire [1:0] ax_ap_b_resp;
  output wire ap_ar_valid;
  input wire ax_ap_ar_ready;
  output wire [BZA_AXI_ADDR_W-1:0] ap_ar_addr;
  output wire [BZA_AXI_LEN_W-1:0] ap_ar_len;
  output wire [BZA_RTAG_W-1:0] ap_ar_rtag;
  input wire ax_ap_r_valid;
  input wire [BZA_AXI_DATA_W-1:0] ax_ap_r_data;
  input wire [1:0] ax_ap_r_resp;
  input wire ax_ap_r_last;
  output wire ap_rel_valid;
  input wire ra_ap_rel_ready;
  input wire ra_ap_rel_held;
  output wire [BZA_PPA_W-1:0] ap_rel_ppa;
  output wire [2:0] ap_rel_reason;
  output wire [BZA_SEQ_W-1:0] ap_rel_seq;
  output wire ap_gc_rsp_valid;
  input wire gc_rsp_ready;
  output wire [BZA_GC_TAG_W-1:0] ap_gc_rsp_tag;
  output wire [1:0] ap_gc_rsp_result;
  input wire cs_gc_err_valid;
  output wire ap_cs_gc_err_ready;
  input wire [BZA_GC_TAG_W-1:0] cs_gc_err_tag;
  output reg ap_err_gc;
  output reg [BZA_GC_TAG_W-1:0] ap_err_gc_tag;
  input wire cr_gc_logged;
  output wire ap_slot_free_valid;
  output wire [BZA_SLOT_W-1:0] ap_slot_free_slot;
  output wire ap_applied_valid;
  output wire [BZA_SEQ_W-1:0] ap_applied_seq;
  output wire [BZA_RING_OFF_W-1:0] ap_applied_off;
  input wire [BZA_AXI_ADDR_W-1:0] cr_l2p_base;
  input wire cr_apply_pause;
  input wire pw_freeze;
  input wire cr_fatal;
  output wire ap_paused;
  output wire ap_idle;
  output wire ap_fatal;
  output wire ap_stopped;
  output reg ap_err_axi;
  output wire ap_cnt_fwd;
  output wire ap_cnt_reread;
  output wire ap_cnt_gc_landed;
  output wire ap_cnt_gc_dropped;

  // Read data is always taken one cycle after its request, and the re-read is
  // the only read in flight, so the valids and the read tag are checker-only.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire sm_ap_new_rd_data_valid;
  input wire sm_ap_old_rd_data_valid;
  input wire [BZA_RTAG_W-1:0] ax_ap_r_rtag;
  /* verilator lint_on UNUSEDSIGNAL */

  localparam [1:0] PORT_IDLE = 2'd0;
  localparam [1:0] PORT_LOCK = 2'd1;
  localparam [1:0] PORT_UNLOCK = 2'd2;

  localparam integer GC_FIELDS_W = 1 + 2 * BZA_PPA_W + BZA_GC_TAG_W;
  localparam integer RECORD_W = GC_FIELDS_W + BZA_SLOT_W + BZA_LPN_W + BZA_COUNT_W + BZA_CHUNK_MUS + BZA_SEQ_W + BZA_RING_OFF_W;
  localparam integer GRANT_W = RECORD_W + BZA_WIN_W + BZA_CHUNK_MUS;
  localparam integer GRANT_DEPTH = 2;
  localparam integer CQ_GC_W = 2 + BZA_PPA_W + BZA_GC_TAG_W;
  localparam integer CQ_W = CQ_GC_W + BZA_WIN_W + BZA_SLOT_W + BZA_SEQ_W + BZA_RING_OFF_W + 2 * BZA_GROUP_W + BZA_CHUNK_MUS + BZA_ROWLIST_W;
  localparam integer QUEUE_MASK_LSB = BZA_SEQ_W + BZA_RING_OFF_W;
  localparam integer QUEUE_LPN_LSB = QUEUE_MASK_LSB + BZA_CHUNK_MUS + BZA_COUNT_W;
  localparam integer QUEUE_SLOT_LSB = QUEUE_LPN_LSB + BZA_LPN_W;
  localparam integer QUEUE_GC_LSB = RECORD_W - 1;
  localparam integer QUEUE_CNT_W = 5;
  localparam integer GRANT_CNT_W = 2;
  localparam integer CQ_CNT_W = 4;
  localparam integer INFLIGHT_W = 4;
  localparam integer OLD_ADDR_W = BZA_WIN_W + BZA_GROUP_W;

  // Queue status read only by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [QUEUE_CNT_W-1:0] queue_count;
  wire queue_in_ready;
  wire [CQ_CNT_W-1:0] cq_count;
  wire cq_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // Apply queue
  wire queue_valid;
  wire queue_pop;
  wire [RECORD_W-1:0] queue_data;
  wire [BZA_SLOT_W-1:0] queue_slot;
  wire [BZA_CHUNK_W-1:0] queue_chunk;
  wire [BZA_CHUNK_MUS-1:0] queue_mask;
  wire queue_gc;
  wire jw_gc = (jw_ap_type == BZA_REC_GC);

  bza_fifo #(
      .WIDTH(RECORD_W),
      .DEPTH(BZA_APPLY_BACKLOG)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(jw_ap_valid),
      .in_ready(queue_in_ready),
      .in_data({
        jw_gc,
        jw_ap_gc_src,
        jw_ap_gc_dst,
        jw_ap_gc_tag,
        jw_ap_slot,
        jw_ap_lpn,
        jw_ap_count,
        jw_ap_mask,
        jw_ap_seq,
        jw_ap_end_off
      }),
      .out_valid(queue_valid),
      .out_ready(queue_pop),
      .out_data(queue_data),
      .count(queue_count)
  );

  assign queue_slot  = queue_data[QUEUE_SLOT_LSB+:BZA_SLOT_W];
  assign queue_chunk = queue_data[QUEUE_LPN_LSB+BZA_MU_OFF_W+:BZA_CHUNK_W];
  assign queue_mask  = queue_data[QUEUE_MASK_LSB+:BZA_CHUNK_MUS];
  assign queue_gc    = queue_data[QUEUE_GC_LSB];

  // Window requests and unlocks
  reg [1:0] port_state;
  reg lock_wait;
  reg [INFLIGHT_W-1:0] inflight;

  wire grant_valid;
  wire grant_ready;
  wire [GRANT_CNT_W-1:0] grant_count;
  wire [GRANT_W-1:0] grant_data;
  wire unlock_valid;
  wire unlock_ready;
  wire [BZA_WIN_W-1:0] unlock_win;
  wire [BZA_SLOT_W-1:0] unlock_slot;
  wire read_error;
  wire write_error;
  wire fatal = read_error || write_error;
  wire halt = fatal || cr_fatal;

  // A taken power failure overrides APPLY_PAUSE.
  wire pause = cr_apply_pause && !pw_freeze;
  wire lock_eligible = queue_valid && !pause && !lock_wait && !halt
      && (grant_count < GRANT_DEPTH[GRANT_CNT_W-1:0])
      && (inflight < BZA_WINDOWS[INFLIGHT_W-1:0]);
  wire lock_response = rl_ap_rsp_valid && lock_wait;
  wire lock_granted = lock_response && rl_ap_rsp_grant;

  assign queue_pop = lock_granted;
  assign unlock_ready = (port_state == PORT_UNLOCK) && rl_ap_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_state <= PORT_IDLE;
      lock_wait  <= 1'b0;
    end else begin
      case (port_state)
        PORT_IDLE: begin
          if (unlock_valid) begin
            port_state <= PORT_UNLOCK;
          end else if (lock_eligible) begin
            port_state <= PORT_LOCK;
          end
        end
        PORT_LOCK: begin
          if (rl_ap_ready) begin
            port_state <= PORT_IDLE;
          end
        end
        PORT_UNLOCK: begin
          if (rl_ap_ready) begin
            port_state <= PORT_IDLE;
          end
        end
        default: begin
          port_state <= PORT_IDLE;
        end
      endcase
      if ((port_state == PORT_LOCK) && rl_ap_ready) begin
        lock_wait <= 1'b1;
      end else if (lock_response) begin
        lock_wait <= 1'b0;
      end
    end
  end

  // Request fields are registered when the request is raised, which keeps
  // the queue head mux out of the range lock's first compare stage.
  reg [BZA_SLOT_W-1:0] request_slot;
  reg [BZA_CHUNK_W-1:0] request_chunk;
  reg [BZA_CHUNK_MUS-1:0] request_mask;
  reg [BZA_WIN_W-1:0] request_win;
  reg request_gc;
  always @(posedge clk) begin
    if (port_state == PORT_IDLE) begin
      if (unlock_valid) begin
        request_slot  <= unlock_slot;
        request_chunk <= {BZA_CHUNK_W{1'b0}};
        request_mask  <= {BZA_CHUNK_MUS{1'b0}};
        request_win   <= unlock_win;
        request_gc    <= 1'b0;
      end else begin
        request_slot  <= queue_slot;
        request_chunk <= queue_chunk;
        request_mask  <= queue_mask;
        request_win   <= {BZA_WIN_W{1'b0}};
        request_gc    <= queue_gc;
      end
    end
  end

  assign ap_rl_valid = (port_state != PORT_IDLE);
  assign ap_rl_unlock = (port_state == PORT_UNLOCK);
  assign ap_rl_gc = request_gc;
  assign ap_rl_slot = request_slot;
  assign ap_rl_chunk = request_chunk;
  assign ap_rl_mask = request_mask;
  assign ap_rl_win = request_win;

  // Applies in flight
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight <= {INFLIGHT_W{1'b0}};
    end else begin
      inflight <= inflight + {{(INFLIGHT_W - 1) {1'b0}}, lock_granted}
                - {{(INFLIGHT_W - 1) {1'b0}}, ap_applied_valid};
    end
  end

  assign ap_paused = pause && (inflight == {INFLIGHT_W{1'b0}})
      && (port_state != PORT_LOCK) && !lock_wait;

  // Idle and fatal state
  // An unlock in progress always has its record counted in flight.
  assign ap_idle = !jw_ap_valid && !queue_valid && (inflight == {INFLIGHT_W{1'b0}})
      && (port_state != PORT_LOCK) && !lock_wait;
  assign ap_fatal = fatal;

  reg read_error_seen;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_error_seen <= 1'b0;
      ap_err_axi <= 1'b0;
    end else begin
      read_error_seen <= read_error;
      ap_err_axi <= read_error && !read_error_seen;
    end
  end

  // Granted records
  wire [BZA_SLOT_W-1:0] grant_slot;
  wire [BZA_LPN_W-1:0] grant_lpn;
  wire [BZA_COUNT_W-1:0] grant_count_mus;
  wire [BZA_CHUNK_MUS-1:0] grant_mask;
  wire [BZA_SEQ_W-1:0] grant_seq;
  wire [BZA_RING_OFF_W-1:0] grant_end_off;
  wire [BZA_WIN_W-1:0] grant_win;
  wire [BZA_CHUNK_MUS-1:0] grant_stale;
  wire grant_gc;
  wire [BZA_PPA_W-1:0] grant_gc_src;
  wire [BZA_PPA_W-1:0] grant_gc_dst;
  wire [BZA_GC_TAG_W-1:0] grant_gc_tag;

  // The lock rule keeps room in the grant queue, and the checker asserts it.
  /* verilator lint_off UNUSEDSIGNAL */
  wire grant_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  bza_fifo #(
      .WIDTH(GRANT_W),
      .DEPTH(GRANT_DEPTH)
  ) u_grant_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(lock_granted),
      .in_ready(grant_in_ready),
      .in_data({queue_data, rl_ap_rsp_win, rl_ap_rsp_stale}),
      .out_valid(grant_valid),
      .out_ready(grant_ready),
      .out_data(grant_data),
      .count(grant_count)
  );

  assign {
    grant_gc,
    grant_gc_src,
    grant_gc_dst,
    grant_gc_tag,
    grant_slot,
    grant_lpn,
    grant_count_mus,
    grant_mask,
    grant_seq,
    grant_end_off,
    grant_win,
    grant_stale
  } = grant_data;

  // Hold back new bursts after a fatal error
  // An AW or AR that the memory port has not taken stays inside, while the W
  // beats of a burst already taken still leave. A re-read is open from its
  // AR to its last beat, including the cycles it waits in the port.
  wire issue_aw_valid;
  wire issue_aw_ready = ax_ap_aw_ready && !halt;
  wire issue_ar_valid;
  wire issue_ar_ready = ax_ap_ar_ready && !halt;
  reg  reread_open;

  assign ap_aw_valid = issue_aw_valid && !halt;
  assign ap_ar_valid = issue_ar_valid && !halt;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reread_open <= 1'b0;
    end else if (ap_ar_valid && ax_ap_ar_ready) begin
      reread_open <= 1'b1;
    end else if (ax_ap_r_valid && ax_ap_r_last) begin
      reread_open <= 1'b0;
    end
  end

  assign ap_stopped = halt && !reread_open;

  // Issue path
  wire hs_match_valid;
  wire [BZA_CHUNK_W-1:0] hs_match_chunk;
  wire [BZA_CHUNK_MUS-1:0] hs_hit;
  wire hs_alloc_valid;
  wire [BZA_CHUNK_W-1:0] hs_alloc_chunk;
  wire [BZA_CHUNK_MUS-1:0] hs_alloc_mask;
  wire hs_rd_valid;
  wire [BZA_GROUP_W-1:0] hs_rd_group;
  wire [BZA_ROW_BITS-1:0] hs_rd_data;
  wire hs_wr_valid;
  wire [BZA_GROUP_W-1:0] hs_wr_group;
  wire [BZA_LANES-1:0] hs_wr_lanes;
  wire [BZA_ROW_BITS-1:0] hs_wr_data;
  wire old_wr_valid;
  wire [OLD_ADDR_W-1:0] old_wr_addr;
  wire [BZA_ROW_BITS-1:0] old_wr_data;
  wire old_rd_valid;
  wire [OLD_ADDR_W-1:0] old_rd_addr;
  wire [BZA_ROW_BITS-1:0] old_rd_data;
  wire cq_push;
  wire [BZA_WIN_W-1:0] push_win;
  wire [BZA_SLOT_W-1:0] push_slot;
  wire [BZA_SEQ_W-1:0] push_seq;
  wire [BZA_RING_OFF_W-1:0] push_end_off;
  wire [BZA_GROUP_W-1:0] push_first_group;
  wire [BZA_GROUP_W-1:0] push_last_group;
  wire [BZA_CHUNK_MUS-1:0] push_mask;
  wire [BZA_ROWLIST_W-1:0] push_rows;
  wire push_gc;
  wire push_landed;
  wire [BZA_PPA_W-1:0] push_gc_ppa;
  wire [BZA_GC_TAG_W-1:0] push_gc_tag;

  bza_ap_issue u_issue (
      .clk(clk),
      .rst_n(rst_n),
      .gt_valid(grant_valid),
      .gt_ready(grant_ready),
      .gt_slot(grant_slot),
      .gt_lpn(grant_lpn),
      .gt_count(grant_count_mus),
      .gt_mask(grant_mask),
      .gt_seq(grant_seq),
      .gt_end_off(grant_end_off),
      .gt_win(grant_win),
      .gt_stale(grant_stale),
      .gt_gc(grant_gc),
      .gt_gc_src(grant_gc_src),
      .gt_gc_dst(grant_gc_dst),
      .gt_gc_tag(grant_gc_tag),
      .is_stop(halt),
      .is_freeze(pw_freeze),
      .is_read_error(read_error),
      .ap_sm_rows_rd_valid(ap_sm_rows_rd_valid),
      .ap_sm_rows_rd_slot(ap_sm_rows_rd_slot),
      .sm_ap_rows(sm_ap_rows),
      .ap_sm_new_rd_valid(ap_sm_new_rd_valid),
      .sm_ap_new_rd_ready(sm_ap_new_rd_ready),
      .ap_sm_new_rd_row(ap_sm_new_rd_row),
      .sm_ap_new_rd_data(sm_ap_new_rd_data),
      .ap_sm_old_rd_valid(ap_sm_old_rd_valid),
      .ap_sm_old_rd_row(ap_sm_old_rd_row),
      .sm_ap_old_rd_data(sm_ap_old_rd_data),
      .hs_match_valid(hs_match_valid),
      .hs_match_chunk(hs_match_chunk),
      .hs_hit(hs_hit),
      .hs_alloc_valid(hs_alloc_valid),
      .hs_alloc_chunk(hs_alloc_chunk),
      .hs_alloc_mask(hs_alloc_mask),
      .hs_rd_valid(hs_rd_valid),
      .hs_rd_group(hs_rd_group),
      .hs_rd_data(hs_rd_data),
      .hs_wr_valid(hs_wr_valid),
      .hs_wr_group(hs_wr_group),
      .hs_wr_lanes(hs_wr_lanes),
      .hs_wr_data(hs_wr_data),
      .is_old_wr_valid(old_wr_valid),
      .is_old_wr_addr(old_wr_addr),
      .is_old_wr_data(old_wr_data),
      .is_cq_valid(cq_push),
      .is_cq_win(push_win),
      .is_cq_slot(push_slot),
      .is_cq_seq(push_seq),
      .is_cq_end_off(push_end_off),
      .is_cq_first_group(push_first_group),
      .is_cq_last_group(push_last_group),
      .is_cq_mask(push_mask),
      .is_cq_rows(push_rows),
      .is_cq_gc(push_gc),
      .is_cq_landed(push_landed),
      .is_cq_gc_ppa(push_gc_ppa),
      .is_cq_gc_tag(push_gc_tag),
      .ap_aw_valid(issue_aw_valid),
      .ax_ap_aw_ready(issue_aw_ready),
      .ap_aw_addr(ap_aw_addr),
      .ap_aw_len(ap_aw_len),
      .ap_w_valid(ap_w_valid),
      .ax_ap_w_ready(ax_ap_w_ready),
      .ap_w_data(ap_w_data),
      .ap_w_strb(ap_w_strb),
      .ap_w_last(ap_w_last),
      .ap_ar_valid(issue_ar_valid),
      .ax_ap_ar_ready(issue_ar_ready),
      .ap_ar_addr(ap_ar_addr),
      .ap_ar_len(ap_ar_len),
      .ap_ar_rtag(ap_ar_rtag),
      .ax_ap_r_valid(ax_ap_r_valid),
      .ax_ap_r_data(ax_ap_r_data),
      .ax_ap_r_resp(ax_ap_r_resp),
      .ax_ap_r_last(ax_ap_r_last),
      .cr_l2p_base(cr_l2p_base),
      .ap_cnt_fwd(ap_cnt_fwd),
      .ap_cnt_reread(ap_cnt_reread)
  );

  // Forwarding history
  bza_ap_history u_history (
      .clk(clk),
      .rst_n(rst_n),
      .hs_match_valid(hs_match_valid),
      .hs_match_chunk(hs_match_chunk),
      .hs_hit(hs_hit),
      .hs_alloc_valid(hs_alloc_valid),
      .hs_alloc_chunk(hs_alloc_chunk),
      .hs_alloc_mask(hs_alloc_mask),
      .hs_rd_valid(hs_rd_valid),
      .hs_rd_group(hs_rd_group),
      .hs_rd_data(hs_rd_data),
      .hs_wr_valid(hs_wr_valid),
      .hs_wr_group(hs_wr_group),
      .hs_wr_lanes(hs_wr_lanes),
      .hs_wr_data(hs_wr_data)
  );

  // Resolved old PPAs by window and group
  bza_ram_1r1w #(
      .DEPTH(BZA_WINDOWS * BZA_GROUPS),
      .WIDTH(BZA_ROW_BITS),
      .LANES(1)
  ) u_old_ram (
      .clk(clk),
      .wr_en(old_wr_valid),
      .wr_addr(old_wr_addr),
      .wr_lane_en(1'b1),
      .wr_data(old_wr_data),
      .rd_en(old_rd_valid),
      .rd_addr(old_rd_addr),
      .rd_data(old_rd_data)
  );

  // Completion queue in write order
  wire cq_valid;
  wire cq_ready;
  wire [CQ_W-1:0] cq_data;
  wire [BZA_WIN_W-1:0] cq_win;
  wire [BZA_SLOT_W-1:0] cq_slot;
  wire [BZA_SEQ_W-1:0] cq_seq;
  wire [BZA_RING_OFF_W-1:0] cq_end_off;
  wire [BZA_GROUP_W-1:0] cq_first_group;
  wire [BZA_GROUP_W-1:0] cq_last_group;
  wire [BZA_CHUNK_MUS-1:0] cq_mask;
  wire [BZA_ROWLIST_W-1:0] cq_rows;
  wire cq_gc;
  wire cq_landed;
  wire [BZA_PPA_W-1:0] cq_gc_ppa;
  wire [BZA_GC_TAG_W-1:0] cq_gc_tag;

  bza_fifo #(
      .WIDTH(CQ_W),
      .DEPTH(BZA_WINDOWS)
  ) u_cq_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(cq_push),
      .in_ready(cq_in_ready),
      .in_data({
        push_gc,
        push_landed,
        push_gc_ppa,
        push_gc_tag,
        push_win,
        push_slot,
        push_seq,
        push_end_off,
        push_first_group,
        push_last_group,
        push_mask,
        push_rows
      }),
      .out_valid(cq_valid),
      .out_ready(cq_ready),
      .out_data(cq_data),
      .count(cq_count)
  );

  assign {
    cq_gc,
    cq_landed,
    cq_gc_ppa,
    cq_gc_tag,
    cq_win,
    cq_slot,
    cq_seq,
    cq_end_off,
    cq_first_group,
    cq_last_group,
    cq_mask,
    cq_rows
  } = cq_data;

  // GC response wires
  wire cp_gc_rsp_valid;
  wire cp_gc_rsp_free;
  wire [BZA_GC_TAG_W-1:0] cp_gc_rsp_tag;
  wire [1:0] cp_gc_rsp_result;
  wire cp_gc_busy;

  // Completion path
  bza_ap_complete u_complete (
      .clk(clk),
      .rst_n(rst_n),
      .ax_ap_b_valid(ax_ap_b_valid),
      .ax_ap_b_resp(ax_ap_b_resp),
      .cq_valid(cq_valid),
      .cq_ready(cq_ready),
      .cq_win(cq_win),
      .cq_slot(cq_slot),
      .cq_seq(cq_seq),
      .cq_end_off(cq_end_off),
      .cq_first_group(cq_first_group),
      .cq_last_group(cq_last_group),
      .cq_mask(cq_mask),
      .cq_rows(cq_rows),
      .cq_gc(cq_gc),
      .cq_landed(cq_landed),
      .cq_gc_ppa(cq_gc_ppa),
      .cq_gc_tag(cq_gc_tag),
      .pw_freeze(pw_freeze),
      .cp_old_rd_valid(old_rd_valid),
      .cp_old_rd_addr(old_rd_addr),
      .cp_old_rd_data(old_rd_data),
      .ap_rel_valid(ap_rel_valid),
      .ra_ap_rel_ready(ra_ap_rel_ready),
      .ra_ap_rel_held(ra_ap_rel_held),
      .ap_rel_ppa(ap_rel_ppa),
      .ap_rel_reason(ap_rel_reason),
      .ap_rel_seq(ap_rel_seq),
      .ap_row_free_valid(ap_row_free_valid),
      .ap_row_free_row(ap_row_free_row),
      .ap_slot_free_valid(ap_slot_free_valid),
      .ap_slot_free_slot(ap_slot_free_slot),
      .cp_unlock_valid(unlock_valid),
      .cp_unlock_ready(unlock_ready),
      .cp_unlock_win(unlock_win),
      .cp_unlock_slot(unlock_slot),
      .ap_applied_valid(ap_applied_valid),
      .ap_applied_seq(ap_applied_seq),
      .ap_applied_off(ap_applied_off),
      .cp_gc_rsp_valid(cp_gc_rsp_valid),
      .cp_gc_rsp_free(cp_gc_rsp_free),
      .cp_gc_rsp_tag(cp_gc_rsp_tag),
      .cp_gc_rsp_result(cp_gc_rsp_result),
      .cp_gc_busy(cp_gc_busy),
      .ap_cnt_gc_landed(ap_cnt_gc_landed),
      .ap_cnt_gc_dropped(ap_cnt_gc_dropped),
      .cp_write_error(write_error)
  );

  // GC response register
  // Error answers from the sequencer take the register only while no record
  // answer waits, and neither kind is posted after the freeze.
  reg rsp_valid;
  reg [BZA_GC_TAG_W-1:0] rsp_tag;
  reg [1:0] rsp_result;
  wire error_take = cs_gc_err_valid && ap_cs_gc_err_ready;

  // Hold an error answer until the error log has its entry
  // Software reads the log once it sees ERROR, so the answer waits for the
  // log to report the entry written or dropped. The register stays reserved
  // meanwhile, and an answer still waiting at the freeze is discarded.
  reg log_wait;

  reg running;
  assign cp_gc_rsp_free = (!rsp_valid || gc_rsp_ready) && !log_wait;
  assign ap_cs_gc_err_ready = running && !rsp_valid && !log_wait && !cp_gc_busy && !pw_freeze;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
      rsp_valid <= 1'b0;
      log_wait <= 1'b0;
      rsp_tag <= {BZA_GC_TAG_W{1'b0}};
      rsp_result <= BZA_GC_LANDED;
      ap_err_gc <= 1'b0;
      ap_err_gc_tag <= {BZA_GC_TAG_W{1'b0}};
    end else begin
      running   <= 1'b1;
      ap_err_gc <= error_take;

      if (error_take) begin
        log_wait <= 1'b1;
      end else if (cr_gc_logged) begin
        log_wait <= 1'b0;
      end

      if (cp_gc_rsp_valid || (log_wait && cr_gc_logged && !pw_freeze)) begin
        rsp_valid <= 1'b1;
      end else if (gc_rsp_ready) begin
        rsp_valid <= 1'b0;
      end

      if (cp_gc_rsp_valid) begin
        rsp_tag <= cp_gc_rsp_tag;
        rsp_result <= cp_gc_rsp_result;
      end else if (error_take) begin
        rsp_tag <= cs_gc_err_tag;
        rsp_result <= BZA_GC_ERROR;
      end
      if (error_take) begin
        ap_err_gc_tag <= cs_gc_err_tag;
      end
    end
  end

  assign ap_gc_rsp_valid = rsp_valid;
  assign ap_gc_rsp_tag = rsp_tag;
  assign ap_gc_rsp_result = rsp_result;

endmodule
