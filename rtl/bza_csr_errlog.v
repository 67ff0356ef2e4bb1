// CSR error log

module bza_csr_errlog (
    clk,
    rst_n,
    in_err_invalid,
    in_err_tag,
    pt_err_tag,
    pt_err_tag_value,
    sm_err_dfree,
    sm_err_dfree_row,
    ax_wr_err,
    ax_wr_err_id,
    rd_err_axi,
    rd_err_tag,
    read_fatal,
    rp_stop_valid,
    rp_stop_reason,
    rp_stop_off,
    ap_err_gc,
    ap_err_gc_tag,
    log_pop,
    log_clear_overflow,
    log_count,
    log_overflow,
    log_head0,
    log_head1,
    log_pushed,
    log_dropped,
    log_gc_done
);

  `include "bza_params.vh"
  `include "bza_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire in_err_invalid;
  input wire [BZA_HTAG_W-1:0] in_err_tag;
  input wire pt_err_tag;
  input wire [BZA_PTAG_W-1:0] pt_err_tag_value;
  input wire sm_err_dfree;
  input wire [BZA_ROW_W-1:0] sm_err_dfree_row;
  input wire ax_wr_err;
  input wire [BZA_AXI_ID_W-1:0] ax_wr_err_id;
  input wire rd_err_axi;
  input wire [BZA_HTAG_W-1:0] rd_err_tag;
  input wire read_fatal;
  input wire rp_stop_valid;
  input wire [3:0] rp_stop_reason;
  input wire [BZA_RING_OFF_W-1:0] rp_stop_off;
  input wire ap_err_gc;
  input wire [BZA_GC_TAG_W-1:0] ap_err_gc_tag;
  input wire log_pop;
  input wire log_clear_overflow;
  output wire [4:0] log_count;
  output wire log_overflow;
  output wire [BZA_APB_DATA_W-1:0] log_head0;
  output wire [BZA_APB_DATA_W-1:0] log_head1;
  output wire log_pushed;
  output wire log_dropped;
  output wire log_gc_done;

  localparam integer SOURCES = 8;
  localparam integer LOG_DEPTH = 16;
  localparam integer EVENT_DEPTH = 4;
  localparam integer CODE_W = 3;
  localparam integer DETAIL_W = 32;
  localparam integer STOP_W = 4 + BZA_RING_OFF_W;
  localparam integer PAYLOAD_W = 2 * BZA_HTAG_W + BZA_PTAG_W + BZA_ROW_W + BZA_AXI_ID_W + STOP_W + BZA_GC_TAG_W;
  localparam integer EVENT_W = SOURCES + PAYLOAD_W;
  localparam integer TAIL_W = STOP_W + BZA_GC_TAG_W;
  localparam integer ENTRY_W = CODE_W + BZA_HTAG_W + DETAIL_W;
  localparam [7:0] SLOT_NONE = 8'hFF;

  // Error codes
  localparam [CODE_W-1:0] CODE_INVALID_DESC = 3'd1;
  localparam [CODE_W-1:0] CODE_UNKNOWN_PROG_TAG = 3'd2;
  localparam [CODE_W-1:0] CODE_ROW_DOUBLE_FREE = 3'd3;
  localparam [CODE_W-1:0] CODE_AXI_WRITE_ERROR = 3'd4;
  localparam [CODE_W-1:0] CODE_AXI_READ_ERROR = 3'd5;
  localparam [CODE_W-1:0] CODE_REPLAY_STOP = 3'd6;
  localparam [CODE_W-1:0] CODE_GC_ERROR = 3'd7;

  // Event queue
  // One entry holds every error of one cycle, so a cycle with several errors
  // costs one slot and the log keeps them in code order.
  // Fatal reads carry host tag 0 and follow a host read error of the same cycle.
  wire [SOURCES-1:0] event_hits = {
    ap_err_gc,
    rp_stop_valid,
    read_fatal,
    rd_err_axi,
    ax_wr_err,
    sm_err_dfree,
    pt_err_tag,
    in_err_invalid
  };
  wire event_push = |event_hits;
  wire event_in_ready;
  wire event_valid;
  wire event_pop;
  wire [EVENT_W-1:0] event_head;
  wire [2:0] event_count;

  bza_fifo #(
      .WIDTH(EVENT_W),
      .DEPTH(EVENT_DEPTH)
  ) u_event_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(event_push),
      .in_ready(event_in_ready),
      .in_data({
        event_hits,
        in_err_tag,
        pt_err_tag_value,
        sm_err_dfree_row,
        ax_wr_err_id,
        rd_err_tag,
        rp_stop_reason,
        rp_stop_off,
        ap_err_gc_tag
      }),
      .out_valid(event_valid),
      .out_ready(event_pop),
      .out_data(event_head),
      .count(event_count)
  );

  wire [SOURCES-1:0] head_hits = event_head[EVENT_W-1-:SOURCES];
  wire [BZA_HTAG_W-1:0] head_in_tag = event_head[PAYLOAD_W-1-:BZA_HTAG_W];
  wire [BZA_PTAG_W-1:0] head_prog_tag = event_head[PAYLOAD_W-BZA_HTAG_W-1-:BZA_PTAG_W];
  wire [BZA_ROW_W-1:0] head_row = event_head[TAIL_W+BZA_HTAG_W+BZA_AXI_ID_W+:BZA_ROW_W];
  wire [BZA_AXI_ID_W-1:0] head_axi_id = event_head[TAIL_W+BZA_HTAG_W+:BZA_AXI_ID_W];
  wire [BZA_HTAG_W-1:0] head_rd_tag = event_head[TAIL_W+:BZA_HTAG_W];
  wire [3:0] head_reason = event_head[BZA_GC_TAG_W+BZA_RING_OFF_W+:4];
  wire [BZA_RING_OFF_W-1:0] head_stop_off = event_head[BZA_GC_TAG_W+:BZA_RING_OFF_W];
  wire [BZA_GC_TAG_W-1:0] head_gc_tag = event_head[BZA_GC_TAG_W-1:0];

  // Pick lowest code
  reg [SOURCES-1:0] done_hits;
  wire [SOURCES-1:0] left_hits = head_hits & ~done_hits;
  wire [SOURCES-1:0] pick = left_hits & (~left_hits + 1'b1);
  wire pick_final = (left_hits & ~pick) == {SOURCES{1'b0}};
  wire drain = event_valid && (left_hits != {SOURCES{1'b0}});
  reg [ENTRY_W-1:0] entry;

  always @(*) begin
    case (1'b1)
      pick[0]: entry = {CODE_INVALID_DESC, head_in_tag, {DETAIL_W{1'b0}}};
      pick[1]:
      entry = {
        CODE_UNKNOWN_PROG_TAG, {BZA_HTAG_W{1'b0}}, {(DETAIL_W - BZA_PTAG_W) {1'b0}}, head_prog_tag
      };
      pick[2]:
      entry = {CODE_ROW_DOUBLE_FREE, {BZA_HTAG_W{1'b0}}, {(DETAIL_W - BZA_ROW_W) {1'b0}}, head_row};
      pick[3]:
      entry = {
        CODE_AXI_WRITE_ERROR, {BZA_HTAG_W{1'b0}}, {(DETAIL_W - BZA_AXI_ID_W) {1'b0}}, head_axi_id
      };
      pick[4]: entry = {CODE_AXI_READ_ERROR, head_rd_tag, {DETAIL_W{1'b0}}};
      pick[5]: entry = {CODE_AXI_READ_ERROR, {BZA_HTAG_W{1'b0}}, {DETAIL_W{1'b0}}};
      pick[6]:
      entry = {
        CODE_REPLAY_STOP,
        {BZA_HTAG_W{1'b0}},
        {(DETAIL_W - 16 - BZA_RING_OFF_W) {1'b0}},
        head_stop_off,
        12'd0,
        head_reason
      };
      default:
      entry = {CODE_GC_ERROR, {BZA_HTAG_W{1'b0}}, {(DETAIL_W - BZA_GC_TAG_W) {1'b0}}, head_gc_tag};
    endcase
  end

  assign event_pop = drain && pick_final;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_hits <= {SOURCES{1'b0}};
    end else if (drain) begin
      done_hits <= pick_final ? {SOURCES{1'b0}} : (done_hits | pick);
    end
  end

  // Log queue
  wire log_in_ready;
  wire log_valid;
  wire [ENTRY_W-1:0] log_entry;
  wire log_push = drain && log_in_ready;

  bza_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(LOG_DEPTH)
  ) u_log_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(drain),
      .in_ready(log_in_ready),
      .in_data(entry),
      .out_valid(log_valid),
      .out_ready(log_pop),
      .out_data(log_entry),
      .count(log_count)
  );

  // Overflow and events
  // An entry is lost when the log is full or when the event queue is full.
  reg  overflow;
  reg  pushed;
  reg  dropped;
  reg  gc_done;
  wire lost = (drain && !log_in_ready) || (event_push && !event_in_ready);

  // Report the GC error settled
  // The apply engine posts the ERROR answer only after this pulse, so the
  // entry is readable by then. A lost entry is reported as well.
  wire gc_settled = (drain && pick[SOURCES-1]) || (ap_err_gc && !event_in_ready);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overflow <= 1'b0;
      pushed   <= 1'b0;
      dropped  <= 1'b0;
      gc_done  <= 1'b0;
    end else begin
      pushed  <= log_push;
      dropped <= lost;
      gc_done <= gc_settled;
      if (lost) begin
        overflow <= 1'b1;
      end else if (log_clear_overflow) begin
        overflow <= 1'b0;
      end
    end
  end

  assign log_overflow = overflow;
  assign log_pushed = pushed;
  assign log_dropped = dropped;
  assign log_gc_done = gc_done;

  // Oldest entry
  assign log_head0 = log_valid ? {
    log_entry[DETAIL_W+:BZA_HTAG_W], SLOT_NONE, {(8 - CODE_W) {1'b0}}, log_entry[ENTRY_W-1-:CODE_W]
  } : {BZA_APB_DATA_W{1'b0}};
  assign log_head1 = log_valid ? log_entry[DETAIL_W-1:0] : {BZA_APB_DATA_W{1'b0}};

  // Unused status
  // The event queue level is watched by the bound checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_status = ^event_count;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
