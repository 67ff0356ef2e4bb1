// Bzura-GC valid-count table

module bza_gc_table (
    clk,
    rst_n,
    cr_hold,
    rel_valid,
    rel_ppa,
    rel_reason,
    rel_ready,
    seal_valid,
    seal_sb,
    seal_count,
    seal_ready,
    bad_ready,
    bad_valid,
    bad_ppa,
    se_tb_valid,
    se_tb_op,
    se_tb_sb,
    se_tb_state,
    se_tb_expect,
    se_tb_arg,
    tb_se_ready,
    tb_se_rsp_valid,
    tb_se_rsp_ok,
    tb_se_rsp_state,
    tb_se_rsp_count,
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
    er_tb_valid,
    er_tb_op,
    er_tb_sb,
    er_tb_state,
    er_tb_expect,
    er_tb_arg,
    tb_er_ready,
    tb_er_rsp_valid,
    tb_er_rsp_ok,
    tb_er_rsp_state,
    tb_er_rsp_count,
    cr_tb_valid,
    cr_tb_op,
    cr_tb_sb,
    cr_tb_state,
    cr_tb_expect,
    cr_tb_arg,
    tb_cr_ready,
    tb_cr_rsp_valid,
    tb_cr_rsp_ok,
    tb_cr_rsp_state,
    tb_cr_rsp_count,
    se_rd_valid,
    se_rd_row,
    tb_se_rd_ready,
    tb_se_rd_data_valid,
    tb_se_rd_data,
    tb_init_done,
    tb_free_count,
    tb_free_push_valid,
    tb_free_push_sb,
    tb_err_valid,
    tb_err_code,
    tb_err_info,
    tb_evt_release,
    tb_evt_seal
);

  `include "bza_gc_params.vh"
  `include "bza_gc_defs.vh"

  parameter integer SBS = BZA_GC_SBS;

  localparam integer SH = BZA_GC_SHARDS;
  localparam integer SB_W = BZA_GC_SB_W;
  localparam integer PPA_W = BZA_GC_PPA_W;
  localparam integer CNT_W = BZA_GC_CNT_W;
  localparam integer ST_W = BZA_GC_STATE_W;
  localparam integer ENTRY_W = BZA_GC_ENTRY_W;
  localparam integer LANES = BZA_GC_LANES;
  localparam integer LANE_W = BZA_GC_LANE_W;
  localparam integer ROW_BITS = BZA_GC_ROW_BITS;
  localparam integer ARG_W = BZA_GC_ARG_W;
  localparam integer OP_W = BZA_GC_OP_W;
  localparam integer ERR_W = BZA_GC_ERR_W;
  localparam integer INFO_W = BZA_GC_INFO_W;
  localparam integer FREE_W = BZA_GC_FREE_CNT_W;
  localparam integer ROWS = SBS / LANES;
  localparam integer ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam integer REL_W = PPA_W + 3;

  // Update sources in arbitration order
  localparam integer CLIENTS = 4;
  localparam integer SRC_SEAL = SH;
  localparam integer SRC_CLIENT = SH + 1;
  localparam integer SOURCES = SH + 1 + CLIENTS;
  localparam [1:0] CLIENT_SE = 2'd0;
  localparam [1:0] CLIENT_MV = 2'd1;
  localparam [1:0] CLIENT_ER = 2'd2;
  localparam [1:0] CLIENT_CR = 2'd3;

  // Error queue room
  // Up to four updates (stages 0 to 3) can still push an entry after the
  // level is sampled, so choosing stops with fewer than four entries free.
  localparam integer ERRQ_DEPTH = 8;
  localparam integer ERRQ_LEVEL_W = $clog2(ERRQ_DEPTH + 1);
  localparam integer ERRQ_ROOM = ERRQ_DEPTH - 4;
  localparam [ERRQ_LEVEL_W-1:0] ERRQ_CHOOSE_MAX = ERRQ_ROOM[ERRQ_LEVEL_W-1:0];

  localparam integer LAST_ROW_INDEX = ROWS - 1;
  localparam [ROW_W-1:0] LAST_ROW = LAST_ROW_INDEX[ROW_W-1:0];
  localparam [CNT_W-1:0] MINUS_ONE = {CNT_W{1'b1}};
  localparam [ERR_W-1:0] NO_ERROR = {ERR_W{1'b0}};

  input wire clk;
  input wire rst_n;
  input wire cr_hold;

  // Release inputs
  input wire [SH-1:0] rel_valid;
  input wire [SH*PPA_W-1:0] rel_ppa;
  input wire [SH*3-1:0] rel_reason;
  output wire [SH-1:0] rel_ready;

  // Seal input
  input wire seal_valid;
  input wire [SB_W-1:0] seal_sb;
  input wire [BZA_GC_PAGES_W-1:0] seal_count;
  output wire seal_ready;

  // Bad-page output
  input wire bad_ready;
  output wire bad_valid;
  output wire [PPA_W-1:0] bad_ppa;

  // Selector requests
  input wire se_tb_valid;
  input wire [OP_W-1:0] se_tb_op;
  input wire [SB_W-1:0] se_tb_sb;
  input wire [ST_W-1:0] se_tb_state;
  input wire [7:0] se_tb_expect;
  input wire [ARG_W-1:0] se_tb_arg;
  output wire tb_se_ready;
  output wire tb_se_rsp_valid;
  output wire tb_se_rsp_ok;
  output wire [ST_W-1:0] tb_se_rsp_state;
  output wire [CNT_W-1:0] tb_se_rsp_count;

  // Mover requests
  input wire mv_tb_valid;
  input wire [OP_W-1:0] mv_tb_op;
  input wire [SB_W-1:0] mv_tb_sb;
  input wire [ST_W-1:0] mv_tb_state;
  input wire [7:0] mv_tb_expect;
  input wire [ARG_W-1:0] mv_tb_arg;
  output wire tb_mv_ready;
  output wire tb_mv_rsp_valid;
  output wire tb_mv_rsp_ok;
  output wire [ST_W-1:0] tb_mv_rsp_state;
  output wire [CNT_W-1:0] tb_mv_rsp_count;

  // Erase control requests
  input wire er_tb_valid;
  input wire [OP_W-1:0] er_tb_op;
  input wire [SB_W-1:0] er_tb_sb;
  input wire [ST_W-1:0] er_tb_state;
  input wire [7:0] er_tb_expect;
  input wire [ARG_W-1:0] er_tb_arg;
  output wire tb_er_ready;
  output wire tb_er_rsp_valid;
  output wire tb_er_rsp_ok;
  output wire [ST_W-1:0] tb_er_rsp_state;
  output wire [CNT_W-1:0] tb_er_rsp_count;

  // Firmware requests
  input wire cr_tb_valid;
  input wire [OP_W-1:0] cr_tb_op;
  input wire [SB_W-1:0] cr_tb_sb;
  input wire [ST_W-1:0] cr_tb_state;
  input wire [7:0] cr_tb_expect;
  input wire [ARG_W-1:0] cr_tb_arg;
  output wire tb_cr_ready;
  output wire tb_cr_rsp_valid;
  output wire tb_cr_rsp_ok;
  output wire [ST_W-1:0] tb_cr_rsp_state;
  output wire [CNT_W-1:0] tb_cr_rsp_count;

  // Selection reads
  input wire se_rd_valid;
  input wire [SB_W-3:0] se_rd_row;
  output wire tb_se_rd_ready;
  output wire tb_se_rd_data_valid;
  output wire [ROW_BITS-1:0] tb_se_rd_data;

  // Status, errors and events
  output wire tb_init_done;
  output wire [FREE_W-1:0] tb_free_count;
  output wire tb_free_push_valid;
  output wire [SB_W-1:0] tb_free_push_sb;
  output wire tb_err_valid;
  output wire [ERR_W-1:0] tb_err_code;
  output wire [INFO_W-1:0] tb_err_info;
  output wire [SH-1:0] tb_evt_release;
  output wire tb_evt_seal;

  // Reset sweep
  reg sweep_active;
  reg [ROW_W-1:0] sweep_row;
  reg init_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_active <= 1'b1;
      sweep_row <= {ROW_W{1'b0}};
      init_done <= 1'b0;
    end else if (sweep_active) begin
      sweep_row <= sweep_row + 1'b1;
      if (sweep_row == LAST_ROW) begin
        sweep_active <= 1'b0;
        init_done <= 1'b1;
      end
    end
  end

  assign tb_init_done = init_done;

  // Release FIFOs
  wire [SH-1:0] rel_fifo_ready;
  wire [SH-1:0] rel_head_valid;
  wire [SH-1:0] rel_head_retired;
  wire [SH*PPA_W-1:0] rel_head_ppa;
  wire [SH-1:0] rel_pop;

  genvar shard;
  generate
    for (shard = 0; shard < SH; shard = shard + 1) begin : g_rel
      wire [REL_W-1:0] head;

      /* verilator lint_off UNUSEDSIGNAL */
      // The release FIFOs report their fill through rel_ready alone.
      wire [3:0] level;
      /* verilator lint_on UNUSEDSIGNAL */

      bza_fifo #(
          .WIDTH(REL_W),
          .DEPTH(BZA_GC_REL_DEPTH)
      ) u_rel_fifo (
          .clk(clk),
          .rst_n(rst_n),
          .in_valid(rel_valid[shard] && rel_ready[shard]),
          .in_ready(rel_fifo_ready[shard]),
          .in_data({rel_ppa[shard*PPA_W+:PPA_W], rel_reason[shard*3+:3]}),
          .out_valid(rel_head_valid[shard]),
          .out_ready(rel_pop[shard]),
          .out_data(head),
          .count(level)
      );

      assign rel_ready[shard] = rel_fifo_ready[shard] && !cr_hold && init_done;
      assign rel_head_ppa[shard*PPA_W+:PPA_W] = head[REL_W-1-:PPA_W];
      assign rel_head_retired[shard] = (head[2:0] == BZA_GC_REL_RETIRED);
    end
  endgenerate

  // Seal register
  reg seal_held;
  reg [SB_W-1:0] seal_held_sb;
  reg [BZA_GC_PAGES_W-1:0] seal_held_count;
  wire seal_take = seal_valid && seal_ready;
  wire seal_pop;

  assign seal_ready = !seal_held && !cr_hold && init_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seal_held <= 1'b0;
    end else if (seal_take) begin
      seal_held <= 1'b1;
    end else if (seal_pop) begin
      seal_held <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (seal_take) begin
      seal_held_sb <= seal_sb;
      seal_held_count <= seal_count;
    end
  end

  // Bad-page FIFO
  wire bad_room;
  wire bad_push;
  wire [ARG_W-1:0] pick_arg;

  /* verilator lint_off UNUSEDSIGNAL */
  // Fill is seen through in_ready alone.
  wire [4:0] bad_level;
  /* verilator lint_on UNUSEDSIGNAL */

  bza_fifo #(
      .WIDTH(PPA_W),
      .DEPTH(BZA_GC_BAD_DEPTH)
  ) u_bad_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(bad_push),
      .in_ready(bad_room),
      .in_data(pick_arg),
      .out_valid(bad_valid),
      .out_ready(bad_ready),
      .out_data(bad_ppa),
      .count(bad_level)
  );

  // Gather the client ports
  wire [CLIENTS-1:0] client_valid = {cr_tb_valid, er_tb_valid, mv_tb_valid, se_tb_valid};
  wire [CLIENTS*OP_W-1:0] client_op = {cr_tb_op, er_tb_op, mv_tb_op, se_tb_op};
  wire [CLIENTS*SB_W-1:0] client_sb = {cr_tb_sb, er_tb_sb, mv_tb_sb, se_tb_sb};
  wire [CLIENTS*ST_W-1:0] client_state = {cr_tb_state, er_tb_state, mv_tb_state, se_tb_state};
  wire [CLIENTS*8-1:0] client_expect = {cr_tb_expect, er_tb_expect, mv_tb_expect, se_tb_expect};
  wire [CLIENTS*ARG_W-1:0] client_arg = {cr_tb_arg, er_tb_arg, mv_tb_arg, se_tb_arg};

  // Stage 0: ask each source
  // A RETIRED release or a RETIRE request pushes its PPA into the bad-page
  // FIFO when it is chosen, so it waits while that FIFO is full.
  wire [SOURCES-1:0] src_req;
  wire [SOURCES-1:0] grant;
  wire [CLIENTS-1:0] client_retire;
  reg se_refused;
  wire [ERRQ_LEVEL_W-1:0] errq_level;
  wire choose_en = init_done && !se_refused && (errq_level <= ERRQ_CHOOSE_MAX);

  genvar client;
  generate
    for (client = 0; client < CLIENTS; client = client + 1) begin : g_client
      assign client_retire[client] = (client_op[client*OP_W+:OP_W] == BZA_GC_OP_RETIRE);
    end
  endgenerate

  assign src_req[SH-1:0] = rel_head_valid & (~rel_head_retired | {SH{bad_room}});
  assign src_req[SRC_SEAL] = seal_held;
  assign src_req[SOURCES-1:SRC_CLIENT] = client_valid & (~client_retire | {CLIENTS{bad_room}});

  bza_gc_table_arb #(
      .SOURCES(SOURCES)
  ) u_arb (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (src_req & {SOURCES{choose_en}}),
      .grant(grant)
  );

  // The arbiter grants whenever a source asks, so the pick is known without
  // waiting for the grant.
  wire upd_pick = choose_en && (src_req != {SOURCES{1'b0}});
  wire [SH-1:0] rel_grant = grant[SH-1:0];
  wire [CLIENTS-1:0] client_grant = grant[SOURCES-1:SRC_CLIENT];

  assign rel_pop = rel_grant;
  assign seal_pop = grant[SRC_SEAL];
  assign tb_se_ready = client_grant[CLIENT_SE];
  assign tb_mv_ready = client_grant[CLIENT_MV];
  assign tb_er_ready = client_grant[CLIENT_ER];
  assign tb_cr_ready = client_grant[CLIENT_CR];

  // Select the chosen update
  reg [SB_W-1:0] pick_sb;
  reg [ARG_W-1:0] pick_arg_mux;
  reg [OP_W-1:0] pick_op;
  reg [ST_W-1:0] pick_state;
  reg [7:0] pick_expect;
  reg [1:0] pick_client;
  integer source;

  always @* begin
    pick_sb = {SB_W{1'b0}};
    pick_arg_mux = {ARG_W{1'b0}};
    pick_op = {OP_W{1'b0}};
    pick_state = {ST_W{1'b0}};
    pick_expect = 8'd0;
    pick_client = 2'd0;
    for (source = 0; source < SH; source = source + 1) begin
      if (rel_grant[source]) begin
        pick_sb = pick_sb | rel_head_ppa[source*PPA_W+PPA_W-1-:SB_W];
        pick_arg_mux = pick_arg_mux | rel_head_ppa[source*PPA_W+:PPA_W];
      end
    end
    if (seal_pop) begin
      pick_sb = pick_sb | seal_held_sb;
      pick_arg_mux = pick_arg_mux | {{(ARG_W - BZA_GC_PAGES_W) {1'b0}}, seal_held_count};
    end
    for (source = 0; source < CLIENTS; source = source + 1) begin
      if (client_grant[source]) begin
        pick_sb = pick_sb | client_sb[source*SB_W+:SB_W];
        pick_arg_mux = pick_arg_mux | client_arg[source*ARG_W+:ARG_W];
        pick_op = pick_op | client_op[source*OP_W+:OP_W];
        pick_state = pick_state | client_state[source*ST_W+:ST_W];
        pick_expect = pick_expect | client_expect[source*8+:8];
        pick_client = pick_client | source[1:0];
      end
    end
  end

  assign pick_arg = pick_arg_mux;
  assign bad_push = (rel_grant & rel_head_retired) != {SH{1'b0}} ||
      (client_grant & client_retire) != {CLIENTS{1'b0}};

  // Share the read port with the selector
  // A refused row read blocks the next choice, so a pass gets a row at
  // least every other cycle.
  assign tb_se_rd_ready = init_done && !upd_pick;
  wire se_grant = se_rd_valid && tb_se_rd_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      se_refused <= 1'b0;
    end else begin
      se_refused <= init_done && se_rd_valid && !tb_se_rd_ready;
    end
  end

  wire ram_rd_en = upd_pick || se_grant;
  wire [ROW_W-1:0] ram_rd_row = upd_pick ? pick_sb[LANE_W+:ROW_W] : se_rd_row[ROW_W-1:0];
  wire [ROW_BITS-1:0] ram_rd_data;

  // Stage 1 registers
  reg s1_update;
  reg s1_read;
  reg s1_rel;
  reg s1_seal;
  reg s1_client;
  reg [1:0] s1_client_id;
  reg [OP_W-1:0] s1_op;
  reg [ST_W-1:0] s1_state;
  reg [7:0] s1_expect;
  reg [SB_W-1:0] s1_sb;
  reg [ARG_W-1:0] s1_arg;
  reg [ROW_W-1:0] s1_read_row;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_update <= 1'b0;
      s1_read   <= 1'b0;
    end else begin
      s1_update <= upd_pick;
      s1_read   <= se_grant;
    end
  end

  always @(posedge clk) begin
    if (ram_rd_en) begin
      s1_rel <= (rel_grant != {SH{1'b0}});
      s1_seal <= seal_pop;
      s1_client <= (client_grant != {CLIENTS{1'b0}});
      s1_client_id <= pick_client;
      s1_op <= pick_op;
      s1_state <= pick_state;
      s1_expect <= pick_expect;
      s1_sb <= pick_sb;
      s1_arg <= pick_arg_mux;
      s1_read_row <= se_rd_row[ROW_W-1:0];
    end
  end

  // Rebuild the stage-1 row from the registered fields
  // Loading it from ram_rd_row would hang it on the read address, whose fanout
  // to every RAM tile is slow.
  wire [ROW_W-1:0] s1_row = s1_update ? s1_sb[LANE_W+:ROW_W] : s1_read_row;

  // Stage 1: turn the request into a count change
  reg [CNT_W-1:0] s1_delta;
  reg s1_absolute;

  always @* begin
    s1_delta = {CNT_W{1'b0}};
    s1_absolute = 1'b0;
    if (s1_rel) begin
      s1_delta = MINUS_ONE;
    end else if (s1_seal) begin
      s1_delta = {{(CNT_W - BZA_GC_PAGES_W) {1'b0}}, s1_arg[BZA_GC_PAGES_W-1:0]};
    end else begin
      case (s1_op)
        BZA_GC_OP_SET, BZA_GC_OP_ADD: s1_delta = s1_arg[CNT_W-1:0];
        BZA_GC_OP_WRITE: begin
          s1_delta = s1_arg[CNT_W-1:0];
          s1_absolute = 1'b1;
        end
        BZA_GC_OP_RETIRE: s1_delta = MINUS_ONE;
        default: s1_delta = {CNT_W{1'b0}};
      endcase
    end
  end

  // Stage 1: forward the writes ahead
  // The RAM is written in stage 3, so the writes of the two updates ahead in
  // stage 3 missed this row's read, and their entries replace the RAM lanes
  // here. The update in stage 2 is only flagged, and stage 2 takes its result
  // from ahead_entry in the next cycle to keep the stage-2 adder out of this
  // path.
  reg s2_update;
  reg [SB_W-1:0] s2_sb;
  wire [ENTRY_W-1:0] s2_new_entry;
  reg ahead_valid;
  reg [ROW_W-1:0] ahead_row;
  reg [LANE_W-1:0] ahead_lane;
  reg [ENTRY_W-1:0] ahead_entry;
  reg older_valid;
  reg [ROW_W-1:0] older_row;
  reg [LANE_W-1:0] older_lane;
  reg [ENTRY_W-1:0] older_entry;

  wire [ROW_W-1:0] s2_row = s2_sb[LANE_W+:ROW_W];
  wire [LANE_W-1:0] s2_lane = s2_sb[LANE_W-1:0];
  wire s2_row_hit = s2_update && (s2_row == s1_row);
  wire s1_same_entry = s2_row_hit && (s2_lane == s1_sb[LANE_W-1:0]);
  wire ahead_row_hit = ahead_valid && (ahead_row == s1_row);
  wire older_row_hit = older_valid && (older_row == s1_row);
  wire [ROW_BITS-1:0] s1_row_data;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_forward
      localparam [LANE_W-1:0] LANE_ID = lane;
      assign s1_row_data[lane*ENTRY_W+:ENTRY_W] =
          (ahead_row_hit && ahead_lane == LANE_ID) ? ahead_entry :
          (older_row_hit && older_lane == LANE_ID) ? older_entry :
          ram_rd_data[lane*ENTRY_W+:ENTRY_W];
    end
  endgenerate

  wire [ENTRY_W-1:0] s1_entry = s1_row_data[s1_sb[LANE_W-1:0]*ENTRY_W+:ENTRY_W];

  // Stage 2 registers
  reg s2_rel;
  reg s2_seal;
  reg s2_client;
  reg [1:0] s2_client_id;
  reg [OP_W-1:0] s2_op;
  reg [ST_W-1:0] s2_state;
  reg [7:0] s2_expect;
  reg [ARG_W-1:0] s2_arg;
  reg [ENTRY_W-1:0] s2_old;
  reg s2_same_entry;
  reg [CNT_W-1:0] s2_delta;
  reg s2_absolute;
  reg rd_out_valid;
  reg [ROW_BITS-1:0] rd_out_data;
  reg rd_out_patch;
  reg [LANE_W-1:0] rd_out_patch_lane;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_update <= 1'b0;
      rd_out_valid <= 1'b0;
    end else begin
      s2_update <= s1_update;
      rd_out_valid <= s1_read;
    end
  end

  always @(posedge clk) begin
    if (s1_update) begin
      s2_rel <= s1_rel;
      s2_seal <= s1_seal;
      s2_client <= s1_client;
      s2_client_id <= s1_client_id;
      s2_op <= s1_op;
      s2_state <= s1_state;
      s2_expect <= s1_expect;
      s2_sb <= s1_sb;
      s2_arg <= s1_arg;
      s2_old <= s1_entry;
      s2_same_entry <= s1_same_entry;
      s2_delta <= s1_delta;
      s2_absolute <= s1_absolute;
    end
    if (s1_read) begin
      rd_out_data <= s1_row_data;
      rd_out_patch <= s2_row_hit;
      rd_out_patch_lane <= s2_lane;
    end
  end

  // Patch the row with the write that was in stage 2 beside its read
  genvar out_lane;
  generate
    for (out_lane = 0; out_lane < LANES; out_lane = out_lane + 1) begin : g_patch
      localparam [LANE_W-1:0] LANE_ID = out_lane;
      assign tb_se_rd_data[out_lane*ENTRY_W+:ENTRY_W] =
          (rd_out_patch && rd_out_patch_lane == LANE_ID) ? ahead_entry :
          rd_out_data[out_lane*ENTRY_W+:ENTRY_W];
    end
  endgenerate

  assign tb_se_rd_data_valid = rd_out_valid;

  // Stage 2: compute the new entry
  // An update that follows one to the same entry takes that one's result.
  wire [ENTRY_W-1:0] s2_entry = s2_same_entry ? ahead_entry : s2_old;
  wire [ST_W-1:0] old_state = s2_entry[ENTRY_W-1-:ST_W];
  wire [CNT_W-1:0] old_count = s2_entry[CNT_W-1:0];
  wire [CNT_W-1:0] sum_count = old_count + s2_delta;
  wire expect_hit = s2_expect[old_state];
  wire free_clash = (s2_state == BZA_GC_FREE) &&
      (old_state == BZA_GC_FREE || old_state == BZA_GC_OPEN);
  wire old_unowned = (old_state == BZA_GC_FREE) || (old_state == BZA_GC_ABSENT) ||
      (old_state == BZA_GC_BAD);

  reg s2_ok;
  reg s2_applied;
  reg [ST_W-1:0] new_state;
  reg [ERR_W-1:0] s2_err_code;

  always @* begin
    s2_ok = 1'b1;
    s2_applied = 1'b1;
    new_state = old_state;
    s2_err_code = NO_ERROR;
    if (s2_rel) begin
      if (old_unowned) begin
        s2_err_code = BZA_GC_E_RELEASE_STATE;
      end
    end else if (s2_seal) begin
      if (old_state == BZA_GC_OPEN) begin
        new_state = BZA_GC_SEALED;
      end else begin
        s2_err_code = BZA_GC_E_SEAL_STATE;
      end
    end else begin
      case (s2_op)
        BZA_GC_OP_SET, BZA_GC_OP_WRITE: begin
          if (!expect_hit) begin
            s2_ok = 1'b0;
            s2_applied = 1'b0;
          end else if (free_clash) begin
            s2_ok = 1'b0;
            s2_applied = 1'b0;
            s2_err_code = BZA_GC_E_FREE_REFUSED;
          end else begin
            new_state = s2_state;
          end
        end
        BZA_GC_OP_ADD, BZA_GC_OP_RETIRE: ;
        BZA_GC_OP_READ: s2_applied = 1'b0;
        default: begin
          s2_ok = 1'b0;
          s2_applied = 1'b0;
        end
      endcase
    end
  end

  wire [CNT_W-1:0] new_count = !s2_applied ? old_count : s2_absolute ? s2_delta : sum_count;

  assign s2_new_entry = {new_state, new_count};

  // Hold the result for stage 3
  // These load every cycle, because every use is qualified by its valid. The
  // missing enable also stops synthesis from merging ahead_row with s3_sb,
  // whose fanout to the free-list RAM would slow the forward compare.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ahead_valid <= 1'b0;
      older_valid <= 1'b0;
    end else begin
      ahead_valid <= s2_update;
      older_valid <= ahead_valid;
    end
  end

  always @(posedge clk) begin
    ahead_row   <= s2_row;
    ahead_lane  <= s2_lane;
    ahead_entry <= s2_new_entry;
    older_row   <= ahead_row;
    older_lane  <= ahead_lane;
    older_entry <= ahead_entry;
  end

  // Stage 3: write the entry
  // The write data comes straight from registers because it fans out to every
  // RAM tile. The sweep clears whole rows, and an update writes its own lane
  // only.
  wire ram_wr_en = sweep_active || ahead_valid;
  wire [ROW_W-1:0] ram_wr_row = sweep_active ? sweep_row : ahead_row;
  wire [LANES-1:0] ram_wr_lanes = sweep_active ? {LANES{1'b1}} : ({{(LANES - 1) {1'b0}}, 1'b1} << ahead_lane);
  wire [ROW_BITS-1:0] ram_wr_data = sweep_active ? {ROW_BITS{1'b0}} : {LANES{ahead_entry}};

  bza_ram_1r1w #(
      .DEPTH(ROWS),
      .WIDTH(ROW_BITS),
      .LANES(LANES)
  ) u_ram (
      .clk(clk),
      .wr_en(ram_wr_en),
      .wr_addr(ram_wr_row),
      .wr_lane_en(ram_wr_lanes),
      .wr_data(ram_wr_data),
      .rd_en(ram_rd_en),
      .rd_addr(ram_rd_row),
      .rd_data(ram_rd_data)
  );

  // Stage 3 registers
  reg s3_update;
  reg s3_client;
  reg [1:0] s3_client_id;
  reg s3_ok;
  reg s3_applied;
  reg [ST_W-1:0] s3_old_state;
  reg [ST_W-1:0] s3_new_state;
  reg [CNT_W-1:0] s3_count;
  reg [SB_W-1:0] s3_sb;
  reg [ERR_W-1:0] s3_err_code;
  reg [INFO_W-1:0] s3_err_info;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_update <= 1'b0;
    end else begin
      s3_update <= s2_update;
    end
  end

  always @(posedge clk) begin
    if (s2_update) begin
      s3_client <= s2_client;
      s3_client_id <= s2_client_id;
      s3_ok <= s2_ok;
      s3_applied <= s2_applied;
      s3_old_state <= old_state;
      s3_new_state <= new_state;
      s3_count <= new_count;
      s3_sb <= s2_sb;
      s3_err_code <= s2_err_code;
      s3_err_info <= s2_rel ? s2_arg : {{(INFO_W - SB_W) {1'b0}}, s2_sb};
    end
  end

  // Stage 3: answer the client
  wire [CLIENTS-1:0] rsp_valid = {CLIENTS{s3_update && s3_client}} &
      ({{(CLIENTS - 1) {1'b0}}, 1'b1} << s3_client_id);

  assign tb_se_rsp_valid = rsp_valid[CLIENT_SE];
  assign tb_mv_rsp_valid = rsp_valid[CLIENT_MV];
  assign tb_er_rsp_valid = rsp_valid[CLIENT_ER];
  assign tb_cr_rsp_valid = rsp_valid[CLIENT_CR];
  assign tb_se_rsp_ok = s3_ok;
  assign tb_mv_rsp_ok = s3_ok;
  assign tb_er_rsp_ok = s3_ok;
  assign tb_cr_rsp_ok = s3_ok;
  assign tb_se_rsp_state = s3_old_state;
  assign tb_mv_rsp_state = s3_old_state;
  assign tb_er_rsp_state = s3_old_state;
  assign tb_cr_rsp_state = s3_old_state;
  assign tb_se_rsp_count = s3_count;
  assign tb_mv_rsp_count = s3_count;
  assign tb_er_rsp_count = s3_count;
  assign tb_cr_rsp_count = s3_count;

  // Stage 3: count limits
  wire count_negative = s3_count[CNT_W-1];
  wire count_positive = !count_negative && (s3_count != {CNT_W{1'b0}});
  wire limit_open = (s3_new_state == BZA_GC_OPEN) && count_positive;
  wire limit_sealed = (s3_new_state == BZA_GC_SEALED || s3_new_state == BZA_GC_VICTIM ||
      s3_new_state == BZA_GC_ERASING) && count_negative;
  wire s3_limit = s3_applied && (limit_open || limit_sealed);

  bza_gc_table_errq #(
      .DEPTH(ERRQ_DEPTH)
  ) u_errq (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(s3_update && (s3_err_code != NO_ERROR || s3_limit)),
      .push_code(s3_err_code),
      .push_info(s3_err_info),
      .push_limit(s3_limit),
      .push_sb(s3_sb),
      .level(errq_level),
      .err_valid(tb_err_valid),
      .err_code(tb_err_code),
      .err_info(tb_err_info)
  );

  // Stage 3: free pushes and the free count
  wire into_free = s3_update && (s3_new_state == BZA_GC_FREE) && (s3_old_state != BZA_GC_FREE);
  wire out_of_free = s3_update && (s3_old_state == BZA_GC_FREE) && (s3_new_state != BZA_GC_FREE);
  reg [FREE_W-1:0] free_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_count <= {FREE_W{1'b0}};
    end else if (into_free) begin
      free_count <= free_count + 1'b1;
    end else if (out_of_free) begin
      free_count <= free_count - 1'b1;
    end
  end

  assign tb_free_count = free_count;
  assign tb_free_push_valid = into_free;
  assign tb_free_push_sb = s3_sb;

  // Events
  reg [SH-1:0] evt_release;
  reg evt_seal;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_release <= {SH{1'b0}};
      evt_seal <= 1'b0;
    end else begin
      evt_release <= rel_valid & rel_ready;
      evt_seal <= seal_take;
    end
  end

  assign tb_evt_release = evt_release;
  assign tb_evt_seal = evt_seal;

endmodule
