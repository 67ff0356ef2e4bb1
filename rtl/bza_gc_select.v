// Bzura-GC victim selector

module bza_gc_select (
    clk,
    rst_n,
    cr_frozen,
    cr_enable,
    cr_force,
    cr_gc_low,
    cr_gc_high,
    cr_victim_max,
    tb_init_done,
    tb_free_count,
    se_rd_valid,
    se_rd_row,
    tb_se_rd_ready,
    tb_se_rd_data_valid,
    tb_se_rd_data,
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
    se_victim_valid,
    se_victim_sb,
    er_victim_ready,
    se_collecting,
    se_busy,
    se_evt_pass,
    se_evt_claim
);

  `include "bza_gc_params.vh"
  `include "bza_gc_defs.vh"

  parameter integer SBS = BZA_GC_SBS;

  localparam integer SB_W = BZA_GC_SB_W;
  localparam integer CNT_W = BZA_GC_CNT_W;
  localparam integer ST_W = BZA_GC_STATE_W;
  localparam integer ENTRY_W = BZA_GC_ENTRY_W;
  localparam integer LANE_W = BZA_GC_LANE_W;
  localparam integer FREE_W = BZA_GC_FREE_CNT_W;
  localparam integer ROWS = SBS / BZA_GC_LANES;
  localparam integer ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam integer IDX_W = ROW_W + LANE_W;
  localparam integer LAST_ROW_INDEX = ROWS - 1;
  localparam [ROW_W-1:0] LAST_ROW = LAST_ROW_INDEX[ROW_W-1:0];
  localparam [7:0] EXPECT_SEALED = 8'd1 << BZA_GC_SEALED;

  // Selector states
  localparam [2:0] S_IDLE = 3'd0;
  localparam [2:0] S_PASS = 3'd1;
  localparam [2:0] S_CLAIM = 3'd2;
  localparam [2:0] S_WAIT = 3'd3;
  localparam [2:0] S_OFFER = 3'd4;

  input wire clk;
  input wire rst_n;
  input wire cr_frozen;
  input wire cr_enable;
  input wire cr_force;
  input wire [FREE_W-1:0] cr_gc_low;
  input wire [FREE_W-1:0] cr_gc_high;
  input wire [BZA_GC_PAGES_W-1:0] cr_victim_max;
  input wire tb_init_done;
  input wire [FREE_W-1:0] tb_free_count;

  // Row reads
  output wire se_rd_valid;
  output wire [SB_W-3:0] se_rd_row;
  input wire tb_se_rd_ready;
  input wire tb_se_rd_data_valid;
  input wire [BZA_GC_ROW_BITS-1:0] tb_se_rd_data;

  // Claim request
  output wire se_tb_valid;
  output wire [BZA_GC_OP_W-1:0] se_tb_op;
  output wire [SB_W-1:0] se_tb_sb;
  output wire [ST_W-1:0] se_tb_state;
  output wire [7:0] se_tb_expect;
  output wire [BZA_GC_ARG_W-1:0] se_tb_arg;
  input wire tb_se_ready;
  input wire tb_se_rsp_valid;
  input wire tb_se_rsp_ok;

  /* verilator lint_off UNUSEDSIGNAL */
  // A claim needs only ok from the response.
  input wire [ST_W-1:0] tb_se_rsp_state;
  input wire [CNT_W-1:0] tb_se_rsp_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Victim handoff and status
  output wire se_victim_valid;
  output wire [SB_W-1:0] se_victim_sb;
  input wire er_victim_ready;
  output wire se_collecting;
  output wire se_busy;
  output wire se_evt_pass;
  output wire se_evt_claim;

  // Collection hysteresis
  reg collecting;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      collecting <= 1'b0;
    end else if (collecting) begin
      collecting <= tb_init_done && cr_enable && (tb_free_count < cr_gc_high);
    end else begin
      collecting <= tb_init_done && cr_enable && (tb_free_count < cr_gc_low);
    end
  end

  assign se_collecting = collecting;

  // Forced pass request
  reg force_pending;
  reg pass_forced;
  reg [2:0] state;
  wire pass_start;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      force_pending <= 1'b0;
    end else if (cr_force) begin
      force_pending <= 1'b1;
    end else if (pass_start) begin
      force_pending <= 1'b0;
    end
  end

  wire want_pass = tb_init_done && !cr_frozen && (collecting || force_pending);

  // Issue the row reads in index order
  reg [ROW_W-1:0] issue_row;
  reg issue_done;
  wire issue_take = se_rd_valid && tb_se_rd_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_row  <= {ROW_W{1'b0}};
      issue_done <= 1'b0;
    end else if (pass_start) begin
      issue_row  <= {ROW_W{1'b0}};
      issue_done <= 1'b0;
    end else if (issue_take) begin
      issue_row <= issue_row + 1'b1;
      if (issue_row == LAST_ROW) begin
        issue_done <= 1'b1;
      end
    end
  end

  reg [SB_W-3:0] rd_row_wide;

  always @* begin
    rd_row_wide = {(SB_W - 2) {1'b0}};
    rd_row_wide[ROW_W-1:0] = issue_row;
  end

  assign se_rd_valid = (state == S_PASS) && !issue_done;
  assign se_rd_row   = rd_row_wide;

  // Stage A: compare the lanes in pairs
  // A lane that is not SEALED never wins, and the higher lane of a pair wins
  // only on a strictly lower count, so ties keep the lower index.
  reg [ROW_W-1:0] ret_row;
  reg a_valid;
  reg a_last;
  reg [ROW_W-1:0] a_row;
  reg [1:0] a_found;
  reg [1:0] a_lane;
  reg [2*CNT_W-1:0] a_count;

  wire [BZA_GC_LANES-1:0] lane_sealed;
  wire [BZA_GC_LANES*CNT_W-1:0] lane_count;

  genvar lane;
  generate
    for (lane = 0; lane < BZA_GC_LANES; lane = lane + 1) begin : g_lane
      assign lane_sealed[lane] = (tb_se_rd_data[lane*ENTRY_W+CNT_W+:ST_W] == BZA_GC_SEALED);
      assign lane_count[lane*CNT_W+:CNT_W] = tb_se_rd_data[lane*ENTRY_W+:CNT_W];
    end
  endgenerate

  wire [CNT_W-1:0] count0 = lane_count[0*CNT_W+:CNT_W];
  wire [CNT_W-1:0] count1 = lane_count[1*CNT_W+:CNT_W];
  wire [CNT_W-1:0] count2 = lane_count[2*CNT_W+:CNT_W];
  wire [CNT_W-1:0] count3 = lane_count[3*CNT_W+:CNT_W];
  wire take1 = lane_sealed[1] && (!lane_sealed[0] || $signed(count1) < $signed(count0));
  wire take3 = lane_sealed[3] && (!lane_sealed[2] || $signed(count3) < $signed(count2));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ret_row <= {ROW_W{1'b0}};
      a_valid <= 1'b0;
    end else begin
      a_valid <= tb_se_rd_data_valid;
      if (pass_start) begin
        ret_row <= {ROW_W{1'b0}};
      end else if (tb_se_rd_data_valid) begin
        ret_row <= ret_row + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (tb_se_rd_data_valid) begin
      a_row   <= ret_row;
      a_last  <= (ret_row == LAST_ROW);
      a_found <= {lane_sealed[2] || lane_sealed[3], lane_sealed[0] || lane_sealed[1]};
      a_lane  <= {take3, take1};
      a_count <= {take3 ? count3 : count2, take1 ? count1 : count0};
    end
  end

  // Stage B: compare the two pairs
  reg b_valid;
  reg b_last;
  reg b_found;
  reg [IDX_W-1:0] b_index;
  reg [CNT_W-1:0] b_count;

  wire [CNT_W-1:0] pair0_count = a_count[0+:CNT_W];
  wire [CNT_W-1:0] pair1_count = a_count[CNT_W+:CNT_W];
  wire take_pair1 = a_found[1] && (!a_found[0] || $signed(pair1_count) < $signed(pair0_count));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid <= 1'b0;
    end else begin
      b_valid <= a_valid;
    end
  end

  always @(posedge clk) begin
    if (a_valid) begin
      b_last  <= a_last;
      b_found <= a_found != 2'b00;
      b_index <= take_pair1 ? {a_row, 1'b1, a_lane[1]} : {a_row, 1'b0, a_lane[0]};
      b_count <= take_pair1 ? pair1_count : pair0_count;
    end
  end

  // Stage C: keep the best of the pass
  // Rows arrive in index order, so a later row replaces the best only on a
  // strictly lower count.
  reg best_found;
  reg [IDX_W-1:0] best_index;
  reg [CNT_W-1:0] best_count;
  reg pass_end;
  wire take_row = b_valid && b_found && (!best_found || $signed(b_count) < $signed(best_count));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      best_found <= 1'b0;
      pass_end   <= 1'b0;
    end else begin
      pass_end <= b_valid && b_last;
      if (pass_start) begin
        best_found <= 1'b0;
      end else if (take_row) begin
        best_found <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (take_row) begin
      best_index <= b_index;
      best_count <= b_count;
    end
  end

  // Claim only a result within VICTIM_MAX_VALID
  wire [CNT_W-1:0] victim_limit = {{(CNT_W - BZA_GC_PAGES_W) {1'b0}}, cr_victim_max};
  wire best_eligible = best_found && ($signed(best_count) <= $signed(victim_limit));
  wire claim_allowed = !cr_frozen && (collecting || pass_forced);

  // Selector state
  reg [IDX_W-1:0] victim_index;
  reg evt_pass;
  reg evt_claim;

  assign pass_start = want_pass && (
      state == S_IDLE ||
      (state == S_PASS && pass_end && !(best_eligible && claim_allowed)) ||
      (state == S_WAIT && tb_se_rsp_valid && !tb_se_rsp_ok) ||
      (state == S_OFFER && er_victim_ready));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= S_IDLE;
      pass_forced <= 1'b0;
      evt_pass <= 1'b0;
      evt_claim <= 1'b0;
    end else begin
      evt_pass  <= (state == S_PASS) && pass_end;
      evt_claim <= (state == S_WAIT) && tb_se_rsp_valid && tb_se_rsp_ok;
      if (pass_start) begin
        state <= S_PASS;
        pass_forced <= force_pending;
      end else begin
        case (state)
          S_PASS: begin
            if (pass_end) begin
              state <= (best_eligible && claim_allowed) ? S_CLAIM : S_IDLE;
            end
          end
          S_CLAIM: begin
            if (tb_se_ready) begin
              state <= S_WAIT;
            end
          end
          S_WAIT: begin
            if (tb_se_rsp_valid) begin
              state <= tb_se_rsp_ok ? S_OFFER : S_IDLE;
            end
          end
          S_OFFER: begin
            if (er_victim_ready) begin
              state <= S_IDLE;
            end
          end
          default: state <= S_IDLE;
        endcase
      end
    end
  end

  always @(posedge clk) begin
    if (state == S_PASS && pass_end) begin
      victim_index <= best_index;
    end
  end

  // Claim request
  assign se_tb_valid = (state == S_CLAIM);
  assign se_tb_op = BZA_GC_OP_SET;
  reg [SB_W-1:0] victim_sb;

  always @* begin
    victim_sb = {SB_W{1'b0}};
    victim_sb[IDX_W-1:0] = victim_index;
  end

  assign se_tb_sb = victim_sb;
  assign se_tb_state = BZA_GC_VICTIM;
  assign se_tb_expect = EXPECT_SEALED;
  assign se_tb_arg = {BZA_GC_ARG_W{1'b0}};

  // Victim handoff and status
  assign se_victim_valid = (state == S_OFFER);
  assign se_victim_sb = se_tb_sb;
  assign se_busy = (state == S_PASS) || (state == S_CLAIM) || (state == S_WAIT);
  assign se_evt_pass = evt_pass;
  assign se_evt_claim = evt_claim;

endmodule
