// Bzura-GC summary scanner

module bza_gc_scan (
    clk,
    rst_n,
    cr_frozen,
    cr_sb_pages,
    cr_p2l_buf,
    cr_l2p_base,
    er_sc_valid,
    er_sc_sb,
    er_sc_slot,
    sc_er_ready,
    sc_done_valid,
    sc_done_slot,
    sc_done_ok,
    er_idle,
    cr_recount_valid,
    cr_recount_sb,
    sc_recount_ready,
    sc_recount_done,
    sc_recount_ok,
    sc_recount_count,
    sc_busy,
    sc_fl_valid,
    sc_fl_sb,
    fl_sc_ready,
    fl_sc_cpl_valid,
    fl_sc_cpl_status,
    sc_sum_valid,
    sc_sum_addr,
    sc_sum_slot,
    ax_sum_ready,
    ax_sum_rvalid,
    ax_sum_rslot,
    ax_sum_rdata,
    ax_sum_rerr,
    ax_sum_rlast,
    sc_flt_valid,
    sc_flt_addr,
    sc_flt_slot,
    ax_flt_ready,
    ax_flt_rvalid,
    ax_flt_rslot,
    ax_flt_rdata,
    ax_flt_rerr,
    sc_mv_valid,
    sc_mv_src,
    sc_mv_lpn,
    sc_mv_shard,
    sc_mv_slot,
    mv_sc_ready,
    sc_err_valid,
    sc_err_code,
    sc_err_info,
    sc_evt_valid_mu
);

  `include "bza_gc_params.vh"
  `include "bza_gc_defs.vh"

  localparam integer SH = BZA_GC_SHARDS;
  localparam integer ADDR_W = BZA_GC_AXI_ADDR_W;
  localparam integer PAGE_SHIFT = 12;
  localparam integer HIGH_W = ADDR_W - PAGE_SHIFT;
  localparam integer LANES = BZA_GC_AXI_DATA_W / BZA_GC_LPN_W;
  localparam integer LANE_W = 2;
  localparam integer SUM_SLOTS = BZA_GC_SUM_BURSTS;
  localparam integer FLT_SLOTS = BZA_GC_FILTERS;
  localparam integer BEAT_W = 3;
  localparam integer BURST_SHIFT = BEAT_W + LANE_W;
  localparam integer BURST_W = BZA_GC_OFF_W - BURST_SHIFT;
  localparam integer NBURST_W = BZA_GC_PAGES_W - BURST_SHIFT;
  localparam integer TAG_W = BURST_W + BEAT_W;
  localparam integer BEAT_DEPTH = SUM_SLOTS * BZA_GC_SUM_BEATS;
  localparam integer BEAT_CNT_W = $clog2(BEAT_DEPTH + 1);
  localparam integer LOCAL_W = BZA_GC_LPN_W - 2;
  localparam integer MV_DEPTH = FLT_SLOTS;
  localparam integer MV_CNT_W = $clog2(MV_DEPTH + 1);
  localparam integer MV_BITS = BZA_GC_OFF_W + LOCAL_W + BZA_GC_SHARD_W;

  localparam integer BEAT_ROOM = BEAT_DEPTH - BZA_GC_SUM_BEATS;

  // Scan states
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_LOAD = 3'd1;
  localparam [2:0] ST_WAIT = 3'd2;
  localparam [2:0] ST_READ = 3'd3;
  localparam [2:0] ST_DONE = 3'd4;

  input wire clk;
  input wire rst_n;
  input wire cr_frozen;

  input wire [BZA_GC_PAGES_W-1:0] cr_sb_pages;
  input wire [ADDR_W-1:0] cr_p2l_buf;
  input wire [SH*ADDR_W-1:0] cr_l2p_base;

  // Scan start and end
  input wire er_sc_valid;
  input wire [BZA_GC_SB_W-1:0] er_sc_sb;
  input wire er_sc_slot;
  output wire sc_er_ready;
  output wire sc_done_valid;
  output wire sc_done_slot;
  output wire sc_done_ok;

  // Recount
  input wire er_idle;
  input wire cr_recount_valid;
  input wire [BZA_GC_SB_W-1:0] cr_recount_sb;
  output wire sc_recount_ready;
  output wire sc_recount_done;
  output wire sc_recount_ok;
  output wire [BZA_GC_PAGES_W-1:0] sc_recount_count;
  output wire sc_busy;

  // Flash port
  output wire sc_fl_valid;
  output wire [BZA_GC_SB_W-1:0] sc_fl_sb;
  input wire fl_sc_ready;
  input wire fl_sc_cpl_valid;
  input wire [BZA_GC_FSTAT_W-1:0] fl_sc_cpl_status;

  // Summary reads
  output wire sc_sum_valid;
  output wire [ADDR_W-1:0] sc_sum_addr;
  output wire [BZA_GC_SUM_SLOT_W-1:0] sc_sum_slot;
  input wire ax_sum_ready;
  input wire ax_sum_rvalid;
  input wire [BZA_GC_SUM_SLOT_W-1:0] ax_sum_rslot;
  input wire [BZA_GC_AXI_DATA_W-1:0] ax_sum_rdata;
  input wire ax_sum_rerr;
  input wire ax_sum_rlast;

  // Filter reads
  output wire sc_flt_valid;
  output wire [ADDR_W-1:0] sc_flt_addr;
  output wire [BZA_GC_FLT_SLOT_W-1:0] sc_flt_slot;
  input wire ax_flt_ready;
  input wire ax_flt_rvalid;
  input wire [BZA_GC_FLT_SLOT_W-1:0] ax_flt_rslot;
  input wire [BZA_GC_AXI_DATA_W-1:0] ax_flt_rdata;
  input wire ax_flt_rerr;

  // Valid MUs to the mover
  output wire sc_mv_valid;
  output wire [BZA_GC_PPA_W-1:0] sc_mv_src;
  output wire [BZA_GC_LPN_W-1:0] sc_mv_lpn;
  output wire [BZA_GC_SHARD_W-1:0] sc_mv_shard;
  output wire sc_mv_slot;
  input wire mv_sc_ready;

  // Errors and events
  output wire sc_err_valid;
  output wire [BZA_GC_ERR_W-1:0] sc_err_code;
  output wire [BZA_GC_INFO_W-1:0] sc_err_info;
  output wire sc_evt_valid_mu;

  integer i;

  // Enable the start ports after reset
  reg run_en;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_en <= 1'b0;
    end else begin
      run_en <= 1'b1;
    end
  end

  // Scan control registers
  reg [2:0] state;
  reg count_only;
  reg [BZA_GC_SB_W-1:0] scan_sb;
  reg scan_slot;
  reg [NBURST_W-1:0] scan_bursts;
  reg scan_abort;
  reg scan_ok;
  reg fl_valid_q;
  reg [BZA_GC_PAGES_W-1:0] valid_count;

  wire idle = state == ST_IDLE;
  wire reading = state == ST_READ;

  assign sc_er_ready = run_en && idle && !cr_frozen;
  assign sc_recount_ready = run_en && idle && !cr_frozen && er_idle && !er_sc_valid;

  wire start_scan = er_sc_valid && sc_er_ready;
  wire start_recount = cr_recount_valid && sc_recount_ready;
  wire load_taken = fl_valid_q && fl_sc_ready;
  wire load_done = (state == ST_WAIT) && fl_sc_cpl_valid && !cr_frozen;
  wire load_pass = load_done && (fl_sc_cpl_status == BZA_GC_FST_PASS);
  wire load_fail = load_done && (fl_sc_cpl_status != BZA_GC_FST_PASS);

  // Summary slot table
  reg [SUM_SLOTS-1:0] sum_busy;
  reg [SUM_SLOTS-1:0] sum_failed;
  reg [BURST_W-1:0] sum_burst[0:SUM_SLOTS-1];
  reg [BEAT_W-1:0] sum_beat[0:SUM_SLOTS-1];
  reg [NBURST_W-1:0] sum_next;
  reg [BEAT_CNT_W-1:0] beat_used;
  reg sum_valid_q;
  reg [ADDR_W-1:0] sum_addr_q;
  reg [BZA_GC_SUM_SLOT_W-1:0] sum_slot_q;

  // Pick a free summary slot
  reg [BZA_GC_SUM_SLOT_W-1:0] sum_free;
  always @(*) begin
    sum_free = {BZA_GC_SUM_SLOT_W{1'b0}};
    for (i = SUM_SLOTS - 1; i >= 0; i = i - 1) begin
      if (!sum_busy[i]) begin
        sum_free = i[BZA_GC_SUM_SLOT_W-1:0];
      end
    end
  end

  wire sum_load_en = !sum_valid_q || ax_sum_ready;
  wire sum_issue = reading && !scan_abort && !cr_frozen && sum_load_en &&
      (sum_next != scan_bursts) && !(&sum_busy) && (beat_used <= BEAT_ROOM[BEAT_CNT_W-1:0]);
  wire [HIGH_W-1:0] sum_high = cr_p2l_buf[ADDR_W-1:PAGE_SHIFT] +
      {{(HIGH_W - BURST_W + 5) {1'b0}}, sum_next[BURST_W-1:5]};

  // Summary beat arrival
  wire sum_beat_in = ax_sum_rvalid && sum_busy[ax_sum_rslot];
  wire sum_push = sum_beat_in && !ax_sum_rerr && !scan_abort && !cr_frozen;
  wire sum_err_new = sum_beat_in && ax_sum_rerr && !sum_failed[ax_sum_rslot] && !cr_frozen;
  wire [TAG_W-1:0] sum_tag = {sum_burst[ax_sum_rslot], sum_beat[ax_sum_rslot]};

  // Beat queue
  // Room for every beat of every burst in flight is reserved at issue,
  // because R beats are never held back.
  wire beat_data_ready;
  wire beat_tag_ready;
  wire beat_valid;
  wire beat_tag_valid;
  wire beat_pop;
  wire [BZA_GC_AXI_DATA_W-1:0] beat_data;
  wire [TAG_W-1:0] beat_tag;
  wire [BEAT_CNT_W-1:0] beat_count;
  wire [BEAT_CNT_W-1:0] beat_tag_count;

  bza_fifo #(
      .WIDTH(BZA_GC_AXI_DATA_W),
      .DEPTH(BEAT_DEPTH)
  ) u_beat_data (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(sum_push),
      .in_ready(beat_data_ready),
      .in_data(ax_sum_rdata),
      .out_valid(beat_valid),
      .out_ready(beat_pop),
      .out_data(beat_data),
      .count(beat_count)
  );

  bza_fifo #(
      .WIDTH(TAG_W),
      .DEPTH(BEAT_DEPTH)
  ) u_beat_tag (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(sum_push),
      .in_ready(beat_tag_ready),
      .in_data(sum_tag),
      .out_valid(beat_tag_valid),
      .out_ready(beat_pop),
      .out_data(beat_tag),
      .count(beat_tag_count)
  );

  // Summary request register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_valid_q <= 1'b0;
      sum_addr_q  <= {ADDR_W{1'b0}};
      sum_slot_q  <= {BZA_GC_SUM_SLOT_W{1'b0}};
    end else if (sum_load_en) begin
      sum_valid_q <= sum_issue;
      if (sum_issue) begin
        sum_addr_q <= {sum_high, sum_next[4:0], 7'd0};
        sum_slot_q <= sum_free;
      end
    end
  end

  assign sc_sum_valid = sum_valid_q;
  assign sc_sum_addr  = sum_addr_q;
  assign sc_sum_slot  = sum_slot_q;

  // Summary slot state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_busy   <= {SUM_SLOTS{1'b0}};
      sum_failed <= {SUM_SLOTS{1'b0}};
      for (i = 0; i < SUM_SLOTS; i = i + 1) begin
        sum_burst[i] <= {BURST_W{1'b0}};
        sum_beat[i]  <= {BEAT_W{1'b0}};
      end
    end else begin
      if (sum_beat_in) begin
        sum_beat[ax_sum_rslot] <= sum_beat[ax_sum_rslot] + 1'b1;
        if (ax_sum_rlast) begin
          sum_busy[ax_sum_rslot] <= 1'b0;
        end
        if (ax_sum_rerr) begin
          sum_failed[ax_sum_rslot] <= 1'b1;
        end
      end
      if (sum_issue) begin
        sum_busy[sum_free]   <= 1'b1;
        sum_failed[sum_free] <= 1'b0;
        sum_burst[sum_free]  <= sum_next[BURST_W-1:0];
        sum_beat[sum_free]   <= {BEAT_W{1'b0}};
      end
    end
  end

  // Beat queue occupancy, reserved and held
  wire beat_release = sum_beat_in && !sum_push;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_used <= {BEAT_CNT_W{1'b0}};
    end else begin
      beat_used <= beat_used + (sum_issue ? BZA_GC_SUM_BEATS[BEAT_CNT_W-1:0] : {BEAT_CNT_W{1'b0}}) -
          {{(BEAT_CNT_W - 1) {1'b0}}, beat_release} - {{(BEAT_CNT_W - 1) {1'b0}}, beat_pop};
    end
  end

  // Pick the next entry of the head beat
  // Empty entries are skipped, and the head is popped with its last live
  // entry, so a beat takes one cycle per live entry and at least one.
  reg [ LANES-1:0] beat_taken;
  reg [ LANES-1:0] lane_live;
  reg [LANE_W-1:0] lane_pick;
  reg [ LANES-1:0] lane_mask;

  always @(*) begin
    for (i = 0; i < LANES; i = i + 1) begin
      lane_live[i] = (beat_data[i*BZA_GC_LPN_W+:BZA_GC_LPN_W] != BZA_GC_NONE) && !beat_taken[i];
    end
    lane_pick = {LANE_W{1'b0}};
    for (i = LANES - 1; i >= 0; i = i - 1) begin
      if (lane_live[i]) begin
        lane_pick = i[LANE_W-1:0];
      end
    end
    lane_mask = {LANES{1'b0}};
    lane_mask[lane_pick] = 1'b1;
  end

  reg ent_valid_s1;
  reg [BZA_GC_LPN_W-1:0] ent_lpn_s1;
  reg [BZA_GC_OFF_W-1:0] ent_off_s1;

  wire lane_any = |lane_live;
  wire lane_last = !(|(lane_live & ~lane_mask));
  wire flt_issue;
  wire ent_ready_s2;
  wire ent_ready = !ent_valid_s1 || ent_ready_s2;
  wire ent_load = beat_valid && lane_any && ent_ready && !scan_abort;

  assign beat_pop = beat_valid && (scan_abort || !lane_any || (ent_load && lane_last));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_taken <= {LANES{1'b0}};
    end else if (beat_pop) begin
      beat_taken <= {LANES{1'b0}};
    end else if (ent_load) begin
      beat_taken <= beat_taken | lane_mask;
    end
  end

  // Entry register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_valid_s1 <= 1'b0;
      ent_lpn_s1   <= {BZA_GC_LPN_W{1'b0}};
      ent_off_s1   <= {BZA_GC_OFF_W{1'b0}};
    end else if (scan_abort) begin
      ent_valid_s1 <= 1'b0;
    end else if (ent_ready) begin
      ent_valid_s1 <= ent_load;
      if (ent_load) begin
        ent_lpn_s1 <= beat_data[lane_pick*BZA_GC_LPN_W+:BZA_GC_LPN_W];
        ent_off_s1 <= {beat_tag, lane_pick};
      end
    end
  end

  // Filter slot table
  reg [FLT_SLOTS-1:0] flt_busy;
  reg [LOCAL_W-1:0] flt_local[0:FLT_SLOTS-1];
  reg [BZA_GC_SHARD_W-1:0] flt_shard[0:FLT_SLOTS-1];
  reg [BZA_GC_OFF_W-1:0] flt_off[0:FLT_SLOTS-1];
  reg [MV_CNT_W-1:0] mv_used;
  reg flt_valid_q;
  reg [ADDR_W-1:0] flt_addr_q;
  reg [BZA_GC_FLT_SLOT_W-1:0] flt_slot_q;

  // Pick a free filter slot
  reg [BZA_GC_FLT_SLOT_W-1:0] flt_free;
  always @(*) begin
    flt_free = {BZA_GC_FLT_SLOT_W{1'b0}};
    for (i = FLT_SLOTS - 1; i >= 0; i = i - 1) begin
      if (!flt_busy[i]) begin
        flt_free = i[BZA_GC_FLT_SLOT_W-1:0];
      end
    end
  end

  // Split the LPN and pick its shard's table
  wire [BZA_GC_SHARD_W-1:0] ent_shard = ent_lpn_s1[6:5];
  wire [LOCAL_W-1:0] ent_local = {ent_lpn_s1[BZA_GC_LPN_W-1:7], ent_lpn_s1[4:0]};
  wire [HIGH_W-1:0] ent_base = cr_l2p_base[ent_shard*ADDR_W+PAGE_SHIFT+:HIGH_W];

  // Address stage
  // The base is added to the LPN one cycle after the shard's base is picked,
  // because the pick and the 28-bit add together leave no margin at the clock.
  reg ent_valid_s2;
  reg [HIGH_W-1:0] ent_base_s2;
  reg [LOCAL_W-1:0] ent_local_s2;
  reg [BZA_GC_SHARD_W-1:0] ent_shard_s2;
  reg [BZA_GC_OFF_W-1:0] ent_off_s2;

  assign ent_ready_s2 = !ent_valid_s2 || flt_issue;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_valid_s2 <= 1'b0;
    end else if (scan_abort) begin
      ent_valid_s2 <= 1'b0;
    end else if (ent_ready_s2) begin
      ent_valid_s2 <= ent_valid_s1;
    end
  end

  always @(posedge clk) begin
    if (ent_ready_s2 && ent_valid_s1) begin
      ent_base_s2  <= ent_base;
      ent_local_s2 <= ent_local;
      ent_shard_s2 <= ent_shard;
      ent_off_s2   <= ent_off_s1;
    end
  end

  // Find the L2P entry
  wire [HIGH_W-1:0] ent_high = ent_base_s2 +
      {{(HIGH_W - LOCAL_W + 10) {1'b0}}, ent_local_s2[LOCAL_W-1:10]};

  // Issue a filter read
  // Each read reserves a place in the mover queue for its result.
  wire flt_load_en = !flt_valid_q || ax_flt_ready;

  assign flt_issue = ent_valid_s2 && !scan_abort && !cr_frozen && flt_load_en &&
      (mv_used != MV_DEPTH[MV_CNT_W-1:0]) && !(&flt_busy);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flt_valid_q <= 1'b0;
      flt_addr_q  <= {ADDR_W{1'b0}};
      flt_slot_q  <= {BZA_GC_FLT_SLOT_W{1'b0}};
    end else if (flt_load_en) begin
      flt_valid_q <= flt_issue;
      if (flt_issue) begin
        flt_addr_q <= {ent_high, ent_local_s2[9:2], 4'd0};
        flt_slot_q <= flt_free;
      end
    end
  end

  assign sc_flt_valid = flt_valid_q;
  assign sc_flt_addr  = flt_addr_q;
  assign sc_flt_slot  = flt_slot_q;

  reg flt_hit;
  reg [LOCAL_W-1:0] flt_hit_local;
  reg [BZA_GC_SHARD_W-1:0] flt_hit_shard;
  reg [BZA_GC_OFF_W-1:0] flt_hit_off;

  // Look up the returned slot
  // The table is read through a decoded mux, so slot numbers 12 to 15 find
  // nothing instead of reading past its end.
  always @(*) begin
    flt_hit = 1'b0;
    flt_hit_local = {LOCAL_W{1'b0}};
    flt_hit_shard = {BZA_GC_SHARD_W{1'b0}};
    flt_hit_off = {BZA_GC_OFF_W{1'b0}};
    for (i = 0; i < FLT_SLOTS; i = i + 1) begin
      if (ax_flt_rslot == i[BZA_GC_FLT_SLOT_W-1:0]) begin
        flt_hit = flt_busy[i];
        flt_hit_local = flt_local[i];
        flt_hit_shard = flt_shard[i];
        flt_hit_off = flt_off[i];
      end
    end
  end

  wire flt_beat_in = ax_flt_rvalid && flt_hit;
  wire [BZA_GC_LPN_W-1:0] flt_lane = ax_flt_rdata[flt_hit_local[LANE_W-1:0]*BZA_GC_PPA_W+:BZA_GC_PPA_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flt_busy <= {FLT_SLOTS{1'b0}};
    end else begin
      if (flt_beat_in) begin
        flt_busy[ax_flt_rslot] <= 1'b0;
      end
      if (flt_issue) begin
        flt_busy[flt_free] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (flt_issue) begin
      flt_local[flt_free] <= ent_local_s2;
      flt_shard[flt_free] <= ent_shard_s2;
      flt_off[flt_free]   <= ent_off_s2;
    end
  end

  // Result register
  reg res_valid_r1;
  reg res_err_r1;
  reg [BZA_GC_PPA_W-1:0] res_word_r1;
  reg [LOCAL_W-1:0] res_local_r1;
  reg [BZA_GC_SHARD_W-1:0] res_shard_r1;
  reg [BZA_GC_OFF_W-1:0] res_off_r1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_valid_r1 <= 1'b0;
      res_err_r1   <= 1'b0;
    end else begin
      res_valid_r1 <= flt_beat_in;
      res_err_r1   <= ax_flt_rerr;
    end
  end

  always @(posedge clk) begin
    if (flt_beat_in) begin
      res_word_r1  <= flt_lane;
      res_local_r1 <= flt_hit_local;
      res_shard_r1 <= flt_hit_shard;
      res_off_r1   <= flt_hit_off;
    end
  end

  // Compare with the MU's own PPA
  wire res_match = res_word_r1 == {scan_sb, res_off_r1};
  wire res_keep = res_valid_r1 && !res_err_r1 && res_match && !cr_frozen;
  wire res_err_new = res_valid_r1 && res_err_r1 && !cr_frozen;
  wire mv_push = res_keep && !count_only;
  wire [BZA_GC_LPN_W-1:0] res_lpn = {res_local_r1[LOCAL_W-1:5], res_shard_r1, res_local_r1[4:0]};

  // Mover queue
  wire mv_in_ready;
  wire mv_out_valid;
  wire mv_pop = mv_out_valid && mv_sc_ready;
  wire [MV_BITS-1:0] mv_head;
  wire [MV_CNT_W-1:0] mv_count;

  bza_fifo #(
      .WIDTH(MV_BITS),
      .DEPTH(MV_DEPTH)
  ) u_mv_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(mv_push),
      .in_ready(mv_in_ready),
      .in_data({res_off_r1, res_local_r1, res_shard_r1}),
      .out_valid(mv_out_valid),
      .out_ready(mv_sc_ready),
      .out_data(mv_head),
      .count(mv_count)
  );

  assign sc_mv_valid = mv_out_valid;
  assign sc_mv_src   = {scan_sb, mv_head[MV_BITS-1-:BZA_GC_OFF_W]};
  assign sc_mv_lpn   = {2'b00, mv_head[BZA_GC_SHARD_W+:LOCAL_W]};
  assign sc_mv_shard = mv_head[BZA_GC_SHARD_W-1:0];
  assign sc_mv_slot  = scan_slot;

  // Mover queue reservations
  wire mv_release = res_valid_r1 && !mv_push;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mv_used <= {MV_CNT_W{1'b0}};
    end else begin
      mv_used <= mv_used + {{(MV_CNT_W - 1) {1'b0}}, flt_issue} -
          {{(MV_CNT_W - 1) {1'b0}}, mv_release} - {{(MV_CNT_W - 1) {1'b0}}, mv_pop};
    end
  end

  // Summary error detail
  // The burst address is formed one cycle after the beat, which keeps the
  // summary and filter errors two cycles behind their beats and so never in
  // one cycle.
  reg sum_err_s1;
  reg [BURST_W-1:0] sum_err_burst_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_err_s1 <= 1'b0;
      sum_err_burst_s1 <= {BURST_W{1'b0}};
    end else begin
      sum_err_s1 <= sum_err_new;
      if (sum_err_new) begin
        sum_err_burst_s1 <= sum_burst[ax_sum_rslot];
      end
    end
  end

  wire [19:0] sum_err_high = cr_p2l_buf[31:PAGE_SHIFT] + {10'd0, sum_err_burst_s1[BURST_W-1:5]};

  // Error register
  reg err_valid_q;
  reg [BZA_GC_ERR_W-1:0] err_code_q;
  reg [BZA_GC_INFO_W-1:0] err_info_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid_q <= 1'b0;
      err_code_q  <= {BZA_GC_ERR_W{1'b0}};
      err_info_q  <= {BZA_GC_INFO_W{1'b0}};
    end else begin
      err_valid_q <= load_fail || sum_err_s1 || res_err_new;
      if (sum_err_s1) begin
        err_code_q <= BZA_GC_E_AXI_READ;
        err_info_q <= {sum_err_high, sum_err_burst_s1[4:0], 7'd0};
      end else if (res_err_new) begin
        err_code_q <= BZA_GC_E_AXI_READ;
        err_info_q <= res_lpn;
      end else if (load_fail) begin
        err_code_q <= BZA_GC_E_P2L_FAIL;
        err_info_q <= {{(BZA_GC_INFO_W - BZA_GC_SB_W) {1'b0}}, scan_sb};
      end
    end
  end

  assign sc_err_valid = err_valid_q;
  assign sc_err_code  = err_code_q;
  assign sc_err_info  = err_info_q;

  // Valid MU event
  reg evt_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_valid_q <= 1'b0;
    end else begin
      evt_valid_q <= res_keep;
    end
  end

  assign sc_evt_valid_mu = evt_valid_q;

  // End of the scan
  // Every reservation is back, so no read, beat or valid MU is left.
  wire read_end = reading && !cr_frozen && (scan_abort || (sum_next == scan_bursts)) &&
      (beat_used == {BEAT_CNT_W{1'b0}}) && (mv_used == {MV_CNT_W{1'b0}}) &&
      !ent_valid_s1 && !ent_valid_s2 && !sum_err_s1;

  // Scan state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      count_only <= 1'b0;
      scan_sb <= {BZA_GC_SB_W{1'b0}};
      scan_slot <= 1'b0;
      scan_bursts <= {NBURST_W{1'b0}};
      scan_abort <= 1'b0;
      scan_ok <= 1'b0;
      fl_valid_q <= 1'b0;
      sum_next <= {NBURST_W{1'b0}};
      valid_count <= {BZA_GC_PAGES_W{1'b0}};
    end else begin
      case (state)
        ST_IDLE: begin
          if (start_scan || start_recount) begin
            state <= ST_LOAD;
            count_only <= !start_scan;
            scan_sb <= start_scan ? er_sc_sb : cr_recount_sb;
            scan_slot <= start_scan ? er_sc_slot : 1'b0;
            scan_bursts <= cr_sb_pages[BZA_GC_PAGES_W-1:BURST_SHIFT];
            scan_abort <= 1'b0;
            scan_ok <= 1'b1;
            fl_valid_q <= 1'b1;
            sum_next <= {NBURST_W{1'b0}};
            valid_count <= {BZA_GC_PAGES_W{1'b0}};
          end
        end
        ST_LOAD: begin
          if (load_taken) begin
            state <= ST_WAIT;
            fl_valid_q <= 1'b0;
          end
        end
        ST_WAIT: begin
          if (load_pass) begin
            state <= ST_READ;
          end else if (load_fail) begin
            state   <= ST_DONE;
            scan_ok <= 1'b0;
          end
        end
        ST_READ: begin
          if (sum_issue) begin
            sum_next <= sum_next + 1'b1;
          end
          if (sum_err_new) begin
            scan_abort <= 1'b1;
            scan_ok <= 1'b0;
          end
          if (res_keep && count_only) begin
            valid_count <= valid_count + 1'b1;
          end
          if (read_end) begin
            state <= ST_DONE;
          end
        end
        default: begin
          state <= ST_IDLE;
        end
      endcase
    end
  end

  assign sc_fl_valid = fl_valid_q;
  assign sc_fl_sb = scan_sb;
  assign sc_busy = !idle;

  // End pulses
  wire end_pulse = (state == ST_DONE) && !cr_frozen;

  assign sc_done_valid = end_pulse && !count_only;
  assign sc_done_slot = scan_slot;
  assign sc_done_ok = scan_ok;
  assign sc_recount_done = end_pulse && count_only;
  assign sc_recount_ok = scan_ok;
  assign sc_recount_count = valid_count;

  // Checker-only status
  // The queues cannot overflow because their room is reserved before each
  // read, so their readies and the tag queue's own flags are not used.
  wire unused_status = beat_data_ready ^ beat_tag_ready ^ beat_tag_valid ^ mv_in_ready ^
      (^beat_count) ^ (^beat_tag_count) ^ (^mv_count);

endmodule
