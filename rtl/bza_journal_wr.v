// Journal writer

module bza_journal_wr (
    clk,
    rst_n,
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
    jw_sm_rows_rd_valid,
    jw_sm_rows_rd_slot,
    sm_jw_rows,
    jw_sm_new_rd_valid,
    sm_jw_new_rd_ready,
    jw_sm_new_rd_row,
    sm_jw_new_rd_data_valid,
    sm_jw_new_rd_data,
    pt_retire_cnt,
    pt_retire_ppas,
    jw_pt_retire_pop_valid,
    jw_pt_retire_pop_cnt,
    jw_aw_valid,
    ax_jw_aw_ready,
    jw_aw_addr,
    jw_aw_len,
    jw_w_valid,
    ax_jw_w_ready,
    jw_w_data,
    jw_w_last,
    ax_jw_b_valid,
    ax_jw_b_resp,
    cr_jnl_base,
    jw_rl_durable_valid,
    jw_rl_durable_slot,
    jw_cpl_valid,
    ca_jw_cpl_ready,
    jw_cpl_tag,
    jw_cpl_status,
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
    jw_rel_valid,
    ra_jw_rel_ready,
    jw_rel_ppa,
    jw_rel_reason,
    jw_rel_seq,
    jw_slot_free_valid,
    jw_slot_free_slot,
    jw_row_free_valid,
    jw_row_free_row,
    cr_head_off,
    cr_head_seq,
    cr_init,
    jw_durable_seq,
    jw_durable_off,
    jw_fatal,
    jw_cnt_commit
);

  `include "bza_params.vh"
  `include "bza_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire cs_jw_valid;
  output wire jw_cs_ready;
  input wire [1:0] cs_jw_type;
  input wire [1:0] cs_jw_flags;
  input wire [BZA_SEQ_W-1:0] cs_jw_seq;
  input wire [BZA_RING_OFF_W-1:0] cs_jw_off;
  input wire [BZA_REC_LEN_W-1:0] cs_jw_len;
  input wire [BZA_SLOT_W-1:0] cs_jw_slot;
  input wire [BZA_LPN_W-1:0] cs_jw_aux;
  input wire [BZA_COUNT_W-1:0] cs_jw_count;
  input wire [BZA_CHUNK_MUS-1:0] cs_jw_mask;
  input wire [BZA_HTAG_W-1:0] cs_jw_tag;
  output wire jw_sm_rows_rd_valid;
  output wire [BZA_SLOT_W-1:0] jw_sm_rows_rd_slot;
  input wire [BZA_ROWLIST_W-1:0] sm_jw_rows;
  output wire jw_sm_new_rd_valid;
  input wire sm_jw_new_rd_ready;
  output wire [BZA_ROW_W-1:0] jw_sm_new_rd_row;
  input wire sm_jw_new_rd_data_valid;
  input wire [BZA_ROW_BITS-1:0] sm_jw_new_rd_data;
  input wire [3:0] pt_retire_cnt;
  input wire [255:0] pt_retire_ppas;
  output wire jw_pt_retire_pop_valid;
  output wire [3:0] jw_pt_retire_pop_cnt;
  output wire jw_aw_valid;
  input wire ax_jw_aw_ready;
  output wire [BZA_AXI_ADDR_W-1:0] jw_aw_addr;
  output wire [BZA_AXI_LEN_W-1:0] jw_aw_len;
  output wire jw_w_valid;
  input wire ax_jw_w_ready;
  output wire [BZA_AXI_DATA_W-1:0] jw_w_data;
  output wire jw_w_last;
  input wire ax_jw_b_valid;
  input wire [1:0] ax_jw_b_resp;
  input wire [BZA_AXI_ADDR_W-1:0] cr_jnl_base;
  output wire jw_rl_durable_valid;
  output wire [BZA_SLOT_W-1:0] jw_rl_durable_slot;
  output wire jw_cpl_valid;
  input wire ca_jw_cpl_ready;
  output wire [BZA_HTAG_W-1:0] jw_cpl_tag;
  output wire [2:0] jw_cpl_status;
  output wire jw_ap_valid;
  output wire [1:0] jw_ap_type;
  output wire [BZA_SLOT_W-1:0] jw_ap_slot;
  output wire [BZA_LPN_W-1:0] jw_ap_lpn;
  output wire [BZA_COUNT_W-1:0] jw_ap_count;
  output wire [BZA_CHUNK_MUS-1:0] jw_ap_mask;
  output wire [BZA_SEQ_W-1:0] jw_ap_seq;
  output wire [BZA_RING_OFF_W-1:0] jw_ap_end_off;
  output wire [BZA_PPA_W-1:0] jw_ap_gc_src;
  output wire [BZA_PPA_W-1:0] jw_ap_gc_dst;
  output wire [BZA_GC_TAG_W-1:0] jw_ap_gc_tag;
  output wire jw_rel_valid;
  input wire ra_jw_rel_ready;
  output wire [BZA_PPA_W-1:0] jw_rel_ppa;
  output wire [2:0] jw_rel_reason;
  output wire [BZA_SEQ_W-1:0] jw_rel_seq;
  output wire jw_slot_free_valid;
  output wire [BZA_SLOT_W-1:0] jw_slot_free_slot;
  output wire jw_row_free_valid;
  output wire [BZA_ROW_W-1:0] jw_row_free_row;
  input wire [BZA_RING_OFF_W-1:0] cr_head_off;
  input wire [BZA_SEQ_W-1:0] cr_head_seq;
  input wire cr_init;
  output wire [BZA_SEQ_W-1:0] jw_durable_seq;
  output wire [BZA_RING_OFF_W-1:0] jw_durable_off;
  output wire jw_fatal;
  output wire jw_cnt_commit;

  // Builder states
  localparam [2:0] BUILD_IDLE = 3'd0;
  localparam [2:0] BUILD_HEADER = 3'd1;
  localparam [2:0] BUILD_ROWS = 3'd2;
  localparam [2:0] BUILD_PAYLOAD = 3'd3;
  localparam [2:0] BUILD_CRC_WAIT = 3'd4;
  localparam [2:0] BUILD_CRC_BEAT = 3'd5;

  // Bursts stay inside 16-beat lines, which also keeps them inside 4 KiB
  localparam integer LINE_W = 4;
  localparam integer BURSTS_W = BZA_REC_LEN_W - LINE_W + 1;

  localparam [BZA_REC_LEN_W-1:0] RECORD_OVERHEAD = 2;

  // Queues
  localparam integer WQ_DEPTH = 24;
  localparam integer WQ_CNT_W = $clog2(WQ_DEPTH + 1);
  localparam integer WQ_W = BZA_AXI_DATA_W + 1;
  localparam integer AWQ_DEPTH = 8;
  localparam integer AWQ_CNT_W = $clog2(AWQ_DEPTH + 1);
  localparam integer AWQ_W = BZA_RING_OFF_W + LINE_W;
  localparam integer RECQ_DEPTH = BZA_APPLY_BACKLOG;
  localparam integer RECQ_CNT_W = $clog2(RECQ_DEPTH + 1);
  localparam integer REC_W = 2 + BZA_SLOT_W + BZA_HTAG_W + BZA_LPN_W + BZA_COUNT_W + BZA_CHUNK_MUS
      + BZA_SEQ_W + BZA_RING_OFF_W + BURSTS_W;
  localparam integer CPLQ_DEPTH = BZA_SLOTS;
  localparam integer CPLQ_CNT_W = $clog2(CPLQ_DEPTH + 1);
  localparam integer CPL_W = BZA_HTAG_W + 3;
  localparam integer WQ_ROOM_INT = WQ_DEPTH - 2;
  localparam integer AWQ_ROOM_INT = AWQ_DEPTH - 2;
  localparam [WQ_CNT_W-1:0] WQ_ROOM = WQ_ROOM_INT[WQ_CNT_W-1:0];
  localparam [AWQ_CNT_W-1:0] AWQ_ROOM = AWQ_ROOM_INT[AWQ_CNT_W-1:0];

  reg [2:0] build_state_q;
  wire recq_in_ready;
  wire [WQ_CNT_W-1:0] wq_count;
  wire [AWQ_CNT_W-1:0] awq_count;

  // Record accept
  assign jw_cs_ready = (build_state_q == BUILD_IDLE) && recq_in_ready;
  wire record_accept = cs_jw_valid && jw_cs_ready;

  // Record in build
  reg [1:0] rec_type_q;
  reg [1:0] rec_flags_q;
  reg [BZA_SEQ_W-1:0] rec_seq_q;
  reg [BZA_REC_LEN_W-1:0] rec_len_q;
  reg [BZA_SLOT_W-1:0] rec_slot_q;
  reg [BZA_LPN_W-1:0] rec_aux_q;
  reg [BZA_COUNT_W-1:0] rec_count_q;
  reg [BZA_CHUNK_MUS-1:0] rec_mask_q;
  reg [BZA_ROWLIST_W-1:0] rows_q;

  always @(posedge clk) begin
    if (record_accept) begin
      rec_type_q  <= cs_jw_type;
      rec_flags_q <= cs_jw_flags;
      rec_seq_q   <= cs_jw_seq;
      rec_len_q   <= cs_jw_len;
      rec_slot_q  <= cs_jw_slot;
      rec_aux_q   <= cs_jw_aux;
      rec_count_q <= cs_jw_count;
      rec_mask_q  <= cs_jw_mask;
    end
    if (build_state_q == BUILD_ROWS) begin
      rows_q <= sm_jw_rows;
    end
  end

  // Header beat
  reg [BZA_AXI_DATA_W-1:0] header_beat;
  always @(*) begin
    header_beat = {BZA_AXI_DATA_W{1'b0}};
    header_beat[BZA_HDR_MAGIC_LSB+:8] = BZA_REC_MAGIC;
    header_beat[BZA_HDR_TYPE_LSB+:2] = rec_type_q;
    header_beat[BZA_HDR_FLAGS_LSB+:2] = rec_flags_q;
    header_beat[BZA_HDR_LEN_LSB+:BZA_REC_LEN_W] = rec_len_q;
    header_beat[BZA_HDR_COUNT_LSB+:BZA_COUNT_W] = rec_count_q;
    header_beat[BZA_HDR_LPN_LSB+:BZA_LPN_W] = rec_aux_q;
    header_beat[BZA_HDR_SEQ_LSB+:BZA_SEQ_W] = rec_seq_q;
  end

  // Queue room for the next beat
  // A payload read is made only with two free entries in both queues. Its
  // request is then held until taken, because the data of the read before it
  // may still fill one entry.
  wire queue_room = (wq_count <= WQ_ROOM) && (awq_count <= AWQ_ROOM);

  // Payload row reads
  reg [BZA_GROUP_W-1:0] rec_group_q;
  reg [BZA_REC_LEN_W-1:0] reads_left_q;
  reg read_hold_q;
  reg [BZA_GROUP_W-1:0] read_group_q;
  reg read_last_q;

  wire payload_read = (build_state_q == BUILD_PAYLOAD) && (read_hold_q || queue_room);
  wire payload_take = payload_read && sm_jw_new_rd_ready;
  wire last_read = (reads_left_q == {{(BZA_REC_LEN_W - 1) {1'b0}}, 1'b1});

  assign jw_sm_new_rd_valid = payload_read;
  assign jw_sm_new_rd_row   = rows_q[rec_group_q*BZA_ROW_W+:BZA_ROW_W];

  // Lanes outside the command
  wire [BZA_LANES-1:0] lane_keep = rec_mask_q[read_group_q*BZA_LANES+:BZA_LANES];
  wire [BZA_AXI_DATA_W-1:0] payload_beat;

  genvar lane;
  generate
    for (lane = 0; lane < BZA_LANES; lane = lane + 1) begin : g_lane
      assign payload_beat[lane*BZA_PPA_W+:BZA_PPA_W] =
          lane_keep[lane] ? sm_jw_new_rd_data[lane*BZA_PPA_W+:BZA_PPA_W] : BZA_PPA_NONE;
    end
  endgenerate

  // Beat push
  wire crc_done;
  wire [31:0] crc_value;
  reg [BZA_RING_OFF_W-1:0] push_off_q;
  reg [BZA_RING_OFF_W-1:0] burst_start_q;

  wire header_push = (build_state_q == BUILD_HEADER) && queue_room;
  wire data_push = sm_jw_new_rd_data_valid;
  wire crc_push = (build_state_q == BUILD_CRC_BEAT) && queue_room;
  wire beat_push = header_push || data_push || crc_push;
  wire [BZA_AXI_DATA_W-1:0] crc_beat = {{(BZA_AXI_DATA_W - 32) {1'b0}}, crc_value};
  wire [BZA_AXI_DATA_W-1:0] push_beat = header_push ? header_beat : (crc_push ? crc_beat : payload_beat);
  wire burst_end = crc_push || (push_off_q[LINE_W-1:0] == {LINE_W{1'b1}});
  wire [LINE_W-1:0] burst_len_m1 = push_off_q[LINE_W-1:0] - burst_start_q[LINE_W-1:0];

  assign jw_sm_rows_rd_valid = header_push;
  assign jw_sm_rows_rd_slot  = rec_slot_q;

  // Record CRC
  bza_crc32c u_crc (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(header_push || data_push),
      .in_first(header_push),
      .in_last(data_push && read_last_q),
      .in_data(push_beat),
      .crc_valid(crc_done),
      .crc_value(crc_value)
  );

  // Builder control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      build_state_q <= BUILD_IDLE;
      rec_group_q <= {BZA_GROUP_W{1'b0}};
      reads_left_q <= {BZA_REC_LEN_W{1'b0}};
      read_hold_q <= 1'b0;
      read_group_q <= {BZA_GROUP_W{1'b0}};
      read_last_q <= 1'b0;
      push_off_q <= {BZA_RING_OFF_W{1'b0}};
      burst_start_q <= {BZA_RING_OFF_W{1'b0}};
    end else begin
      read_hold_q <= payload_read && !sm_jw_new_rd_ready;

      case (build_state_q)
        BUILD_IDLE: begin
          if (record_accept) begin
            build_state_q <= BUILD_HEADER;
            rec_group_q   <= cs_jw_aux[BZA_MU_OFF_W-1:2];
            reads_left_q  <= cs_jw_len - RECORD_OVERHEAD;
          end
        end
        BUILD_HEADER: begin
          if (header_push) begin
            build_state_q <= BUILD_ROWS;
          end
        end
        BUILD_ROWS: begin
          build_state_q <= BUILD_PAYLOAD;
        end
        BUILD_PAYLOAD: begin
          if (payload_take) begin
            rec_group_q  <= rec_group_q + 1'b1;
            reads_left_q <= reads_left_q - 1'b1;
            if (last_read) begin
              build_state_q <= BUILD_CRC_WAIT;
            end
          end
        end
        BUILD_CRC_WAIT: begin
          if (crc_done) begin
            build_state_q <= BUILD_CRC_BEAT;
          end
        end
        BUILD_CRC_BEAT: begin
          if (crc_push) begin
            build_state_q <= BUILD_IDLE;
          end
        end
        default: build_state_q <= BUILD_IDLE;
      endcase

      // Group and position of the returning row
      if (payload_take) begin
        read_group_q <= rec_group_q;
        read_last_q  <= last_read;
      end

      // Ring offset of the next beat
      if (record_accept) begin
        push_off_q <= cs_jw_off;
        burst_start_q <= cs_jw_off;
      end else if (beat_push) begin
        push_off_q <= push_off_q + 1'b1;
        if (burst_end) begin
          burst_start_q <= push_off_q + 1'b1;
        end
      end
    end
  end

  // Write data and burst queues
  wire wq_in_ready;
  wire wq_out_valid;
  wire wq_out_ready;
  wire [WQ_W-1:0] wq_out_data;
  wire awq_in_ready;
  wire awq_out_valid;
  wire awq_out_ready;
  wire [AWQ_W-1:0] awq_out_data;

  bza_fifo #(
      .WIDTH(WQ_W),
      .DEPTH(WQ_DEPTH)
  ) u_write_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(beat_push),
      .in_ready(wq_in_ready),
      .in_data({burst_end, push_beat}),
      .out_valid(wq_out_valid),
      .out_ready(wq_out_ready),
      .out_data(wq_out_data),
      .count(wq_count)
  );

  bza_fifo #(
      .WIDTH(AWQ_W),
      .DEPTH(AWQ_DEPTH)
  ) u_burst_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(beat_push && burst_end),
      .in_ready(awq_in_ready),
      .in_data({burst_start_q, burst_len_m1}),
      .out_valid(awq_out_valid),
      .out_ready(awq_out_ready),
      .out_data(awq_out_data),
      .count(awq_count)
  );

  // Write address
  // A burst is queued only once all its beats are in the write queue, so W
  // never stalls inside a burst and never holds up the L2P writes behind it.
  reg aw_valid_q;
  reg [BZA_AXI_ADDR_W-1:0] aw_addr_q;
  reg [LINE_W-1:0] aw_len_q;

  wire [BZA_RING_OFF_W-1:0] awq_off = awq_out_data[AWQ_W-1-:BZA_RING_OFF_W];
  wire aw_load = awq_out_valid && (!aw_valid_q || ax_jw_aw_ready);
  wire aw_done = aw_valid_q && ax_jw_aw_ready;
  assign awq_out_ready = aw_load;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
      aw_addr_q  <= {BZA_AXI_ADDR_W{1'b0}};
      aw_len_q   <= {LINE_W{1'b0}};
    end else begin
      if (aw_load) begin
        aw_valid_q <= 1'b1;
        aw_addr_q <= cr_jnl_base + {{(BZA_AXI_ADDR_W - BZA_RING_OFF_W - 4) {1'b0}}, awq_off, 4'b0000};
        aw_len_q <= awq_out_data[LINE_W-1:0];
      end else if (ax_jw_aw_ready) begin
        aw_valid_q <= 1'b0;
      end
    end
  end

  assign jw_aw_valid = aw_valid_q;
  assign jw_aw_addr  = aw_addr_q;
  assign jw_aw_len   = {{(BZA_AXI_LEN_W - LINE_W) {1'b0}}, aw_len_q};

  // Write data after its address
  reg [WQ_CNT_W-1:0] w_bursts_q;
  wire w_allowed = (w_bursts_q != {WQ_CNT_W{1'b0}});
  wire w_done = jw_w_valid && ax_jw_w_ready && jw_w_last;
  assign jw_w_valid = wq_out_valid && w_allowed;
  assign wq_out_ready = ax_jw_w_ready && w_allowed;
  assign jw_w_data = wq_out_data[BZA_AXI_DATA_W-1:0];
  assign jw_w_last = wq_out_data[BZA_AXI_DATA_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_bursts_q <= {WQ_CNT_W{1'b0}};
    end else if (aw_done && !w_done) begin
      w_bursts_q <= w_bursts_q + 1'b1;
    end else if (!aw_done && w_done) begin
      w_bursts_q <= w_bursts_q - 1'b1;
    end
  end

  // Records in flight
  // Only the line bits of the last beat are used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [BZA_REC_LEN_W-1:0] span_beats = {{(BZA_REC_LEN_W - LINE_W) {1'b0}}, cs_jw_off[LINE_W-1:0]}
      + cs_jw_len - 1'b1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [BURSTS_W-1:0] record_bursts = {1'b0, span_beats[BZA_REC_LEN_W-1:LINE_W]} + 1'b1;
  wire [BZA_RING_OFF_W-1:0] record_end = cs_jw_off
      + {{(BZA_RING_OFF_W - BZA_REC_LEN_W) {1'b0}}, cs_jw_len};

  wire recq_out_valid;
  wire record_retire;
  wire [REC_W-1:0] recq_out_data;
  wire [RECQ_CNT_W-1:0] recq_count;

  bza_fifo #(
      .WIDTH(REC_W),
      .DEPTH(RECQ_DEPTH)
  ) u_record_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(record_accept),
      .in_ready(recq_in_ready),
      .in_data({
        cs_jw_type,
        cs_jw_slot,
        cs_jw_tag,
        cs_jw_aux,
        cs_jw_count,
        cs_jw_mask,
        cs_jw_seq,
        record_end,
        record_bursts
      }),
      .out_valid(recq_out_valid),
      .out_ready(record_retire),
      .out_data(recq_out_data),
      .count(recq_count)
  );

  wire [1:0] head_type;
  wire [BZA_SLOT_W-1:0] head_slot;
  wire [BZA_HTAG_W-1:0] head_tag;
  wire [BZA_LPN_W-1:0] head_lpn;
  wire [BZA_COUNT_W-1:0] head_count;
  wire [BZA_CHUNK_MUS-1:0] head_mask;
  wire [BZA_SEQ_W-1:0] head_seq;
  wire [BZA_RING_OFF_W-1:0] head_end;
  wire [BURSTS_W-1:0] head_bursts;
  assign {head_type, head_slot, head_tag, head_lpn, head_count, head_mask, head_seq, head_end,
          head_bursts} = recq_out_data;

  // Write responses, in order on one ID
  reg [BURSTS_W-1:0] b_count_q;
  reg fatal_q;
  wire [BURSTS_W-1:0] b_count_next = b_count_q + 1'b1;
  wire b_error = ax_jw_b_valid && (ax_jw_b_resp != BZA_AXI_OKAY);
  assign record_retire = ax_jw_b_valid && (b_count_next == head_bursts);
  wire record_durable = record_retire && !b_error && !fatal_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_count_q <= {BURSTS_W{1'b0}};
      fatal_q   <= 1'b0;
    end else begin
      if (ax_jw_b_valid) begin
        b_count_q <= record_retire ? {BURSTS_W{1'b0}} : b_count_next;
      end
      if (b_error) begin
        fatal_q <= 1'b1;
      end
    end
  end

  // Durable record
  reg durable_q;
  reg durable_commit_q;
  reg [1:0] durable_type_q;
  reg [BZA_SLOT_W-1:0] durable_slot_q;
  reg [BZA_HTAG_W-1:0] durable_tag_q;
  reg [BZA_LPN_W-1:0] durable_lpn_q;
  reg [BZA_COUNT_W-1:0] durable_count_q;
  reg [BZA_CHUNK_MUS-1:0] durable_mask_q;
  reg [BZA_SEQ_W-1:0] durable_seq_q;
  reg [BZA_RING_OFF_W-1:0] durable_off_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      durable_q <= 1'b0;
      durable_commit_q <= 1'b0;
      durable_type_q <= 2'b00;
      durable_slot_q <= {BZA_SLOT_W{1'b0}};
      durable_tag_q <= {BZA_HTAG_W{1'b0}};
      durable_lpn_q <= {BZA_LPN_W{1'b0}};
      durable_count_q <= {BZA_COUNT_W{1'b0}};
      durable_mask_q <= {BZA_CHUNK_MUS{1'b0}};
      durable_seq_q <= {BZA_SEQ_W{1'b1}};
      durable_off_q <= {BZA_RING_OFF_W{1'b0}};
    end else begin
      durable_q <= record_durable;
      durable_commit_q <= record_durable && (head_type == BZA_REC_COMMIT);
      if (record_durable) begin
        durable_type_q  <= head_type;
        durable_slot_q  <= head_slot;
        durable_tag_q   <= head_tag;
        durable_lpn_q   <= head_lpn;
        durable_count_q <= head_count;
        durable_mask_q  <= head_mask;
      end
      if (cr_init) begin
        durable_seq_q <= cr_head_seq - 1'b1;
        durable_off_q <= cr_head_off;
      end else if (record_durable) begin
        durable_seq_q <= head_seq;
        durable_off_q <= head_end;
      end
    end
  end

  // Completion queue
  wire cplq_in_ready;
  wire [CPL_W-1:0] cplq_out_data;
  wire [CPLQ_CNT_W-1:0] cplq_count;

  bza_fifo #(
      .WIDTH(CPL_W),
      .DEPTH(CPLQ_DEPTH)
  ) u_completion_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(durable_commit_q),
      .in_ready(cplq_in_ready),
      .in_data({durable_tag_q, BZA_CPL_OK}),
      .out_valid(jw_cpl_valid),
      .out_ready(ca_jw_cpl_ready),
      .out_data(cplq_out_data),
      .count(cplq_count)
  );

  assign jw_cpl_tag = cplq_out_data[CPL_W-1-:BZA_HTAG_W];
  assign jw_cpl_status = cplq_out_data[2:0];

  // Durability outputs
  assign jw_rl_durable_valid = durable_commit_q;
  assign jw_rl_durable_slot = durable_slot_q;
  assign jw_cnt_commit = durable_commit_q;

  assign jw_ap_valid = durable_q;
  assign jw_ap_type = durable_type_q;
  assign jw_ap_slot = durable_slot_q;
  assign jw_ap_lpn = durable_lpn_q;
  assign jw_ap_count = durable_count_q;
  assign jw_ap_mask = durable_mask_q;
  assign jw_ap_seq = durable_seq_q;
  assign jw_ap_end_off = durable_off_q;
  assign jw_ap_gc_src = {BZA_PPA_W{1'b0}};
  assign jw_ap_gc_dst = {BZA_PPA_W{1'b0}};
  assign jw_ap_gc_tag = {BZA_GC_TAG_W{1'b0}};

  assign jw_durable_seq = durable_seq_q;
  assign jw_durable_off = durable_off_q;
  assign jw_fatal = fatal_q;

  // Release records and aborts
  assign jw_pt_retire_pop_valid = 1'b0;
  assign jw_pt_retire_pop_cnt = 4'd0;
  assign jw_rel_valid = 1'b0;
  assign jw_rel_ppa = {BZA_PPA_W{1'b0}};
  assign jw_rel_reason = 3'd0;
  assign jw_rel_seq = {BZA_SEQ_W{1'b0}};
  assign jw_slot_free_valid = 1'b0;
  assign jw_slot_free_slot = {BZA_SLOT_W{1'b0}};
  assign jw_row_free_valid = 1'b0;
  assign jw_row_free_row = {BZA_ROW_W{1'b0}};

  // Queue status that only the checker reads
  // The write and burst queues are sized by their counts, and the completion
  // queue holds one entry per slot, so none of them can refuse a push.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_status = ^{wq_in_ready, awq_in_ready, cplq_in_ready, cplq_count, recq_count, recq_out_valid};
  /* verilator lint_on UNUSEDSIGNAL */

  // Inputs of the release records, which are not built yet
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_later = ^{pt_retire_cnt, pt_retire_ppas, ra_jw_rel_ready};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
