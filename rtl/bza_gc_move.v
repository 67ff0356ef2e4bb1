// Collector mover

module bza_gc_move (
    clk,
    rst_n,
    cr_frozen,
    cr_max_inflight,
    cr_copy_retry,
    sc_mv_valid,
    sc_mv_src,
    sc_mv_lpn,
    sc_mv_shard,
    sc_mv_slot,
    mv_sc_ready,
    grant_valid,
    grant_ppa,
    grant_ready,
    mv_fl_valid,
    mv_fl_tag,
    mv_fl_src,
    mv_fl_dst,
    fl_mv_ready,
    fl_mv_sent_valid,
    fl_mv_sent_tag,
    fl_mv_cpl_valid,
    fl_mv_cpl_tag,
    fl_mv_cpl_status,
    mv_fl_cpl_ready,
    remap_req_ready,
    remap_req_valid,
    remap_req_tag,
    remap_req_lpn,
    remap_req_src_ppa,
    remap_req_dst_ppa,
    remap_rsp_valid,
    remap_rsp_tag,
    remap_rsp_result,
    remap_rsp_ready,
    mv_tb_valid,
    mv_tb_op,
    mv_tb_sb,
    mv_tb_state,
    mv_tb_expect,
    mv_tb_arg,
    tb_mv_ready,
    tb_mv_rsp_valid,
    tb_mv_rsp_ok,
    tb_mv_rsp_state,
    tb_mv_rsp_count,
    mv_alloc_valid,
    mv_alloc_slot,
    mv_free_valid,
    mv_free_slot,
    mv_landed_valid,
    mv_landed_slot,
    mv_in_use,
    mv_err_valid,
    mv_err_code,
    mv_err_info,
    mv_evt_copy,
    mv_evt_landed,
    mv_evt_dropped,
    mv_evt_remap_error,
    mv_evt_program_fail,
    mv_evt_read_fail
);

  `include "bza_gc_params.vh"
  `include "bza_gc_defs.vh"

  parameter integer INFLIGHT = BZA_GC_INFLIGHT;

  localparam integer SH = BZA_GC_SHARDS;
  localparam integer IDX_W = (INFLIGHT > 1) ? $clog2(INFLIGHT) : 1;
  localparam integer USE_W = $clog2(INFLIGHT + 1);
  localparam integer PPA_W = BZA_GC_PPA_W;
  localparam integer TAG_W = BZA_GC_RTAG_W;

  // RAM lanes: destination, source, LPN
  localparam integer RAM_LANES = 3;
  localparam integer RAM_W = RAM_LANES * PPA_W;
  localparam [2:0] LANE_DST = 3'b001;
  localparam [2:0] LANE_SRC_LPN = 3'b110;

  // Queue sizes and record widths
  localparam integer CPL_W = TAG_W + BZA_GC_FSTAT_W;
  localparam integer ANS_W = TAG_W + 2;
  localparam integer REQ_W = TAG_W + 3 * PPA_W;
  localparam integer REQ_DEPTH = 4;
  localparam integer REQ_CNT_W = $clog2(REQ_DEPTH + 1);
  localparam integer TBQ_W = BZA_GC_OP_W + BZA_GC_SB_W + BZA_GC_ARG_W;
  localparam integer TBQ_DEPTH = 4;
  localparam integer TBQ_CNT_W = $clog2(TBQ_DEPTH + 1);
  localparam integer SOURCES = 1 + SH;

  input wire clk;
  input wire rst_n;
  input wire cr_frozen;
  input wire [BZA_GC_INFLIGHT_W-1:0] cr_max_inflight;
  input wire [BZA_GC_RETRY_W-1:0] cr_copy_retry;
  input wire sc_mv_valid;
  input wire [PPA_W-1:0] sc_mv_src;
  input wire [BZA_GC_LPN_W-1:0] sc_mv_lpn;
  input wire [BZA_GC_SHARD_W-1:0] sc_mv_shard;
  input wire sc_mv_slot;
  output wire mv_sc_ready;
  input wire grant_valid;
  input wire [PPA_W-1:0] grant_ppa;
  output wire grant_ready;
  output wire mv_fl_valid;
  output wire [TAG_W-1:0] mv_fl_tag;
  output wire [PPA_W-1:0] mv_fl_src;
  output wire [PPA_W-1:0] mv_fl_dst;
  input wire fl_mv_ready;
  input wire fl_mv_sent_valid;
  input wire [TAG_W-1:0] fl_mv_sent_tag;
  input wire fl_mv_cpl_valid;
  input wire [TAG_W-1:0] fl_mv_cpl_tag;
  input wire [BZA_GC_FSTAT_W-1:0] fl_mv_cpl_status;
  output wire mv_fl_cpl_ready;
  input wire [SH-1:0] remap_req_ready;
  output wire [SH-1:0] remap_req_valid;
  output wire [SH*TAG_W-1:0] remap_req_tag;
  output wire [SH*BZA_GC_LPN_W-1:0] remap_req_lpn;
  output wire [SH*PPA_W-1:0] remap_req_src_ppa;
  output wire [SH*PPA_W-1:0] remap_req_dst_ppa;
  input wire [SH-1:0] remap_rsp_valid;
  input wire [SH*TAG_W-1:0] remap_rsp_tag;
  input wire [SH*2-1:0] remap_rsp_result;
  output wire [SH-1:0] remap_rsp_ready;
  output wire mv_tb_valid;
  output wire [BZA_GC_OP_W-1:0] mv_tb_op;
  output wire [BZA_GC_SB_W-1:0] mv_tb_sb;
  output wire [BZA_GC_STATE_W-1:0] mv_tb_state;
  output wire [7:0] mv_tb_expect;
  output wire [BZA_GC_ARG_W-1:0] mv_tb_arg;
  input wire tb_mv_ready;
  input wire tb_mv_rsp_valid;
  input wire tb_mv_rsp_ok;
  input wire [BZA_GC_STATE_W-1:0] tb_mv_rsp_state;
  input wire [BZA_GC_CNT_W-1:0] tb_mv_rsp_count;
  output wire mv_alloc_valid;
  output wire mv_alloc_slot;
  output wire mv_free_valid;
  output wire mv_free_slot;
  output wire mv_landed_valid;
  output wire mv_landed_slot;
  output wire [BZA_GC_INFLIGHT_W-1:0] mv_in_use;
  output wire mv_err_valid;
  output wire [BZA_GC_ERR_W-1:0] mv_err_code;
  output wire [BZA_GC_INFO_W-1:0] mv_err_info;
  output wire mv_evt_copy;
  output wire mv_evt_landed;
  output wire mv_evt_dropped;
  output wire mv_evt_remap_error;
  output wire mv_evt_program_fail;
  output wire mv_evt_read_fail;

  integer entry;
  integer source_index;

  // Entry state in flops
  reg [BZA_GC_SHARD_W-1:0] ent_shard[0:INFLIGHT-1];
  reg ent_slot[0:INFLIGHT-1];
  reg [BZA_GC_RETRY_W-1:0] ent_fails[0:INFLIGHT-1];
  reg [USE_W-1:0] in_use;

  // Fill the free list after reset
  reg init_busy;
  reg [IDX_W:0] init_index;

  wire free_in_valid;
  wire free_in_ready;
  wire [USE_W-1:0] free_count;
  wire [IDX_W-1:0] free_in_data;
  wire free_out_valid;
  wire free_pop;
  wire [IDX_W-1:0] free_head;

  bza_fifo #(
      .WIDTH(IDX_W),
      .DEPTH(INFLIGHT)
  ) u_free_list (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(free_in_valid),
      .in_ready(free_in_ready),
      .in_data(free_in_data),
      .out_valid(free_out_valid),
      .out_ready(free_pop),
      .out_data(free_head),
      .count(free_count)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_busy  <= 1'b1;
      init_index <= {(IDX_W + 1) {1'b0}};
    end else if (init_busy) begin
      init_index <= init_index + 1'b1;
      if (init_index == INFLIGHT[IDX_W:0] - 1'b1) begin
        init_busy <= 1'b0;
      end
    end
  end

  // Entry RAM
  reg ram_wr_en;
  reg [IDX_W-1:0] ram_wr_addr;
  reg [RAM_LANES-1:0] ram_wr_lanes;
  reg [RAM_W-1:0] ram_wr_data;
  wire ram_rd_en;
  wire [IDX_W-1:0] ram_rd_addr;
  wire [RAM_W-1:0] ram_rd_data;

  bza_ram_1r1w #(
      .DEPTH(INFLIGHT),
      .WIDTH(RAM_W),
      .LANES(RAM_LANES)
  ) u_entry_ram (
      .clk(clk),
      .wr_en(ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_lane_en(ram_wr_lanes),
      .wr_data(ram_wr_data),
      .rd_en(ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data)
  );

  wire [PPA_W-1:0] ram_dst = ram_rd_data[0*PPA_W+:PPA_W];
  wire [PPA_W-1:0] ram_src = ram_rd_data[1*PPA_W+:PPA_W];
  wire [PPA_W-1:0] ram_lpn = ram_rd_data[2*PPA_W+:PPA_W];

  // Destination queue
  // An entry waits here for a grant after its allocation and after each
  // program failure that is retried.
  wire dest_in_valid;
  wire dest_in_ready;
  wire [USE_W-1:0] dest_count;
  wire [IDX_W-1:0] dest_in_data;
  wire dest_out_valid;
  wire dest_pop;
  wire [IDX_W-1:0] dest_head;

  bza_fifo #(
      .WIDTH(IDX_W),
      .DEPTH(INFLIGHT)
  ) u_dest_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(dest_in_valid),
      .in_ready(dest_in_ready),
      .in_data(dest_in_data),
      .out_valid(dest_out_valid),
      .out_ready(dest_pop),
      .out_data(dest_head),
      .count(dest_count)
  );

  // Completion and answer queues
  // The readies come from the queues' own fill, so no ready depends on the
  // valid of its interface. Each record carries the verdict taken as it
  // arrived, so a stray that waits while its entry moves on stays a stray.
  // A completion also carries its entry's shard, which keeps the shard
  // lookup off the path from the queue head to the entry RAM address.
  reg [INFLIGHT-1:0] cpl_due;
  reg [INFLIGHT-1:0] ans_due;
  wire cpl_in_known;
  wire cpl_head_known;
  wire [BZA_GC_SHARD_W-1:0] cpl_in_shard;
  wire [BZA_GC_SHARD_W-1:0] cpl_head_shard;
  wire [SH-1:0] ans_in_known;
  wire [SH-1:0] ans_head_known;
  wire cpl_out_valid;
  wire [1:0] cpl_count;
  wire cpl_pop;
  wire [CPL_W-1:0] cpl_head;

  bza_fifo #(
      .WIDTH(CPL_W + 1 + BZA_GC_SHARD_W),
      .DEPTH(2)
  ) u_cpl_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(fl_mv_cpl_valid),
      .in_ready(mv_fl_cpl_ready),
      .in_data({cpl_in_known, cpl_in_shard, fl_mv_cpl_tag, fl_mv_cpl_status}),
      .out_valid(cpl_out_valid),
      .out_ready(cpl_pop),
      .out_data({cpl_head_known, cpl_head_shard, cpl_head}),
      .count(cpl_count)
  );

  wire [SH-1:0] ans_out_valid;
  wire [SH-1:0] ans_pop;
  wire [SH*ANS_W-1:0] ans_head;
  wire [SH*2-1:0] ans_count;

  // Remap request queues
  wire [SH-1:0] req_in_valid;
  wire [SH-1:0] req_in_ready;
  wire [REQ_W-1:0] req_in_data;
  wire [SH-1:0] req_out_valid;
  wire [SH-1:0] req_pop;
  wire [SH*REQ_W-1:0] req_head;
  wire [SH*REQ_CNT_W-1:0] req_count;

  genvar lane;
  generate
    for (lane = 0; lane < SH; lane = lane + 1) begin : g_lane
      bza_fifo #(
          .WIDTH(ANS_W + 1),
          .DEPTH(2)
      ) u_ans_queue (
          .clk(clk),
          .rst_n(rst_n),
          .in_valid(remap_rsp_valid[lane]),
          .in_ready(remap_rsp_ready[lane]),
          .in_data({
            ans_in_known[lane], remap_rsp_tag[lane*TAG_W+:TAG_W], remap_rsp_result[lane*2+:2]
          }),
          .out_valid(ans_out_valid[lane]),
          .out_ready(ans_pop[lane]),
          .out_data({ans_head_known[lane], ans_head[lane*ANS_W+:ANS_W]}),
          .count(ans_count[lane*2+:2])
      );

      bza_fifo #(
          .WIDTH(REQ_W),
          .DEPTH(REQ_DEPTH)
      ) u_req_queue (
          .clk(clk),
          .rst_n(rst_n),
          .in_valid(req_in_valid[lane]),
          .in_ready(req_in_ready[lane]),
          .in_data(req_in_data),
          .out_valid(req_out_valid[lane]),
          .out_ready(req_pop[lane]),
          .out_data(req_head[lane*REQ_W+:REQ_W]),
          .count(req_count[lane*REQ_CNT_W+:REQ_CNT_W])
      );

      // Start no request after the freeze
      bza_gc_out_stage u_req_out (
          .clk(clk),
          .rst_n(rst_n),
          .cr_frozen(cr_frozen),
          .src_valid(req_out_valid[lane]),
          .src_take(req_pop[lane]),
          .out_valid(remap_req_valid[lane]),
          .out_ready(remap_req_ready[lane])
      );

      assign {remap_req_tag[lane*TAG_W+:TAG_W],
              remap_req_lpn[lane*PPA_W+:PPA_W],
              remap_req_src_ppa[lane*PPA_W+:PPA_W],
              remap_req_dst_ppa[lane*PPA_W+:PPA_W]} = req_head[lane*REQ_W+:REQ_W];
    end
  endgenerate

  // Table request queue
  reg tbq_push;
  reg [TBQ_W-1:0] tbq_push_data;
  wire tbq_out_valid;
  wire tbq_in_ready;
  wire tbq_pop;
  wire [TBQ_W-1:0] tbq_head;
  wire [TBQ_CNT_W-1:0] tbq_count;
  reg tb_waiting;

  bza_fifo #(
      .WIDTH(TBQ_W),
      .DEPTH(TBQ_DEPTH)
  ) u_table_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(tbq_push),
      .in_ready(tbq_in_ready),
      .in_data(tbq_push_data),
      .out_valid(tbq_out_valid),
      .out_ready(tbq_pop),
      .out_data(tbq_head),
      .count(tbq_count)
  );

  // Send one table request at a time
  assign mv_tb_valid = tbq_out_valid && !tb_waiting;
  assign {mv_tb_op, mv_tb_sb, mv_tb_arg} = tbq_head;
  assign mv_tb_state = BZA_GC_ABSENT;
  assign mv_tb_expect = BZA_GC_ANY_STATE;
  assign tbq_pop = mv_tb_valid && tb_mv_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tb_waiting <= 1'b0;
    end else if (tbq_pop) begin
      tb_waiting <= 1'b1;
    end else if (tb_mv_rsp_valid) begin
      tb_waiting <= 1'b0;
    end
  end

  // Event stage 0: pick a completion or an answer
  reg [SOURCES-1:0] last_pick;
  reg [SOURCES-1:0] pick;
  wire [SOURCES-1:0] eligible;
  wire [SH-1:0] answer_known;
  wire [SH-1:0] answer_slot;
  wire [(SH+1)*IDX_W-1:0] index_chain;

  reg e1_valid;
  reg e1_is_cpl;
  reg [TAG_W-1:0] e1_tag;
  reg [BZA_GC_SHARD_W-1:0] e1_lane;
  reg [BZA_GC_FSTAT_W-1:0] e1_status;
  reg [1:0] e1_result;
  reg e1_known;
  reg e1_retry;
  reg e1_slot;
  reg e1_push_req;
  reg e1_push_tbq;

  wire [TAG_W-1:0] cpl_tag = cpl_head[CPL_W-1-:TAG_W];
  wire [BZA_GC_FSTAT_W-1:0] cpl_status = cpl_head[BZA_GC_FSTAT_W-1:0];

  // Check a tag against the entries
  function automatic in_range(input [TAG_W-1:0] tag);
    in_range = ({{(32 - TAG_W) {1'b0}}, tag} < INFLIGHT);
  endfunction

  wire [IDX_W-1:0] cpl_index = cpl_tag[IDX_W-1:0];
  // Take the verdict of the arrival alone
  // A known record's entry still waits for it at the pop, which the mover
  // proof shows, so no entry state is read on the RAM address path.
  wire cpl_known = cpl_head_known;
  wire cpl_pass = (cpl_status == BZA_GC_FST_PASS);
  wire [BZA_GC_SHARD_W-1:0] cpl_shard = cpl_head_shard;
  wire cpl_slot = ent_slot[cpl_index];

  // Gather the picked index as a one-hot multiplexer
  // The pick is one-hot, so the read address needs no priority chain.
  assign index_chain[0+:IDX_W] = {IDX_W{pick[0]}} & cpl_index;

  // Count the queue room left after stage 1
  wire [REQ_CNT_W:0] cpl_req_fill = {1'b0, req_count[cpl_shard*REQ_CNT_W+:REQ_CNT_W]} +
      {{REQ_CNT_W{1'b0}}, (e1_push_req && (e1_lane == cpl_shard))};
  wire req_room = (cpl_req_fill < REQ_DEPTH[REQ_CNT_W:0]);
  wire [TBQ_CNT_W:0] tbq_fill = {1'b0, tbq_count} + {{TBQ_CNT_W{1'b0}}, e1_push_tbq};
  wire tbq_room = (tbq_fill < TBQ_DEPTH[TBQ_CNT_W:0]);

  // A tag in stage 1 waits, so its state change is seen first
  assign eligible[0] = cpl_out_valid && !(e1_valid && e1_tag == cpl_tag) &&
      (!cpl_known || cr_frozen || (cpl_pass ? req_room : tbq_room));

  genvar source;
  generate
    for (source = 0; source < SH; source = source + 1) begin : g_answer
      wire [TAG_W-1:0] ans_tag = ans_head[source*ANS_W+2+:TAG_W];
      wire [1:0] ans_result = ans_head[source*ANS_W+:2];
      wire [IDX_W-1:0] ans_index = ans_tag[IDX_W-1:0];
      wire ans_known = ans_head_known[source];
      wire ans_needs_table = (ans_result != BZA_GC_LANDED) && (ans_result != BZA_GC_DROPPED);
      assign answer_known[source] = ans_known;
      assign answer_slot[source] = ent_slot[ans_index];
      assign index_chain[(source+1)*IDX_W+:IDX_W] = index_chain[source*IDX_W+:IDX_W] |
          ({IDX_W{pick[1+source]}} & ans_index);
      assign eligible[1+source] = ans_out_valid[source] && !(e1_valid && e1_tag == ans_tag) &&
          (!ans_known || cr_frozen || !ans_needs_table || tbq_room);
    end
  endgenerate

  // Pick the first eligible source after the last one
  wire [SOURCES-1:0] above_last = ~((last_pick << 1) - 1'b1);
  wire [SOURCES-1:0] eligible_above = eligible & above_last;
  wire [SOURCES-1:0] pick_from = (eligible_above != {SOURCES{1'b0}}) ? eligible_above : eligible;

  always @(*) begin
    pick = pick_from & (~pick_from + 1'b1);
  end

  wire event_take = (eligible != {SOURCES{1'b0}});
  wire [SH-1:0] pick_answer = pick[SOURCES-1:1];

  assign cpl_pop = pick[0];
  assign ans_pop = pick_answer;

  // Choose the picked record
  reg [TAG_W-1:0] pick_tag;
  reg [BZA_GC_SHARD_W-1:0] pick_lane;
  reg [1:0] pick_result;

  always @(*) begin
    pick_tag = cpl_tag;
    pick_lane = {BZA_GC_SHARD_W{1'b0}};
    pick_result = 2'd0;
    for (source_index = 0; source_index < SH; source_index = source_index + 1) begin
      if (pick_answer[source_index]) begin
        pick_tag = ans_head[source_index*ANS_W+2+:TAG_W];
        pick_lane = source_index[BZA_GC_SHARD_W-1:0];
        pick_result = ans_head[source_index*ANS_W+:2];
      end
    end
  end

  // Select the known, retry and slot bits computed per source
  // Looking the entry up again by the picked tag would put a second entry
  // multiplexer behind the arbiter on the stage's critical path.
  wire [IDX_W-1:0] pick_index = index_chain[SH*IDX_W+:IDX_W];
  wire pick_known = pick[0] ? cpl_known : ((pick_answer & answer_known) != {SH{1'b0}});
  wire pick_fail = pick[0] && !cpl_pass && (cpl_status != BZA_GC_FST_READ_FAIL);
  wire pick_retry = pick_fail && cpl_known && (ent_fails[cpl_index] < cr_copy_retry);
  wire pick_slot = pick[0] ? cpl_slot : ((pick_answer & answer_slot) != {SH{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_pick <= {{(SOURCES - 1) {1'b0}}, 1'b1};
    end else if (event_take) begin
      last_pick <= pick;
    end
  end

  // Read the entry for the event
  // Events own the read port, and the copy stage reads in the free cycles.
  // The enable comes from the queue valids alone to keep the pick off it. A
  // read that no stage takes is harmless, because the data is used only in
  // the cycle after an event or a copy read.
  wire copy_read;
  assign ram_rd_en   = cpl_out_valid || (ans_out_valid != {SH{1'b0}}) || dest_out_valid;
  assign ram_rd_addr = event_take ? pick_index : dest_head;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e1_valid <= 1'b0;
      e1_is_cpl <= 1'b0;
      e1_tag <= {TAG_W{1'b0}};
      e1_lane <= {BZA_GC_SHARD_W{1'b0}};
      e1_status <= {BZA_GC_FSTAT_W{1'b0}};
      e1_result <= 2'd0;
      e1_known <= 1'b0;
      e1_retry <= 1'b0;
      e1_slot <= 1'b0;
      e1_push_req <= 1'b0;
      e1_push_tbq <= 1'b0;
    end else begin
      e1_valid <= event_take && !cr_frozen;
      e1_is_cpl <= pick[0];
      e1_tag <= pick_tag;
      e1_lane <= pick[0] ? cpl_shard : pick_lane;
      e1_status <= cpl_status;
      e1_result <= pick_result;
      e1_known <= pick_known;
      e1_retry <= pick_retry && !cr_frozen;
      e1_slot <= pick_slot;
      e1_push_req <= event_take && !cr_frozen && pick[0] && pick_known && cpl_pass;
      e1_push_tbq <= event_take && !cr_frozen && pick_known &&
          (pick[0] ? !cpl_pass : (pick_result != BZA_GC_LANDED && pick_result != BZA_GC_DROPPED));
    end
  end

  // Event stage 1: act on the entry
  wire [IDX_W-1:0] e1_index = e1_tag[IDX_W-1:0];
  wire e1_read_fail = e1_is_cpl && (e1_status == BZA_GC_FST_READ_FAIL);
  wire e1_prog_fail = e1_is_cpl && (e1_status != BZA_GC_FST_PASS) && !e1_read_fail;
  wire e1_landed = !e1_is_cpl && (e1_result == BZA_GC_LANDED);
  wire e1_dropped = !e1_is_cpl && (e1_result == BZA_GC_DROPPED);
  wire e1_error = !e1_is_cpl && !e1_landed && !e1_dropped;
  wire e1_act = e1_valid && e1_known;
  wire e1_free = e1_act && (e1_is_cpl ? (e1_read_fail || (e1_prog_fail && !e1_retry)) : 1'b1);

  assign req_in_valid = {SH{e1_push_req}} & (({{(SH - 1) {1'b0}}, 1'b1}) << e1_lane);
  assign req_in_data  = {e1_tag, ram_lpn, ram_src, ram_dst};

  always @(*) begin
    tbq_push = e1_push_tbq;
    tbq_push_data = {BZA_GC_OP_ADD, ram_dst[PPA_W-1-:BZA_GC_SB_W], {BZA_GC_ARG_W{1'b1}}};
    if (e1_prog_fail) begin
      tbq_push_data = {BZA_GC_OP_RETIRE, ram_dst[PPA_W-1-:BZA_GC_SB_W], ram_dst};
    end
  end

  // Free entries and requeue retries
  assign free_in_valid = init_busy || e1_free;
  assign free_in_data  = init_busy ? init_index[IDX_W-1:0] : e1_index;

  // Errors
  reg err_valid;
  reg [BZA_GC_ERR_W-1:0] err_code;
  reg [BZA_GC_INFO_W-1:0] err_info;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid <= 1'b0;
      err_code  <= {BZA_GC_ERR_W{1'b0}};
      err_info  <= {BZA_GC_INFO_W{1'b0}};
    end else begin
      err_valid <= 1'b0;
      if (e1_valid && !e1_known) begin
        err_valid <= 1'b1;
        if (e1_is_cpl) begin
          err_code <= BZA_GC_E_UNKNOWN_FTAG;
          err_info <= {{(BZA_GC_INFO_W - TAG_W) {1'b0}}, e1_tag};
        end else begin
          err_code <= BZA_GC_E_UNKNOWN_RTAG;
          err_info <= {{(BZA_GC_INFO_W - TAG_W - BZA_GC_SHARD_W) {1'b0}}, e1_lane, e1_tag};
        end
      end else if (e1_act && e1_read_fail) begin
        err_valid <= 1'b1;
        err_code  <= BZA_GC_E_COPY_READ_FAIL;
        err_info  <= ram_src;
      end else if (e1_act && e1_prog_fail && !e1_retry) begin
        err_valid <= 1'b1;
        err_code  <= BZA_GC_E_COPY_RETRY;
        err_info  <= ram_src;
      end else if (e1_act && e1_error) begin
        err_valid <= 1'b1;
        err_code  <= BZA_GC_E_REMAP_ERROR;
        err_info  <= ram_src;
      end
    end
  end

  assign mv_err_valid = err_valid;
  assign mv_err_code  = err_code;
  assign mv_err_info  = err_info;

  // Copy stage: read the source of the next entry in the destination queue
  reg cp_read;
  reg cp_valid;
  reg [IDX_W-1:0] cp_index;
  reg [PPA_W-1:0] cp_src;

  reg out_valid;
  reg [TAG_W-1:0] out_tag;
  reg [PPA_W-1:0] out_src;
  reg [PPA_W-1:0] out_dst;

  wire grant_take = grant_valid && grant_ready;

  // Read when the stage will be empty and no event holds the port
  assign copy_read = dest_out_valid && !event_take && !cp_read && (!cp_valid || grant_take) &&
      !cr_frozen;
  assign dest_pop = copy_read;

  assign grant_ready = cp_valid && (!out_valid || fl_mv_ready) && !cr_frozen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cp_read  <= 1'b0;
      cp_valid <= 1'b0;
      cp_index <= {IDX_W{1'b0}};
      cp_src   <= {PPA_W{1'b0}};
    end else begin
      cp_read <= copy_read;
      if (copy_read) begin
        cp_index <= dest_head;
      end
      if (cp_read) begin
        cp_valid <= 1'b1;
        cp_src   <= ram_src;
      end else if (grant_take) begin
        cp_valid <= 1'b0;
      end
    end
  end

  // Hold the COPY until the flash port takes it
  // The port can still hold it in its command slice, and the entry waits for
  // a completion only once the port reports the fcmd transfer.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_tag   <= {TAG_W{1'b0}};
      out_src   <= {PPA_W{1'b0}};
      out_dst   <= {PPA_W{1'b0}};
    end else begin
      if (grant_take) begin
        out_valid <= 1'b1;
        out_tag   <= {{(TAG_W - IDX_W) {1'b0}}, cp_index};
        out_src   <= cp_src;
        out_dst   <= grant_ppa;
      end else if (fl_mv_ready) begin
        out_valid <= 1'b0;
      end
    end
  end

  assign mv_fl_valid = out_valid;
  assign mv_fl_tag   = out_tag;
  assign mv_fl_src   = out_src;
  assign mv_fl_dst   = out_dst;

  // Take a valid MU when the write port and the destination queue are free
  wire use_room = ({{(BZA_GC_INFLIGHT_W - USE_W) {1'b0}}, in_use} < cr_max_inflight);
  assign mv_sc_ready = !init_busy && free_out_valid && use_room && !cr_frozen && !grant_take &&
      !e1_retry;
  wire alloc = sc_mv_valid && mv_sc_ready;
  assign free_pop = alloc;

  assign dest_in_valid = alloc || e1_retry;
  assign dest_in_data = e1_retry ? e1_index : free_head;

  // Write the entry RAM
  always @(*) begin
    ram_wr_en = grant_take || alloc;
    ram_wr_addr = grant_take ? cp_index : free_head;
    ram_wr_lanes = grant_take ? LANE_DST : LANE_SRC_LPN;
    ram_wr_data = {sc_mv_lpn, sc_mv_src, grant_ppa};
  end

  // Update the entry state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (entry = 0; entry < INFLIGHT; entry = entry + 1) begin
        ent_shard[entry] <= {BZA_GC_SHARD_W{1'b0}};
        ent_slot[entry]  <= 1'b0;
        ent_fails[entry] <= {BZA_GC_RETRY_W{1'b0}};
      end
      in_use <= {USE_W{1'b0}};
    end else begin
      if (alloc) begin
        ent_shard[free_head] <= sc_mv_shard;
        ent_slot[free_head]  <= sc_mv_slot;
        ent_fails[free_head] <= {BZA_GC_RETRY_W{1'b0}};
      end
      if (e1_retry) begin
        ent_fails[e1_index] <= ent_fails[e1_index] + 1'b1;
      end
      case ({
        alloc, e1_free
      })
        2'b10:   in_use <= in_use + 1'b1;
        2'b01:   in_use <= in_use - 1'b1;
        default: in_use <= in_use;
      endcase
    end
  end

  assign mv_in_use = {{(BZA_GC_INFLIGHT_W - USE_W) {1'b0}}, in_use};

  // Judge completions and answers at the port
  // A completion is the entry's own only once its COPY has passed fcmd, and
  // an answer only once its request has been taken by that shard.
  wire [IDX_W-1:0] cpl_in_index = fl_mv_cpl_tag[IDX_W-1:0];
  wire cpl_in_take = fl_mv_cpl_valid && mv_fl_cpl_ready;
  wire [IDX_W-1:0] sent_index = fl_mv_sent_tag[IDX_W-1:0];

  assign cpl_in_known = in_range(fl_mv_cpl_tag) && cpl_due[cpl_in_index];
  assign cpl_in_shard = ent_shard[cpl_in_index];

  generate
    for (source = 0; source < SH; source = source + 1) begin : g_arrival
      wire [TAG_W-1:0] rsp_tag = remap_rsp_tag[source*TAG_W+:TAG_W];
      wire [IDX_W-1:0] rsp_index = rsp_tag[IDX_W-1:0];
      wire rsp_in_range = in_range(rsp_tag);
      assign ans_in_known[source] = rsp_in_range && ans_due[rsp_index] &&
          (ent_shard[rsp_index] == source[BZA_GC_SHARD_W-1:0]);
    end
  endgenerate

  // Set a flag when the command leaves, clear it at its own event
  integer lane_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_due <= {INFLIGHT{1'b0}};
      ans_due <= {INFLIGHT{1'b0}};
    end else begin
      if (cpl_in_take && cpl_in_known) begin
        cpl_due[cpl_in_index] <= 1'b0;
      end
      if (fl_mv_sent_valid) begin
        cpl_due[sent_index] <= 1'b1;
      end
      for (lane_index = 0; lane_index < SH; lane_index = lane_index + 1) begin
        if (remap_rsp_valid[lane_index] && remap_rsp_ready[lane_index] &&
            ans_in_known[lane_index]) begin
          ans_due[remap_rsp_tag[lane_index*TAG_W+:IDX_W]] <= 1'b0;
        end
        if (remap_req_valid[lane_index] && remap_req_ready[lane_index]) begin
          ans_due[remap_req_tag[lane_index*TAG_W+:IDX_W]] <= 1'b1;
        end
      end
    end
  end

  // Victim events
  assign mv_alloc_valid = alloc;
  assign mv_alloc_slot = sc_mv_slot;
  assign mv_free_valid = e1_free;
  assign mv_free_slot = e1_slot;
  assign mv_landed_valid = e1_act && e1_landed;
  assign mv_landed_slot = e1_slot;

  // Counter events
  assign mv_evt_copy = fl_mv_sent_valid;
  assign mv_evt_landed = e1_act && e1_landed;
  assign mv_evt_dropped = e1_act && e1_dropped;
  assign mv_evt_remap_error = e1_act && e1_error;
  assign mv_evt_program_fail = e1_act && e1_prog_fail;
  assign mv_evt_read_fail = e1_act && e1_read_fail;

  // Queue status and table answers, read only by the checker
  // Every push is guarded by the room checks above, and the table answers
  // of ADD and RETIRE need no action. A sent tag is always one of the
  // mover's own, so its bits above the index are zero.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_status = free_in_ready ^ dest_in_ready ^ tbq_in_ready ^ (^req_in_ready) ^
      (^fl_mv_sent_tag) ^
      (^free_count) ^ (^dest_count) ^ (^cpl_count) ^ (^ans_count) ^ tb_mv_rsp_ok ^
      (^tb_mv_rsp_state) ^ (^tb_mv_rsp_count);
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
