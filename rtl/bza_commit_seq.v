// Commit sequencer

module bza_commit_seq (
    clk,
    rst_n,
    in_alloc_valid,
    in_alloc_slot,
    in_alloc_lpn,
    in_alloc_count,
    in_alloc_mask,
    in_alloc_tag,
    rl_ready_vec,
    cs_rl_seq_valid,
    cs_rl_seq_slot,
    pt_retire_cnt,
    pt_rollback_vec,
    cs_pt_retire_take_valid,
    cs_pt_retire_take_cnt,
    cs_pt_rollback_take_valid,
    cs_pt_rollback_take_slot,
    cs_jw_valid,
    jw_cs_ready,
    cs_jw_type,
    cs_jw_flags,
    cs_jw_seq,
    cs_jw_off,
    cs_jw_len,
    cs_jw_slot,
    cs_jw_aux,
    cs_jw_count,
    cs_jw_mask,
    cs_jw_tag,
    cr_head_off,
    cr_head_seq,
    cr_init,
    ap_applied_valid,
    pw_freeze,
    cs_tail,
    cs_next_seq,
    cs_backlog,
    cs_cnt_ring_stall,
    gc_req_valid,
    gc_req_ready,
    gc_req_tag,
    gc_req_lpn,
    gc_req_src_ppa,
    gc_req_dst_ppa
);

  `include "bza_params.vh"
  `include "bza_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire in_alloc_valid;
  input wire [BZA_SLOT_W-1:0] in_alloc_slot;
  input wire [BZA_LPN_W-1:0] in_alloc_lpn;
  input wire [BZA_COUNT_W-1:0] in_alloc_count;
  input wire [BZA_CHUNK_MUS-1:0] in_alloc_mask;
  input wire [BZA_HTAG_W-1:0] in_alloc_tag;
  input wire [BZA_SLOTS-1:0] rl_ready_vec;
  output wire cs_rl_seq_valid;
  output wire [BZA_SLOT_W-1:0] cs_rl_seq_slot;
  input wire [3:0] pt_retire_cnt;
  input wire [BZA_SLOTS-1:0] pt_rollback_vec;
  output wire cs_pt_retire_take_valid;
  output wire [3:0] cs_pt_retire_take_cnt;
  output wire cs_pt_rollback_take_valid;
  output wire [BZA_SLOT_W-1:0] cs_pt_rollback_take_slot;
  output wire cs_jw_valid;
  input wire jw_cs_ready;
  output wire [1:0] cs_jw_type;
  output wire [1:0] cs_jw_flags;
  output wire [BZA_SEQ_W-1:0] cs_jw_seq;
  output wire [BZA_RING_OFF_W-1:0] cs_jw_off;
  output wire [BZA_REC_LEN_W-1:0] cs_jw_len;
  output wire [BZA_SLOT_W-1:0] cs_jw_slot;
  output wire [BZA_LPN_W-1:0] cs_jw_aux;
  output wire [BZA_COUNT_W-1:0] cs_jw_count;
  output wire [BZA_CHUNK_MUS-1:0] cs_jw_mask;
  output wire [BZA_HTAG_W-1:0] cs_jw_tag;
  input wire [BZA_RING_OFF_W-1:0] cr_head_off;
  input wire [BZA_SEQ_W-1:0] cr_head_seq;
  input wire cr_init;
  input wire ap_applied_valid;
  input wire pw_freeze;
  output wire [BZA_RING_OFF_W-1:0] cs_tail;
  output wire [BZA_SEQ_W-1:0] cs_next_seq;
  output wire [4:0] cs_backlog;
  output wire cs_cnt_ring_stall;
  input wire gc_req_valid;
  output wire gc_req_ready;
  input wire [BZA_GC_TAG_W-1:0] gc_req_tag;
  input wire [BZA_LPN_W-1:0] gc_req_lpn;
  input wire [BZA_PPA_W-1:0] gc_req_src_ppa;
  input wire [BZA_PPA_W-1:0] gc_req_dst_ppa;

  localparam integer INFO_W = BZA_LPN_W + BZA_COUNT_W + BZA_CHUNK_MUS + BZA_HTAG_W;
  localparam integer PREFIX_LEVELS = BZA_SLOT_W;
  localparam integer FREE_W = BZA_RING_OFF_W + 1;
  localparam integer COMMIT_OVERHEAD = 2;
  localparam integer NORMAL_LIMIT_BEATS = BZA_RING_BEATS - 1 - BZA_SUMMARY_RESERVE;
  localparam [FREE_W-1:0] NORMAL_LIMIT = NORMAL_LIMIT_BEATS[FREE_W-1:0];
  localparam [4:0] BACKLOG_LIMIT = BZA_APPLY_BACKLOG[4:0];

  // Index of the one set bit
  function [BZA_SLOT_W-1:0] onehot_index;
    input [BZA_SLOTS-1:0] onehot;
    integer slot;
    begin
      onehot_index = {BZA_SLOT_W{1'b0}};
      for (slot = 0; slot < BZA_SLOTS; slot = slot + 1) begin
        if (onehot[slot]) begin
          onehot_index = onehot_index | slot[BZA_SLOT_W-1:0];
        end
      end
    end
  endfunction

  // Slot information table
  wire [INFO_W-1:0] info_rd_data;
  reg read_valid_s1;
  reg [BZA_SLOT_W-1:0] read_slot_s1;
  wire read_move;

  bza_ram_1r1w #(
      .DEPTH(BZA_SLOTS),
      .WIDTH(INFO_W),
      .LANES(1)
  ) u_slot_info (
      .clk(clk),
      .wr_en(in_alloc_valid),
      .wr_addr(in_alloc_slot),
      .wr_lane_en(1'b1),
      .wr_data({in_alloc_lpn, in_alloc_count, in_alloc_mask, in_alloc_tag}),
      .rd_en(read_move),
      .rd_addr(read_slot_s1),
      .rd_data(info_rd_data)
  );

  // Ready vector and picked slots
  // A picked slot stays masked until its ready bit falls, which is one cycle
  // after cs_rl_seq, so the registered copy of the vector cannot pick it twice.
  reg [BZA_SLOTS-1:0] ready_q;
  reg [BZA_SLOTS-1:0] picked_q;
  reg [BZA_SLOTS-1:0] above_last_q;

  wire [BZA_SLOTS-1:0] request = ready_q & ~picked_q;
  wire [BZA_SLOTS-1:0] request_above = request & above_last_q;
  wire [BZA_SLOTS-1:0] candidates = (|request_above) ? request_above : request;

  // Prefix OR of the candidates below each slot
  wire [BZA_SLOTS*(PREFIX_LEVELS+1)-1:0] prefix;
  assign prefix[BZA_SLOTS-1:0] = {candidates[BZA_SLOTS-2:0], 1'b0};

  genvar level;
  genvar bit_index;
  generate
    for (level = 0; level < PREFIX_LEVELS; level = level + 1) begin : g_prefix
      for (bit_index = 0; bit_index < BZA_SLOTS; bit_index = bit_index + 1) begin : g_bit
        if (bit_index >= (1 << level)) begin : g_or
          assign prefix[(level+1)*BZA_SLOTS+bit_index] =
              prefix[level*BZA_SLOTS+bit_index] | prefix[level*BZA_SLOTS+bit_index-(1<<level)];
        end else begin : g_pass
          assign prefix[(level+1)*BZA_SLOTS+bit_index] = prefix[level*BZA_SLOTS+bit_index];
        end
      end
    end
  endgenerate

  wire [BZA_SLOTS-1:0] below_first = prefix[PREFIX_LEVELS*BZA_SLOTS+:BZA_SLOTS];
  wire [BZA_SLOTS-1:0] grant = candidates & ~below_first;

  // Pipeline occupancy
  reg data_valid_s2;
  reg commit_valid_q;
  wire data_move = data_valid_s2 && !commit_valid_q;
  wire data_free = !data_valid_s2 || data_move;
  assign read_move = read_valid_s1 && data_free;
  wire read_free = !read_valid_s1 || read_move;
  wire pick = (|request) && read_free;

  // Round-robin pick
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= {BZA_SLOTS{1'b0}};
      picked_q <= {BZA_SLOTS{1'b0}};
      above_last_q <= {BZA_SLOTS{1'b0}};
      read_valid_s1 <= 1'b0;
      read_slot_s1 <= {BZA_SLOT_W{1'b0}};
    end else begin
      ready_q  <= rl_ready_vec;
      picked_q <= (picked_q | (pick ? grant : {BZA_SLOTS{1'b0}})) & rl_ready_vec;
      if (pick) begin
        above_last_q <= below_first;
        read_slot_s1 <= onehot_index(grant);
      end
      if (read_free) begin
        read_valid_s1 <= pick;
      end
    end
  end

  // Record length from the slot information
  wire [BZA_LPN_W-1:0] info_lpn = info_rd_data[INFO_W-1-:BZA_LPN_W];
  wire [BZA_COUNT_W-1:0] info_count = info_rd_data[BZA_HTAG_W+BZA_CHUNK_MUS+:BZA_COUNT_W];
  wire [BZA_CHUNK_MUS-1:0] info_mask = info_rd_data[BZA_HTAG_W+:BZA_CHUNK_MUS];
  wire [BZA_HTAG_W-1:0] info_tag = info_rd_data[BZA_HTAG_W-1:0];

  // Only the group bits of the last MU are used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [BZA_COUNT_W-1:0] last_mu = {1'b0, info_lpn[BZA_MU_OFF_W-1:0]} + info_count - 1'b1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [BZA_GROUP_W-1:0] first_group = info_lpn[BZA_MU_OFF_W-1:2];
  wire [BZA_GROUP_W-1:0] last_group = last_mu[BZA_MU_OFF_W-1:2];
  wire [BZA_GROUP_W:0] group_span = {1'b0, last_group} - {1'b0, first_group} + 1'b1;
  wire [BZA_REC_LEN_W-1:0] commit_len = {{(BZA_REC_LEN_W - BZA_GROUP_W - 1) {1'b0}}, group_span}
      + COMMIT_OVERHEAD[BZA_REC_LEN_W-1:0];

  reg [BZA_SLOT_W-1:0] data_slot_s2;
  reg [BZA_SLOT_W-1:0] commit_slot_q;
  reg [BZA_LPN_W-1:0] commit_lpn_q;
  reg [BZA_COUNT_W-1:0] commit_count_q;
  reg [BZA_CHUNK_MUS-1:0] commit_mask_q;
  reg [BZA_HTAG_W-1:0] commit_tag_q;
  reg [BZA_REC_LEN_W-1:0] commit_len_q;
  reg [1:0] commit_type_q;
  wire record_go;

  // Data and commit stage registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_valid_s2  <= 1'b0;
      data_slot_s2   <= {BZA_SLOT_W{1'b0}};
      commit_valid_q <= 1'b0;
      commit_slot_q  <= {BZA_SLOT_W{1'b0}};
      commit_lpn_q   <= {BZA_LPN_W{1'b0}};
      commit_count_q <= {BZA_COUNT_W{1'b0}};
      commit_mask_q  <= {BZA_CHUNK_MUS{1'b0}};
      commit_tag_q   <= {BZA_HTAG_W{1'b0}};
      commit_len_q   <= {BZA_REC_LEN_W{1'b0}};
      commit_type_q  <= 2'b00;
    end else begin
      if (data_free) begin
        data_valid_s2 <= read_move;
      end
      if (read_move) begin
        data_slot_s2 <= read_slot_s1;
      end
      if (data_move) begin
        commit_valid_q <= 1'b1;
        commit_slot_q  <= data_slot_s2;
        commit_lpn_q   <= info_lpn;
        commit_count_q <= info_count;
        commit_mask_q  <= info_mask;
        commit_tag_q   <= info_tag;
        commit_len_q   <= commit_len;
        commit_type_q  <= BZA_REC_COMMIT;
      end else if (record_go) begin
        commit_valid_q <= 1'b0;
      end
    end
  end

  // Ring space
  // Free space is registered from the tail and head of the previous cycle, so
  // a record may not start in the cycle after the tail moved.
  reg [BZA_RING_OFF_W-1:0] tail_q;
  reg [BZA_SEQ_W-1:0] next_seq_q;
  reg [FREE_W-1:0] free_q;
  reg tail_moved_q;
  reg [4:0] backlog_q;
  reg offered_q;
  reg stall_counted_q;
  reg ring_stall_q;

  wire [BZA_RING_OFF_W-1:0] used = tail_q - cr_head_off;
  wire room_known = !tail_moved_q;
  wire room_ok = !free_q[FREE_W-1] && ({{(FREE_W - BZA_REC_LEN_W) {1'b0}}, commit_len_q} <= free_q);
  wire backlog_ok = backlog_q < BACKLOG_LIMIT;

  // Offer to the journal writer
  // The offer is held once made, so a freeze that arrives while the journal
  // writer is busy does not withdraw a valid record.
  wire record_ready = commit_valid_q && room_known && room_ok && backlog_ok && !pw_freeze;
  assign cs_jw_valid = commit_valid_q && (offered_q || record_ready);
  assign record_go   = cs_jw_valid && jw_cs_ready;
  wire ring_stall_now = commit_valid_q && !offered_q && room_known && !room_ok && !stall_counted_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_q <= {BZA_RING_OFF_W{1'b0}};
      next_seq_q <= {BZA_SEQ_W{1'b0}};
      free_q <= {FREE_W{1'b0}};
      tail_moved_q <= 1'b1;
      backlog_q <= 5'd0;
      offered_q <= 1'b0;
      stall_counted_q <= 1'b0;
      ring_stall_q <= 1'b0;
    end else begin
      free_q <= NORMAL_LIMIT - {1'b0, used};
      tail_moved_q <= record_go || cr_init;
      offered_q <= cs_jw_valid && !jw_cs_ready;

      // Tail and sequence number
      if (cr_init) begin
        tail_q <= cr_head_off;
        next_seq_q <= cr_head_seq;
      end else if (record_go) begin
        tail_q <= tail_q + {{(BZA_RING_OFF_W - BZA_REC_LEN_W) {1'b0}}, commit_len_q};
        next_seq_q <= next_seq_q + 1'b1;
      end

      // Apply backlog
      if (cr_init) begin
        backlog_q <= 5'd0;
      end else if (record_go && !ap_applied_valid) begin
        backlog_q <= backlog_q + 1'b1;
      end else if (!record_go && ap_applied_valid && backlog_q != 5'd0) begin
        backlog_q <= backlog_q - 1'b1;
      end

      // Count each record that waits for room once
      ring_stall_q <= ring_stall_now;
      if (record_go) begin
        stall_counted_q <= 1'b0;
      end else if (ring_stall_now) begin
        stall_counted_q <= 1'b1;
      end
    end
  end

  // Record descriptor
  assign cs_jw_type = commit_type_q;
  assign cs_jw_flags = 2'b00;
  assign cs_jw_seq = next_seq_q;
  assign cs_jw_off = tail_q;
  assign cs_jw_len = commit_len_q;
  assign cs_jw_slot = commit_slot_q;
  assign cs_jw_aux = commit_lpn_q;
  assign cs_jw_count = commit_count_q;
  assign cs_jw_mask = commit_mask_q;
  assign cs_jw_tag = commit_tag_q;

  assign cs_rl_seq_valid = record_go;
  assign cs_rl_seq_slot = commit_slot_q;

  assign cs_tail = tail_q;
  assign cs_next_seq = next_seq_q;
  assign cs_backlog = backlog_q;
  assign cs_cnt_ring_stall = ring_stall_q;

  // Release records and GC requests
  assign cs_pt_retire_take_valid = 1'b0;
  assign cs_pt_retire_take_cnt = 4'd0;
  assign cs_pt_rollback_take_valid = 1'b0;
  assign cs_pt_rollback_take_slot = {BZA_SLOT_W{1'b0}};
  assign gc_req_ready = 1'b0;

  // Inputs of the release and GC records, which are not built yet
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_later = ^{
    pt_retire_cnt,
    pt_rollback_vec,
    gc_req_valid,
    gc_req_tag,
    gc_req_lpn,
    gc_req_src_ppa,
    gc_req_dst_ppa
  };
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
