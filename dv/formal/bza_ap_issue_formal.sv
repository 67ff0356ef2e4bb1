// Apply W supply harness

module bza_ap_issue_formal (
    clk,
    rst_n,
    gt_valid,
    gt_lpn,
    gt_count,
    gt_mask,
    gt_stale,
    gt_gc,
    is_stop,
    is_freeze,
    sm_ap_new_rd_ready,
    hs_hit,
    ax_ap_aw_ready,
    ax_ap_w_ready,
    ax_ap_ar_ready,
    ax_ap_r_valid,
    ax_ap_r_resp,
    ax_ap_r_last
);

  `include "bza_params.vh"
  `include "bza_defs.vh"

  // Longest gap in the W beats of an owed burst
  parameter integer SUPPLY_BOUND = 2;

  input logic clk;
  input logic rst_n;
  input logic gt_valid;
  input logic [BZA_LPN_W-1:0] gt_lpn;
  input logic [BZA_COUNT_W-1:0] gt_count;
  input logic [BZA_CHUNK_MUS-1:0] gt_mask;
  input logic [BZA_CHUNK_MUS-1:0] gt_stale;
  input logic gt_gc;
  input logic is_stop;
  input logic is_freeze;
  input logic sm_ap_new_rd_ready;
  input logic [BZA_CHUNK_MUS-1:0] hs_hit;
  input logic ax_ap_aw_ready;
  input logic ax_ap_w_ready;
  input logic ax_ap_ar_ready;
  input logic ax_ap_r_valid;
  input logic [1:0] ax_ap_r_resp;
  input logic ax_ap_r_last;

  wire gt_ready;
  wire is_read_error;
  wire ap_sm_rows_rd_valid;
  wire [BZA_SLOT_W-1:0] ap_sm_rows_rd_slot;
  wire ap_sm_new_rd_valid;
  wire [BZA_ROW_W-1:0] ap_sm_new_rd_row;
  wire ap_sm_old_rd_valid;
  wire [BZA_ROW_W-1:0] ap_sm_old_rd_row;
  wire hs_match_valid;
  wire [BZA_CHUNK_W-1:0] hs_match_chunk;
  wire hs_alloc_valid;
  wire [BZA_CHUNK_W-1:0] hs_alloc_chunk;
  wire [BZA_CHUNK_MUS-1:0] hs_alloc_mask;
  wire hs_rd_valid;
  wire [BZA_GROUP_W-1:0] hs_rd_group;
  wire hs_wr_valid;
  wire [BZA_GROUP_W-1:0] hs_wr_group;
  wire [BZA_LANES-1:0] hs_wr_lanes;
  wire [BZA_ROW_BITS-1:0] hs_wr_data;
  wire is_old_wr_valid;
  wire [BZA_WIN_W+BZA_GROUP_W-1:0] is_old_wr_addr;
  wire [BZA_ROW_BITS-1:0] is_old_wr_data;
  wire is_cq_valid;
  wire [BZA_WIN_W-1:0] is_cq_win;
  wire [BZA_SLOT_W-1:0] is_cq_slot;
  wire [BZA_SEQ_W-1:0] is_cq_seq;
  wire [BZA_RING_OFF_W-1:0] is_cq_end_off;
  wire [BZA_GROUP_W-1:0] is_cq_first_group;
  wire [BZA_GROUP_W-1:0] is_cq_last_group;
  wire [BZA_CHUNK_MUS-1:0] is_cq_mask;
  wire [BZA_ROWLIST_W-1:0] is_cq_rows;
  wire is_cq_gc;
  wire is_cq_landed;
  wire [BZA_PPA_W-1:0] is_cq_gc_ppa;
  wire [BZA_GC_TAG_W-1:0] is_cq_gc_tag;
  wire ap_aw_valid;
  wire [BZA_AXI_ADDR_W-1:0] ap_aw_addr;
  wire [BZA_AXI_LEN_W-1:0] ap_aw_len;
  wire ap_w_valid;
  wire [BZA_AXI_DATA_W-1:0] ap_w_data;
  wire [BZA_AXI_STRB_W-1:0] ap_w_strb;
  wire ap_w_last;
  wire ap_ar_valid;
  wire [BZA_AXI_ADDR_W-1:0] ap_ar_addr;
  wire [BZA_AXI_LEN_W-1:0] ap_ar_len;
  wire [BZA_RTAG_W-1:0] ap_ar_rtag;
  wire ap_cnt_fwd;
  wire ap_cnt_reread;

  bza_ap_issue u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .gt_valid(gt_valid),
      .gt_ready(gt_ready),
      .gt_slot('0),
      .gt_lpn(gt_lpn),
      .gt_count(gt_count),
      .gt_mask(gt_mask),
      .gt_seq('0),
      .gt_end_off('0),
      .gt_win('0),
      .gt_stale(gt_stale),
      .gt_gc(gt_gc),
      .gt_gc_src('0),
      .gt_gc_dst('0),
      .gt_gc_tag('0),
      .is_stop(is_stop),
      .is_freeze(is_freeze),
      .is_read_error(is_read_error),
      .ap_sm_rows_rd_valid(ap_sm_rows_rd_valid),
      .ap_sm_rows_rd_slot(ap_sm_rows_rd_slot),
      .sm_ap_rows('0),
      .ap_sm_new_rd_valid(ap_sm_new_rd_valid),
      .sm_ap_new_rd_ready(sm_ap_new_rd_ready),
      .ap_sm_new_rd_row(ap_sm_new_rd_row),
      .sm_ap_new_rd_data('0),
      .ap_sm_old_rd_valid(ap_sm_old_rd_valid),
      .ap_sm_old_rd_row(ap_sm_old_rd_row),
      .sm_ap_old_rd_data('0),
      .hs_match_valid(hs_match_valid),
      .hs_match_chunk(hs_match_chunk),
      .hs_hit(hs_hit),
      .hs_alloc_valid(hs_alloc_valid),
      .hs_alloc_chunk(hs_alloc_chunk),
      .hs_alloc_mask(hs_alloc_mask),
      .hs_rd_valid(hs_rd_valid),
      .hs_rd_group(hs_rd_group),
      .hs_rd_data('0),
      .hs_wr_valid(hs_wr_valid),
      .hs_wr_group(hs_wr_group),
      .hs_wr_lanes(hs_wr_lanes),
      .hs_wr_data(hs_wr_data),
      .is_old_wr_valid(is_old_wr_valid),
      .is_old_wr_addr(is_old_wr_addr),
      .is_old_wr_data(is_old_wr_data),
      .is_cq_valid(is_cq_valid),
      .is_cq_win(is_cq_win),
      .is_cq_slot(is_cq_slot),
      .is_cq_seq(is_cq_seq),
      .is_cq_end_off(is_cq_end_off),
      .is_cq_first_group(is_cq_first_group),
      .is_cq_last_group(is_cq_last_group),
      .is_cq_mask(is_cq_mask),
      .is_cq_rows(is_cq_rows),
      .is_cq_gc(is_cq_gc),
      .is_cq_landed(is_cq_landed),
      .is_cq_gc_ppa(is_cq_gc_ppa),
      .is_cq_gc_tag(is_cq_gc_tag),
      .ap_aw_valid(ap_aw_valid),
      .ax_ap_aw_ready(ax_ap_aw_ready),
      .ap_aw_addr(ap_aw_addr),
      .ap_aw_len(ap_aw_len),
      .ap_w_valid(ap_w_valid),
      .ax_ap_w_ready(ax_ap_w_ready),
      .ap_w_data(ap_w_data),
      .ap_w_strb(ap_w_strb),
      .ap_w_last(ap_w_last),
      .ap_ar_valid(ap_ar_valid),
      .ax_ap_ar_ready(ax_ap_ar_ready),
      .ap_ar_addr(ap_ar_addr),
      .ap_ar_len(ap_ar_len),
      .ap_ar_rtag(ap_ar_rtag),
      .ax_ap_r_valid(ax_ap_r_valid),
      .ax_ap_r_data('0),
      .ax_ap_r_resp(ax_ap_r_resp),
      .ax_ap_r_last(ax_ap_r_last),
      .cr_l2p_base('0),
      .ap_cnt_fwd(ap_cnt_fwd),
      .ap_cnt_reread(ap_cnt_reread)
  );

  // Start in reset
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // Refuse a new-PPA read at most one cycle in a row, as the shadow map does
  logic new_refused;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) new_refused <= 1'b0;
    else new_refused <= ap_sm_new_rd_valid && !sm_ap_new_rd_ready;
  end

  always @(*) begin
    if (rst_n && new_refused && ap_sm_new_rd_valid) assume (sm_ap_new_rd_ready);
  end

  // Count bursts whose address the port took and whose data it has not
  logic [3:0] owed;
  wire aw_taken = ap_aw_valid && ax_ap_aw_ready;
  wire last_taken = ap_w_valid && ax_ap_w_ready && ap_w_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) owed <= '0;
    else owed <= owed + 4'(aw_taken) - 4'(last_taken);
  end

  // Take W only while a burst is owed
  // The memory port proof shows that the port takes a W beat of the apply
  // engine only while the oldest burst it owes is the apply engine's.
  always @(*) begin
    if (rst_n && owed == '0) assume (!ax_ap_w_ready);
  end

  // Count cycles with data owed and none offered
  logic [3:0] starved;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) starved <= '0;
    else if (owed == '0 || ap_w_valid) starved <= '0;
    else if (!(&starved)) starved <= starved + 1'b1;
  end

  // Offer owed data within a bounded gap
  always @(*) begin
    if (rst_n && started) assert (starved <= 4'(SUPPLY_BOUND));
  end

  always @(*) begin
    if (rst_n && started) cover (starved == 4'(SUPPLY_BOUND));
  end

  // Relate the counts to the queues for induction
  logic [3:0] queued_lasts;
  wire streaming = u_dut.state == 4'd7 || u_dut.state == 4'd10;

  always @(*) begin
    queued_lasts = '0;
    for (int entry = 0; entry < 8; entry++) begin
      if (4'(3'(3'(entry) - u_dut.u_w_fifo.g_flops.rd_ptr)) < u_dut.u_w_fifo.fill
          && u_dut.u_w_fifo.g_flops.mem[entry][0])
        queued_lasts = queued_lasts + 1'b1;
    end
  end

  always @(*) begin
    if (rst_n && started) begin
      assert (u_dut.u_aw_fifo.fill <= 2'd2);
      assert (u_dut.u_w_fifo.fill <= 4'd8);
      assert (u_dut.u_w_fifo.wr_ptr == u_dut.u_w_fifo.g_flops.rd_ptr + 3'(u_dut.u_w_fifo.fill));
      assert (6'(owed) + 6'(u_dut.u_aw_fifo.fill) == 6'(queued_lasts)
          + 6'(u_dut.s1_valid && u_dut.s1_last) + 6'(streaming));
      assert (u_dut.state <= 4'd10);
    end
  end

endmodule
