// Quiesce bound proof harness

module bza_pwr_ctl_formal (
    clk,
    rst_n,
    power_fail_n,
    cr_debounce,
    jw_summary_done,
    jw_idle,
    jw_stopped,
    ap_idle,
    ap_stopped,
    rd_stopped,
    rp_busy,
    rp_quiesced,
    ax_rd_outstanding,
    ax_wr_outstanding
);

  `include "bza_params.vh"

  // Longest debounce the register can hold
  parameter integer DEBOUNCE_MAX = 255;

  // Bound the memory, A to accept a request and R to answer it
  localparam integer ACCEPT_BOUND = 2;
  localparam integer RESPONSE_BOUND = 110;

  // Size the steps after the take
  // The memory port terms, the summary offer and the read lock release are
  // proved in their own harnesses. The drain and the apply step rest on the
  // journal writer and apply engine links, which are not proved, and
  // APPLY_STEPS (the apply engine's own cycles per record) is estimated from
  // the RTL.
  localparam integer BACKLOG = BZA_APPLY_BACKLOG;
  localparam integer COMMIT_BEATS = 2 + BZA_GROUPS;
  localparam integer RELEASE_RECORDS = 4;
  localparam integer RELEASE_BEATS = 4 + BZA_GROUPS;
  localparam integer SUMMARY_BEATS = BZA_SUMMARY_RESERVE;
  localparam integer JOURNAL_QUEUE = 24;
  localparam integer APPLY_STEPS = 16;
  localparam integer SUMMARY_OFFER = BZA_GC_QUEUE_DEPTH + 2;
  localparam integer COMPLETION_WAIT = 3;
  localparam integer RESPONSE = 2 * ACCEPT_BOUND + RESPONSE_BOUND - 1;
  localparam integer DRAIN = ACCEPT_BOUND * (BACKLOG * COMMIT_BEATS + RELEASE_RECORDS * RELEASE_BEATS)
      + RESPONSE;
  localparam integer LOCK_RELEASE = 5 + BZA_RLOCKS * BZA_GROUPS * (COMPLETION_WAIT + 1)
      + (BZA_RLOCKS + 2) * (3 * ACCEPT_BOUND + 1) + 2 * ACCEPT_BOUND + RESPONSE_BOUND
      + (BZA_RLOCKS + 2) * 6;
  localparam integer APPLY = BACKLOG * (APPLY_STEPS + 2 * BZA_GROUPS + ACCEPT_BOUND * JOURNAL_QUEUE
      + 2 * ACCEPT_BOUND - 1 + ACCEPT_BOUND + RESPONSE);
  localparam integer SUMMARY = SUMMARY_OFFER + ACCEPT_BOUND * SUMMARY_BEATS + RESPONSE;
  localparam integer BEFORE_APPLY = (DRAIN > LOCK_RELEASE) ? DRAIN : LOCK_RELEASE;

  // Take to end condition: freeze, drain and lock release, then the apply
  // step with the summary beside it
  parameter integer ENV_BOUND = 4 + BEFORE_APPLY + ((APPLY > SUMMARY) ? APPLY : SUMMARY);

  // Synchronized fall to take, take to end condition, end condition to done
  localparam integer SYNC_BOUND = DEBOUNCE_MAX + ENV_BOUND + 1;

  // Two synchronizer cycles from the pin
  localparam integer PIN_BOUND = 2 + SYNC_BOUND;

  // Take edge to done, against the required 4,096
  localparam integer TAKE_BOUND = ENV_BOUND + 1;
  localparam integer REQ_BOUND = 4096;

  localparam integer CNT_W = 13;

  input logic clk;
  input logic rst_n;
  input logic power_fail_n;
  input logic [BZA_DEBOUNCE_W-1:0] cr_debounce;
  input logic jw_summary_done;
  input logic jw_idle;
  input logic jw_stopped;
  input logic ap_idle;
  input logic ap_stopped;
  input logic rd_stopped;
  input logic rp_busy;
  input logic rp_quiesced;
  input logic [4:0] ax_rd_outstanding;
  input logic [4:0] ax_wr_outstanding;

  wire pw_taken;
  wire pw_freeze;
  wire pw_cnt_glitch;
  wire quiesce_done;

  bza_pwr_ctl u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .power_fail_n(power_fail_n),
      .cr_debounce(cr_debounce),
      .jw_summary_done(jw_summary_done),
      .jw_idle(jw_idle),
      .jw_stopped(jw_stopped),
      .ap_idle(ap_idle),
      .ap_stopped(ap_stopped),
      .rd_stopped(rd_stopped),
      .rp_busy(rp_busy),
      .rp_quiesced(rp_quiesced),
      .ax_rd_outstanding(ax_rd_outstanding),
      .ax_wr_outstanding(ax_wr_outstanding),
      .pw_taken(pw_taken),
      .pw_freeze(pw_freeze),
      .pw_cnt_glitch(pw_cnt_glitch),
      .quiesce_done(quiesce_done)
  );

  // Start in reset
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // Own copy of the synchronizer
  logic pin_s1;
  logic pin_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pin_s1 <= 1'b1;
      pin_s2 <= 1'b1;
    end else begin
      pin_s1 <= power_fail_n;
      pin_s2 <= pin_s1;
    end
  end

  // Cycles since the synchronized low run that was taken began
  logic counting;
  logic [CNT_W-1:0] elapsed;
  wire low_starts = !pw_taken && !counting && !pin_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counting <= 1'b0;
      elapsed  <= '0;
    end else if (!pw_taken && pin_s2) begin
      counting <= 1'b0;
      elapsed  <= '0;
    end else if (low_starts) begin
      counting <= 1'b1;
      elapsed  <= CNT_W'(1);
    end else if (counting && !quiesce_done && !(&elapsed)) begin
      elapsed <= elapsed + 1'b1;
    end
  end

  // Mode fixed at the take
  logic taken_q;
  logic rp_busy_q;
  logic replay_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q   <= 1'b0;
      rp_busy_q <= 1'b0;
      replay_q  <= 1'b0;
    end else begin
      taken_q   <= pw_taken;
      rp_busy_q <= rp_busy;
      if (pw_taken && !taken_q) replay_q <= rp_busy_q;
    end
  end

  wire replay_mode = (pw_taken && !taken_q) ? rp_busy_q : replay_q;
  wire no_outstanding = ax_rd_outstanding == 5'd0 && ax_wr_outstanding == 5'd0;
  wire end_condition = replay_mode ? rp_quiesced :
      (!rp_busy && jw_summary_done && jw_idle && ap_idle) ||
      (jw_stopped && ap_stopped && rd_stopped && no_outstanding);

  // Cycles since the take
  logic [CNT_W-1:0] since_take;
  logic end_seen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_take <= '0;
      end_seen   <= 1'b0;
    end else if (pw_taken) begin
      if (!quiesce_done && !(&since_take)) since_take <= since_take + 1'b1;
      if (end_condition) end_seen <= 1'b1;
    end
  end

  // The rest of the block ends within its budget
  // The end condition of the mode fixed at the take must have held at least
  // once by ENV_BOUND cycles after pw_taken rises.
  always @(*) begin
    assume (cr_debounce <= BZA_DEBOUNCE_W'(DEBOUNCE_MAX));
    if (rst_n && pw_taken && since_take == CNT_W'(ENV_BOUND)) assume (end_seen || end_condition);
  end

  // Quiesce within the bound
  always @(*) begin
    if (rst_n && started) begin
      assert (!(counting && !quiesce_done && elapsed >= CNT_W'(SYNC_BOUND)));
      assert (!(counting && !quiesce_done && 32'(elapsed) + 2 >= PIN_BOUND));
      assert (!(pw_taken && !quiesce_done && since_take >= CNT_W'(TAKE_BOUND)));
      assert (TAKE_BOUND <= REQ_BOUND);
      assert (!quiesce_done || pw_taken);
      assert (!taken_q || pw_taken);
    end
  end

  // Helper invariants for induction
  always @(*) begin
    if (rst_n && started) begin
      if (!pw_taken) begin
        assert (u_dut.low_count == elapsed[BZA_DEBOUNCE_W-1:0]);
        assert (elapsed <= CNT_W'(DEBOUNCE_MAX - 1));
        assert (counting == (elapsed != '0));
        assert (since_take == '0 && !end_seen && !quiesce_done);
      end else begin
        assert (counting);
        assert (elapsed <= since_take + CNT_W'(DEBOUNCE_MAX));
        assert (u_dut.replay_mode == replay_q || !taken_q);
        assert (taken_q || since_take == '0);
        assert (!end_seen || quiesce_done);
        assert (since_take <= CNT_W'(ENV_BOUND) || end_seen);
      end
    end
  end

  // Reach the bound exactly
  always @(*) begin
    if (rst_n && started) cover (counting && !quiesce_done && elapsed == CNT_W'(SYNC_BOUND - 1));
  end

endmodule
