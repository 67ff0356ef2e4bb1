// CSR block

module bza_csr (
    clk,
    rst_n,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pprot,
    pready,
    prdata,
    pslverr,
    irq,
    cr_intake_en,
    cr_apply_pause,
    cr_init,
    cr_replay_start,
    cr_fatal,
    cr_l2p_base,
    cr_jnl_base,
    cr_head_off,
    cr_head_seq,
    cr_retry_limit,
    cr_debounce,
    cr_gc_logged,
    cs_tail,
    cs_next_seq,
    cs_backlog,
    jw_durable_seq,
    jw_durable_off,
    ap_applied_valid,
    ap_applied_seq,
    ap_applied_off,
    jw_rel_hold,
    jw_rel_hold_seq,
    jw_rel_hold_off,
    ap_idle,
    jw_idle,
    cs_reserve_ok,
    cs_journal_open,
    ap_paused,
    in_slots_used,
    sm_rows_free,
    pw_taken,
    quiesce_done,
    ax_rd_outstanding,
    ax_wr_outstanding,
    ax_wr_err,
    ax_wr_err_id,
    jw_fatal,
    in_cnt_write,
    in_cnt_read,
    in_err_invalid,
    in_err_tag,
    jw_cnt_commit,
    pt_cnt_prog_fail,
    pt_cnt_retire,
    pt_cnt_abort,
    pt_err_tag,
    pt_err_tag_value,
    sm_err_dfree,
    sm_err_dfree_row,
    rd_err_axi,
    rd_err_tag,
    ap_cnt_fwd,
    ap_cnt_reread,
    cs_cnt_ring_stall,
    pw_cnt_glitch,
    ap_cnt_gc_landed,
    ap_cnt_gc_dropped,
    jw_cnt_rolled_back,
    ap_err_gc,
    ap_err_gc_tag,
    ap_fatal,
    ap_err_axi,
    rd_fatal,
    rp_busy,
    rp_done,
    rp_fatal,
    rp_err_axi,
    rp_stop_valid,
    rp_stop_reason,
    rp_stop_off,
    rp_stop_seq,
    rp_init_valid,
    rp_cnt_replayed
);

  `include "bza_params.vh"
  `include "bza_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [BZA_APB_ADDR_W-1:0] paddr;
  input wire [BZA_APB_DATA_W-1:0] pwdata;
  input wire [3:0] pstrb;
  input wire [2:0] pprot;
  output wire pready;
  output wire [BZA_APB_DATA_W-1:0] prdata;
  output wire pslverr;
  output wire irq;
  output wire cr_intake_en;
  output wire cr_apply_pause;
  output wire cr_init;
  output wire cr_replay_start;
  output wire cr_fatal;
  output wire [BZA_AXI_ADDR_W-1:0] cr_l2p_base;
  output wire [BZA_AXI_ADDR_W-1:0] cr_jnl_base;
  output wire [BZA_RING_OFF_W-1:0] cr_head_off;
  output wire [BZA_SEQ_W-1:0] cr_head_seq;
  output wire [BZA_RETRY_W-1:0] cr_retry_limit;
  output wire [BZA_DEBOUNCE_W-1:0] cr_debounce;
  output wire cr_gc_logged;
  input wire [BZA_RING_OFF_W-1:0] cs_tail;
  input wire [BZA_SEQ_W-1:0] cs_next_seq;
  input wire [4:0] cs_backlog;
  input wire [BZA_SEQ_W-1:0] jw_durable_seq;
  input wire [BZA_RING_OFF_W-1:0] jw_durable_off;
  input wire ap_applied_valid;
  input wire [BZA_SEQ_W-1:0] ap_applied_seq;
  input wire [BZA_RING_OFF_W-1:0] ap_applied_off;
  input wire jw_rel_hold;
  input wire [BZA_SEQ_W-1:0] jw_rel_hold_seq;
  input wire [BZA_RING_OFF_W-1:0] jw_rel_hold_off;
  input wire ap_idle;
  input wire jw_idle;
  input wire cs_reserve_ok;
  input wire cs_journal_open;
  input wire ap_paused;
  input wire [6:0] in_slots_used;
  input wire [BZA_ROWCNT_W-1:0] sm_rows_free;
  input wire pw_taken;
  input wire quiesce_done;
  input wire [4:0] ax_rd_outstanding;
  input wire [4:0] ax_wr_outstanding;
  input wire ax_wr_err;
  input wire [BZA_AXI_ID_W-1:0] ax_wr_err_id;
  input wire jw_fatal;
  input wire in_cnt_write;
  input wire in_cnt_read;
  input wire in_err_invalid;
  input wire [BZA_HTAG_W-1:0] in_err_tag;
  input wire jw_cnt_commit;
  input wire pt_cnt_prog_fail;
  input wire pt_cnt_retire;
  input wire pt_cnt_abort;
  input wire pt_err_tag;
  input wire [BZA_PTAG_W-1:0] pt_err_tag_value;
  input wire sm_err_dfree;
  input wire [BZA_ROW_W-1:0] sm_err_dfree_row;
  input wire rd_err_axi;
  input wire [BZA_HTAG_W-1:0] rd_err_tag;
  input wire ap_cnt_fwd;
  input wire ap_cnt_reread;
  input wire cs_cnt_ring_stall;
  input wire pw_cnt_glitch;
  input wire ap_cnt_gc_landed;
  input wire ap_cnt_gc_dropped;
  input wire jw_cnt_rolled_back;
  input wire ap_err_gc;
  input wire [BZA_GC_TAG_W-1:0] ap_err_gc_tag;
  input wire ap_fatal;
  input wire ap_err_axi;
  input wire rd_fatal;
  input wire rp_busy;
  input wire rp_done;
  input wire rp_fatal;
  input wire rp_err_axi;
  input wire rp_stop_valid;
  input wire [3:0] rp_stop_reason;
  input wire [BZA_RING_OFF_W-1:0] rp_stop_off;
  input wire [BZA_SEQ_W-1:0] rp_stop_seq;
  input wire rp_init_valid;
  input wire rp_cnt_replayed;

  localparam integer WORD_W = BZA_APB_ADDR_W - 2;
  localparam integer COUNTERS = 15;
  localparam integer IRQS = 6;
  localparam [31:0] ID_VALUE = 32'hB2A7_0001;

  // Register words
  localparam [WORD_W-1:0] W_ID = 10'd0;
  localparam [WORD_W-1:0] W_CTRL = 10'd1;
  localparam [WORD_W-1:0] W_STATUS = 10'd2;
  localparam [WORD_W-1:0] W_RETRY_LIMIT = 10'd3;
  localparam [WORD_W-1:0] W_DEBOUNCE = 10'd4;
  localparam [WORD_W-1:0] W_L2P_BASE_LO = 10'd5;
  localparam [WORD_W-1:0] W_L2P_BASE_HI = 10'd6;
  localparam [WORD_W-1:0] W_JNL_BASE_LO = 10'd7;
  localparam [WORD_W-1:0] W_JNL_BASE_HI = 10'd8;
  localparam [WORD_W-1:0] W_HEAD_OFF = 10'd9;
  localparam [WORD_W-1:0] W_HEAD_SEQ_LO = 10'd10;
  localparam [WORD_W-1:0] W_HEAD_SEQ_HI = 10'd11;
  localparam [WORD_W-1:0] W_TAIL_OFF = 10'd12;
  localparam [WORD_W-1:0] W_NEXT_SEQ_LO = 10'd13;
  localparam [WORD_W-1:0] W_NEXT_SEQ_HI = 10'd14;
  localparam [WORD_W-1:0] W_DURABLE_OFF = 10'd15;
  localparam [WORD_W-1:0] W_DURABLE_SEQ_LO = 10'd16;
  localparam [WORD_W-1:0] W_DURABLE_SEQ_HI = 10'd17;
  localparam [WORD_W-1:0] W_APPLIED_OFF = 10'd18;
  localparam [WORD_W-1:0] W_APPLIED_SEQ_LO = 10'd19;
  localparam [WORD_W-1:0] W_APPLIED_SEQ_HI = 10'd20;
  localparam [WORD_W-1:0] W_REPLAY_STOP_OFF = 10'd21;
  localparam [WORD_W-1:0] W_REPLAY_STOP_SEQ_LO = 10'd22;
  localparam [WORD_W-1:0] W_REPLAY_STOP_SEQ_HI = 10'd23;
  localparam [WORD_W-1:0] W_IRQ_STATUS = 10'd24;
  localparam [WORD_W-1:0] W_IRQ_ENABLE = 10'd25;
  localparam [WORD_W-1:0] W_ERRLOG_STATUS = 10'd26;
  localparam [WORD_W-1:0] W_ERRLOG_HEAD0 = 10'd27;
  localparam [WORD_W-1:0] W_ERRLOG_HEAD1 = 10'd28;
  localparam [WORD_W-1:0] W_ERRLOG_POP = 10'd29;
  localparam [WORD_W-1:0] W_OUTSTANDING = 10'd30;
  localparam [WORD_W-1:0] W_ROWS_FREE = 10'd31;
  localparam [WORD_W-1:0] W_CNT_WRITES = 10'd32;
  localparam [WORD_W-1:0] W_CNT_READS = 10'd33;
  localparam [WORD_W-1:0] W_CNT_INVALID = 10'd34;
  localparam [WORD_W-1:0] W_CNT_COMMITS = 10'd35;
  localparam [WORD_W-1:0] W_CNT_GC_LANDED = 10'd36;
  localparam [WORD_W-1:0] W_CNT_GC_DROPPED = 10'd37;
  localparam [WORD_W-1:0] W_CNT_PROG_FAILS = 10'd38;
  localparam [WORD_W-1:0] W_CNT_RETIRED = 10'd39;
  localparam [WORD_W-1:0] W_CNT_ABORTS = 10'd40;
  localparam [WORD_W-1:0] W_CNT_ROLLED_BACK = 10'd41;
  localparam [WORD_W-1:0] W_CNT_STALE_FWD = 10'd42;
  localparam [WORD_W-1:0] W_CNT_STALE_REREAD = 10'd43;
  localparam [WORD_W-1:0] W_CNT_RING_STALLS = 10'd44;
  localparam [WORD_W-1:0] W_CNT_GLITCHES = 10'd45;
  localparam [WORD_W-1:0] W_CNT_REPLAYED = 10'd46;

  // Interrupt bits
  localparam integer IRQ_FATAL = 0;
  localparam integer IRQ_ERRLOG = 1;
  localparam integer IRQ_ERRLOG_OVERFLOW = 2;
  localparam integer IRQ_QUIESCE_DONE = 3;
  localparam integer IRQ_REPLAY_DONE = 4;
  localparam integer IRQ_RING_STALL = 5;

  // Counter slots
  localparam integer C_WRITES = 0;
  localparam integer C_READS = 1;
  localparam integer C_INVALID = 2;
  localparam integer C_COMMITS = 3;
  localparam integer C_PROG_FAILS = 4;
  localparam integer C_RETIRED = 5;
  localparam integer C_ABORTS = 6;
  localparam integer C_STALE_FWD = 7;
  localparam integer C_STALE_REREAD = 8;
  localparam integer C_RING_STALLS = 9;
  localparam integer C_GLITCHES = 10;
  localparam integer C_GC_LANDED = 11;
  localparam integer C_GC_DROPPED = 12;
  localparam integer C_ROLLED_BACK = 13;
  localparam integer C_REPLAYED = 14;

  integer i;

  // Ready after reset
  reg ready_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign pready = ready_q;

  // APB phases
  wire setup = psel && !penable;
  wire access = psel && penable && ready_q;
  wire [WORD_W-1:0] word = paddr[BZA_APB_ADDR_W-1:2];
  wire aligned = (paddr[1:0] == 2'b00);
  wire [31:0] byte_mask = {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};

  // Control registers
  reg intake_en;
  reg apply_pause;
  reg [BZA_RETRY_W-1:0] retry_limit;
  reg [BZA_DEBOUNCE_W-1:0] debounce;
  reg [31:12] l2p_base_lo;
  reg [7:0] l2p_base_hi;
  reg [31:12] jnl_base_lo;
  reg [7:0] jnl_base_hi;
  reg [BZA_RING_OFF_W-1:0] head_off;
  reg [31:0] head_seq_lo;
  reg [31:0] head_seq_hi;
  reg [IRQS-1:0] irq_enable;
  reg [IRQS-1:0] irq_status;
  reg init_pulse;
  reg replay_pulse;
  reg start_taken;
  reg fatal;

  // Captured state
  reg [BZA_SEQ_W-1:0] applied_seq;
  reg [BZA_RING_OFF_W-1:0] applied_off;
  reg [31:0] next_seq_hold;
  reg [31:0] durable_seq_hold;
  reg [31:0] applied_seq_hold;
  wire [BZA_SEQ_W-1:0] shown_seq;
  wire [BZA_RING_OFF_W-1:0] shown_off;
  reg [31:0] stop_seq_hold;
  reg [31:0] count_q[0:COUNTERS-1];
  reg clear_q;
  wire [31:0] counter[0:COUNTERS-1];

  // Error log
  wire [4:0] log_count;
  wire log_overflow;
  wire [31:0] log_head0;
  wire [31:0] log_head1;
  wire log_pushed;
  wire log_dropped;
  wire write_ok_q;
  wire log_read_fatal;
  wire log_pop = access && pwrite && write_ok_q && (word == W_ERRLOG_POP) && pstrb[0] && pwdata[0];
  wire log_clear = access && pwrite && write_ok_q && (word == W_ERRLOG_POP) && pstrb[0] && pwdata[1];

  bza_csr_errlog u_errlog (
      .clk(clk),
      .rst_n(rst_n),
      .in_err_invalid(in_err_invalid),
      .in_err_tag(in_err_tag),
      .pt_err_tag(pt_err_tag),
      .pt_err_tag_value(pt_err_tag_value),
      .sm_err_dfree(sm_err_dfree),
      .sm_err_dfree_row(sm_err_dfree_row),
      .ax_wr_err(ax_wr_err),
      .ax_wr_err_id(ax_wr_err_id),
      .rd_err_axi(rd_err_axi),
      .rd_err_tag(rd_err_tag),
      .read_fatal(log_read_fatal),
      .rp_stop_valid(rp_stop_valid),
      .rp_stop_reason(rp_stop_reason),
      .rp_stop_off(rp_stop_off),
      .ap_err_gc(ap_err_gc),
      .ap_err_gc_tag(ap_err_gc_tag),
      .log_pop(log_pop),
      .log_clear_overflow(log_clear),
      .log_count(log_count),
      .log_overflow(log_overflow),
      .log_head0(log_head0),
      .log_head1(log_head1),
      .log_pushed(log_pushed),
      .log_dropped(log_dropped),
      .log_gc_done(cr_gc_logged)
  );

  // Status word
  wire intake_open = intake_en && !fatal && !pw_taken && cs_reserve_ok && cs_journal_open;
  wire [31:0] status_word = {
    3'b000,
    cs_backlog,
    1'b0,
    in_slots_used,
    4'b0000,
    rp_stop_reason,
    1'b0,
    rp_done,
    rp_busy,
    fatal,
    quiesce_done,
    pw_taken,
    ap_paused,
    intake_open
  };

  // Read decode
  reg [31:0] read_value;
  reg readable;
  reg writable;

  always @(*) begin
    read_value = 32'd0;
    readable   = 1'b1;
    writable   = 1'b0;
    case (word)
      W_ID: read_value = ID_VALUE;
      W_CTRL: begin
        read_value = {30'd0, apply_pause, intake_en};
        writable   = 1'b1;
      end
      W_STATUS: read_value = status_word;
      W_RETRY_LIMIT: begin
        read_value = {{(32 - BZA_RETRY_W) {1'b0}}, retry_limit};
        writable   = 1'b1;
      end
      W_DEBOUNCE: begin
        read_value = {{(32 - BZA_DEBOUNCE_W) {1'b0}}, debounce};
        writable   = 1'b1;
      end
      W_L2P_BASE_LO: begin
        read_value = {l2p_base_lo, 12'd0};
        writable   = 1'b1;
      end
      W_L2P_BASE_HI: begin
        read_value = {24'd0, l2p_base_hi};
        writable   = 1'b1;
      end
      W_JNL_BASE_LO: begin
        read_value = {jnl_base_lo, 12'd0};
        writable   = 1'b1;
      end
      W_JNL_BASE_HI: begin
        read_value = {24'd0, jnl_base_hi};
        writable   = 1'b1;
      end
      W_HEAD_OFF: begin
        read_value = {{(32 - BZA_RING_OFF_W) {1'b0}}, head_off};
        writable   = 1'b1;
      end
      W_HEAD_SEQ_LO: begin
        read_value = head_seq_lo;
        writable   = 1'b1;
      end
      W_HEAD_SEQ_HI: begin
        read_value = head_seq_hi;
        writable   = 1'b1;
      end
      W_TAIL_OFF: read_value = {{(32 - BZA_RING_OFF_W) {1'b0}}, cs_tail};
      W_NEXT_SEQ_LO: read_value = cs_next_seq[31:0];
      W_NEXT_SEQ_HI: read_value = next_seq_hold;
      W_DURABLE_OFF: read_value = {{(32 - BZA_RING_OFF_W) {1'b0}}, jw_durable_off};
      W_DURABLE_SEQ_LO: read_value = jw_durable_seq[31:0];
      W_DURABLE_SEQ_HI: read_value = durable_seq_hold;
      W_APPLIED_OFF: read_value = {{(32 - BZA_RING_OFF_W) {1'b0}}, shown_off};
      W_APPLIED_SEQ_LO: read_value = shown_seq[31:0];
      W_APPLIED_SEQ_HI: read_value = applied_seq_hold;
      W_REPLAY_STOP_OFF: read_value = {{(32 - BZA_RING_OFF_W) {1'b0}}, rp_stop_off};
      W_REPLAY_STOP_SEQ_LO: read_value = rp_stop_seq[31:0];
      W_REPLAY_STOP_SEQ_HI: read_value = stop_seq_hold;
      W_IRQ_STATUS: begin
        read_value = {{(32 - IRQS) {1'b0}}, irq_status};
        writable   = 1'b1;
      end
      W_IRQ_ENABLE: begin
        read_value = {{(32 - IRQS) {1'b0}}, irq_enable};
        writable   = 1'b1;
      end
      W_ERRLOG_STATUS: read_value = {23'd0, log_overflow, 3'b000, log_count};
      W_ERRLOG_HEAD0: read_value = log_head0;
      W_ERRLOG_HEAD1: read_value = log_head1;
      W_ERRLOG_POP: begin
        readable = 1'b0;
        writable = 1'b1;
      end
      W_OUTSTANDING: read_value = {19'd0, ax_wr_outstanding, 3'b000, ax_rd_outstanding};
      W_ROWS_FREE: read_value = {{(32 - BZA_ROWCNT_W) {1'b0}}, sm_rows_free};
      W_CNT_WRITES: read_value = counter[C_WRITES];
      W_CNT_READS: read_value = counter[C_READS];
      W_CNT_INVALID: read_value = counter[C_INVALID];
      W_CNT_COMMITS: read_value = counter[C_COMMITS];
      W_CNT_GC_LANDED: read_value = counter[C_GC_LANDED];
      W_CNT_GC_DROPPED: read_value = counter[C_GC_DROPPED];
      W_CNT_PROG_FAILS: read_value = counter[C_PROG_FAILS];
      W_CNT_RETIRED: read_value = counter[C_RETIRED];
      W_CNT_ABORTS: read_value = counter[C_ABORTS];
      W_CNT_ROLLED_BACK: read_value = counter[C_ROLLED_BACK];
      W_CNT_STALE_FWD: read_value = counter[C_STALE_FWD];
      W_CNT_STALE_REREAD: read_value = counter[C_STALE_REREAD];
      W_CNT_RING_STALLS: read_value = counter[C_RING_STALLS];
      W_CNT_GLITCHES: read_value = counter[C_GLITCHES];
      W_CNT_REPLAYED: read_value = counter[C_REPLAYED];
      default: readable = 1'b0;
    endcase
    if (!aligned) begin
      readable = 1'b0;
      writable = 1'b0;
    end
  end

  // Setup phase decode
  // Read data and PSLVERR are registered in the setup phase and shown in the
  // access phase, so the zero-wait read path starts from flops.
  wire debounce_zero = (word == W_DEBOUNCE) && pstrb[0] && (pwdata[BZA_DEBOUNCE_W-1:0] == {BZA_DEBOUNCE_W{1'b0}});

  // Refuse a second journal start
  // INIT and REPLAY_START are taken once per reset, and never together,
  // because either one after the journal has started would move the tail
  // under records in flight.
  wire start_bits = (word == W_CTRL) && pstrb[1] && (pwdata[8] || pwdata[9]);
  wire start_refused = start_bits && (start_taken || (pwdata[8] && pwdata[9]));
  wire transfer_ok = pwrite ? (writable && !debounce_zero && !start_refused) : readable;
  reg [31:0] rdata_q;
  reg slverr_q;
  reg write_ok;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdata_q  <= 32'd0;
      slverr_q <= 1'b0;
      write_ok <= 1'b0;
    end else begin
      rdata_q  <= (setup && !pwrite && transfer_ok) ? read_value : 32'd0;
      slverr_q <= setup && !transfer_ok;
      write_ok <= setup && pwrite && transfer_ok;
    end
  end

  assign write_ok_q = write_ok;
  assign prdata = rdata_q;
  assign pslverr = slverr_q;

  // Capture HI halves on LO reads
  wire read_setup = setup && !pwrite && aligned;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_seq_hold <= 32'd0;
      durable_seq_hold <= 32'd0;
      applied_seq_hold <= 32'd0;
      stop_seq_hold <= 32'd0;
    end else if (read_setup) begin
      if (word == W_NEXT_SEQ_LO) begin
        next_seq_hold <= cs_next_seq[63:32];
      end
      if (word == W_DURABLE_SEQ_LO) begin
        durable_seq_hold <= jw_durable_seq[63:32];
      end
      if (word == W_APPLIED_SEQ_LO) begin
        applied_seq_hold <= shown_seq[63:32];
      end
      if (word == W_REPLAY_STOP_SEQ_LO) begin
        stop_seq_hold <= rp_stop_seq[63:32];
      end
    end
  end

  // Register writes
  wire do_write = access && pwrite && write_ok;
  wire [31:0] wdata = pwdata;

  // Clear the counters a cycle after the write
  // The clear is registered to keep the APB decode off the 32-bit counter
  // increments. The next transfer's setup phase samples the read data in
  // that cycle, so a counter reads as zero while clear_q is high, and an
  // event in that cycle counts from zero.
  genvar index;
  generate
    for (index = 0; index < COUNTERS; index = index + 1) begin : g_counter
      assign counter[index] = clear_q ? 32'd0 : count_q[index];
    end
  endgenerate

  wire clear_now = do_write && (word == W_CTRL) && pstrb[1] && wdata[10];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_q <= 1'b0;
    end else begin
      clear_q <= clear_now;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      intake_en <= 1'b0;
      apply_pause <= 1'b0;
      retry_limit <= BZA_RETRY_DEFAULT[BZA_RETRY_W-1:0];
      debounce <= BZA_DEBOUNCE_DEFAULT[BZA_DEBOUNCE_W-1:0];
      l2p_base_lo <= 20'd0;
      l2p_base_hi <= 8'd0;
      jnl_base_lo <= 20'd0;
      jnl_base_hi <= 8'd0;
      head_off <= {BZA_RING_OFF_W{1'b0}};
      head_seq_lo <= 32'd0;
      head_seq_hi <= 32'd0;
      irq_enable <= {IRQS{1'b0}};
      init_pulse <= 1'b0;
      replay_pulse <= 1'b0;
      start_taken <= 1'b0;
    end else begin
      if (do_write && (word == W_CTRL) && pstrb[1] && (wdata[8] || wdata[9])) begin
        start_taken <= 1'b1;
      end
      init_pulse   <= do_write && (word == W_CTRL) && pstrb[1] && wdata[8];
      replay_pulse <= do_write && (word == W_CTRL) && pstrb[1] && wdata[9];
      if (do_write) begin
        case (word)
          W_CTRL: begin
            if (pstrb[0]) begin
              intake_en   <= wdata[0];
              apply_pause <= wdata[1];
            end
          end
          W_RETRY_LIMIT: begin
            if (pstrb[0]) begin
              retry_limit <= wdata[BZA_RETRY_W-1:0];
            end
          end
          W_DEBOUNCE: begin
            if (pstrb[0]) begin
              debounce <= wdata[BZA_DEBOUNCE_W-1:0];
            end
          end
          W_L2P_BASE_LO:
          l2p_base_lo <= (l2p_base_lo & ~byte_mask[31:12]) | (wdata[31:12] & byte_mask[31:12]);
          W_L2P_BASE_HI: begin
            if (pstrb[0]) begin
              l2p_base_hi <= wdata[7:0];
            end
          end
          W_JNL_BASE_LO:
          jnl_base_lo <= (jnl_base_lo & ~byte_mask[31:12]) | (wdata[31:12] & byte_mask[31:12]);
          W_JNL_BASE_HI: begin
            if (pstrb[0]) begin
              jnl_base_hi <= wdata[7:0];
            end
          end
          W_HEAD_OFF:
          head_off <= (head_off & ~byte_mask[BZA_RING_OFF_W-1:0]) | (wdata[BZA_RING_OFF_W-1:0] & byte_mask[BZA_RING_OFF_W-1:0]);
          W_HEAD_SEQ_LO: head_seq_lo <= (head_seq_lo & ~byte_mask) | (wdata & byte_mask);
          W_HEAD_SEQ_HI: head_seq_hi <= (head_seq_hi & ~byte_mask) | (wdata & byte_mask);
          W_IRQ_ENABLE: begin
            if (pstrb[0]) begin
              irq_enable <= wdata[IRQS-1:0];
            end
          end
          default: ;
        endcase
      end
    end
  end

  // Fatal state
  wire fatal_event = ax_wr_err || jw_fatal || ap_fatal || rd_fatal || rp_fatal;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fatal <= 1'b0;
    end else if (fatal_event) begin
      fatal <= 1'b1;
    end
  end

  // Fatal reads
  // The prefetch reports its read error as a level, so its rising edge makes
  // the log entry.
  reg rd_fatal_seen;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_fatal_seen <= 1'b0;
    end else begin
      rd_fatal_seen <= rd_fatal;
    end
  end

  assign log_read_fatal = ap_err_axi || rp_err_axi || (rd_fatal && !rd_fatal_seen);

  // Catch up over finished RELEASE records
  // RELEASE records never pass the apply engine. Once no record is in flight,
  // none waits to be applied and no release is pending, for four cycles in a
  // row, every durable record is finished and the pointer may move to the
  // durable tail. The four cycles cover the hand-over of a record that has
  // just become durable to the apply queue.
  reg [2:0] quiet_q;
  reg [BZA_SEQ_W-1:0] durable_next_q;
  wire quiet_now = ap_idle && jw_idle && !jw_rel_hold;
  wire catch_up = quiet_now && (quiet_q == 3'd4) && (durable_next_q != applied_seq);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_q <= 3'd0;
      durable_next_q <= {BZA_SEQ_W{1'b0}};
    end else begin
      quiet_q <= !quiet_now ? 3'd0 : (quiet_q == 3'd4) ? 3'd4 : quiet_q + 3'd1;
      durable_next_q <= jw_durable_seq + 1'b1;
    end
  end

  // Applied pointer
  // A fresh journal starts fully applied, so INIT loads the head, and a
  // finished replay has applied everything up to its stop point.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      applied_seq <= {BZA_SEQ_W{1'b0}};
      applied_off <= {BZA_RING_OFF_W{1'b0}};
    end else if (ap_applied_valid) begin
      applied_seq <= ap_applied_seq;
      applied_off <= ap_applied_off;
    end else if (rp_init_valid) begin
      applied_seq <= rp_stop_seq;
      applied_off <= rp_stop_off;
    end else if (init_pulse) begin
      applied_seq <= {head_seq_hi, head_seq_lo};
      applied_off <= head_off;
    end else if (catch_up) begin
      applied_seq <= durable_next_q;
      applied_off <= jw_durable_off;
    end
  end

  // Show the older of the applied pointer and a RELEASE record still releasing
  wire show_hold = jw_rel_hold && (jw_rel_hold_seq < applied_seq);
  assign shown_seq = show_hold ? jw_rel_hold_seq : applied_seq;
  assign shown_off = show_hold ? jw_rel_hold_off : applied_off;

  // Interrupt status
  // A new event wins over a clear in the same cycle.
  reg quiesce_seen;
  reg replay_done_seen;
  wire [IRQS-1:0] irq_set;
  wire [IRQS-1:0] irq_clear = (do_write && (word == W_IRQ_STATUS)) ? (wdata[IRQS-1:0] & byte_mask[IRQS-1:0]) : {IRQS{1'b0}};
  assign irq_set[IRQ_FATAL] = fatal_event && !fatal;
  assign irq_set[IRQ_ERRLOG] = log_pushed;
  assign irq_set[IRQ_ERRLOG_OVERFLOW] = log_dropped;
  assign irq_set[IRQ_QUIESCE_DONE] = quiesce_done && !quiesce_seen;
  assign irq_set[IRQ_REPLAY_DONE] = rp_done && !replay_done_seen;
  assign irq_set[IRQ_RING_STALL] = cs_cnt_ring_stall;

  reg irq_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status <= {IRQS{1'b0}};
      quiesce_seen <= 1'b0;
      replay_done_seen <= 1'b0;
      irq_q <= 1'b0;
    end else begin
      irq_status <= (irq_status & ~irq_clear) | irq_set;
      quiesce_seen <= quiesce_done;
      replay_done_seen <= rp_done;
      irq_q <= |(irq_status & irq_enable);
    end
  end

  assign irq = irq_q;

  // Counters
  wire [COUNTERS-1:0] count_hit;
  assign count_hit[C_WRITES] = in_cnt_write;
  assign count_hit[C_READS] = in_cnt_read;
  assign count_hit[C_INVALID] = in_err_invalid;
  assign count_hit[C_COMMITS] = jw_cnt_commit;
  assign count_hit[C_PROG_FAILS] = pt_cnt_prog_fail;
  assign count_hit[C_RETIRED] = pt_cnt_retire;
  assign count_hit[C_ABORTS] = pt_cnt_abort;
  assign count_hit[C_STALE_FWD] = ap_cnt_fwd;
  assign count_hit[C_STALE_REREAD] = ap_cnt_reread;
  assign count_hit[C_RING_STALLS] = cs_cnt_ring_stall;
  assign count_hit[C_GLITCHES] = pw_cnt_glitch;
  assign count_hit[C_GC_LANDED] = ap_cnt_gc_landed;
  assign count_hit[C_GC_DROPPED] = ap_cnt_gc_dropped;
  assign count_hit[C_ROLLED_BACK] = jw_cnt_rolled_back;
  assign count_hit[C_REPLAYED] = rp_cnt_replayed;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < COUNTERS; i = i + 1) begin
        count_q[i] <= 32'd0;
      end
    end else begin
      for (i = 0; i < COUNTERS; i = i + 1) begin
        if (clear_q) begin
          count_q[i] <= {31'd0, count_hit[i]};
        end else if (count_hit[i]) begin
          count_q[i] <= count_q[i] + 32'd1;
        end
      end
    end
  end

  // Outputs
  assign cr_intake_en = intake_en;
  assign cr_apply_pause = apply_pause;
  assign cr_init = init_pulse;
  assign cr_replay_start = replay_pulse;
  assign cr_fatal = fatal;
  assign cr_l2p_base = {l2p_base_hi, l2p_base_lo, 12'd0};
  assign cr_jnl_base = {jnl_base_hi, jnl_base_lo, 12'd0};
  assign cr_head_off = head_off;
  assign cr_head_seq = {head_seq_hi, head_seq_lo};
  assign cr_retry_limit = retry_limit;
  assign cr_debounce = debounce;

  // Unused inputs
  // PPROT is ignored by this slave.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_inputs = ^pprot;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
