// Journal record builder

module bza_jw_build (
    clk,
    rst_n,
    start_valid,
    start_type,
    start_flags,
    start_seq,
    start_off,
    start_len,
    start_slot,
    start_aux,
    start_count,
    start_mask,
    start_gc_src,
    start_gc_dst,
    start_gc_tag,
    start_retire_cnt,
    start_retire_first,
    start_sum_slots,
    start_gc_drop,
    retire_ring,
    queue_room,
    build_idle,
    rows_rd_valid,
    rows_rd_slot,
    rows_data,
    info_rd_valid,
    info_rd_slot,
    info_mask,
    new_rd_valid,
    new_rd_taken,
    new_rd_row,
    new_data_valid,
    new_data,
    new_state,
    push_valid,
    push_beat,
    push_burst_end,
    push_burst_off,
    push_burst_len_m1
);

  `include "bza_params.vh"
  `include "bza_defs.vh"

  localparam integer LINE_W = 4;
  localparam integer RETIRE_IDX_W = 3;
  localparam integer RING_W = BZA_RETIRE_DEPTH * BZA_PPA_W;
  localparam integer STATE_BITS = 2 * BZA_LANES;

  input wire clk;
  input wire rst_n;
  input wire start_valid;
  input wire [1:0] start_type;
  input wire [1:0] start_flags;
  input wire [BZA_SEQ_W-1:0] start_seq;
  input wire [BZA_RING_OFF_W-1:0] start_off;
  input wire [BZA_REC_LEN_W-1:0] start_len;
  input wire [BZA_SLOT_W-1:0] start_slot;
  input wire [BZA_LPN_W-1:0] start_aux;
  input wire [BZA_COUNT_W-1:0] start_count;
  input wire [BZA_CHUNK_MUS-1:0] start_mask;
  input wire [BZA_PPA_W-1:0] start_gc_src;
  input wire [BZA_PPA_W-1:0] start_gc_dst;
  input wire [BZA_GC_TAG_W-1:0] start_gc_tag;
  input wire [3:0] start_retire_cnt;
  input wire [RETIRE_IDX_W-1:0] start_retire_first;
  input wire [BZA_SLOTS-1:0] start_sum_slots;
  input wire [BZA_ROW_BITS-1:0] start_gc_drop;
  input wire [RING_W-1:0] retire_ring;
  input wire queue_room;
  output wire build_idle;
  output wire rows_rd_valid;
  output wire [BZA_SLOT_W-1:0] rows_rd_slot;
  input wire [BZA_ROWLIST_W-1:0] rows_data;
  output wire info_rd_valid;
  output wire [BZA_SLOT_W-1:0] info_rd_slot;
  input wire [BZA_CHUNK_MUS-1:0] info_mask;
  output wire new_rd_valid;
  input wire new_rd_taken;
  output wire [BZA_ROW_W-1:0] new_rd_row;
  input wire new_data_valid;
  input wire [BZA_ROW_BITS-1:0] new_data;
  input wire [STATE_BITS-1:0] new_state;
  output wire push_valid;
  output wire [BZA_AXI_DATA_W-1:0] push_beat;
  output wire push_burst_end;
  output wire [BZA_RING_OFF_W-1:0] push_burst_off;
  output wire [LINE_W-1:0] push_burst_len_m1;

  // Builder states
  localparam [3:0] BUILD_IDLE = 4'd0;
  localparam [3:0] BUILD_HEADER = 4'd1;
  localparam [3:0] BUILD_ROWS = 4'd2;
  localparam [3:0] BUILD_RETIRED = 4'd3;
  localparam [3:0] BUILD_PAYLOAD = 4'd4;
  localparam [3:0] BUILD_SLOT = 4'd5;
  localparam [3:0] BUILD_SLOT_DATA = 4'd6;
  localparam [3:0] BUILD_DIRECT = 4'd7;
  localparam [3:0] BUILD_CRC = 4'd8;

  // Lane filters of payload rows
  localparam [1:0] KEEP_COMMAND = 2'd0;
  localparam [1:0] KEEP_PROGRAMMED = 2'd1;
  localparam [1:0] KEEP_HELD = 2'd2;

  localparam [BZA_REC_LEN_W-1:0] RECORD_OVERHEAD = 2;
  localparam integer ROLLED_LSB = BZA_HDR_NROLLED_LSB - BZA_HDR_LPN_LSB;
  localparam integer RETIRED_LSB = BZA_HDR_NRETIRED_LSB - BZA_HDR_LPN_LSB;
  localparam integer GCDROP_LSB = BZA_HDR_NGCDROP_LSB - BZA_HDR_LPN_LSB;

  // Groups with at least one MU of a mask
  function [BZA_GROUPS-1:0] touched;
    input [BZA_CHUNK_MUS-1:0] mask;
    integer group;
    begin
      touched = {BZA_GROUPS{1'b0}};
      for (group = 0; group < BZA_GROUPS; group = group + 1) begin
        touched[group] = |mask[group*BZA_LANES+:BZA_LANES];
      end
    end
  endfunction

  // Lowest touched group
  function [BZA_GROUP_W-1:0] first_group;
    input [BZA_GROUPS-1:0] groups;
    integer group;
    begin
      first_group = {BZA_GROUP_W{1'b0}};
      for (group = BZA_GROUPS - 1; group >= 0; group = group - 1) begin
        if (groups[group]) begin
          first_group = group[BZA_GROUP_W-1:0];
        end
      end
    end
  endfunction

  // Number of touched groups, which are contiguous
  function [BZA_GROUP_W:0] group_count;
    input [BZA_GROUPS-1:0] groups;
    integer group;
    reg [BZA_GROUP_W-1:0] last;
    begin
      last = {BZA_GROUP_W{1'b0}};
      for (group = 0; group < BZA_GROUPS; group = group + 1) begin
        if (groups[group]) begin
          last = group[BZA_GROUP_W-1:0];
        end
      end
      group_count = {1'b0, last} - {1'b0, first_group(groups)} + 1'b1;
    end
  endfunction

  // Index of the lowest set bit
  function [BZA_SLOT_W-1:0] lowest_slot;
    input [BZA_SLOTS-1:0] slots;
    integer slot;
    begin
      lowest_slot = {BZA_SLOT_W{1'b0}};
      for (slot = BZA_SLOTS - 1; slot >= 0; slot = slot - 1) begin
        if (slots[slot]) begin
          lowest_slot = slot[BZA_SLOT_W-1:0];
        end
      end
    end
  endfunction

  reg [3:0] state_q;

  // Capture the record
  reg [1:0] rec_type_q;
  reg rec_summary_q;
  reg rec_has_slot_q;
  reg [1:0] rec_keep_q;
  reg [BZA_SEQ_W-1:0] rec_seq_q;
  reg [BZA_REC_LEN_W-1:0] rec_len_q;
  reg [BZA_SLOT_W-1:0] rec_slot_q;
  reg [BZA_LPN_W-1:0] rec_aux_q;
  reg [BZA_COUNT_W-1:0] rec_count_q;
  reg [BZA_CHUNK_MUS-1:0] rec_mask_q;
  reg [BZA_PPA_W-1:0] rec_gc_src_q;
  reg [BZA_PPA_W-1:0] rec_gc_dst_q;
  reg [BZA_GC_TAG_W-1:0] rec_gc_tag_q;
  reg [3:0] rec_retire_cnt_q;
  reg [RETIRE_IDX_W-1:0] rec_retire_first_q;
  reg [1:0] rec_retired_beats_q;
  reg rec_drop_q;
  reg [BZA_ROW_BITS-1:0] rec_drop_beat_q;
  reg [BZA_ROWLIST_W-1:0] rows_q;

  wire start_release = (start_type == BZA_REC_RELEASE);
  wire start_summary = start_release && (start_flags == BZA_FLAG_SUMMARY);
  wire [BZA_REC_LEN_W-1:0] start_rolled = start_aux[ROLLED_LSB+:BZA_REC_LEN_W];

  always @(posedge clk) begin
    if (start_valid) begin
      rec_seq_q <= start_seq;
      rec_len_q <= start_len;
      rec_slot_q <= start_slot;
      rec_aux_q <= start_aux;
      rec_count_q <= (start_type == BZA_REC_COMMIT) ? start_count : {BZA_COUNT_W{1'b0}};
      rec_gc_src_q <= start_gc_src;
      rec_gc_dst_q <= start_gc_dst;
      rec_gc_tag_q <= start_gc_tag;
      rec_retire_cnt_q <= start_retire_cnt;
      rec_retire_first_q <= start_retire_first;
      rec_retired_beats_q <= start_release ? start_aux[RETIRED_LSB+:2] : 2'd0;
      rec_drop_beat_q <= start_gc_drop;
    end
    if (start_valid) begin
      rec_mask_q <= start_mask;
    end else if (state_q == BUILD_SLOT_DATA) begin
      rec_mask_q <= info_mask;
    end
  end

  // Build the header beat
  reg [BZA_AXI_DATA_W-1:0] header_beat;
  always @(*) begin
    header_beat = {BZA_AXI_DATA_W{1'b0}};
    header_beat[BZA_HDR_MAGIC_LSB+:8] = BZA_REC_MAGIC;
    header_beat[BZA_HDR_TYPE_LSB+:2] = rec_type_q;
    header_beat[BZA_HDR_FLAGS_LSB+:2] = rec_summary_q ? BZA_FLAG_SUMMARY : 2'b00;
    header_beat[BZA_HDR_LEN_LSB+:BZA_REC_LEN_W] = rec_len_q;
    header_beat[BZA_HDR_COUNT_LSB+:BZA_COUNT_W] = rec_count_q;
    header_beat[BZA_HDR_LPN_LSB+:BZA_LPN_W] = rec_aux_q;
    header_beat[BZA_HDR_SEQ_LSB+:BZA_SEQ_W] = rec_seq_q;
  end

  // Build the retired beats
  reg retire_beat_q;
  wire [BZA_AXI_DATA_W-1:0] retired_beat;

  genvar lane;
  generate
    for (lane = 0; lane < BZA_LANES; lane = lane + 1) begin : g_retired
      wire [RETIRE_IDX_W-1:0] position = {retire_beat_q, lane[1:0]};
      wire [RETIRE_IDX_W-1:0] entry = rec_retire_first_q + position;
      assign retired_beat[lane*BZA_PPA_W+:BZA_PPA_W] = ({1'b0, position} < rec_retire_cnt_q) ?
          retire_ring[entry*BZA_PPA_W+:BZA_PPA_W] : BZA_PPA_NONE;
    end
  endgenerate

  // Build the GC or GC-dropped beat
  wire [BZA_AXI_DATA_W-1:0] gc_beat = {
    {(BZA_AXI_DATA_W - BZA_GC_TAG_W - 2 * BZA_PPA_W) {1'b0}},
    rec_gc_tag_q,
    rec_gc_dst_q,
    rec_gc_src_q
  };
  wire [BZA_AXI_DATA_W-1:0] direct_beat = (rec_type_q == BZA_REC_GC) ? gc_beat : rec_drop_beat_q;

  // Read payload rows
  // A read is made only with two free entries in both queues. Its request is
  // then held until taken, because the data of the read before it may still
  // fill one entry.
  reg [BZA_GROUP_W-1:0] rec_group_q;
  reg [BZA_REC_LEN_W-1:0] reads_left_q;
  reg read_hold_q;
  reg [BZA_LANES-1:0] read_keep_q;

  wire payload_read = (state_q == BUILD_PAYLOAD) && (read_hold_q || queue_room);
  wire payload_take = payload_read && new_rd_taken;
  wire last_read = (reads_left_q == {{(BZA_REC_LEN_W - 1) {1'b0}}, 1'b1});

  assign new_rd_valid = payload_read;
  assign new_rd_row   = rows_q[rec_group_q*BZA_ROW_W+:BZA_ROW_W];

  // Filter the lanes of a returning row
  wire [BZA_AXI_DATA_W-1:0] payload_beat;
  generate
    for (lane = 0; lane < BZA_LANES; lane = lane + 1) begin : g_lane
      wire [1:0] entry_state = new_state[2*lane+:2];
      wire state_ok = (rec_keep_q == KEEP_COMMAND)
          || ((rec_keep_q == KEEP_PROGRAMMED) && (entry_state == BZA_ENT_PROGRAMMED))
          || ((rec_keep_q == KEEP_HELD) && ((entry_state == BZA_ENT_PROGRAMMED)
          || (entry_state == BZA_ENT_PROGRAMMING)));
      assign payload_beat[lane*BZA_PPA_W+:BZA_PPA_W] = (read_keep_q[lane] && state_ok) ?
          new_data[lane*BZA_PPA_W+:BZA_PPA_W] : BZA_PPA_NONE;
    end
  endgenerate

  // Walk the summary slots
  // The next slot is registered from the remaining set, which is ready again
  // long before the walk comes back for it.
  reg [BZA_SLOTS-1:0] slots_left_q;
  reg [BZA_SLOT_W-1:0] next_slot_q;
  reg slots_any_q;

  wire slot_issue = (state_q == BUILD_SLOT) && slots_any_q;
  assign info_rd_valid = slot_issue;
  assign info_rd_slot  = next_slot_q;

  // Push beats
  wire crc_done;
  wire [31:0] crc_value;
  reg crc_held_q;
  reg [BZA_REC_LEN_W-1:0] body_left_q;
  reg [BZA_RING_OFF_W-1:0] push_off_q;
  reg [BZA_RING_OFF_W-1:0] burst_start_q;

  wire header_push = (state_q == BUILD_HEADER) && queue_room;
  wire retired_push = (state_q == BUILD_RETIRED) && queue_room;
  wire direct_push = (state_q == BUILD_DIRECT) && queue_room && !new_data_valid;
  wire data_push = new_data_valid;
  wire crc_push = (state_q == BUILD_CRC) && (crc_done || crc_held_q) && queue_room;
  wire body_push = header_push || retired_push || direct_push || data_push;
  wire body_last = body_push && (body_left_q == {{(BZA_REC_LEN_W - 1) {1'b0}}, 1'b1});
  wire [BZA_AXI_DATA_W-1:0] crc_beat = {{(BZA_AXI_DATA_W - 32) {1'b0}}, crc_value};

  reg [BZA_AXI_DATA_W-1:0] body_beat;
  always @(*) begin
    if (header_push) begin
      body_beat = header_beat;
    end else if (retired_push) begin
      body_beat = retired_beat;
    end else if (direct_push) begin
      body_beat = direct_beat;
    end else begin
      body_beat = payload_beat;
    end
  end

  assign push_valid = body_push || crc_push;
  assign push_beat = crc_push ? crc_beat : body_beat;
  assign push_burst_end = crc_push || (push_off_q[LINE_W-1:0] == {LINE_W{1'b1}});
  assign push_burst_off = burst_start_q;
  assign push_burst_len_m1 = push_off_q[LINE_W-1:0] - burst_start_q[LINE_W-1:0];

  // Read the row lists of the record slot and each summary slot
  assign rows_rd_valid = (header_push && rec_has_slot_q) || slot_issue;
  assign rows_rd_slot = slot_issue ? next_slot_q : rec_slot_q;

  // Compute the record CRC
  bza_crc32c u_crc (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(body_push),
      .in_first(header_push),
      .in_last(body_last),
      .in_data(body_beat),
      .crc_valid(crc_done),
      .crc_value(crc_value)
  );

  // Choose the section after the retired beats
  wire [3:0] after_retired = rec_summary_q ? BUILD_SLOT : (rec_has_slot_q ? BUILD_PAYLOAD : BUILD_CRC);
  wire [BZA_GROUPS-1:0] info_groups = touched(info_mask);

  // Step the builder
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= BUILD_IDLE;
      rec_type_q <= 2'b00;
      rec_summary_q <= 1'b0;
      rec_has_slot_q <= 1'b0;
      rec_keep_q <= KEEP_COMMAND;
      rec_drop_q <= 1'b0;
      rec_group_q <= {BZA_GROUP_W{1'b0}};
      reads_left_q <= {BZA_REC_LEN_W{1'b0}};
      read_hold_q <= 1'b0;
      read_keep_q <= {BZA_LANES{1'b0}};
      retire_beat_q <= 1'b0;
      slots_left_q <= {BZA_SLOTS{1'b0}};
      next_slot_q <= {BZA_SLOT_W{1'b0}};
      slots_any_q <= 1'b0;
      crc_held_q <= 1'b0;
      body_left_q <= {BZA_REC_LEN_W{1'b0}};
      push_off_q <= {BZA_RING_OFF_W{1'b0}};
      burst_start_q <= {BZA_RING_OFF_W{1'b0}};
    end else begin
      read_hold_q <= payload_read && !new_rd_taken;
      crc_held_q  <= (crc_held_q || crc_done) && !crc_push;
      next_slot_q <= lowest_slot(slots_left_q);
      slots_any_q <= |slots_left_q;

      case (state_q)
        BUILD_IDLE: begin
          if (start_valid) begin
            state_q <= BUILD_HEADER;
            rec_type_q <= start_type;
            rec_summary_q <= start_summary;
            rec_has_slot_q <= (start_type == BZA_REC_COMMIT)
                || (start_release && !start_summary && (start_rolled != {BZA_REC_LEN_W{1'b0}}));
            rec_keep_q <= start_summary ? KEEP_HELD : (start_release ? KEEP_PROGRAMMED : KEEP_COMMAND);
            rec_drop_q <= start_summary && start_aux[GCDROP_LSB];
            retire_beat_q <= 1'b0;
            slots_left_q <= start_summary ? start_sum_slots : {BZA_SLOTS{1'b0}};
            body_left_q <= start_len - 1'b1;
            if (start_release) begin
              rec_group_q  <= first_group(touched(start_mask));
              reads_left_q <= start_rolled;
            end else begin
              rec_group_q  <= start_aux[BZA_MU_OFF_W-1:2];
              reads_left_q <= start_len - RECORD_OVERHEAD;
            end
          end
        end
        BUILD_HEADER: begin
          if (header_push) begin
            state_q <= BUILD_ROWS;
          end
        end
        BUILD_ROWS: begin
          if (rec_type_q == BZA_REC_GC) begin
            state_q <= BUILD_DIRECT;
          end else if (rec_type_q == BZA_REC_COMMIT) begin
            state_q <= BUILD_PAYLOAD;
          end else if (rec_retired_beats_q != 2'd0) begin
            state_q <= BUILD_RETIRED;
          end else begin
            state_q <= after_retired;
          end
        end
        BUILD_RETIRED: begin
          if (retired_push) begin
            retire_beat_q <= 1'b1;
            if ({1'b0, retire_beat_q} == rec_retired_beats_q - 1'b1) begin
              state_q <= after_retired;
            end
          end
        end
        BUILD_PAYLOAD: begin
          if (payload_take) begin
            rec_group_q  <= rec_group_q + 1'b1;
            reads_left_q <= reads_left_q - 1'b1;
            if (last_read) begin
              state_q <= rec_summary_q ? BUILD_SLOT : BUILD_CRC;
            end
          end
        end
        BUILD_SLOT: begin
          if (slots_any_q) begin
            state_q <= BUILD_SLOT_DATA;
            slots_left_q[next_slot_q] <= 1'b0;
          end else begin
            state_q <= rec_drop_q ? BUILD_DIRECT : BUILD_CRC;
          end
        end
        BUILD_SLOT_DATA: begin
          state_q <= BUILD_PAYLOAD;
          rec_group_q <= first_group(info_groups);
          reads_left_q <= {{(BZA_REC_LEN_W - BZA_GROUP_W - 1) {1'b0}}, group_count(info_groups)};
        end
        BUILD_DIRECT: begin
          if (direct_push) begin
            state_q <= BUILD_CRC;
          end
        end
        BUILD_CRC: begin
          if (crc_push) begin
            state_q <= BUILD_IDLE;
          end
        end
        default: state_q <= BUILD_IDLE;
      endcase

      // Remember the lanes of the row being read
      if (payload_take) begin
        read_keep_q <= rec_mask_q[rec_group_q*BZA_LANES+:BZA_LANES];
      end

      if (body_push) begin
        body_left_q <= body_left_q - 1'b1;
      end

      // Advance the ring offset
      if (start_valid) begin
        push_off_q <= start_off;
        burst_start_q <= start_off;
      end else if (push_valid) begin
        push_off_q <= push_off_q + 1'b1;
        if (push_burst_end) begin
          burst_start_q <= push_off_q + 1'b1;
        end
      end
    end
  end

  // Capture row lists the cycle after their read
  always @(posedge clk) begin
    if ((state_q == BUILD_ROWS) || (state_q == BUILD_SLOT_DATA)) begin
      rows_q <= rows_data;
    end
  end

  assign build_idle = (state_q == BUILD_IDLE);

endmodule
