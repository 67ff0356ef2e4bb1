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
    cs_jw_retire_cnt,
    cs_jw_gc_src,
    cs_jw_gc_dst,
    cs_jw_gc_tag,
    cs_jw_sum_slots,
    cs_jw_gc_drop,
    jw_cs_info_rd_valid,
    jw_cs_info_rd_slot,
    cs_jw_info_mask,
    jw_sm_rows_rd_valid,
    jw_sm_rows_rd_slot,
    sm_jw_rows,
    jw_sm_new_rd_valid,
    sm_jw_new_rd_ready,
    jw_sm_new_rd_row,
    sm_jw_new_rd_data_valid,
    sm_jw_new_rd_data,
    sm_jw_new_rd_state,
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
    ra_jw_rel_held,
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
    rp_init_valid,
    rp_stop_off,
    rp_stop_seq,
    pw_freeze,
    cr_fatal,
    jw_durable_seq,
    jw_durable_off,
    jw_fatal,
    jw_stopped,
    jw_idle,
    jw_summary_done,
    cs_summary_skip,
    jw_cnt_commit,
    jw_cnt_rolled_back,
    jw_cpl_pending,
    jw_rel_hold,
    jw_rel_hold_seq,
    jw_rel_hold_off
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
  input wire [3:0] cs_jw_retire_cnt;
  input wire [BZA_PPA_W-1:0] cs_jw_gc_src;
  input wire [BZA_PPA_W-1:0] cs_jw_gc_dst;
  input wire [BZA_GC_TAG_W-1:0] cs_jw_gc_tag;
  input wire [BZA_SLOTS-1:0] cs_jw_sum_slots;
  input wire [BZA_ROW_BITS-1:0] cs_jw_gc_drop;
  output wire jw_cs_info_rd_valid;
  output wire [BZA_SLOT_W-1:0] jw_cs_info_rd_slot;
  input wire [BZA_CHUNK_MUS-1:0] cs_jw_info_mask;
  output wire jw_sm_rows_rd_valid;
  output wire [BZA_SLOT_W-1:0] jw_sm_rows_rd_slot;
  input wire [BZA_ROWLIST_W-1:0] sm_jw_rows;
  output wire jw_sm_new_rd_valid;
  input wire sm_jw_new_rd_ready;
  output wire [BZA_ROW_W-1:0] jw_sm_new_rd_row;
  input wire sm_jw_new_rd_data_valid;
  input wire [BZA_ROW_BITS-1:0] sm_jw_new_rd_data;
  input wire [2*BZA_LANES-1:0] sm_jw_new_rd_state;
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
  input wire ra_jw_rel_held;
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
  input wire rp_init_valid;
  input wire [BZA_RING_OFF_W-1:0] rp_stop_off;
  input wire [BZA_SEQ_W-1:0] rp_stop_seq;
  input wire pw_freeze;
  input wire cr_fatal;
  output wire [BZA_SEQ_W-1:0] jw_durable_seq;
  output wire [BZA_RING_OFF_W-1:0] jw_durable_off;
  output wire jw_fatal;
  output wire jw_stopped;
  output wire jw_idle;
  output wire jw_summary_done;
  input wire cs_summary_skip;
  output wire jw_cnt_commit;
  output wire jw_cnt_rolled_back;
  output wire [6:0] jw_cpl_pending;
  output wire jw_rel_hold;
  output wire [BZA_SEQ_W-1:0] jw_rel_hold_seq;
  output wire [BZA_RING_OFF_W-1:0] jw_rel_hold_off;

  // Bursts stay inside 16-beat lines, which also keeps them inside 4 KiB
  localparam integer LINE_W = 4;
  localparam integer BURSTS_W = BZA_REC_LEN_W - LINE_W + 1;
  localparam integer RETIRE_IDX_W = 3;
  localparam integer RING_W = BZA_RETIRE_DEPTH * BZA_PPA_W;

  // Release records in flight or waiting for their releases
  localparam integer RELEASE_CREDITS = 4;
  localparam integer CREDIT_W = 3;

  // Queues
  // The record queue holds every commit and GC record of the apply backlog,
  // the release records allowed by the credits and the summary.
  localparam integer WQ_DEPTH = 24;
  localparam integer WQ_CNT_W = $clog2(WQ_DEPTH + 1);
  localparam integer WQ_W = BZA_AXI_DATA_W + 1;
  localparam integer AWQ_DEPTH = 8;
  localparam integer AWQ_CNT_W = $clog2(AWQ_DEPTH + 1);
  localparam integer AWQ_W = BZA_RING_OFF_W + LINE_W;
  localparam integer RECQ_DEPTH = BZA_APPLY_BACKLOG + RELEASE_CREDITS + 1;
  localparam integer RECQ_CNT_W = $clog2(RECQ_DEPTH + 1);
  localparam integer REC_W = 4 + BZA_SLOT_W + BZA_HTAG_W + BZA_LPN_W + BZA_COUNT_W + BZA_CHUNK_MUS
      + BZA_SEQ_W + BZA_RING_OFF_W + BURSTS_W + 2 * BZA_PPA_W + BZA_GC_TAG_W + 4 + RETIRE_IDX_W;
  localparam integer JOBQ_DEPTH = RELEASE_CREDITS;
  localparam integer JOBQ_CNT_W = $clog2(JOBQ_DEPTH + 1);
  localparam integer JOB_W = BZA_SEQ_W + 4 + RETIRE_IDX_W + 1 + BZA_SLOT_W + BZA_CHUNK_MUS
      + BZA_HTAG_W + BZA_RING_OFF_W;
  localparam integer CPLQ_DEPTH = BZA_SLOTS;
  localparam integer CPLQ_CNT_W = $clog2(CPLQ_DEPTH + 1);
  localparam integer CPL_W = BZA_HTAG_W + 3;
  localparam integer WQ_ROOM_INT = WQ_DEPTH - 2;
  localparam integer AWQ_ROOM_INT = AWQ_DEPTH - 2;
  localparam [WQ_CNT_W-1:0] WQ_ROOM = WQ_ROOM_INT[WQ_CNT_W-1:0];
  localparam [AWQ_CNT_W-1:0] AWQ_ROOM = AWQ_ROOM_INT[AWQ_CNT_W-1:0];
  localparam [CREDIT_W-1:0] CREDIT_LIMIT = RELEASE_CREDITS[CREDIT_W-1:0];

  wire build_idle;
  wire recq_in_ready;
  wire halt;
  wire [WQ_CNT_W-1:0] wq_count;
  wire [AWQ_CNT_W-1:0] awq_count;
  reg [CREDIT_W-1:0] release_open_q;

  // Accept records
  // Release records wait for a credit before the freeze. After it only the
  // held offer and the summary can arrive, and the credits no longer matter.
  wire credit_ok = (release_open_q < CREDIT_LIMIT) || pw_freeze;
  assign jw_cs_ready = build_idle && recq_in_ready && credit_ok && !halt;
  wire record_accept = cs_jw_valid && jw_cs_ready;
  wire accept_release = (cs_jw_type == BZA_REC_RELEASE);
  wire accept_summary = accept_release && (cs_jw_flags == BZA_FLAG_SUMMARY);
  wire accept_has_slot = accept_release && !accept_summary
      && (cs_jw_aux[BZA_HDR_NROLLED_LSB-BZA_HDR_LPN_LSB+:BZA_REC_LEN_W] != {BZA_REC_LEN_W{1'b0}});

  // Copy the retired PPAs
  // The oldest unjournaled entries of the retire queue are copied when their
  // record is accepted, because the queue shows only unjournaled entries. The
  // copy holds at most the eight entries the queue holds.
  reg [RING_W-1:0] retire_ring_q;
  reg [RETIRE_IDX_W-1:0] retire_wr_q;

  genvar entry;
  generate
    for (entry = 0; entry < BZA_RETIRE_DEPTH; entry = entry + 1) begin : g_retire
      wire [RETIRE_IDX_W-1:0] position = entry[RETIRE_IDX_W-1:0] - retire_wr_q;
      wire write = record_accept && accept_release && ({1'b0, position} < cs_jw_retire_cnt);
      always @(posedge clk) begin
        if (write) begin
          retire_ring_q[entry*BZA_PPA_W+:BZA_PPA_W] <= pt_retire_ppas[position*BZA_PPA_W+:BZA_PPA_W];
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire_wr_q <= {RETIRE_IDX_W{1'b0}};
    end else if (record_accept && accept_release) begin
      retire_wr_q <= retire_wr_q + cs_jw_retire_cnt[RETIRE_IDX_W-1:0];
    end
  end

  // Share the shadow map ports
  // The builder has the ports first. A new-PPA request that was not taken
  // keeps the port for its owner, so the request stays stable.
  wire build_rows_valid;
  wire [BZA_SLOT_W-1:0] build_rows_slot;
  wire release_rows_valid;
  wire [BZA_SLOT_W-1:0] release_rows_slot;
  wire build_new_valid;
  wire [BZA_ROW_W-1:0] build_new_row;
  wire release_new_valid;
  wire [BZA_ROW_W-1:0] release_new_row;
  reg new_hold_q;
  reg new_hold_release_q;
  reg new_data_release_q;

  wire release_rows_taken = release_rows_valid && !build_rows_valid;
  assign jw_sm_rows_rd_valid = build_rows_valid || release_rows_valid;
  assign jw_sm_rows_rd_slot  = build_rows_valid ? build_rows_slot : release_rows_slot;

  wire new_to_release = new_hold_q ? new_hold_release_q : !build_new_valid;
  assign jw_sm_new_rd_valid = new_to_release ? release_new_valid : build_new_valid;
  assign jw_sm_new_rd_row   = new_to_release ? release_new_row : build_new_row;
  wire build_new_taken = !new_to_release && build_new_valid && sm_jw_new_rd_ready;
  wire release_new_taken = new_to_release && release_new_valid && sm_jw_new_rd_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      new_hold_q <= 1'b0;
      new_hold_release_q <= 1'b0;
      new_data_release_q <= 1'b0;
    end else begin
      new_hold_q <= jw_sm_new_rd_valid && !sm_jw_new_rd_ready;
      new_hold_release_q <= new_to_release;
      new_data_release_q <= release_new_taken;
    end
  end

  wire build_data_valid = sm_jw_new_rd_data_valid && !new_data_release_q;
  wire release_data_valid = sm_jw_new_rd_data_valid && new_data_release_q;

  // Queue room for the next beat
  wire queue_room = (wq_count <= WQ_ROOM) && (awq_count <= AWQ_ROOM);

  // Build records
  wire push_valid;
  wire [BZA_AXI_DATA_W-1:0] push_beat;
  wire push_burst_end;
  wire [BZA_RING_OFF_W-1:0] push_burst_off;
  wire [LINE_W-1:0] push_burst_len_m1;

  bza_jw_build u_build (
      .clk(clk),
      .rst_n(rst_n),
      .start_valid(record_accept),
      .start_type(cs_jw_type),
      .start_flags(cs_jw_flags),
      .start_seq(cs_jw_seq),
      .start_off(cs_jw_off),
      .start_len(cs_jw_len),
      .start_slot(cs_jw_slot),
      .start_aux(cs_jw_aux),
      .start_count(cs_jw_count),
      .start_mask(cs_jw_mask),
      .start_gc_src(cs_jw_gc_src),
      .start_gc_dst(cs_jw_gc_dst),
      .start_gc_tag(cs_jw_gc_tag),
      .start_retire_cnt(cs_jw_retire_cnt),
      .start_retire_first(retire_wr_q),
      .start_sum_slots(cs_jw_sum_slots),
      .start_gc_drop(cs_jw_gc_drop),
      .retire_ring(retire_ring_q),
      .queue_room(queue_room),
      .build_idle(build_idle),
      .rows_rd_valid(build_rows_valid),
      .rows_rd_slot(build_rows_slot),
      .rows_data(sm_jw_rows),
      .info_rd_valid(jw_cs_info_rd_valid),
      .info_rd_slot(jw_cs_info_rd_slot),
      .info_mask(cs_jw_info_mask),
      .new_rd_valid(build_new_valid),
      .new_rd_taken(build_new_taken),
      .new_rd_row(build_new_row),
      .new_data_valid(build_data_valid),
      .new_data(sm_jw_new_rd_data),
      .new_state(sm_jw_new_rd_state),
      .push_valid(push_valid),
      .push_beat(push_beat),
      .push_burst_end(push_burst_end),
      .push_burst_off(push_burst_off),
      .push_burst_len_m1(push_burst_len_m1)
  );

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
      .in_valid(push_valid),
      .in_ready(wq_in_ready),
      .in_data({push_burst_end, push_beat}),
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
      .in_valid(push_valid && push_burst_end),
      .in_ready(awq_in_ready),
      .in_data({push_burst_off, push_burst_len_m1}),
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

  // A burst not yet taken by the memory port is held back after a fatal
  // error, so that quiesce_done can rise once the writes already issued end.
  wire [BZA_RING_OFF_W-1:0] awq_off = awq_out_data[AWQ_W-1-:BZA_RING_OFF_W];
  wire aw_done = jw_aw_valid && ax_jw_aw_ready;
  wire aw_load = awq_out_valid && (!aw_valid_q || aw_done) && !halt;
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
      end else if (aw_done) begin
        aw_valid_q <= 1'b0;
      end
    end
  end

  assign jw_aw_valid = aw_valid_q && !halt;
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
        accept_summary,
        accept_has_slot,
        cs_jw_slot,
        cs_jw_tag,
        cs_jw_aux,
        cs_jw_count,
        cs_jw_mask,
        cs_jw_seq,
        record_end,
        record_bursts,
        cs_jw_gc_src,
        cs_jw_gc_dst,
        cs_jw_gc_tag,
        cs_jw_retire_cnt,
        retire_wr_q
      }),
      .out_valid(recq_out_valid),
      .out_ready(record_retire),
      .out_data(recq_out_data),
      .count(recq_count)
  );

  wire [1:0] head_type;
  wire head_summary;
  wire head_has_slot;
  wire [BZA_SLOT_W-1:0] head_slot;
  wire [BZA_HTAG_W-1:0] head_tag;
  wire [BZA_LPN_W-1:0] head_lpn;
  wire [BZA_COUNT_W-1:0] head_count;
  wire [BZA_CHUNK_MUS-1:0] head_mask;
  wire [BZA_SEQ_W-1:0] head_seq;
  wire [BZA_RING_OFF_W-1:0] head_end;
  wire [BURSTS_W-1:0] head_bursts;
  wire [BZA_PPA_W-1:0] head_gc_src;
  wire [BZA_PPA_W-1:0] head_gc_dst;
  wire [BZA_GC_TAG_W-1:0] head_gc_tag;
  wire [3:0] head_retire_cnt;
  wire [RETIRE_IDX_W-1:0] head_retire_first;
  assign {head_type, head_summary, head_has_slot, head_slot, head_tag, head_lpn, head_count,
          head_mask, head_seq, head_end, head_bursts, head_gc_src, head_gc_dst, head_gc_tag,
          head_retire_cnt, head_retire_first} = recq_out_data;

  // Write responses, in order on one ID
  reg [BURSTS_W-1:0] b_count_q;
  reg fatal_q;
  wire [BURSTS_W-1:0] b_count_next = b_count_q + 1'b1;
  wire b_error = ax_jw_b_valid && (ax_jw_b_resp != BZA_AXI_OKAY);
  assign record_retire = ax_jw_b_valid && (b_count_next == head_bursts);
  wire record_durable = record_retire && !b_error && !halt;
  wire head_release = (head_type == BZA_REC_RELEASE) && !head_summary;
  wire job_push = record_durable && head_release && !pw_freeze;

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

  // Stop at the first fatal error of any unit
  assign halt = fatal_q || cr_fatal;

  // Durable record
  reg durable_q;
  reg durable_commit_q;
  reg durable_apply_q;
  reg [1:0] durable_type_q;
  reg [BZA_SLOT_W-1:0] durable_slot_q;
  reg [BZA_HTAG_W-1:0] durable_tag_q;
  reg [BZA_LPN_W-1:0] durable_lpn_q;
  reg [BZA_COUNT_W-1:0] durable_count_q;
  reg [BZA_CHUNK_MUS-1:0] durable_mask_q;
  reg [BZA_SEQ_W-1:0] durable_seq_q;
  reg [BZA_RING_OFF_W-1:0] durable_off_q;
  reg [BZA_PPA_W-1:0] durable_gc_src_q;
  reg [BZA_PPA_W-1:0] durable_gc_dst_q;
  reg [BZA_GC_TAG_W-1:0] durable_gc_tag_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      durable_q <= 1'b0;
      durable_commit_q <= 1'b0;
      durable_apply_q <= 1'b0;
      durable_type_q <= 2'b00;
      durable_slot_q <= {BZA_SLOT_W{1'b0}};
      durable_tag_q <= {BZA_HTAG_W{1'b0}};
      durable_lpn_q <= {BZA_LPN_W{1'b0}};
      durable_count_q <= {BZA_COUNT_W{1'b0}};
      durable_mask_q <= {BZA_CHUNK_MUS{1'b0}};
      durable_seq_q <= {BZA_SEQ_W{1'b1}};
      durable_off_q <= {BZA_RING_OFF_W{1'b0}};
      durable_gc_src_q <= {BZA_PPA_W{1'b0}};
      durable_gc_dst_q <= {BZA_PPA_W{1'b0}};
      durable_gc_tag_q <= {BZA_GC_TAG_W{1'b0}};
    end else begin
      durable_q <= record_durable;
      durable_commit_q <= record_durable && (head_type == BZA_REC_COMMIT);
      durable_apply_q <= record_durable && (head_type != BZA_REC_RELEASE);
      if (record_durable) begin
        durable_type_q   <= head_type;
        durable_slot_q   <= head_slot;
        durable_tag_q    <= head_tag;
        durable_lpn_q    <= head_lpn;
        durable_count_q  <= head_count;
        durable_mask_q   <= head_mask;
        durable_gc_src_q <= head_gc_src;
        durable_gc_dst_q <= head_gc_dst;
        durable_gc_tag_q <= head_gc_tag;
      end
      if (rp_init_valid) begin
        durable_seq_q <= rp_stop_seq - 1'b1;
        durable_off_q <= rp_stop_off;
      end else if (cr_init) begin
        durable_seq_q <= cr_head_seq - 1'b1;
        durable_off_q <= cr_head_off;
      end else if (record_durable) begin
        durable_seq_q <= head_seq;
        durable_off_q <= head_end;
      end
    end
  end

  // Queue the jobs of durable release records
  wire job_valid;
  wire job_pop;
  wire jobq_in_ready;
  wire [JOB_W-1:0] job_data;
  wire [JOBQ_CNT_W-1:0] jobq_count;

  bza_fifo #(
      .WIDTH(JOB_W),
      .DEPTH(JOBQ_DEPTH)
  ) u_job_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(job_push),
      .in_ready(jobq_in_ready),
      .in_data({
        head_seq,
        head_retire_cnt,
        head_retire_first,
        head_has_slot,
        head_slot,
        head_mask,
        head_tag,
        durable_off_q
      }),
      .out_valid(job_valid),
      .out_ready(job_pop),
      .out_data(job_data),
      .count(jobq_count)
  );

  wire [BZA_SEQ_W-1:0] job_seq;
  wire [3:0] job_retire_cnt;
  wire [RETIRE_IDX_W-1:0] job_retire_first;
  wire job_has_slot;
  wire [BZA_SLOT_W-1:0] job_slot;
  wire [BZA_CHUNK_MUS-1:0] job_mask;
  wire [BZA_HTAG_W-1:0] job_tag;
  wire [BZA_RING_OFF_W-1:0] job_start;
  assign {job_seq, job_retire_cnt, job_retire_first, job_has_slot, job_slot, job_mask, job_tag,
          job_start} = job_data;

  // Hold the applied pointer at a RELEASE record still releasing
  // The record's start offset is the durable tail before it, because records
  // are contiguous. A checkpoint must not pass the record before its PPAs
  // have been taken at the release port, or a power cut would lose them. A
  // finished job whose last releases still wait in the release arbiter's
  // output stage keeps holding from these registers, so its completion and
  // slot free do not wait for the port. The oldest such record is kept, and
  // the hold ends once the arbiter holds none of this unit's releases.
  reg linger_q;
  reg [BZA_SEQ_W-1:0] linger_seq_q;
  reg [BZA_RING_OFF_W-1:0] linger_off_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      linger_q <= 1'b0;
      linger_seq_q <= {BZA_SEQ_W{1'b0}};
      linger_off_q <= {BZA_RING_OFF_W{1'b0}};
    end else if (linger_q) begin
      linger_q <= ra_jw_rel_held;
    end else if (job_pop && ra_jw_rel_held) begin
      linger_q <= 1'b1;
      linger_seq_q <= job_seq;
      linger_off_q <= job_start;
    end
  end

  assign jw_rel_hold = linger_q || job_valid;
  assign jw_rel_hold_seq = linger_q ? linger_seq_q : job_seq;
  assign jw_rel_hold_off = linger_q ? linger_off_q : job_start;

  // Merge completions
  wire commit_cpl_push = durable_commit_q && !pw_freeze;
  wire release_cpl_push;
  wire [BZA_HTAG_W-1:0] release_cpl_tag;

  bza_jw_release u_release (
      .clk(clk),
      .rst_n(rst_n),
      .pw_freeze(pw_freeze),
      .job_valid(job_valid),
      .job_pop(job_pop),
      .job_seq(job_seq),
      .job_retire_cnt(job_retire_cnt),
      .job_retire_first(job_retire_first),
      .job_has_slot(job_has_slot),
      .job_slot(job_slot),
      .job_mask(job_mask),
      .job_tag(job_tag),
      .retire_ring(retire_ring_q),
      .rows_rd_valid(release_rows_valid),
      .rows_rd_taken(release_rows_taken),
      .rows_rd_slot(release_rows_slot),
      .rows_data(sm_jw_rows),
      .new_rd_valid(release_new_valid),
      .new_rd_taken(release_new_taken),
      .new_rd_row(release_new_row),
      .new_data_valid(release_data_valid),
      .new_data(sm_jw_new_rd_data),
      .new_state(sm_jw_new_rd_state),
      .jw_rel_valid(jw_rel_valid),
      .ra_jw_rel_ready(ra_jw_rel_ready),
      .jw_rel_ppa(jw_rel_ppa),
      .jw_rel_reason(jw_rel_reason),
      .jw_rel_seq(jw_rel_seq),
      .jw_pt_retire_pop_valid(jw_pt_retire_pop_valid),
      .jw_pt_retire_pop_cnt(jw_pt_retire_pop_cnt),
      .jw_row_free_valid(jw_row_free_valid),
      .jw_row_free_row(jw_row_free_row),
      .jw_slot_free_valid(jw_slot_free_valid),
      .jw_slot_free_slot(jw_slot_free_slot),
      .cpl_push_ok(!commit_cpl_push),
      .cpl_push(release_cpl_push),
      .cpl_tag(release_cpl_tag)
  );

  // Count release credits
  // A credit returns when the record's job finishes, or when the record
  // retires without a job after a write error or the freeze.
  wire credit_take = record_accept && accept_release && !accept_summary;
  wire credit_back = (job_pop && !pw_freeze) || (record_retire && head_release && !job_push);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_open_q <= {CREDIT_W{1'b0}};
    end else if (credit_take && !credit_back) begin
      release_open_q <= release_open_q + 1'b1;
    end else if (!credit_take && credit_back && release_open_q != {CREDIT_W{1'b0}}) begin
      release_open_q <= release_open_q - 1'b1;
    end
  end

  // Completion queue
  wire cplq_in_ready;
  wire [CPL_W-1:0] cplq_out_data;
  wire [CPLQ_CNT_W-1:0] cplq_count;
  wire cpl_push = commit_cpl_push || release_cpl_push;
  wire [CPL_W-1:0] cpl_entry = commit_cpl_push ? {durable_tag_q, BZA_CPL_OK}
      : {release_cpl_tag, BZA_CPL_PROGRAM_FAIL};

  bza_fifo #(
      .WIDTH(CPL_W),
      .DEPTH(CPLQ_DEPTH)
  ) u_completion_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(cpl_push),
      .in_ready(cplq_in_ready),
      .in_data(cpl_entry),
      .out_valid(jw_cpl_valid),
      .out_ready(ca_jw_cpl_ready),
      .out_data(cplq_out_data),
      .count(cplq_count)
  );

  assign jw_cpl_pending = cplq_count;
  assign jw_cpl_tag = cplq_out_data[CPL_W-1-:BZA_HTAG_W];
  assign jw_cpl_status = cplq_out_data[2:0];

  // Track the journal and the summary
  // Without an open journal nothing can be summarized, so the summary is
  // reported done at the freeze, and so is a summary that the sequencer
  // skipped as empty. After a write error it is never reported.
  reg journal_open_q;
  reg summary_done_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      journal_open_q <= 1'b0;
      summary_done_q <= 1'b0;
    end else begin
      if (cr_init || rp_init_valid) begin
        journal_open_q <= 1'b1;
      end
      if ((record_durable && (head_type == BZA_REC_RELEASE) && head_summary)
          || (pw_freeze && (!journal_open_q || cs_summary_skip) && !fatal_q)) begin
        summary_done_q <= 1'b1;
      end
    end
  end

  // Report idle from the record count
  // A RAM-backed queue shows its head two cycles after the push, so its
  // valid would report idle while a record is already queued.
  assign jw_idle = (recq_count == {RECQ_CNT_W{1'b0}});
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_recq_valid = recq_out_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  assign jw_summary_done = summary_done_q;

  // Durability outputs
  assign jw_rl_durable_valid = durable_commit_q;
  assign jw_rl_durable_slot = durable_slot_q;
  assign jw_cnt_commit = durable_commit_q;

  // Count rolled-back releases
  reg rolled_back_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rolled_back_q <= 1'b0;
    end else begin
      rolled_back_q <= jw_rel_valid && ra_jw_rel_ready && (jw_rel_reason == BZA_REL_ROLLED_BACK);
    end
  end

  assign jw_cnt_rolled_back = rolled_back_q;

  assign jw_ap_valid = durable_apply_q;
  assign jw_ap_type = durable_type_q;
  assign jw_ap_slot = durable_slot_q;
  assign jw_ap_lpn = durable_lpn_q;
  assign jw_ap_count = durable_count_q;
  assign jw_ap_mask = durable_mask_q;
  assign jw_ap_seq = durable_seq_q;
  assign jw_ap_end_off = durable_off_q;
  assign jw_ap_gc_src = durable_gc_src_q;
  assign jw_ap_gc_dst = durable_gc_dst_q;
  assign jw_ap_gc_tag = durable_gc_tag_q;

  assign jw_durable_seq = durable_seq_q;
  assign jw_durable_off = durable_off_q;
  assign jw_fatal = fatal_q;
  assign jw_stopped = halt && (w_bursts_q == {WQ_CNT_W{1'b0}});

  // Queue status that only the checker reads
  // The write, burst, job and record queues are sized by their counts and
  // credits, and the completion queue holds one entry per slot, so none of
  // them can refuse a push.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_status = ^{
    wq_in_ready,
    awq_in_ready,
    cplq_in_ready,
    cplq_count,
    recq_count,
    jobq_in_ready,
    jobq_count,
    durable_q,
    pt_retire_cnt
  };
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
