// GC request queue

module bza_cs_gc (
    clk,
    rst_n,
    gc_req_valid,
    gc_req_ready,
    gc_req_tag,
    gc_req_lpn,
    gc_req_src_ppa,
    gc_req_dst_ppa,
    journal_open,
    reserve_ok,
    rp_busy,
    cr_fatal,
    pw_freeze,
    head_valid,
    head_tag,
    head_lpn,
    head_src,
    head_dst,
    head_pop,
    head_busy,
    queued,
    drop_count,
    drop_ppas,
    collected,
    cs_gc_err_valid,
    ap_cs_gc_err_ready,
    cs_gc_err_tag
);

  `include "bza_params.vh"
  `include "bza_defs.vh"

  localparam integer DEPTH = BZA_GC_QUEUE_DEPTH;
  localparam integer CNT_W = $clog2(DEPTH + 1);
  localparam integer ENTRY_W = 1 + BZA_GC_TAG_W + BZA_LPN_W + 2 * BZA_PPA_W;
  localparam [CNT_W-1:0] FULL = DEPTH[CNT_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire gc_req_valid;
  output wire gc_req_ready;
  input wire [BZA_GC_TAG_W-1:0] gc_req_tag;
  input wire [BZA_LPN_W-1:0] gc_req_lpn;
  input wire [BZA_PPA_W-1:0] gc_req_src_ppa;
  input wire [BZA_PPA_W-1:0] gc_req_dst_ppa;
  input wire journal_open;
  input wire reserve_ok;
  input wire rp_busy;
  input wire cr_fatal;
  input wire pw_freeze;
  output wire head_valid;
  output wire [BZA_GC_TAG_W-1:0] head_tag;
  output wire [BZA_LPN_W-1:0] head_lpn;
  output wire [BZA_PPA_W-1:0] head_src;
  output wire [BZA_PPA_W-1:0] head_dst;
  input wire head_pop;
  input wire head_busy;
  output wire [CNT_W-1:0] queued;
  output wire [CNT_W-1:0] drop_count;
  output wire [DEPTH*BZA_PPA_W-1:0] drop_ppas;
  output wire collected;
  output wire cs_gc_err_valid;
  input wire ap_cs_gc_err_ready;
  output wire [BZA_GC_TAG_W-1:0] cs_gc_err_tag;

  // Check requests on entry
  // A request that moves a PPA onto itself or names the unmapped value is
  // answered without a record. The check is made on entry to keep the 32-bit
  // compares off the record selection path.
  wire request_bad = (gc_req_src_ppa == gc_req_dst_ppa) || (gc_req_src_ppa == BZA_PPA_NONE)
      || (gc_req_dst_ppa == BZA_PPA_NONE);

  // Open the port only while the journal runs
  // A request taken before CTRL.INIT or a finished replay has set the tail
  // would be sequenced from the reset values, so the port waits for that, and
  // it closes again while a replay runs and after a fatal error. It also
  // waits, like the intake, while the ring lacks the summary reserve, so a
  // later power failure always has room for its summary.
  wire port_open = journal_open && reserve_ok && !rp_busy && !cr_fatal && !pw_freeze;

  reg ready_q;
  wire push = gc_req_valid && gc_req_ready;
  assign gc_req_ready = ready_q && port_open;

  // Queue requests
  wire fifo_valid;
  wire fifo_pop;
  wire fifo_in_ready;
  wire [ENTRY_W-1:0] fifo_data;
  wire [CNT_W-1:0] fifo_count;

  bza_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(DEPTH)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(push),
      .in_ready(fifo_in_ready),
      .in_data({request_bad, gc_req_tag, gc_req_lpn, gc_req_src_ppa, gc_req_dst_ppa}),
      .out_valid(fifo_valid),
      .out_ready(fifo_pop),
      .out_data(fifo_data),
      .count(fifo_count)
  );

  wire fifo_bad = fifo_data[ENTRY_W-1];
  assign head_tag = fifo_data[ENTRY_W-2-:BZA_GC_TAG_W];
  assign head_lpn = fifo_data[2*BZA_PPA_W+:BZA_LPN_W];
  assign head_src = fifo_data[BZA_PPA_W+:BZA_PPA_W];
  assign head_dst = fifo_data[BZA_PPA_W-1:0];
  assign head_valid = fifo_valid && !fifo_bad && !pw_freeze;
  assign queued = fifo_count;

  // Answer bad requests
  reg err_valid_q;
  reg [BZA_GC_TAG_W-1:0] err_tag_q;
  wire err_load = fifo_valid && fifo_bad && !err_valid_q && !pw_freeze;
  wire err_done = err_valid_q && ap_cs_gc_err_ready;

  // Collect the unsequenced requests after the freeze
  // A request whose record is offered is left alone, because it will be
  // sequenced and popped by the record handshake.
  reg [CNT_W-1:0] drop_count_q;
  reg [DEPTH*BZA_PPA_W-1:0] drop_ppas_q;
  wire collect_pop = pw_freeze && fifo_valid && !head_busy;
  assign fifo_pop = head_pop || err_load || collect_pop;

  wire [CNT_W-1:0] count_next = fifo_count + {{(CNT_W - 1) {1'b0}}, push}
      - {{(CNT_W - 1) {1'b0}}, fifo_pop};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
      err_valid_q <= 1'b0;
      err_tag_q <= {BZA_GC_TAG_W{1'b0}};
      drop_count_q <= {CNT_W{1'b0}};
      drop_ppas_q <= {(DEPTH * BZA_PPA_W) {1'b1}};
    end else begin
      ready_q <= count_next < FULL;

      if (err_load) begin
        err_valid_q <= 1'b1;
        err_tag_q   <= head_tag;
      end else if (err_done) begin
        err_valid_q <= 1'b0;
      end

      if (collect_pop && !fifo_bad) begin
        drop_ppas_q[drop_count_q[CNT_W-2:0]*BZA_PPA_W+:BZA_PPA_W] <= head_dst;
        drop_count_q <= drop_count_q + 1'b1;
      end
    end
  end

  assign drop_count = drop_count_q;
  assign drop_ppas = drop_ppas_q;
  assign collected = !fifo_valid;

  assign cs_gc_err_valid = err_valid_q;
  assign cs_gc_err_tag = err_tag_q;

  // The queue is sized by its own count, so a push is never refused.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ready = fifo_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
