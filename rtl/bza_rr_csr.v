// Bzura-RR CSR block

module bza_rr_csr (
    clk,
    rst_n,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pprot,
    prdata,
    pready,
    pslverr,
    irq,
    csr_enable,
    csr_retry_steps,
    csr_retry_max,
    csr_soft_reads,
    csr_hard_mag,
    csr_offset,
    csr_hard_iter,
    csr_soft_iter,
    csr_deltas,
    csr_llr,
    seq_tbl_page,
    seq_tbl_step,
    csr_tbl_offsets,
    csr_hist_index,
    csr_hist_write,
    csr_hist_wdata,
    csr_hist_clear,
    hist_cpu_rdata,
    fl_seen,
    job_in_use_count,
    job_ev_request,
    job_ev_hist_hit,
    seq_ev_read,
    dec_ev_decode,
    dec_ev_iter,
    out_ev_result_valid,
    out_ev_status,
    out_ev_corrected,
    sns_ev_stray_beat,
    sns_ev_reset_burst,
    sns_log_valid,
    sns_log_code,
    sns_log_detail,
    out_log_valid,
    out_log_code,
    out_log_detail
);

  `include "bza_rr_params.vh"
  `include "bza_rr_defs.vh"

  localparam integer WORD_W = 10;
  localparam integer IRQS = 4;
  localparam integer COUNTERS = 12;
  localparam integer STEP_W = BZA_RR_CORR_W;
  localparam integer LOG_CNT_W = 5;

  // Reset values
  localparam [BZA_RR_STEPS_W-1:0] RETRY_STEPS_RESET = 5'd16;
  localparam [BZA_RR_STEPS_W-1:0] RETRY_STEPS_MAX = 5'd16;
  localparam [BZA_RR_RETRY_MAX_W-1:0] RETRY_MAX_RESET = 4'd15;
  localparam [BZA_RR_SOFT_W-1:0] SOFT_READS_RESET = 3'd7;
  localparam [BZA_RR_HARD_MAG_W-1:0] HARD_MAG_RESET = 4'd8;
  localparam [BZA_RR_OFFSET_W-1:0] OFFSET_RESET = 2'd1;
  localparam [BZA_RR_ITER_W-1:0] HARD_ITER_RESET = 5'd10;
  localparam [BZA_RR_ITER_W-1:0] SOFT_ITER_RESET = 5'd20;

  // Register words
  localparam [WORD_W-1:0] W_ID = 10'h000;
  localparam [WORD_W-1:0] W_CTRL = 10'h001;
  localparam [WORD_W-1:0] W_STATUS = 10'h002;
  localparam [WORD_W-1:0] W_RETRY_STEPS = 10'h003;
  localparam [WORD_W-1:0] W_RETRY_MAX = 10'h004;
  localparam [WORD_W-1:0] W_SOFT_READS = 10'h005;
  localparam [WORD_W-1:0] W_HARD_MAG = 10'h006;
  localparam [WORD_W-1:0] W_OFFSET = 10'h007;
  localparam [WORD_W-1:0] W_ITER = 10'h008;
  localparam [WORD_W-1:0] W_HIST_ADDR = 10'h009;
  localparam [WORD_W-1:0] W_HIST_DATA = 10'h00A;
  localparam [WORD_W-1:0] W_IRQ_STATUS = 10'h00C;
  localparam [WORD_W-1:0] W_IRQ_ENABLE = 10'h00D;
  localparam [WORD_W-1:0] W_ERRLOG_STATUS = 10'h00E;
  localparam [WORD_W-1:0] W_ERRLOG_HEAD0 = 10'h00F;
  localparam [WORD_W-1:0] W_ERRLOG_HEAD1 = 10'h010;
  localparam [WORD_W-1:0] W_ERRLOG_POP = 10'h011;
  localparam [WORD_W-1:0] W_COUNTER_FIRST = 10'h040;
  localparam [WORD_W-1:0] W_COUNTER_LAST = 10'h04B;

  // Field positions
  localparam integer CTRL_ENABLE = 0;
  localparam integer CTRL_CLEAR_COUNTERS = 8;
  localparam integer CTRL_HIST_CLEAR = 9;
  localparam integer POP_ENTRY = 0;
  localparam integer POP_CLEAR_OVERFLOW = 1;

  // Interrupt bits
  localparam integer IRQ_ERRLOG = 0;
  localparam integer IRQ_ERRLOG_OVERFLOW = 1;
  localparam integer IRQ_UNCORRECTABLE = 2;
  localparam integer IRQ_READ_FAIL = 3;

  // Counter slots
  localparam integer C_REQUESTS = 0;
  localparam integer C_READS = 1;
  localparam integer C_RETRY_OK = 2;
  localparam integer C_SOFT_OK = 3;
  localparam integer C_UNCORRECTABLE = 4;
  localparam integer C_READ_FAIL = 5;
  localparam integer C_DECODES = 6;
  localparam integer C_ITERATIONS = 7;
  localparam integer C_CORRECTED = 8;
  localparam integer C_STRAY_BEATS = 9;
  localparam integer C_RESET_BURSTS = 10;
  localparam integer C_HISTORY_HITS = 11;

  input wire clk;
  input wire rst_n;

  // APB4 slave
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [11:0] paddr;
  input wire [31:0] pwdata;
  input wire [3:0] pstrb;
  input wire [2:0] pprot;
  output wire [31:0] prdata;
  output wire pready;
  output wire pslverr;
  output wire irq;

  // Configuration
  output wire csr_enable;
  output wire [BZA_RR_STEPS_W-1:0] csr_retry_steps;
  output wire [BZA_RR_RETRY_MAX_W-1:0] csr_retry_max;
  output wire [BZA_RR_SOFT_W-1:0] csr_soft_reads;
  output wire [BZA_RR_HARD_MAG_W-1:0] csr_hard_mag;
  output wire [BZA_RR_OFFSET_W-1:0] csr_offset;
  output wire [BZA_RR_ITER_W-1:0] csr_hard_iter;
  output wire [BZA_RR_ITER_W-1:0] csr_soft_iter;
  output wire [BZA_RR_PAGES*BZA_RR_DELTAS_W-1:0] csr_deltas;
  output wire [BZA_RR_PAGES*BZA_RR_LLR_ROW_W-1:0] csr_llr;

  // Retry table read
  input wire [BZA_RR_PAGE_W-1:0] seq_tbl_page;
  input wire [BZA_RR_STEP_W-1:0] seq_tbl_step;
  output wire [BZA_RR_OFFSETS_W-1:0] csr_tbl_offsets;

  // History access
  output wire [BZA_RR_HIST_W-1:0] csr_hist_index;
  output wire csr_hist_write;
  output wire [BZA_RR_STEP_W-1:0] csr_hist_wdata;
  output wire csr_hist_clear;
  input wire [BZA_RR_STEP_W-1:0] hist_cpu_rdata;

  // Status and events
  input wire fl_seen;
  input wire [BZA_RR_JOB_CNT_W-1:0] job_in_use_count;
  input wire job_ev_request;
  input wire job_ev_hist_hit;
  input wire seq_ev_read;
  input wire dec_ev_decode;
  input wire [BZA_RR_ITER_W-1:0] dec_ev_iter;
  input wire out_ev_result_valid;
  input wire [1:0] out_ev_status;
  input wire [BZA_RR_CORR_W-1:0] out_ev_corrected;
  input wire sns_ev_stray_beat;
  input wire sns_ev_reset_burst;

  // Error log sources
  input wire sns_log_valid;
  input wire [BZA_RR_ERR_W-1:0] sns_log_code;
  input wire [BZA_RR_INFO_W-1:0] sns_log_detail;
  input wire out_log_valid;
  input wire [BZA_RR_ERR_W-1:0] out_log_code;
  input wire [BZA_RR_INFO_W-1:0] out_log_detail;

  integer slot;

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
  // A transfer is decoded in every cycle in which it does not complete, so
  // an access phase that meets the first cycle after reset is decoded there
  // and completes one cycle later.
  wire complete = psel && penable && ready_q;
  wire decode = psel && !complete;
  wire [WORD_W-1:0] word = paddr[11:2];
  wire [31:0] byte_mask = {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};
  wire [31:0] write_data = pwdata & byte_mask;

  // Control registers
  reg enable;
  reg [BZA_RR_STEPS_W-1:0] retry_steps;
  reg [BZA_RR_RETRY_MAX_W-1:0] retry_max;
  reg [BZA_RR_SOFT_W-1:0] soft_reads;
  reg [BZA_RR_HARD_MAG_W-1:0] hard_mag;
  reg [BZA_RR_OFFSET_W-1:0] offset;
  reg [BZA_RR_ITER_W-1:0] hard_iter;
  reg [BZA_RR_ITER_W-1:0] soft_iter;
  reg [BZA_RR_HIST_W-1:0] hist_addr;
  reg [IRQS-1:0] irq_enable;
  reg [IRQS-1:0] irq_status;

  // Tables
  wire do_write;
  wire table_hit;
  wire [31:0] table_value;
  wire table_refused;
  wire soft_reads_fits;
  wire [BZA_RR_SOFT_W-1:0] soft_reads_new;

  bza_rr_csr_tables u_tables (
      .clk(clk),
      .rst_n(rst_n),
      .word(word),
      .write(do_write),
      .wdata(pwdata),
      .wmask(byte_mask),
      .hit(table_hit),
      .value(table_value),
      .refused(table_refused),
      .soft_reads(soft_reads),
      .soft_reads_next(soft_reads_new),
      .soft_reads_fits(soft_reads_fits),
      .seq_tbl_page(seq_tbl_page),
      .seq_tbl_step(seq_tbl_step),
      .csr_tbl_offsets(csr_tbl_offsets),
      .csr_deltas(csr_deltas),
      .csr_llr(csr_llr)
  );

  // Error log
  wire [LOG_CNT_W-1:0] log_count;
  wire log_overflow;
  wire [BZA_RR_ERR_W-1:0] log_head_code;
  wire [BZA_RR_INFO_W-1:0] log_head_detail;
  wire log_pushed;
  wire log_lost;
  wire pop_write = do_write && (word == W_ERRLOG_POP);
  wire log_pop = pop_write && write_data[POP_ENTRY];
  wire log_clear_overflow = pop_write && write_data[POP_CLEAR_OVERFLOW];

  bza_rr_csr_errlog u_errlog (
      .clk(clk),
      .rst_n(rst_n),
      .src_valid({out_log_valid, sns_log_valid}),
      .src_code({out_log_code, sns_log_code}),
      .src_detail({out_log_detail, sns_log_detail}),
      .log_pop(log_pop),
      .log_clear_overflow(log_clear_overflow),
      .log_count(log_count),
      .log_overflow(log_overflow),
      .log_head_code(log_head_code),
      .log_head_detail(log_head_detail),
      .log_pushed(log_pushed),
      .log_lost(log_lost)
  );

  // Counters
  wire [COUNTERS*STEP_W-1:0] count_step;
  wire [COUNTERS*32-1:0] count_value;
  wire ctrl_write = do_write && (word == W_CTRL) && pstrb[1];
  wire count_clear = ctrl_write && pwdata[CTRL_CLEAR_COUNTERS];
  wire result_retry_ok = out_ev_result_valid && (out_ev_status == BZA_RR_RETRY_OK);
  wire result_soft_ok = out_ev_result_valid && (out_ev_status == BZA_RR_SOFT_OK);
  wire result_uncorrectable = out_ev_result_valid && (out_ev_status == BZA_RR_UNCORRECTABLE);
  wire result_read_fail = out_ev_result_valid && (out_ev_status == BZA_RR_READ_FAIL);
  wire [STEP_W-1:0] one = {{(STEP_W - 1) {1'b0}}, 1'b1};
  wire [STEP_W-1:0] none = {STEP_W{1'b0}};

  assign count_step[C_REQUESTS*STEP_W+:STEP_W] = job_ev_request ? one : none;
  assign count_step[C_READS*STEP_W+:STEP_W] = seq_ev_read ? one : none;
  assign count_step[C_RETRY_OK*STEP_W+:STEP_W] = result_retry_ok ? one : none;
  assign count_step[C_SOFT_OK*STEP_W+:STEP_W] = result_soft_ok ? one : none;
  assign count_step[C_UNCORRECTABLE*STEP_W+:STEP_W] = result_uncorrectable ? one : none;
  assign count_step[C_READ_FAIL*STEP_W+:STEP_W] = result_read_fail ? one : none;
  assign count_step[C_DECODES*STEP_W+:STEP_W] = dec_ev_decode ? one : none;
  assign count_step[C_ITERATIONS*STEP_W+:STEP_W] = dec_ev_decode ?
      {{(STEP_W - BZA_RR_ITER_W) {1'b0}}, dec_ev_iter} : none;
  assign count_step[C_CORRECTED*STEP_W+:STEP_W] = out_ev_result_valid ? out_ev_corrected : none;
  assign count_step[C_STRAY_BEATS*STEP_W+:STEP_W] = sns_ev_stray_beat ? one : none;
  assign count_step[C_RESET_BURSTS*STEP_W+:STEP_W] = sns_ev_reset_burst ? one : none;
  assign count_step[C_HISTORY_HITS*STEP_W+:STEP_W] = job_ev_hist_hit ? one : none;

  bza_rr_csr_counters #(
      .COUNTERS(COUNTERS),
      .STEP_W  (STEP_W)
  ) u_counters (
      .clk(clk),
      .rst_n(rst_n),
      .count_clear(count_clear),
      .count_step(count_step),
      .count_value(count_value)
  );

  // Status words
  wire idle = (job_in_use_count == {BZA_RR_JOB_CNT_W{1'b0}});
  wire [31:0] status_word = {11'd0, job_in_use_count, 14'd0, idle, fl_seen};
  wire [31:0] log_status_word = {23'd0, log_overflow, {(8 - LOG_CNT_W) {1'b0}}, log_count};

  // Read decode
  reg [31:0] read_value;
  reg readable;
  reg writable;

  always @(*) begin
    read_value = 32'd0;
    readable   = 1'b1;
    writable   = 1'b0;
    case (word)
      W_ID: read_value = BZA_RR_ID;
      W_CTRL: begin
        read_value = {31'd0, enable};
        writable   = 1'b1;
      end
      W_STATUS: read_value = status_word;
      W_RETRY_STEPS: begin
        read_value = {{(32 - BZA_RR_STEPS_W) {1'b0}}, retry_steps};
        writable   = 1'b1;
      end
      W_RETRY_MAX: begin
        read_value = {{(32 - BZA_RR_RETRY_MAX_W) {1'b0}}, retry_max};
        writable   = 1'b1;
      end
      W_SOFT_READS: begin
        read_value = {{(32 - BZA_RR_SOFT_W) {1'b0}}, soft_reads};
        writable   = 1'b1;
      end
      W_HARD_MAG: begin
        read_value = {{(32 - BZA_RR_HARD_MAG_W) {1'b0}}, hard_mag};
        writable   = 1'b1;
      end
      W_OFFSET: begin
        read_value = {{(32 - BZA_RR_OFFSET_W) {1'b0}}, offset};
        writable   = 1'b1;
      end
      W_ITER: begin
        read_value = {19'd0, soft_iter, 3'd0, hard_iter};
        writable   = 1'b1;
      end
      W_HIST_ADDR: begin
        read_value = {{(32 - BZA_RR_HIST_W) {1'b0}}, hist_addr};
        writable   = 1'b1;
      end
      W_HIST_DATA: begin
        read_value = {{(32 - BZA_RR_STEP_W) {1'b0}}, hist_cpu_rdata};
        writable   = 1'b1;
      end
      W_IRQ_STATUS: begin
        read_value = {{(32 - IRQS) {1'b0}}, irq_status};
        writable   = 1'b1;
      end
      W_IRQ_ENABLE: begin
        read_value = {{(32 - IRQS) {1'b0}}, irq_enable};
        writable   = 1'b1;
      end
      W_ERRLOG_STATUS: read_value = log_status_word;
      W_ERRLOG_HEAD0: read_value = {{(32 - BZA_RR_ERR_W) {1'b0}}, log_head_code};
      W_ERRLOG_HEAD1: read_value = log_head_detail;
      W_ERRLOG_POP: begin
        readable = 1'b0;
        writable = 1'b1;
      end
      default: begin
        if ((word >= W_COUNTER_FIRST) && (word <= W_COUNTER_LAST)) begin
          for (slot = 0; slot < COUNTERS; slot = slot + 1) begin
            if (word[3:0] == slot[3:0]) begin
              read_value = count_value[slot*32+:32];
            end
          end
        end else if (table_hit) begin
          read_value = table_value;
          writable   = 1'b1;
        end else begin
          readable = 1'b0;
        end
      end
    endcase
  end

  // Refused values
  // Each check merges the written bytes into its own register, so that the
  // read multiplexer stays off the decode path.
  wire [BZA_RR_STEPS_W-1:0] retry_steps_new = (retry_steps & ~byte_mask[BZA_RR_STEPS_W-1:0]) |
      write_data[BZA_RR_STEPS_W-1:0];
  assign soft_reads_new = (soft_reads & ~byte_mask[BZA_RR_SOFT_W-1:0]) | write_data[BZA_RR_SOFT_W-1:0];
  wire [BZA_RR_HARD_MAG_W-1:0] hard_mag_new = (hard_mag & ~byte_mask[BZA_RR_HARD_MAG_W-1:0]) |
      write_data[BZA_RR_HARD_MAG_W-1:0];
  wire [BZA_RR_ITER_W-1:0] hard_iter_new = (hard_iter & ~byte_mask[BZA_RR_ITER_W-1:0]) |
      write_data[BZA_RR_ITER_W-1:0];
  wire [BZA_RR_ITER_W-1:0] soft_iter_new = (soft_iter & ~byte_mask[8+:BZA_RR_ITER_W]) |
      write_data[8+:BZA_RR_ITER_W];
  wire retry_steps_bad = (retry_steps_new == {BZA_RR_STEPS_W{1'b0}}) ||
      (retry_steps_new > RETRY_STEPS_MAX);
  wire soft_reads_bad = ((soft_reads_new != 3'd0) && (soft_reads_new != 3'd3) &&
      (soft_reads_new != 3'd5) && (soft_reads_new != 3'd7)) || !soft_reads_fits;
  wire hard_mag_bad = (hard_mag_new == {BZA_RR_HARD_MAG_W{1'b0}});
  wire iter_bad = (hard_iter_new == {BZA_RR_ITER_W{1'b0}}) || (soft_iter_new == {BZA_RR_ITER_W{1'b0}});
  reg refused;

  always @(*) begin
    case (word)
      W_RETRY_STEPS: refused = retry_steps_bad;
      W_SOFT_READS: refused = soft_reads_bad;
      W_HARD_MAG: refused = hard_mag_bad;
      W_ITER: refused = iter_bad;
      default: refused = table_refused;
    endcase
  end

  // Decode registers
  // Read data and PSLVERR are registered before the completing cycle, so the
  // read path starts from flops.
  wire transfer_ok = pwrite ? (writable && !refused) : readable;
  reg [31:0] rdata_q;
  reg slverr_q;
  reg write_ok;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdata_q  <= 32'd0;
      slverr_q <= 1'b0;
      write_ok <= 1'b0;
    end else begin
      rdata_q  <= (decode && !pwrite && transfer_ok) ? read_value : 32'd0;
      slverr_q <= decode && !transfer_ok;
      write_ok <= decode && pwrite && transfer_ok;
    end
  end

  assign prdata   = rdata_q;
  assign pslverr  = slverr_q;
  assign do_write = complete && pwrite && write_ok;

  // Register writes
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable      <= 1'b1;
      retry_steps <= RETRY_STEPS_RESET;
      retry_max   <= RETRY_MAX_RESET;
      soft_reads  <= SOFT_READS_RESET;
      hard_mag    <= HARD_MAG_RESET;
      offset      <= OFFSET_RESET;
      hard_iter   <= HARD_ITER_RESET;
      soft_iter   <= SOFT_ITER_RESET;
      hist_addr   <= {BZA_RR_HIST_W{1'b0}};
      irq_enable  <= {IRQS{1'b0}};
    end else if (do_write) begin
      case (word)
        W_CTRL: begin
          if (pstrb[0]) begin
            enable <= pwdata[CTRL_ENABLE];
          end
        end
        W_RETRY_STEPS: retry_steps <= retry_steps_new;
        W_RETRY_MAX:
        retry_max <= (retry_max & ~byte_mask[BZA_RR_RETRY_MAX_W-1:0]) | write_data[BZA_RR_RETRY_MAX_W-1:0];
        W_SOFT_READS: soft_reads <= soft_reads_new;
        W_HARD_MAG: hard_mag <= hard_mag_new;
        W_OFFSET:
        offset <= (offset & ~byte_mask[BZA_RR_OFFSET_W-1:0]) | write_data[BZA_RR_OFFSET_W-1:0];
        W_ITER: begin
          hard_iter <= hard_iter_new;
          soft_iter <= soft_iter_new;
        end
        W_HIST_ADDR:
        hist_addr <= (hist_addr & ~byte_mask[BZA_RR_HIST_W-1:0]) | write_data[BZA_RR_HIST_W-1:0];
        W_IRQ_ENABLE: irq_enable <= (irq_enable & ~byte_mask[IRQS-1:0]) | write_data[IRQS-1:0];
        default: ;
      endcase
    end
  end

  // History access
  // The entry changes at the end of the access cycle, so a read set up in
  // the next cycle already sees it.
  assign csr_hist_index = hist_addr;
  assign csr_hist_write = do_write && (word == W_HIST_DATA) && pstrb[0];
  assign csr_hist_wdata = pwdata[BZA_RR_STEP_W-1:0];
  assign csr_hist_clear = ctrl_write && pwdata[CTRL_HIST_CLEAR];

  // Interrupt status
  // A new event wins over a clear in the same cycle.
  wire [IRQS-1:0] irq_set;
  wire [IRQS-1:0] irq_clear = (do_write && (word == W_IRQ_STATUS)) ? write_data[IRQS-1:0] : {IRQS{1'b0}};
  assign irq_set[IRQ_ERRLOG] = log_pushed;
  assign irq_set[IRQ_ERRLOG_OVERFLOW] = log_lost;
  assign irq_set[IRQ_UNCORRECTABLE] = result_uncorrectable;
  assign irq_set[IRQ_READ_FAIL] = result_read_fail;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status <= {IRQS{1'b0}};
    end else begin
      irq_status <= (irq_status & ~irq_clear) | irq_set;
    end
  end

  assign irq = |(irq_status & irq_enable);

  // Configuration outputs
  assign csr_enable = enable;
  assign csr_retry_steps = retry_steps;
  assign csr_retry_max = retry_max;
  assign csr_soft_reads = soft_reads;
  assign csr_hard_mag = hard_mag;
  assign csr_offset = offset;
  assign csr_hard_iter = hard_iter;
  assign csr_soft_iter = soft_iter;

  // Unused inputs
  // PPROT and the byte lanes of PADDR are ignored by this slave.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_inputs = ^{pprot, paddr[1:0]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
