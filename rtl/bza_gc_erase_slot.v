// Bzura-GC victim slot

module bza_gc_erase_slot (
    clk,
    rst_n,
    cr_settle,
    cr_rescan_limit,
    floors_ok,
    take_valid,
    take_sb,
    start_grant,
    done_valid,
    done_ok,
    alloc_valid,
    free_valid,
    landed_valid,
    rel_source_s1,
    rel_sb_s1,
    req_valid,
    req_op,
    req_state,
    req_expect,
    req_grant,
    rsp_valid,
    rsp_ok,
    rsp_state,
    rsp_count,
    wq_request,
    wq_grant,
    phase,
    sb,
    evt_rescan,
    evt_stuck
);

  `include "bza_gc_params.vh"
  `include "bza_gc_defs.vh"

  localparam integer SH = BZA_GC_SHARDS;
  localparam integer SB_W = BZA_GC_SB_W;
  localparam integer CNT_W = BZA_GC_CNT_W;
  localparam integer ST_W = BZA_GC_STATE_W;
  localparam integer OP_W = BZA_GC_OP_W;
  localparam integer FLIGHT_W = BZA_GC_INFLIGHT_W;
  localparam integer SETTLE_W = BZA_GC_SETTLE_W;
  localparam integer RESCAN_W = BZA_GC_RESCAN_W;
  localparam integer READ_GAP_W = 6;
  localparam [READ_GAP_W-1:0] READ_GAP_LAST = {READ_GAP_W{1'b1}};
  localparam [7:0] EXPECT_VICTIM = 8'd1 << BZA_GC_VICTIM;

  // Slot phases
  localparam [3:0] P_FREE = 4'd0;
  localparam [3:0] P_START = 4'd1;
  localparam [3:0] P_SCAN = 4'd2;
  localparam [3:0] P_DRAIN = 4'd3;
  localparam [3:0] P_FINISH = 4'd4;
  localparam [3:0] P_SETTLE = 4'd5;
  localparam [3:0] P_FLOORS = 4'd6;
  localparam [3:0] P_ERASING = 4'd7;
  localparam [3:0] P_PUSH = 4'd8;
  localparam [3:0] P_STUCK = 4'd9;

  input wire clk;
  input wire rst_n;
  input wire [SETTLE_W-1:0] cr_settle;
  input wire [RESCAN_W-1:0] cr_rescan_limit;
  input wire floors_ok;

  // Victim and scan
  input wire take_valid;
  input wire [SB_W-1:0] take_sb;
  input wire start_grant;
  input wire done_valid;
  input wire done_ok;

  // Mover events and releases
  input wire alloc_valid;
  input wire free_valid;
  input wire landed_valid;
  input wire [SH-1:0] rel_source_s1;
  input wire [SH*SB_W-1:0] rel_sb_s1;

  // Table requests
  output wire req_valid;
  output wire [OP_W-1:0] req_op;
  output wire [ST_W-1:0] req_state;
  output wire [7:0] req_expect;
  input wire req_grant;
  input wire rsp_valid;
  input wire rsp_ok;
  input wire [ST_W-1:0] rsp_state;
  input wire [CNT_W-1:0] rsp_count;

  // Erase-wait entry
  output wire wq_request;
  input wire wq_grant;

  // Status and events
  output wire [3:0] phase;
  output wire [SB_W-1:0] sb;
  output wire evt_rescan;
  output wire evt_stuck;

  reg [3:0] phase_q;
  reg [SB_W-1:0] sb_q;
  reg [RESCAN_W-1:0] rescans;
  reg scan_ok;
  reg [FLIGHT_W-1:0] inflight;
  reg [CNT_W-1:0] balance;
  reg req_q;
  reg wait_q;
  reg [SETTLE_W-1:0] settle_timer;
  reg [READ_GAP_W-1:0] read_gap;
  reg final_read;

  wire in_use = (phase_q != P_FREE);

  // Count GC_SOURCE releases into this superblock
  reg [2:0] source_hits;
  integer lane;

  always @* begin
    source_hits = 3'd0;
    for (lane = 0; lane < SH; lane = lane + 1) begin
      if (rel_source_s1[lane] && (rel_sb_s1[lane*SB_W+:SB_W] == sb_q)) begin
        source_hits = source_hits + 3'd1;
      end
    end
  end

  // Track copies in flight and the answer balance
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight <= {FLIGHT_W{1'b0}};
      balance  <= {CNT_W{1'b0}};
    end else if (take_valid) begin
      inflight <= {FLIGHT_W{1'b0}};
      balance  <= {CNT_W{1'b0}};
    end else if (in_use) begin
      inflight <= inflight + {{(FLIGHT_W - 1) {1'b0}}, alloc_valid} -
          {{(FLIGHT_W - 1) {1'b0}}, free_valid};
      balance <= balance + {{(CNT_W - 1) {1'b0}}, landed_valid} -
          {{(CNT_W - 3) {1'b0}}, source_hits};
    end
  end

  // Decode the answers
  wire rsp_here = rsp_valid && wait_q;
  wire count_zero = (rsp_count == {CNT_W{1'b0}});
  wire count_below = rsp_count[CNT_W-1];
  wire still_victim = (rsp_state == BZA_GC_VICTIM);
  wire drained = (inflight == {FLIGHT_W{1'b0}});
  wire matched = balance[CNT_W-1] || (balance == {CNT_W{1'b0}});
  wire rescan_left = (rescans < cr_rescan_limit);
  wire settle_end = (settle_timer >= cr_settle);
  wire settle_read = !req_q && !wait_q && (settle_end || (read_gap == READ_GAP_LAST));

  // Decide where a count above 0 goes once settling is over
  wire retry = ((phase_q == P_DRAIN) && !scan_ok && drained && matched) ||
      ((phase_q == P_SETTLE) && rsp_here && still_victim && !count_below && !count_zero &&
       final_read);

  assign evt_rescan = retry && rescan_left;
  assign evt_stuck  = (phase_q == P_STUCK) && rsp_here && rsp_ok;

  // Step the slot
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= P_FREE;
      rescans <= {RESCAN_W{1'b0}};
      scan_ok <= 1'b0;
      req_q <= 1'b0;
      wait_q <= 1'b0;
      settle_timer <= {SETTLE_W{1'b0}};
      read_gap <= {READ_GAP_W{1'b0}};
      final_read <= 1'b0;
    end else if (take_valid) begin
      phase_q <= P_START;
      rescans <= {RESCAN_W{1'b0}};
      scan_ok <= 1'b0;
      req_q   <= 1'b0;
      wait_q  <= 1'b0;
    end else begin

      // Hand the request over
      if (req_grant) begin
        req_q  <= 1'b0;
        wait_q <= 1'b1;
      end
      if (rsp_here) begin
        wait_q <= 1'b0;
      end

      // Run the settle timer and its reads
      if (phase_q == P_SETTLE) begin
        if (!settle_end) begin
          settle_timer <= settle_timer + 1'b1;
        end
        if (settle_read) begin
          req_q <= 1'b1;
          final_read <= settle_end;
          read_gap <= {READ_GAP_W{1'b0}};
        end else if (read_gap != READ_GAP_LAST) begin
          read_gap <= read_gap + 1'b1;
        end
      end

      if (retry) begin
        if (rescan_left) begin
          phase_q <= P_START;
          rescans <= rescans + 1'b1;
        end else begin
          phase_q <= P_STUCK;
          req_q   <= 1'b1;
        end
      end else begin
        case (phase_q)
          P_START: begin
            if (start_grant) begin
              phase_q <= P_SCAN;
            end
          end
          P_SCAN: begin
            if (done_valid) begin
              phase_q <= P_DRAIN;
              scan_ok <= done_ok;
            end
          end
          P_DRAIN: begin
            if (scan_ok && drained && matched) begin
              phase_q <= P_FINISH;
              req_q   <= 1'b1;
            end
          end
          P_FINISH, P_SETTLE: begin
            if (rsp_here) begin
              if (!still_victim) begin
                phase_q <= P_FREE;
              end else if (count_below) begin
                phase_q <= P_STUCK;
                req_q   <= 1'b1;
              end else if (count_zero) begin
                phase_q <= P_FLOORS;
              end else if (phase_q == P_FINISH) begin
                phase_q <= P_SETTLE;
                settle_timer <= {SETTLE_W{1'b0}};
                read_gap <= {READ_GAP_W{1'b0}};
              end
            end
          end
          P_FLOORS: begin
            if (floors_ok) begin
              phase_q <= P_ERASING;
              req_q   <= 1'b1;
            end
          end
          P_ERASING: begin
            if (rsp_here) begin
              phase_q <= rsp_ok ? P_PUSH : P_FREE;
            end
          end
          P_PUSH: begin
            if (wq_grant) begin
              phase_q <= P_FREE;
            end
          end
          P_STUCK: begin
            if (rsp_here) begin
              phase_q <= P_FREE;
            end
          end
          default: begin
            phase_q <= P_FREE;
          end
        endcase
      end
    end
  end

  always @(posedge clk) begin
    if (take_valid) begin
      sb_q <= take_sb;
    end
  end

  // Form the request
  wire asks_read = (phase_q == P_FINISH) || (phase_q == P_SETTLE);

  assign req_valid = req_q;
  assign req_op = asks_read ? BZA_GC_OP_READ : BZA_GC_OP_SET;
  assign req_state = (phase_q == P_ERASING) ? BZA_GC_ERASING : BZA_GC_STUCK;
  assign req_expect = EXPECT_VICTIM;

  assign wq_request = (phase_q == P_PUSH);
  assign phase = phase_q;
  assign sb = sb_q;

endmodule
