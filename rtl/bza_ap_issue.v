// Apply issue path

module bza_ap_issue (
    clk,
    rst_n,
    gt_valid,
    gt_ready,
    gt_slot,
    gt_lpn,
    gt_count,
    gt_mask,
    gt_seq,
    gt_end_off,
    gt_win,
    gt_stale,
    gt_gc,
    gt_gc_src,
    gt_gc_dst,
    gt_gc_tag,
    is_stop,
    is_freeze,
    is_read_error,
    ap_sm_rows_rd_valid,
    ap_sm_rows_rd_slot,
    sm_ap_rows,
    ap_sm_new_rd_valid,
    sm_ap_new_rd_ready,
    ap_sm_new_rd_row,
    sm_ap_new_rd_data,
    ap_sm_old_rd_valid,
    ap_sm_old_rd_row,
    sm_ap_old_rd_data,
    hs_match_valid,
    hs_match_chunk,
    hs_hit,
    hs_alloc_valid,
    hs_alloc_chunk,
    hs_alloc_mask,
    hs_rd_valid,
    hs_rd_group,
    hs_rd_data,
    hs_wr_valid,
    hs_wr_group,
    hs_wr_lanes,
    hs_wr_data,
    is_old_wr_valid,
    is_old_wr_addr,
    is_old_wr_data,
    is_cq_valid,
    is_cq_win,
    is_cq_slot,
    is_cq_seq,
    is_cq_end_off,
    is_cq_first_group,
    is_cq_last_group,
    is_cq_mask,
    is_cq_rows,
    is_cq_gc,
    is_cq_landed,
    is_cq_gc_ppa,
    is_cq_gc_tag,
    ap_aw_valid,
    ax_ap_aw_ready,
    ap_aw_addr,
    ap_aw_len,
    ap_w_valid,
    ax_ap_w_ready,
    ap_w_data,
    ap_w_strb,
    ap_w_last,
    ap_ar_valid,
    ax_ap_ar_ready,
    ap_ar_addr,
    ap_ar_len,
    ap_ar_rtag,
    ax_ap_r_valid,
    ax_ap_r_data,
    ax_ap_r_resp,
    ax_ap_r_last,
    cr_l2p_base,
    ap_cnt_fwd,
    ap_cnt_reread
);

  `include "bza_params.vh"
  `include "bza_defs.vh"

  localparam [3:0] IS_IDLE = 4'd0;
  localparam [3:0] IS_ROWS = 4'd1;
  localparam [3:0] IS_MATCH = 4'd2;
  localparam [3:0] IS_PLAN = 4'd3;
  localparam [3:0] IS_REREAD = 4'd4;
  localparam [3:0] IS_RWAIT = 4'd5;
  localparam [3:0] IS_START = 4'd6;
  localparam [3:0] IS_STREAM = 4'd7;
  localparam [3:0] IS_HALT = 4'd8;
  localparam [3:0] IS_GC_TEST = 4'd9;
  localparam [3:0] IS_GC_BEAT = 4'd10;

  localparam integer W_DEPTH = 8;
  localparam integer W_CNT_W = 4;
  localparam integer W_FIFO_W = BZA_AXI_DATA_W + BZA_AXI_STRB_W + 1;
  localparam integer AW_DEPTH = 2;
  localparam integer AW_CNT_W = 2;
  localparam integer AW_FIFO_W = BZA_AXI_ADDR_W + BZA_AXI_LEN_W;
  localparam integer FWD_W = 8;
  localparam integer FWD_ROOM_W = 6;
  localparam integer FOUND_W = BZA_MU_OFF_W + 1;
  localparam integer LANE_BYTES = BZA_PPA_W / 8;
  localparam integer ADDR_PAD_W = BZA_AXI_ADDR_W - BZA_CHUNK_W - BZA_GROUP_W - 4;
  localparam integer OLD_ADDR_W = BZA_WIN_W + BZA_GROUP_W;
  localparam [BZA_RTAG_W-1:0] REREAD_TAG = {BZA_RTAG_W{1'b0}};

  input wire clk;
  input wire rst_n;
  input wire gt_valid;
  output wire gt_ready;
  input wire [BZA_SLOT_W-1:0] gt_slot;
  input wire [BZA_LPN_W-1:0] gt_lpn;
  input wire [BZA_COUNT_W-1:0] gt_count;
  input wire [BZA_CHUNK_MUS-1:0] gt_mask;
  input wire [BZA_SEQ_W-1:0] gt_seq;
  input wire [BZA_RING_OFF_W-1:0] gt_end_off;
  input wire [BZA_WIN_W-1:0] gt_win;
  input wire [BZA_CHUNK_MUS-1:0] gt_stale;
  input wire gt_gc;
  input wire [BZA_PPA_W-1:0] gt_gc_src;
  input wire [BZA_PPA_W-1:0] gt_gc_dst;
  input wire [BZA_GC_TAG_W-1:0] gt_gc_tag;
  input wire is_stop;
  input wire is_freeze;
  output wire is_read_error;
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
  output wire hs_match_valid;
  output wire [BZA_CHUNK_W-1:0] hs_match_chunk;
  input wire [BZA_CHUNK_MUS-1:0] hs_hit;
  output wire hs_alloc_valid;
  output wire [BZA_CHUNK_W-1:0] hs_alloc_chunk;
  output wire [BZA_CHUNK_MUS-1:0] hs_alloc_mask;
  output wire hs_rd_valid;
  output wire [BZA_GROUP_W-1:0] hs_rd_group;
  input wire [BZA_ROW_BITS-1:0] hs_rd_data;
  output wire hs_wr_valid;
  output wire [BZA_GROUP_W-1:0] hs_wr_group;
  output wire [BZA_LANES-1:0] hs_wr_lanes;
  output wire [BZA_ROW_BITS-1:0] hs_wr_data;
  output wire is_old_wr_valid;
  output wire [OLD_ADDR_W-1:0] is_old_wr_addr;
  output reg [BZA_ROW_BITS-1:0] is_old_wr_data;
  output wire is_cq_valid;
  output wire [BZA_WIN_W-1:0] is_cq_win;
  output wire [BZA_SLOT_W-1:0] is_cq_slot;
  output wire [BZA_SEQ_W-1:0] is_cq_seq;
  output wire [BZA_RING_OFF_W-1:0] is_cq_end_off;
  output wire [BZA_GROUP_W-1:0] is_cq_first_group;
  output wire [BZA_GROUP_W-1:0] is_cq_last_group;
  output wire [BZA_CHUNK_MUS-1:0] is_cq_mask;
  output wire [BZA_ROWLIST_W-1:0] is_cq_rows;
  output wire is_cq_gc;
  output wire is_cq_landed;
  output wire [BZA_PPA_W-1:0] is_cq_gc_ppa;
  output wire [BZA_GC_TAG_W-1:0] is_cq_gc_tag;
  output wire ap_aw_valid;
  input wire ax_ap_aw_ready;
  output wire [BZA_AXI_ADDR_W-1:0] ap_aw_addr;
  output wire [BZA_AXI_LEN_W-1:0] ap_aw_len;
  output wire ap_w_valid;
  input wire ax_ap_w_ready;
  output wire [BZA_AXI_DATA_W-1:0] ap_w_data;
  output wire [BZA_AXI_STRB_W-1:0] ap_w_strb;
  output wire ap_w_last;
  output wire ap_ar_valid;
  input wire ax_ap_ar_ready;
  output wire [BZA_AXI_ADDR_W-1:0] ap_ar_addr;
  output wire [BZA_AXI_LEN_W-1:0] ap_ar_len;
  output wire [BZA_RTAG_W-1:0] ap_ar_rtag;
  input wire ax_ap_r_valid;
  input wire [BZA_AXI_DATA_W-1:0] ax_ap_r_data;
  input wire [1:0] ax_ap_r_resp;
  input wire ax_ap_r_last;
  input wire [BZA_AXI_ADDR_W-1:0] cr_l2p_base;
  output wire ap_cnt_fwd;
  output wire ap_cnt_reread;

  reg [3:0] state;

  // Working record
  reg [BZA_SLOT_W-1:0] cur_slot;
  reg [BZA_CHUNK_W-1:0] cur_chunk;
  reg [BZA_CHUNK_MUS-1:0] cur_mask;
  reg [BZA_CHUNK_MUS-1:0] cur_stale;
  reg [BZA_SEQ_W-1:0] cur_seq;
  reg [BZA_RING_OFF_W-1:0] cur_end_off;
  reg [BZA_WIN_W-1:0] cur_win;
  reg [BZA_GROUP_W-1:0] first_group;
  reg [BZA_GROUP_W-1:0] last_group;
  reg [BZA_ROWLIST_W-1:0] cur_rows;
  reg [BZA_AXI_ADDR_W-1:0] burst_addr;

  // Working GC record
  reg cur_gc;
  reg [1:0] cur_lane;
  reg [BZA_PPA_W-1:0] cur_src;
  reg [BZA_PPA_W-1:0] cur_dst;
  reg [BZA_GC_TAG_W-1:0] cur_tag;
  reg [BZA_PPA_W-1:0] gc_entry;
  reg gc_landed;

  // Stale resolution plan
  reg need_reread;
  reg [FOUND_W-1:0] fwd_found;
  reg [BZA_CHUNK_MUS-1:0] from_history;
  reg [BZA_CHUNK_MUS-1:0] from_reread;

  // Stream position and sticky read error
  reg [BZA_GROUP_W-1:0] group;
  reg [BZA_ROW_W-1:0] group_row;
  reg read_error;
  reg [FWD_W-1:0] fwd_pending;

  // Group data stage
  reg s1_valid;
  reg s1_last;
  reg [BZA_GROUP_W-1:0] s1_group;
  reg [BZA_WIN_W-1:0] s1_win;
  reg [BZA_LANES-1:0] s1_mask_lanes;
  reg [BZA_LANES-1:0] s1_history_lanes;
  reg [BZA_LANES-1:0] s1_reread_lanes;

  wire [W_CNT_W-1:0] w_count;
  wire aw_in_ready;

  // Stream credit and the AW push rule make these checker-only signals.
  /* verilator lint_off UNUSEDSIGNAL */
  wire w_in_ready;
  wire [AW_CNT_W-1:0] aw_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [BZA_ROW_BITS-1:0] reread_data;

  // Derived values of the granted record
  // Only the group bits of the last MU are needed.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [BZA_MU_OFF_W:0] end_mu = {1'b0, gt_lpn[BZA_MU_OFF_W-1:0]} + gt_count - 1'b1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire fwd_room = ~|fwd_pending[FWD_W-1:FWD_ROOM_W];
  wire [BZA_CHUNK_MUS-1:0] stale_mask = cur_mask & cur_stale;

  // Quiesce applies are plain writes, and a GC record reads its entry instead,
  // so neither resolves stale MUs.
  wire [BZA_CHUNK_MUS-1:0] plan_mask = (cur_gc || is_freeze) ? {BZA_CHUNK_MUS{1'b0}} : stale_mask;

  assign gt_ready = (state == IS_IDLE) && !is_stop && fwd_room;
  wire start = gt_valid && gt_ready;

  // Forwarded MU count
  function [FOUND_W-1:0] popcount;
    input [BZA_CHUNK_MUS-1:0] bits;
    integer index;
    begin
      popcount = {FOUND_W{1'b0}};
      for (index = 0; index < BZA_CHUNK_MUS; index = index + 1) begin
        popcount = popcount + {{(FOUND_W - 1) {1'b0}}, bits[index]};
      end
    end
  endfunction

  // Group stream handshake
  wire [W_CNT_W:0] w_committed = {1'b0, w_count} + {{W_CNT_W{1'b0}}, s1_valid};
  wire stream_credit = (w_committed < W_DEPTH[W_CNT_W:0]);
  assign ap_sm_new_rd_valid = (state == IS_STREAM) && stream_credit;
  wire stream_fire = ap_sm_new_rd_valid && sm_ap_new_rd_ready;
  assign ap_sm_old_rd_valid = stream_fire;
  assign ap_sm_old_rd_row = ap_sm_new_rd_row;

  // Row list and history match requests
  assign ap_sm_rows_rd_valid = start && !gt_gc;
  assign ap_sm_rows_rd_slot = gt_slot;
  assign hs_match_valid = start && !gt_gc;
  assign hs_match_chunk = gt_lpn[BZA_LPN_W-1:BZA_MU_OFF_W];

  // A landed GC remap takes a history entry like a commit, a dropped one
  // writes nothing and takes none.
  wire gc_hit = (gc_entry == cur_src);
  assign hs_alloc_valid = ((state == IS_PLAN) && !cur_gc) || ((state == IS_GC_TEST) && gc_hit);
  assign hs_alloc_chunk = cur_chunk;
  assign hs_alloc_mask = cur_mask;
  assign hs_rd_valid = stream_fire;
  assign hs_rd_group = group;

  // Re-read request
  assign ap_ar_valid = (state == IS_REREAD);
  assign ap_ar_addr = burst_addr;
  assign ap_ar_len = {{(BZA_AXI_LEN_W - BZA_GROUP_W) {1'b0}}, last_group - first_group};
  assign ap_ar_rtag = REREAD_TAG;
  assign ap_cnt_reread = ap_ar_valid && ax_ap_ar_ready && !cur_gc;

  // Completion record
  assign is_cq_valid = (state == IS_START) && aw_in_ready;
  assign is_cq_win = cur_win;
  assign is_cq_slot = cur_slot;
  assign is_cq_seq = cur_seq;
  assign is_cq_end_off = cur_end_off;
  assign is_cq_first_group = first_group;
  assign is_cq_last_group = last_group;
  assign is_cq_mask = cur_mask;
  assign is_cq_rows = cur_rows;
  assign is_cq_gc = cur_gc;
  assign is_cq_landed = gc_landed;
  assign is_cq_gc_ppa = gc_landed ? cur_src : cur_dst;
  assign is_cq_gc_tag = cur_tag;

  assign is_read_error = read_error;
  assign ap_cnt_fwd = |fwd_pending;

  // Apply sequence
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= IS_IDLE;
      group <= {BZA_GROUP_W{1'b0}};
      read_error <= 1'b0;
    end else begin
      case (state)
        IS_IDLE: begin
          if (start) begin
            state <= IS_ROWS;
          end
        end
        IS_ROWS: begin
          state <= IS_MATCH;
        end
        IS_MATCH: begin
          state <= IS_PLAN;
        end
        IS_PLAN: begin
          group <= first_group;
          state <= need_reread ? IS_REREAD : IS_START;
        end
        IS_REREAD: begin
          if (ax_ap_ar_ready) begin
            state <= IS_RWAIT;
          end
        end
        IS_RWAIT: begin
          if (ax_ap_r_valid) begin
            group <= group + 1'b1;
            if (ax_ap_r_resp != BZA_AXI_OKAY) begin
              read_error <= 1'b1;
            end
            if (ax_ap_r_last) begin
              group <= first_group;
              if (read_error || (ax_ap_r_resp != BZA_AXI_OKAY)) begin
                state <= IS_HALT;
              end else begin
                state <= cur_gc ? IS_GC_TEST : IS_START;
              end
            end
          end
        end
        IS_GC_TEST: begin
          state <= IS_START;
        end
        IS_START: begin
          if (aw_in_ready) begin
            if (!cur_gc) begin
              state <= IS_STREAM;
            end else begin
              state <= gc_landed ? IS_GC_BEAT : IS_IDLE;
            end
          end
        end
        IS_GC_BEAT: begin
          if (stream_credit) begin
            state <= IS_IDLE;
          end
        end
        IS_STREAM: begin
          if (stream_fire) begin
            group <= group + 1'b1;
            if (group == last_group) begin
              state <= IS_IDLE;
            end
          end
        end
        IS_HALT: begin
          state <= IS_HALT;
        end
        default: begin
          state <= IS_IDLE;
        end
      endcase
    end
  end

  // Latch the granted record
  always @(posedge clk) begin
    if (start) begin
      cur_slot <= gt_slot;
      cur_chunk <= gt_lpn[BZA_LPN_W-1:BZA_MU_OFF_W];
      cur_mask <= gt_mask;
      cur_stale <= gt_stale;
      cur_seq <= gt_seq;
      cur_end_off <= gt_end_off;
      cur_win <= gt_win;
      first_group <= gt_lpn[BZA_MU_OFF_W-1:2];
      last_group <= end_mu[BZA_MU_OFF_W-1:2];
      cur_gc <= gt_gc;
      cur_lane <= gt_lpn[1:0];
      cur_src <= gt_gc_src;
      cur_dst <= gt_gc_dst;
      cur_tag <= gt_gc_tag;
    end
    if ((state == IS_RWAIT) && ax_ap_r_valid) begin
      gc_entry <= ax_ap_r_data[cur_lane*BZA_PPA_W+:BZA_PPA_W];
    end
    if (state == IS_GC_TEST) begin
      gc_landed <= gc_hit;
    end
    if (state == IS_ROWS) begin
      cur_rows   <= sm_ap_rows;
      burst_addr <= cr_l2p_base + {{ADDR_PAD_W{1'b0}}, cur_chunk, first_group, 4'b0000};
    end
    if (state == IS_MATCH) begin
      need_reread <= cur_gc || (|(plan_mask & ~hs_hit));
      fwd_found <= popcount(plan_mask & hs_hit);
      from_history <= plan_mask & hs_hit;
      from_reread <= plan_mask & ~hs_hit;
    end
  end

  // Hold the row of the current group
  // The row leaves from a flop because it selects among 512 rows of entry
  // states in the shadow map. The stream always starts at the first group.
  wire [BZA_GROUP_W-1:0] group_after = group + 1'b1;

  always @(posedge clk) begin
    if (state != IS_STREAM) begin
      group_row <= cur_rows[first_group*BZA_ROW_W+:BZA_ROW_W];
    end else if (stream_fire) begin
      group_row <= cur_rows[group_after*BZA_ROW_W+:BZA_ROW_W];
    end
  end

  assign ap_sm_new_rd_row = group_row;

  // Forwarding counter pulses
  // The counter port takes one MU a cycle, so a new apply waits while 64 or
  // more pulses are still owed.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_pending <= {FWD_W{1'b0}};
    end else begin
      fwd_pending <= fwd_pending
                   + ((state == IS_PLAN) ? {{(FWD_W - FOUND_W) {1'b0}}, fwd_found} : {FWD_W{1'b0}})
                   - {{(FWD_W - 1) {1'b0}}, |fwd_pending};
    end
  end

  // Group data stage
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= stream_fire;
    end
  end

  always @(posedge clk) begin
    if (stream_fire) begin
      s1_last <= (group == last_group);
      s1_group <= group;
      s1_win <= cur_win;
      s1_mask_lanes <= cur_mask[group*BZA_LANES+:BZA_LANES];
      s1_history_lanes <= from_history[group*BZA_LANES+:BZA_LANES];
      s1_reread_lanes <= from_reread[group*BZA_LANES+:BZA_LANES];
    end
  end

  // Resolve old PPAs and build the beat
  reg [BZA_AXI_DATA_W-1:0] beat_data;
  reg [BZA_AXI_STRB_W-1:0] beat_strb;
  integer lane;
  always @* begin
    for (lane = 0; lane < BZA_LANES; lane = lane + 1) begin
      beat_strb[lane*LANE_BYTES+:LANE_BYTES] = {LANE_BYTES{s1_mask_lanes[lane]}};
      if (!s1_mask_lanes[lane]) begin
        beat_data[lane*BZA_PPA_W+:BZA_PPA_W] = BZA_PPA_NONE;
        is_old_wr_data[lane*BZA_PPA_W+:BZA_PPA_W] = BZA_PPA_NONE;
      end else begin
        beat_data[lane*BZA_PPA_W+:BZA_PPA_W] = sm_ap_new_rd_data[lane*BZA_PPA_W+:BZA_PPA_W];
        if (s1_history_lanes[lane]) begin
          is_old_wr_data[lane*BZA_PPA_W+:BZA_PPA_W] = hs_rd_data[lane*BZA_PPA_W+:BZA_PPA_W];
        end else if (s1_reread_lanes[lane]) begin
          is_old_wr_data[lane*BZA_PPA_W+:BZA_PPA_W] = reread_data[lane*BZA_PPA_W+:BZA_PPA_W];
        end else begin
          is_old_wr_data[lane*BZA_PPA_W+:BZA_PPA_W] = sm_ap_old_rd_data[lane*BZA_PPA_W+:BZA_PPA_W];
        end
      end
    end
  end

  // GC beat
  wire gc_beat = (state == IS_GC_BEAT) && stream_credit;
  wire [BZA_LANES-1:0] gc_lanes = {{(BZA_LANES - 1) {1'b0}}, 1'b1} << cur_lane;
  reg [BZA_AXI_DATA_W-1:0] gc_data;
  reg [BZA_AXI_STRB_W-1:0] gc_strb;
  always @* begin
    for (lane = 0; lane < BZA_LANES; lane = lane + 1) begin
      gc_strb[lane*LANE_BYTES+:LANE_BYTES] = {LANE_BYTES{gc_lanes[lane]}};
      gc_data[lane*BZA_PPA_W+:BZA_PPA_W]   = gc_lanes[lane] ? cur_dst : BZA_PPA_NONE;
    end
  end

  assign is_old_wr_valid = s1_valid;
  assign is_old_wr_addr = {s1_win, s1_group};
  assign hs_wr_valid = s1_valid || gc_beat;
  assign hs_wr_group = gc_beat ? group : s1_group;
  assign hs_wr_lanes = gc_beat ? gc_lanes : s1_mask_lanes;
  assign hs_wr_data = gc_beat ? {BZA_LANES{cur_dst}} : sm_ap_new_rd_data;

  // Re-read buffer
  bza_ram_1r1w #(
      .DEPTH(BZA_GROUPS),
      .WIDTH(BZA_ROW_BITS),
      .LANES(1)
  ) u_reread_buf (
      .clk(clk),
      .wr_en((state == IS_RWAIT) && ax_ap_r_valid && !cur_gc),
      .wr_addr(group),
      .wr_lane_en(1'b1),
      .wr_data(ax_ap_r_data),
      .rd_en(stream_fire),
      .rd_addr(group),
      .rd_data(reread_data)
  );

  // Write address queue
  // AW is pushed only after any re-read has returned, because W follows AW
  // order in the memory port and an early AW would hold up journal writes.
  bza_fifo #(
      .WIDTH(AW_FIFO_W),
      .DEPTH(AW_DEPTH)
  ) u_aw_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid((state == IS_START) && (!cur_gc || gc_landed)),
      .in_ready(aw_in_ready),
      .in_data({burst_addr, {{(BZA_AXI_LEN_W - BZA_GROUP_W) {1'b0}}, last_group - first_group}}),
      .out_valid(ap_aw_valid),
      .out_ready(ax_ap_aw_ready),
      .out_data({ap_aw_addr, ap_aw_len}),
      .count(aw_count)
  );

  // Write data queue
  bza_fifo #(
      .WIDTH(W_FIFO_W),
      .DEPTH(W_DEPTH)
  ) u_w_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(s1_valid || gc_beat),
      .in_ready(w_in_ready),
      .in_data(gc_beat ? {gc_data, gc_strb, 1'b1} : {beat_data, beat_strb, s1_last}),
      .out_valid(ap_w_valid),
      .out_ready(ax_ap_w_ready),
      .out_data({ap_w_data, ap_w_strb, ap_w_last}),
      .count(w_count)
  );

endmodule
