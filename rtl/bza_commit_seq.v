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
    rl_pf_vec,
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
    cs_jw_retire_cnt,
    cs_jw_gc_src,
    cs_jw_gc_dst,
    cs_jw_gc_tag,
    cs_jw_sum_slots,
    cs_jw_gc_drop,
    jw_cs_info_rd_valid,
    jw_cs_info_rd_slot,
    cs_jw_info_mask,
    cr_head_off,
    cr_head_seq,
    cr_init,
    rp_init_valid,
    rp_stop_off,
    rp_stop_seq,
    rp_busy,
    cr_fatal,
    ap_applied_valid,
    pw_freeze,
    jw_idle,
    jw_fatal,
    cs_tail,
    cs_next_seq,
    cs_backlog,
    cs_cnt_ring_stall,
    cs_reserve_ok,
    cs_journal_open,
    cs_summary_skip,
    gc_req_valid,
    gc_req_ready,
    gc_req_tag,
    gc_req_lpn,
    gc_req_src_ppa,
    gc_req_dst_ppa,
    cs_gc_err_valid,
    ap_cs_gc_err_ready,
    cs_gc_err_tag
);

  `include "bza_params.vh"
  `include "bza_defs.vh"

  // Sizes, reduced only by the proofs
  parameter integer SLOTS = BZA_SLOTS;
  parameter integer SLOT_W = BZA_SLOT_W;
  parameter integer BACKLOG = BZA_APPLY_BACKLOG;

  input wire clk;
  input wire rst_n;
  input wire in_alloc_valid;
  input wire [SLOT_W-1:0] in_alloc_slot;
  input wire [BZA_LPN_W-1:0] in_alloc_lpn;
  input wire [BZA_COUNT_W-1:0] in_alloc_count;
  input wire [BZA_CHUNK_MUS-1:0] in_alloc_mask;
  input wire [BZA_HTAG_W-1:0] in_alloc_tag;
  input wire [SLOTS-1:0] rl_ready_vec;
  output wire cs_rl_seq_valid;
  output wire [SLOT_W-1:0] cs_rl_seq_slot;
  input wire [3:0] pt_retire_cnt;
  input wire [SLOTS-1:0] pt_rollback_vec;
  input wire [SLOTS-1:0] rl_pf_vec;
  output wire cs_pt_retire_take_valid;
  output wire [3:0] cs_pt_retire_take_cnt;
  output wire cs_pt_rollback_take_valid;
  output wire [SLOT_W-1:0] cs_pt_rollback_take_slot;
  output wire cs_jw_valid;
  input wire jw_cs_ready;
  output wire [1:0] cs_jw_type;
  output wire [1:0] cs_jw_flags;
  output wire [BZA_SEQ_W-1:0] cs_jw_seq;
  output wire [BZA_RING_OFF_W-1:0] cs_jw_off;
  output wire [BZA_REC_LEN_W-1:0] cs_jw_len;
  output wire [SLOT_W-1:0] cs_jw_slot;
  output wire [BZA_LPN_W-1:0] cs_jw_aux;
  output wire [BZA_COUNT_W-1:0] cs_jw_count;
  output wire [BZA_CHUNK_MUS-1:0] cs_jw_mask;
  output wire [BZA_HTAG_W-1:0] cs_jw_tag;
  output wire [3:0] cs_jw_retire_cnt;
  output wire [BZA_PPA_W-1:0] cs_jw_gc_src;
  output wire [BZA_PPA_W-1:0] cs_jw_gc_dst;
  output wire [BZA_GC_TAG_W-1:0] cs_jw_gc_tag;
  output wire [SLOTS-1:0] cs_jw_sum_slots;
  output wire [BZA_ROW_BITS-1:0] cs_jw_gc_drop;
  input wire jw_cs_info_rd_valid;
  input wire [SLOT_W-1:0] jw_cs_info_rd_slot;
  output wire [BZA_CHUNK_MUS-1:0] cs_jw_info_mask;
  input wire [BZA_RING_OFF_W-1:0] cr_head_off;
  input wire [BZA_SEQ_W-1:0] cr_head_seq;
  input wire cr_init;
  input wire rp_init_valid;
  input wire [BZA_RING_OFF_W-1:0] rp_stop_off;
  input wire [BZA_SEQ_W-1:0] rp_stop_seq;
  input wire rp_busy;
  input wire cr_fatal;
  input wire ap_applied_valid;
  input wire pw_freeze;
  input wire jw_idle;
  input wire jw_fatal;
  output wire [BZA_RING_OFF_W-1:0] cs_tail;
  output wire [BZA_SEQ_W-1:0] cs_next_seq;
  output wire [4:0] cs_backlog;
  output wire cs_cnt_ring_stall;
  output wire cs_reserve_ok;
  output wire cs_journal_open;
  output wire cs_summary_skip;
  input wire gc_req_valid;
  output wire gc_req_ready;
  input wire [BZA_GC_TAG_W-1:0] gc_req_tag;
  input wire [BZA_LPN_W-1:0] gc_req_lpn;
  input wire [BZA_PPA_W-1:0] gc_req_src_ppa;
  input wire [BZA_PPA_W-1:0] gc_req_dst_ppa;
  output wire cs_gc_err_valid;
  input wire ap_cs_gc_err_ready;
  output wire [BZA_GC_TAG_W-1:0] cs_gc_err_tag;

  localparam integer INFO_W = BZA_LPN_W + BZA_COUNT_W + BZA_CHUNK_MUS + BZA_HTAG_W;
  localparam integer PREFIX_LEVELS = SLOT_W;
  localparam integer FREE_W = BZA_RING_OFF_W + 1;
  localparam integer SPAN_W = BZA_GROUP_W + 1;
  localparam integer GC_CNT_W = $clog2(BZA_GC_QUEUE_DEPTH + 1);
  localparam integer DROP_W = BZA_GC_QUEUE_DEPTH * BZA_PPA_W;
  localparam integer SUMMARY_RESERVE = 2 + BZA_GROUPS * SLOTS + (BZA_RETIRE_DEPTH + 3) / 4
      + (BZA_GC_QUEUE_DEPTH + 3) / 4;
  localparam integer NORMAL_LIMIT_BEATS = BZA_RING_BEATS - 1 - SUMMARY_RESERVE;
  localparam integer SUMMARY_LIMIT_BEATS = BZA_RING_BEATS - 1;
  localparam integer RESERVE_LIMIT_BEATS = BZA_RING_BEATS - SUMMARY_RESERVE;
  localparam [FREE_W-1:0] NORMAL_LIMIT = NORMAL_LIMIT_BEATS[FREE_W-1:0];
  localparam [FREE_W-1:0] SUMMARY_LIMIT = SUMMARY_LIMIT_BEATS[FREE_W-1:0];
  localparam [FREE_W-1:0] RESERVE_LIMIT = RESERVE_LIMIT_BEATS[FREE_W-1:0];
  localparam [4:0] BACKLOG_LIMIT = BACKLOG[4:0];
  localparam [BZA_REC_LEN_W-1:0] RECORD_OVERHEAD = 2;
  localparam [BZA_REC_LEN_W-1:0] GC_RECORD_LEN = 3;

  // Slot kinds in the pick pipeline
  localparam KIND_COMMIT = 1'b0;
  localparam KIND_ROLLBACK = 1'b1;

  // Index of the one set bit
  function [SLOT_W-1:0] onehot_index;
    input [SLOTS-1:0] onehot;
    integer slot;
    begin
      onehot_index = {SLOT_W{1'b0}};
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        if (onehot[slot]) begin
          onehot_index = onehot_index | slot[SLOT_W-1:0];
        end
      end
    end
  endfunction

  // Groups touched by a command
  // Only the group bits of the last MU are used.
  /* verilator lint_off UNUSEDSIGNAL */
  function [SPAN_W-1:0] group_span;
    input [BZA_MU_OFF_W-1:0] first_mu;
    input [BZA_COUNT_W-1:0] count;
    reg [BZA_COUNT_W-1:0] last_mu;
    begin
      last_mu = {1'b0, first_mu} + count - 1'b1;
      group_span = {1'b0, last_mu[BZA_MU_OFF_W-1:2]} - {1'b0, first_mu[BZA_MU_OFF_W-1:2]} + 1'b1;
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Beats of a retired section
  function [2:0] retired_beats;
    input [3:0] entries;
    begin
      retired_beats = {1'b0, entries[3:2]} + {2'b00, |entries[1:0]};
    end
  endfunction

  // Slot information table
  // After the freeze no commit is read any more, and the port serves the
  // journal writer's walk over the summary slots.
  wire [INFO_W-1:0] info_rd_data;
  reg read_valid_s1;
  reg read_kind_s1;
  reg [SLOT_W-1:0] read_slot_s1;
  wire read_move;

  bza_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH(INFO_W),
      .LANES(1)
  ) u_slot_info (
      .clk(clk),
      .wr_en(in_alloc_valid),
      .wr_addr(in_alloc_slot),
      .wr_lane_en(1'b1),
      .wr_data({in_alloc_lpn, in_alloc_count, in_alloc_mask, in_alloc_tag}),
      .rd_en(read_move || jw_cs_info_rd_valid),
      .rd_addr(jw_cs_info_rd_valid ? jw_cs_info_rd_slot : read_slot_s1),
      .rd_data(info_rd_data)
  );

  // Ready vector and picked slots
  // A picked slot stays masked until its ready bit falls, which is one cycle
  // after cs_rl_seq, so the registered copy of the vector cannot pick it twice.
  // Rollback slots are masked the same way until their take clears the bit.
  reg [SLOTS-1:0] ready_q;
  reg [SLOTS-1:0] picked_q;
  reg [SLOTS-1:0] above_last_q;
  reg [SLOTS-1:0] rollback_q;
  reg [SLOTS-1:0] rollback_picked_q;

  wire [SLOTS-1:0] request = ready_q & ~picked_q;
  wire [SLOTS-1:0] request_above = request & above_last_q;
  wire [SLOTS-1:0] candidates = (|request_above) ? request_above : request;

  // Prefix OR of the candidates below each slot
  wire [SLOTS*(PREFIX_LEVELS+1)-1:0] prefix;
  assign prefix[SLOTS-1:0] = {candidates[SLOTS-2:0], 1'b0};

  genvar level;
  genvar bit_index;
  generate
    for (level = 0; level < PREFIX_LEVELS; level = level + 1) begin : g_prefix
      for (bit_index = 0; bit_index < SLOTS; bit_index = bit_index + 1) begin : g_bit
        if (bit_index >= (1 << level)) begin : g_or
          assign prefix[(level+1)*SLOTS+bit_index] =
              prefix[level*SLOTS+bit_index] | prefix[level*SLOTS+bit_index-(1<<level)];
        end else begin : g_pass
          assign prefix[(level+1)*SLOTS+bit_index] = prefix[level*SLOTS+bit_index];
        end
      end
    end
  endgenerate

  wire [SLOTS-1:0] below_first = prefix[PREFIX_LEVELS*SLOTS+:SLOTS];
  wire [SLOTS-1:0] grant = candidates & ~below_first;

  // Pick the lowest aborted slot
  wire [SLOTS-1:0] rollback_request = rollback_q & ~rollback_picked_q;
  wire [SLOTS-1:0] rollback_grant = rollback_request & (~rollback_request + 1'b1);
  wire rollback_any = |rollback_request;

  // Pipeline occupancy
  reg data_valid_s2;
  reg data_kind_s2;
  wire data_move;
  wire data_free = !data_valid_s2 || data_move;
  assign read_move = read_valid_s1 && data_free && !pw_freeze;
  wire read_free = !read_valid_s1 || read_move;
  wire pick = (rollback_any || (|request)) && read_free && !pw_freeze;
  wire pick_commit = pick && !rollback_any;
  wire pick_rollback = pick && rollback_any;

  // Pick round robin, aborted slots first
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= {SLOTS{1'b0}};
      picked_q <= {SLOTS{1'b0}};
      above_last_q <= {SLOTS{1'b0}};
      rollback_q <= {SLOTS{1'b0}};
      rollback_picked_q <= {SLOTS{1'b0}};
      read_valid_s1 <= 1'b0;
      read_kind_s1 <= KIND_COMMIT;
      read_slot_s1 <= {SLOT_W{1'b0}};
    end else begin
      ready_q <= rl_ready_vec;
      picked_q <= (picked_q | (pick_commit ? grant : {SLOTS{1'b0}})) & rl_ready_vec;
      // An aborted slot is rolled back only after its prefetch is complete,
      // because a late prefetch unlock would otherwise mark the slot's next
      // user as prefetched.
      rollback_q <= pt_rollback_vec & rl_pf_vec;
      rollback_picked_q <= (rollback_picked_q | (pick_rollback ? rollback_grant : {SLOTS{1'b0}}))
          & pt_rollback_vec;
      if (pick_commit) begin
        above_last_q <= below_first;
      end
      if (pick) begin
        read_slot_s1 <= onehot_index(pick_rollback ? rollback_grant : grant);
        read_kind_s1 <= pick_rollback;
      end
      if (read_free) begin
        read_valid_s1 <= pick;
      end
    end
  end

  // Decode the slot information
  wire [BZA_LPN_W-1:0] info_lpn = info_rd_data[INFO_W-1-:BZA_LPN_W];
  wire [BZA_COUNT_W-1:0] info_count = info_rd_data[BZA_HTAG_W+BZA_CHUNK_MUS+:BZA_COUNT_W];
  wire [BZA_CHUNK_MUS-1:0] info_mask = info_rd_data[BZA_HTAG_W+:BZA_CHUNK_MUS];
  wire [BZA_HTAG_W-1:0] info_tag = info_rd_data[BZA_HTAG_W-1:0];
  wire [SPAN_W-1:0] info_span = group_span(info_lpn[BZA_MU_OFF_W-1:0], info_count);

  assign cs_jw_info_mask = info_mask;

  reg [SLOT_W-1:0] data_slot_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_valid_s2 <= 1'b0;
      data_kind_s2  <= KIND_COMMIT;
      data_slot_s2  <= {SLOT_W{1'b0}};
    end else begin
      if (data_free) begin
        data_valid_s2 <= read_move;
      end
      if (read_move) begin
        data_kind_s2 <= read_kind_s1;
        data_slot_s2 <= read_slot_s1;
      end
    end
  end

  // Track the retire queue and the freeze
  // The retire count is registered, so it is one cycle stale after a take,
  // and no release record is formed in that cycle.
  reg [3:0] retire_cnt_q;
  reg retire_block_q;
  reg [1:0] freeze_age_q;
  reg journal_open_q;
  reg reserve_ok_q;
  reg summary_loaded_q;
  reg summary_skipped_q;

  wire retire_known = !retire_block_q;
  wire retire_pending = (retire_cnt_q != 4'd0) && retire_known;
  wire freeze_settled = (freeze_age_q == 2'd3);

  // Count unsequenced slots and their groups
  reg [SLOTS-1:0] unseq_q;
  reg [BZA_REC_LEN_W-1:0] unseq_groups_q;
  reg alloc_valid_q;
  reg [SPAN_W-1:0] alloc_span_q;

  // Queue GC requests
  wire gc_head_valid;
  wire [BZA_GC_TAG_W-1:0] gc_head_tag;
  wire [BZA_LPN_W-1:0] gc_head_lpn;
  wire [BZA_PPA_W-1:0] gc_head_src;
  wire [BZA_PPA_W-1:0] gc_head_dst;
  wire gc_head_pop;
  wire gc_head_busy;
  wire [GC_CNT_W-1:0] gc_queued;
  wire [GC_CNT_W-1:0] gc_drop_count;
  wire [DROP_W-1:0] gc_drop_ppas;
  wire gc_collected;

  bza_cs_gc u_gc (
      .clk(clk),
      .rst_n(rst_n),
      .gc_req_valid(gc_req_valid),
      .gc_req_ready(gc_req_ready),
      .gc_req_tag(gc_req_tag),
      .gc_req_lpn(gc_req_lpn),
      .gc_req_src_ppa(gc_req_src_ppa),
      .gc_req_dst_ppa(gc_req_dst_ppa),
      .journal_open(journal_open_q),
      .reserve_ok(reserve_ok_q),
      .rp_busy(rp_busy),
      .cr_fatal(cr_fatal),
      .pw_freeze(pw_freeze),
      .head_valid(gc_head_valid),
      .head_tag(gc_head_tag),
      .head_lpn(gc_head_lpn),
      .head_src(gc_head_src),
      .head_dst(gc_head_dst),
      .head_pop(gc_head_pop),
      .head_busy(gc_head_busy),
      .queued(gc_queued),
      .drop_count(gc_drop_count),
      .drop_ppas(gc_drop_ppas),
      .collected(gc_collected),
      .cs_gc_err_valid(cs_gc_err_valid),
      .ap_cs_gc_err_ready(ap_cs_gc_err_ready),
      .cs_gc_err_tag(cs_gc_err_tag)
  );

  // Record stage
  reg rec_valid_q;
  reg [1:0] rec_type_q;
  reg rec_summary_q;
  reg rec_has_slot_q;
  reg [SLOT_W-1:0] rec_slot_q;
  reg [BZA_LPN_W-1:0] rec_aux_q;
  reg [BZA_COUNT_W-1:0] rec_count_q;
  reg [BZA_CHUNK_MUS-1:0] rec_mask_q;
  reg [BZA_HTAG_W-1:0] rec_tag_q;
  reg [BZA_REC_LEN_W-1:0] rec_len_q;
  reg [3:0] rec_retire_q;
  reg [SPAN_W-1:0] rec_span_q;
  reg [BZA_PPA_W-1:0] rec_gc_src_q;
  reg [BZA_PPA_W-1:0] rec_gc_dst_q;
  reg [BZA_GC_TAG_W-1:0] rec_gc_tag_q;
  reg [SLOTS-1:0] rec_sum_slots_q;
  reg [BZA_ROW_BITS-1:0] rec_drop_q;
  reg offered_q;
  reg gc_next_q;
  wire record_go;

  // Select the next record
  // Release records go first, then commits and GC records take turns. After
  // the freeze the stage takes only the summary, which replaces a record that
  // was never offered.
  wire stage_open = !rec_valid_q && !pw_freeze;
  wire s2_commit = data_valid_s2 && (data_kind_s2 == KIND_COMMIT);
  wire s2_rollback = data_valid_s2 && (data_kind_s2 == KIND_ROLLBACK);
  wire load_rollback = stage_open && s2_rollback && retire_known;
  wire load_retire = stage_open && !s2_rollback && retire_pending;
  wire other_open = stage_open && !s2_rollback && !retire_pending;
  wire choose_gc = gc_head_valid && (!s2_commit || gc_next_q);
  wire load_gc = other_open && choose_gc;
  wire load_commit = other_open && s2_commit && !choose_gc;
  assign data_move = load_commit || load_rollback;

  wire offer_held = rec_valid_q && offered_q;
  wire summary_due = pw_freeze && journal_open_q && !summary_loaded_q && !jw_fatal && !cr_fatal
      && freeze_settled && jw_idle && !offer_held && gc_collected && retire_known;

  // Size the record sections
  wire [2:0] retire_beats_now = retired_beats(retire_cnt_q);
  wire drop_beat_now = (gc_drop_count != {GC_CNT_W{1'b0}});
  wire [BZA_REC_LEN_W-1:0] commit_len = {{(BZA_REC_LEN_W - SPAN_W) {1'b0}}, info_span}
      + RECORD_OVERHEAD;
  wire [BZA_REC_LEN_W-1:0] rollback_len = {{(BZA_REC_LEN_W - SPAN_W) {1'b0}}, info_span}
      + {{(BZA_REC_LEN_W - 3) {1'b0}}, retire_beats_now} + RECORD_OVERHEAD;
  wire [BZA_REC_LEN_W-1:0] retire_len = {{(BZA_REC_LEN_W - 3) {1'b0}}, retire_beats_now}
      + RECORD_OVERHEAD;
  wire [BZA_REC_LEN_W-1:0] summary_len = unseq_groups_q
      + {{(BZA_REC_LEN_W - 3) {1'b0}}, retire_beats_now}
      + {{(BZA_REC_LEN_W - 1) {1'b0}}, drop_beat_now} + RECORD_OVERHEAD;

  // Skip a summary with nothing to release
  // After a replay of a full ring the tail may sit one beat short of the
  // head, where not even an empty summary fits, and quiesce_done would wait
  // for ever.
  wire summary_empty = (summary_len == RECORD_OVERHEAD);
  wire load_summary = summary_due && !summary_empty;
  wire skip_summary = summary_due && summary_empty;

  // Pack the section beats into the aux word
  function [BZA_LPN_W-1:0] release_aux;
    input [2:0] retired;
    input [BZA_REC_LEN_W-1:0] rolled;
    input dropped;
    begin
      release_aux = {BZA_LPN_W{1'b0}};
      release_aux[BZA_HDR_NRETIRED_LSB-BZA_HDR_LPN_LSB+:4] = {1'b0, retired};
      release_aux[BZA_HDR_NROLLED_LSB-BZA_HDR_LPN_LSB+:BZA_REC_LEN_W] = rolled;
      release_aux[BZA_HDR_NGCDROP_LSB-BZA_HDR_LPN_LSB+:4] = {3'b000, dropped};
    end
  endfunction

  // Fill the unused GC-dropped lanes
  wire [BZA_ROW_BITS-1:0] drop_beat;
  genvar lane;
  generate
    for (lane = 0; lane < BZA_LANES; lane = lane + 1) begin : g_drop
      if (lane < BZA_GC_QUEUE_DEPTH) begin : g_used
        assign drop_beat[lane*BZA_PPA_W+:BZA_PPA_W] = (lane < gc_drop_count) ?
            gc_drop_ppas[lane*BZA_PPA_W+:BZA_PPA_W] : BZA_PPA_NONE;
      end else begin : g_none
        assign drop_beat[lane*BZA_PPA_W+:BZA_PPA_W] = BZA_PPA_NONE;
      end
    end
  endgenerate

  // Load the record stage
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_valid_q <= 1'b0;
      rec_type_q <= 2'b00;
      rec_summary_q <= 1'b0;
      rec_has_slot_q <= 1'b0;
      summary_loaded_q <= 1'b0;
      summary_skipped_q <= 1'b0;
      gc_next_q <= 1'b0;
    end else begin
      if (skip_summary) begin
        rec_valid_q <= 1'b0;
        summary_loaded_q <= 1'b1;
        summary_skipped_q <= 1'b1;
      end
      if (load_summary) begin
        rec_valid_q <= 1'b1;
        rec_type_q <= BZA_REC_RELEASE;
        rec_summary_q <= 1'b1;
        rec_has_slot_q <= 1'b0;
        summary_loaded_q <= 1'b1;
      end else if (load_rollback || load_retire) begin
        rec_valid_q <= 1'b1;
        rec_type_q <= BZA_REC_RELEASE;
        rec_summary_q <= 1'b0;
        rec_has_slot_q <= load_rollback;
      end else if (load_gc) begin
        rec_valid_q <= 1'b1;
        rec_type_q <= BZA_REC_GC;
        rec_summary_q <= 1'b0;
        rec_has_slot_q <= 1'b0;
      end else if (load_commit) begin
        rec_valid_q <= 1'b1;
        rec_type_q <= BZA_REC_COMMIT;
        rec_summary_q <= 1'b0;
        rec_has_slot_q <= 1'b1;
      end else if (record_go) begin
        rec_valid_q <= 1'b0;
      end
      if (load_commit) begin
        gc_next_q <= 1'b1;
      end else if (load_gc) begin
        gc_next_q <= 1'b0;
      end
    end
  end

  // Load the record fields
  always @(posedge clk) begin
    if (load_summary) begin
      rec_slot_q <= {SLOT_W{1'b0}};
      rec_aux_q <= release_aux(retire_beats_now, unseq_groups_q, drop_beat_now);
      rec_count_q <= {BZA_COUNT_W{1'b0}};
      rec_mask_q <= {BZA_CHUNK_MUS{1'b0}};
      rec_tag_q <= {BZA_HTAG_W{1'b0}};
      rec_len_q <= summary_len;
      rec_retire_q <= retire_cnt_q;
      rec_span_q <= {SPAN_W{1'b0}};
      rec_sum_slots_q <= unseq_q;
      rec_drop_q <= drop_beat;
    end else if (load_rollback || load_retire) begin
      rec_slot_q <= data_slot_s2;
      rec_aux_q <= release_aux(
          retire_beats_now,
          load_rollback ? {{(BZA_REC_LEN_W - SPAN_W) {1'b0}}, info_span} : {BZA_REC_LEN_W{1'b0}},
          1'b0
      );
      rec_count_q <= {BZA_COUNT_W{1'b0}};
      rec_mask_q <= load_rollback ? info_mask : {BZA_CHUNK_MUS{1'b0}};
      rec_tag_q <= info_tag;
      rec_len_q <= load_rollback ? rollback_len : retire_len;
      rec_retire_q <= retire_cnt_q;
      rec_span_q <= load_rollback ? info_span : {SPAN_W{1'b0}};
      rec_sum_slots_q <= {SLOTS{1'b0}};
    end else if (load_gc) begin
      rec_slot_q <= {SLOT_W{1'b0}};
      rec_aux_q <= gc_head_lpn;
      rec_count_q <= {{(BZA_COUNT_W - 1) {1'b0}}, 1'b1};
      rec_mask_q <= {{(BZA_CHUNK_MUS - 1) {1'b0}}, 1'b1} << gc_head_lpn[BZA_MU_OFF_W-1:0];
      rec_tag_q <= {BZA_HTAG_W{1'b0}};
      rec_len_q <= GC_RECORD_LEN;
      rec_retire_q <= 4'd0;
      rec_span_q <= {SPAN_W{1'b0}};
      rec_gc_src_q <= gc_head_src;
      rec_gc_dst_q <= gc_head_dst;
      rec_gc_tag_q <= gc_head_tag;
      rec_sum_slots_q <= {SLOTS{1'b0}};
    end else if (load_commit) begin
      rec_slot_q <= data_slot_s2;
      rec_aux_q <= info_lpn;
      rec_count_q <= info_count;
      rec_mask_q <= info_mask;
      rec_tag_q <= info_tag;
      rec_len_q <= commit_len;
      rec_retire_q <= 4'd0;
      rec_span_q <= info_span;
      rec_sum_slots_q <= {SLOTS{1'b0}};
    end
  end

  // Ring space
  // Free space is registered from the tail and head of the previous cycle, so
  // a record may not start in the cycle after the tail moved.
  reg [BZA_RING_OFF_W-1:0] tail_q;
  reg [BZA_SEQ_W-1:0] next_seq_q;
  reg [FREE_W-1:0] free_q;
  reg [FREE_W-1:0] free_all_q;
  reg tail_moved_q;
  reg [4:0] backlog_q;
  reg stall_counted_q;
  reg ring_stall_q;

  wire init_now = cr_init || rp_init_valid;
  wire [BZA_RING_OFF_W-1:0] init_off = rp_init_valid ? rp_stop_off : cr_head_off;
  wire [BZA_SEQ_W-1:0] init_seq = rp_init_valid ? rp_stop_seq : cr_head_seq;
  wire [BZA_RING_OFF_W-1:0] used = tail_q - cr_head_off;
  wire [FREE_W-1:0] rec_len_wide = {{(FREE_W - BZA_REC_LEN_W) {1'b0}}, rec_len_q};
  wire room_known = !tail_moved_q;
  wire room_ok = rec_summary_q ? (rec_len_wide <= free_all_q)
      : (!free_q[FREE_W-1] && (rec_len_wide <= free_q));
  wire counts_backlog = (rec_type_q != BZA_REC_RELEASE);
  wire backlog_ok = !counts_backlog || (backlog_q < BACKLOG_LIMIT);
  wire eligible = (!pw_freeze || rec_summary_q) && !cr_fatal;

  // Offer to the journal writer
  // The offer is held once made, so a freeze that arrives while the journal
  // writer is busy does not withdraw a valid record.
  wire record_ready = rec_valid_q && room_known && room_ok && backlog_ok && eligible;
  assign cs_jw_valid = rec_valid_q && (offered_q || record_ready);
  assign record_go   = cs_jw_valid && jw_cs_ready;
  wire ring_stall_now = rec_valid_q && eligible && !offered_q && room_known && !room_ok
      && !stall_counted_q;

  wire go_commit = record_go && (rec_type_q == BZA_REC_COMMIT);
  wire go_gc = record_go && (rec_type_q == BZA_REC_GC);
  wire go_release = record_go && (rec_type_q == BZA_REC_RELEASE) && !rec_summary_q;
  wire go_slot = record_go && rec_has_slot_q;

  assign gc_head_busy = rec_valid_q && (rec_type_q == BZA_REC_GC) && cs_jw_valid;
  assign gc_head_pop  = go_gc;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_q <= {BZA_RING_OFF_W{1'b0}};
      next_seq_q <= {BZA_SEQ_W{1'b0}};
      free_q <= {FREE_W{1'b0}};
      free_all_q <= {FREE_W{1'b0}};
      tail_moved_q <= 1'b1;
      backlog_q <= 5'd0;
      offered_q <= 1'b0;
      stall_counted_q <= 1'b0;
      ring_stall_q <= 1'b0;
      reserve_ok_q <= 1'b0;
    end else begin
      free_q <= NORMAL_LIMIT - {1'b0, used};
      free_all_q <= SUMMARY_LIMIT - {1'b0, used};
      // Hold the reserve flag low in the start cycle, because the tail jumps
      // there and the flag would show the ring before the start for a cycle.
      reserve_ok_q <= !init_now && ({1'b0, used} < RESERVE_LIMIT);
      tail_moved_q <= record_go || init_now;
      offered_q <= cs_jw_valid && !jw_cs_ready;

      // Tail and sequence number
      if (init_now) begin
        tail_q <= init_off;
        next_seq_q <= init_seq;
      end else if (record_go) begin
        tail_q <= tail_q + {{(BZA_RING_OFF_W - BZA_REC_LEN_W) {1'b0}}, rec_len_q};
        next_seq_q <= next_seq_q + 1'b1;
      end

      // Count the apply backlog of commit and GC records
      if (init_now) begin
        backlog_q <= 5'd0;
      end else if ((go_commit || go_gc) && !ap_applied_valid) begin
        backlog_q <= backlog_q + 1'b1;
      end else if (!(go_commit || go_gc) && ap_applied_valid && backlog_q != 5'd0) begin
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

  // Track the journal and release state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire_cnt_q <= 4'd0;
      retire_block_q <= 1'b1;
      freeze_age_q <= 2'd0;
      journal_open_q <= 1'b0;
      unseq_q <= {SLOTS{1'b0}};
      unseq_groups_q <= {BZA_REC_LEN_W{1'b0}};
      alloc_valid_q <= 1'b0;
      alloc_span_q <= {SPAN_W{1'b0}};
    end else begin
      retire_cnt_q   <= pt_retire_cnt;
      retire_block_q <= go_release;
      if (!pw_freeze) begin
        freeze_age_q <= 2'd0;
      end else if (!freeze_settled) begin
        freeze_age_q <= freeze_age_q + 1'b1;
      end
      if (init_now) begin
        journal_open_q <= 1'b1;
      end

      // Mark slots not yet in a sequenced record
      unseq_q <= (unseq_q | (in_alloc_valid ? ({{(SLOTS - 1) {1'b0}}, 1'b1} << in_alloc_slot)
          : {SLOTS{1'b0}})) & ~(go_slot ? ({{(SLOTS - 1) {1'b0}}, 1'b1} << rec_slot_q)
          : {SLOTS{1'b0}});
      alloc_valid_q <= in_alloc_valid;
      if (in_alloc_valid) begin
        alloc_span_q <= group_span(in_alloc_lpn[BZA_MU_OFF_W-1:0], in_alloc_count);
      end
      unseq_groups_q <= unseq_groups_q
          + (alloc_valid_q ? {{(BZA_REC_LEN_W - SPAN_W) {1'b0}}, alloc_span_q} : {BZA_REC_LEN_W{1'b0}})
          - (go_slot ? {{(BZA_REC_LEN_W - SPAN_W) {1'b0}}, rec_span_q} : {BZA_REC_LEN_W{1'b0}});
    end
  end

  // Drive the record descriptor
  assign cs_jw_type = rec_type_q;
  assign cs_jw_flags = rec_summary_q ? BZA_FLAG_SUMMARY : 2'b00;
  assign cs_jw_seq = next_seq_q;
  assign cs_jw_off = tail_q;
  assign cs_jw_len = rec_len_q;
  assign cs_jw_slot = rec_slot_q;
  assign cs_jw_aux = rec_aux_q;
  assign cs_jw_count = rec_count_q;
  assign cs_jw_mask = rec_mask_q;
  assign cs_jw_tag = rec_tag_q;
  assign cs_jw_retire_cnt = rec_retire_q;
  assign cs_jw_gc_src = rec_gc_src_q;
  assign cs_jw_gc_dst = rec_gc_dst_q;
  assign cs_jw_gc_tag = rec_gc_tag_q;
  assign cs_jw_sum_slots = rec_sum_slots_q;
  assign cs_jw_gc_drop = rec_drop_q;

  assign cs_rl_seq_valid = go_commit;
  assign cs_rl_seq_slot = rec_slot_q;
  assign cs_pt_retire_take_valid = go_release && (rec_retire_q != 4'd0);
  assign cs_pt_retire_take_cnt = rec_retire_q;
  assign cs_pt_rollback_take_valid = go_release && rec_has_slot_q;
  assign cs_pt_rollback_take_slot = rec_slot_q;

  assign cs_tail = tail_q;
  assign cs_next_seq = next_seq_q;
  assign cs_backlog = backlog_q;
  assign cs_cnt_ring_stall = ring_stall_q;
  assign cs_reserve_ok = reserve_ok_q;
  assign cs_journal_open = journal_open_q;
  assign cs_summary_skip = summary_skipped_q;

  // In-flight count of the GC queue, read only by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_queued = ^gc_queued;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
