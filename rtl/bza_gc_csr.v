// Collector CSR block

module bza_gc_csr (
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
    power_fail_n,
    irq,
    cr_frozen,
    cr_enable,
    cr_force,
    cr_hold,
    cr_gc_low,
    cr_gc_high,
    cr_victim_max,
    cr_sb_pages,
    cr_max_inflight,
    cr_copy_retry,
    cr_rescan_limit,
    cr_settle,
    cr_p2l_buf,
    cr_l2p_base,
    cr_head_seq,
    cr_floor,
    cr_floor_write,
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
    cr_recount_valid,
    cr_recount_sb,
    sc_recount_ready,
    sc_recount_done,
    sc_recount_ok,
    sc_recount_count,
    tb_init_done,
    tb_free_count,
    se_collecting,
    se_busy,
    sc_busy,
    er_idle,
    er_floors_ok,
    er_rel_seq_max,
    er_wait_count,
    mv_in_use,
    ax_outstanding,
    tb_err_valid,
    tb_err_code,
    tb_err_info,
    sc_err_valid,
    sc_err_code,
    sc_err_info,
    mv_err_valid,
    mv_err_code,
    mv_err_info,
    er_err_valid,
    er_err_code,
    er_err_info,
    fl_err_valid,
    fl_err_code,
    fl_err_info,
    tb_evt_release,
    tb_evt_seal,
    se_evt_pass,
    se_evt_claim,
    sc_evt_valid_mu,
    mv_evt_copy,
    mv_evt_landed,
    mv_evt_dropped,
    mv_evt_remap_error,
    mv_evt_program_fail,
    mv_evt_read_fail,
    er_evt_rescan,
    er_evt_stuck,
    er_evt_erase,
    er_evt_erase_fail,
    er_evt_free
);

  `include "bza_gc_params.vh"
  `include "bza_gc_defs.vh"

  localparam integer SH = BZA_GC_SHARDS;
  localparam integer WORD_W = BZA_GC_APB_ADDR_W - 2;
  localparam integer IRQS = 7;
  localparam integer COUNTERS = 17;
  localparam integer STEP_W = 3;
  localparam integer SOURCES = 6;
  localparam integer BASE_LO_W = 20;
  localparam integer BASE_HI_W = 8;
  localparam integer TBL_ARG_W = BZA_GC_CNT_W;
  localparam [31:0] ID_VALUE = 32'hB2A7_6C01;

  // Reset values
  localparam [BZA_GC_FREE_CNT_W-1:0] GC_LOW_RESET = 13'd16;
  localparam [BZA_GC_FREE_CNT_W-1:0] GC_HIGH_RESET = 13'd32;
  localparam [BZA_GC_PAGES_W-1:0] VICTIM_MAX_RESET = 21'h10_0000;
  localparam [BZA_GC_PAGES_W-1:0] SB_PAGES_RESET = 21'd1024;
  localparam [BZA_GC_PAGES_W-1:0] SB_PAGES_MAX = 21'h10_0000;
  localparam [BZA_GC_INFLIGHT_W-1:0] MAX_INFLIGHT_RESET = 9'd256;
  localparam [BZA_GC_INFLIGHT_W-1:0] MAX_INFLIGHT_MAX = 9'd256;
  localparam [BZA_GC_RETRY_W-1:0] COPY_RETRY_RESET = 4'd3;
  localparam [BZA_GC_RESCAN_W-1:0] RESCAN_LIMIT_RESET = 4'd3;
  localparam [BZA_GC_SETTLE_W-1:0] SETTLE_RESET = 16'd1024;

  // Register words
  localparam [WORD_W-1:0] W_ID = 10'h000;
  localparam [WORD_W-1:0] W_CTRL = 10'h001;
  localparam [WORD_W-1:0] W_STATUS = 10'h002;
  localparam [WORD_W-1:0] W_GC_LOW = 10'h003;
  localparam [WORD_W-1:0] W_GC_HIGH = 10'h004;
  localparam [WORD_W-1:0] W_VICTIM_MAX = 10'h005;
  localparam [WORD_W-1:0] W_SB_PAGES = 10'h006;
  localparam [WORD_W-1:0] W_MAX_INFLIGHT = 10'h007;
  localparam [WORD_W-1:0] W_COPY_RETRY = 10'h008;
  localparam [WORD_W-1:0] W_RESCAN_LIMIT = 10'h009;
  localparam [WORD_W-1:0] W_SETTLE = 10'h00A;
  localparam [WORD_W-1:0] W_DEBOUNCE = 10'h00B;
  localparam [WORD_W-1:0] W_P2L_BUF_LO = 10'h00C;
  localparam [WORD_W-1:0] W_P2L_BUF_HI = 10'h00D;
  localparam [WORD_W-1:0] W_IRQ_STATUS = 10'h030;
  localparam [WORD_W-1:0] W_IRQ_ENABLE = 10'h031;
  localparam [WORD_W-1:0] W_ERRLOG_STATUS = 10'h032;
  localparam [WORD_W-1:0] W_ERRLOG_HEAD0 = 10'h033;
  localparam [WORD_W-1:0] W_ERRLOG_HEAD1 = 10'h034;
  localparam [WORD_W-1:0] W_ERRLOG_POP = 10'h035;
  localparam [WORD_W-1:0] W_TBL_ARG = 10'h038;
  localparam [WORD_W-1:0] W_TBL_CMD = 10'h039;
  localparam [WORD_W-1:0] W_TBL_RESULT = 10'h03A;
  localparam [WORD_W-1:0] W_RECOUNT = 10'h03B;
  localparam [WORD_W-1:0] W_RECOUNT_RESULT = 10'h03C;
  localparam [WORD_W-1:0] W_OUTSTANDING = 10'h03D;
  localparam [WORD_W-1:0] W_COUNTER_FIRST = 10'h040;
  localparam [WORD_W-1:0] W_COUNTER_LAST = 10'h050;

  // Per-shard register groups
  // A group holds eight words, LO and HI for each shard, so word[9:3] names
  // the group, word[2:1] the shard and word[0] the half.
  localparam [WORD_W-4:0] G_L2P_BASE = 7'h02;
  localparam [WORD_W-4:0] G_HEAD_SEQ = 7'h03;
  localparam [WORD_W-4:0] G_FLOOR = 7'h04;
  localparam [WORD_W-4:0] G_REL_SEQ_MAX = 7'h05;

  // Interrupt bits
  localparam integer IRQ_ERRLOG = 0;
  localparam integer IRQ_ERRLOG_OVERFLOW = 1;
  localparam integer IRQ_STUCK = 2;
  localparam integer IRQ_ERASE_FAIL = 3;
  localparam integer IRQ_POWER_FAIL = 4;
  localparam integer IRQ_TABLE_DONE = 5;
  localparam integer IRQ_RECOUNT_DONE = 6;

  // Counter slots
  localparam integer C_RELEASES = 0;
  localparam integer C_SEALS = 1;
  localparam integer C_PASSES = 2;
  localparam integer C_VICTIMS = 3;
  localparam integer C_VALID_MUS = 4;
  localparam integer C_COPIES = 5;
  localparam integer C_LANDED = 6;
  localparam integer C_DROPPED = 7;
  localparam integer C_REMAP_ERRORS = 8;
  localparam integer C_PROGRAM_FAILS = 9;
  localparam integer C_READ_FAILS = 10;
  localparam integer C_RESCANS = 11;
  localparam integer C_STUCK = 12;
  localparam integer C_ERASES = 13;
  localparam integer C_ERASE_FAILS = 14;
  localparam integer C_FREED = 15;
  localparam integer C_GLITCHES = 16;

  input wire clk;
  input wire rst_n;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [BZA_GC_APB_ADDR_W-1:0] paddr;
  input wire [BZA_GC_APB_DATA_W-1:0] pwdata;
  input wire [3:0] pstrb;
  input wire [2:0] pprot;
  output wire pready;
  output wire [BZA_GC_APB_DATA_W-1:0] prdata;
  output wire pslverr;
  input wire power_fail_n;
  output wire irq;
  output wire cr_frozen;
  output wire cr_enable;
  output wire cr_force;
  output wire cr_hold;
  output wire [BZA_GC_FREE_CNT_W-1:0] cr_gc_low;
  output wire [BZA_GC_FREE_CNT_W-1:0] cr_gc_high;
  output wire [BZA_GC_PAGES_W-1:0] cr_victim_max;
  output wire [BZA_GC_PAGES_W-1:0] cr_sb_pages;
  output wire [BZA_GC_INFLIGHT_W-1:0] cr_max_inflight;
  output wire [BZA_GC_RETRY_W-1:0] cr_copy_retry;
  output wire [BZA_GC_RESCAN_W-1:0] cr_rescan_limit;
  output wire [BZA_GC_SETTLE_W-1:0] cr_settle;
  output wire [BZA_GC_AXI_ADDR_W-1:0] cr_p2l_buf;
  output wire [SH*BZA_GC_AXI_ADDR_W-1:0] cr_l2p_base;
  output wire [SH*BZA_GC_SEQ_W-1:0] cr_head_seq;
  output wire [SH*BZA_GC_SEQ_W-1:0] cr_floor;
  output wire [SH-1:0] cr_floor_write;
  output wire cr_tb_valid;
  output wire [BZA_GC_OP_W-1:0] cr_tb_op;
  output wire [BZA_GC_SB_W-1:0] cr_tb_sb;
  output wire [BZA_GC_STATE_W-1:0] cr_tb_state;
  output wire [7:0] cr_tb_expect;
  output wire [BZA_GC_ARG_W-1:0] cr_tb_arg;
  input wire tb_cr_ready;
  input wire tb_cr_rsp_valid;
  input wire tb_cr_rsp_ok;
  input wire [BZA_GC_STATE_W-1:0] tb_cr_rsp_state;
  input wire [BZA_GC_CNT_W-1:0] tb_cr_rsp_count;
  output wire cr_recount_valid;
  output wire [BZA_GC_SB_W-1:0] cr_recount_sb;
  input wire sc_recount_ready;
  input wire sc_recount_done;
  input wire sc_recount_ok;
  input wire [BZA_GC_PAGES_W-1:0] sc_recount_count;
  input wire tb_init_done;
  input wire [BZA_GC_FREE_CNT_W-1:0] tb_free_count;
  input wire se_collecting;
  input wire se_busy;
  input wire sc_busy;
  input wire er_idle;
  input wire er_floors_ok;
  input wire [SH*BZA_GC_SEQ_W-1:0] er_rel_seq_max;
  input wire [2:0] er_wait_count;
  input wire [BZA_GC_INFLIGHT_W-1:0] mv_in_use;
  input wire [4:0] ax_outstanding;
  input wire tb_err_valid;
  input wire [BZA_GC_ERR_W-1:0] tb_err_code;
  input wire [BZA_GC_INFO_W-1:0] tb_err_info;
  input wire sc_err_valid;
  input wire [BZA_GC_ERR_W-1:0] sc_err_code;
  input wire [BZA_GC_INFO_W-1:0] sc_err_info;
  input wire mv_err_valid;
  input wire [BZA_GC_ERR_W-1:0] mv_err_code;
  input wire [BZA_GC_INFO_W-1:0] mv_err_info;
  input wire er_err_valid;
  input wire [BZA_GC_ERR_W-1:0] er_err_code;
  input wire [BZA_GC_INFO_W-1:0] er_err_info;
  input wire fl_err_valid;
  input wire [BZA_GC_ERR_W-1:0] fl_err_code;
  input wire [BZA_GC_INFO_W-1:0] fl_err_info;
  input wire [SH-1:0] tb_evt_release;
  input wire tb_evt_seal;
  input wire se_evt_pass;
  input wire se_evt_claim;
  input wire sc_evt_valid_mu;
  input wire mv_evt_copy;
  input wire mv_evt_landed;
  input wire mv_evt_dropped;
  input wire mv_evt_remap_error;
  input wire mv_evt_program_fail;
  input wire mv_evt_read_fail;
  input wire er_evt_rescan;
  input wire er_evt_stuck;
  input wire er_evt_erase;
  input wire er_evt_erase_fail;
  input wire er_evt_free;

  integer s;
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
  wire setup = psel && !penable;
  wire access = psel && penable && ready_q;
  wire [WORD_W-1:0] word = paddr[BZA_GC_APB_ADDR_W-1:2];
  wire [WORD_W-4:0] group = word[WORD_W-1:3];
  wire [BZA_GC_SHARD_W-1:0] lane = word[2:1];
  wire upper = word[0];
  wire aligned = (paddr[1:0] == 2'b00);
  wire [31:0] byte_mask = {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};
  wire [31:0] write_data = pwdata & byte_mask;

  // Control registers
  reg enable;
  reg hold;
  reg [BZA_GC_FREE_CNT_W-1:0] gc_low;
  reg [BZA_GC_FREE_CNT_W-1:0] gc_high;
  reg [BZA_GC_PAGES_W-1:0] victim_max;
  reg [BZA_GC_PAGES_W-1:0] sb_pages;
  reg [BZA_GC_INFLIGHT_W-1:0] max_inflight;
  reg [BZA_GC_RETRY_W-1:0] copy_retry;
  reg [BZA_GC_RESCAN_W-1:0] rescan_limit;
  reg [BZA_GC_SETTLE_W-1:0] settle;
  reg [BZA_GC_DEBOUNCE_W-1:0] debounce;
  reg [BASE_LO_W-1:0] p2l_lo;
  reg [BASE_HI_W-1:0] p2l_hi;
  reg [SH*BASE_LO_W-1:0] l2p_lo;
  reg [SH*BASE_HI_W-1:0] l2p_hi;
  reg [TBL_ARG_W-1:0] tbl_arg;
  reg [IRQS-1:0] irq_enable;
  reg [IRQS-1:0] irq_status;
  reg force_q;
  reg [SH-1:0] floor_write_q;

  // Sequence pairs with staged LO halves and read holds
  reg [SH*32-1:0] head_lo;
  reg [SH*32-1:0] head_hi;
  reg [SH*32-1:0] head_stage;
  reg [SH*32-1:0] head_hold;
  reg [SH*32-1:0] floor_lo;
  reg [SH*32-1:0] floor_hi;
  reg [SH*32-1:0] floor_stage;
  reg [SH*32-1:0] floor_hold;
  reg [SH*32-1:0] max_hold;

  // Power fail
  wire power_take;
  wire power_taken;
  wire power_glitch;

  bza_gc_csr_power u_power (
      .clk(clk),
      .rst_n(rst_n),
      .power_fail_n(power_fail_n),
      .debounce(debounce),
      .power_take(power_take),
      .power_taken(power_taken),
      .power_glitch(power_glitch)
  );

  // Table access and recount
  wire tbl_busy;
  wire [31:0] tbl_result;
  wire tbl_done;
  wire tbl_refused_valid;
  wire [BZA_GC_SB_W-1:0] tbl_refused_sb;
  wire recount_busy;
  wire [31:0] recount_result;
  wire recount_done;
  wire do_write;
  wire tbl_start = do_write && (word == W_TBL_CMD);
  wire recount_start = do_write && (word == W_RECOUNT);

  bza_gc_csr_table u_table (
      .clk(clk),
      .rst_n(rst_n),
      .hold(hold),
      .tbl_start(tbl_start),
      .tbl_op(write_data[17:16]),
      .tbl_sb(write_data[BZA_GC_SB_W-1:0]),
      .tbl_state(write_data[14:12]),
      .tbl_arg(tbl_arg),
      .tbl_busy(tbl_busy),
      .tbl_result(tbl_result),
      .tbl_done(tbl_done),
      .tbl_refused_valid(tbl_refused_valid),
      .tbl_refused_sb(tbl_refused_sb),
      .recount_start(recount_start),
      .recount_sb(write_data[BZA_GC_SB_W-1:0]),
      .recount_busy(recount_busy),
      .recount_result(recount_result),
      .recount_done(recount_done),
      .cr_tb_valid(cr_tb_valid),
      .cr_tb_op(cr_tb_op),
      .cr_tb_sb(cr_tb_sb),
      .cr_tb_state(cr_tb_state),
      .cr_tb_expect(cr_tb_expect),
      .cr_tb_arg(cr_tb_arg),
      .tb_cr_ready(tb_cr_ready),
      .tb_cr_rsp_valid(tb_cr_rsp_valid),
      .tb_cr_rsp_ok(tb_cr_rsp_ok),
      .tb_cr_rsp_state(tb_cr_rsp_state),
      .tb_cr_rsp_count(tb_cr_rsp_count),
      .cr_recount_valid(cr_recount_valid),
      .cr_recount_sb(cr_recount_sb),
      .sc_recount_ready(sc_recount_ready),
      .sc_recount_done(sc_recount_done),
      .sc_recount_ok(sc_recount_ok),
      .sc_recount_count(sc_recount_count)
  );

  // Error log
  // The CSR block is the last source, with its own WRITE_REFUSED.
  wire csr_err_valid = tbl_refused_valid;
  wire [BZA_GC_ERR_W-1:0] csr_err_code = BZA_GC_E_WRITE_REFUSED;
  wire [BZA_GC_INFO_W-1:0] csr_err_info = {{(BZA_GC_INFO_W - BZA_GC_SB_W) {1'b0}}, tbl_refused_sb};
  wire [4:0] log_count;
  wire log_overflow;
  wire [BZA_GC_ERR_W-1:0] log_head_code;
  wire [BZA_GC_INFO_W-1:0] log_head_info;
  wire log_pushed;
  wire [SOURCES-1:0] log_queue_lost;
  wire log_full_lost;
  wire log_pop = do_write && (word == W_ERRLOG_POP) && write_data[0];
  wire log_clear_overflow = do_write && (word == W_ERRLOG_POP) && write_data[1];

  bza_gc_csr_errlog #(
      .SOURCES(SOURCES)
  ) u_errlog (
      .clk(clk),
      .rst_n(rst_n),
      .src_valid({
        csr_err_valid, fl_err_valid, er_err_valid, mv_err_valid, sc_err_valid, tb_err_valid
      }),
      .src_code({csr_err_code, fl_err_code, er_err_code, mv_err_code, sc_err_code, tb_err_code}),
      .src_info({csr_err_info, fl_err_info, er_err_info, mv_err_info, sc_err_info, tb_err_info}),
      .log_pop(log_pop),
      .log_clear_overflow(log_clear_overflow),
      .log_count(log_count),
      .log_overflow(log_overflow),
      .log_head_code(log_head_code),
      .log_head_info(log_head_info),
      .log_pushed(log_pushed),
      .log_queue_lost(log_queue_lost),
      .log_full_lost(log_full_lost)
  );

  // Counters
  wire [COUNTERS*STEP_W-1:0] count_step;
  wire [COUNTERS*32-1:0] count_value;
  wire [STEP_W-1:0] release_step = {2'b00, tb_evt_release[0]} + {2'b00, tb_evt_release[1]} +
      {2'b00, tb_evt_release[2]} + {2'b00, tb_evt_release[3]};
  wire count_clear = do_write && (word == W_CTRL) && write_data[8];

  assign count_step[C_RELEASES*STEP_W+:STEP_W] = release_step;
  assign count_step[C_SEALS*STEP_W+:STEP_W] = {2'b00, tb_evt_seal};
  assign count_step[C_PASSES*STEP_W+:STEP_W] = {2'b00, se_evt_pass};
  assign count_step[C_VICTIMS*STEP_W+:STEP_W] = {2'b00, se_evt_claim};
  assign count_step[C_VALID_MUS*STEP_W+:STEP_W] = {2'b00, sc_evt_valid_mu};
  assign count_step[C_COPIES*STEP_W+:STEP_W] = {2'b00, mv_evt_copy};
  assign count_step[C_LANDED*STEP_W+:STEP_W] = {2'b00, mv_evt_landed};
  assign count_step[C_DROPPED*STEP_W+:STEP_W] = {2'b00, mv_evt_dropped};
  assign count_step[C_REMAP_ERRORS*STEP_W+:STEP_W] = {2'b00, mv_evt_remap_error};
  assign count_step[C_PROGRAM_FAILS*STEP_W+:STEP_W] = {2'b00, mv_evt_program_fail};
  assign count_step[C_READ_FAILS*STEP_W+:STEP_W] = {2'b00, mv_evt_read_fail};
  assign count_step[C_RESCANS*STEP_W+:STEP_W] = {2'b00, er_evt_rescan};
  assign count_step[C_STUCK*STEP_W+:STEP_W] = {2'b00, er_evt_stuck};
  assign count_step[C_ERASES*STEP_W+:STEP_W] = {2'b00, er_evt_erase};
  assign count_step[C_ERASE_FAILS*STEP_W+:STEP_W] = {2'b00, er_evt_erase_fail};
  assign count_step[C_FREED*STEP_W+:STEP_W] = {2'b00, er_evt_free};
  assign count_step[C_GLITCHES*STEP_W+:STEP_W] = {2'b00, power_glitch};

  bza_gc_csr_counters #(
      .COUNTERS(COUNTERS)
  ) u_counters (
      .clk(clk),
      .rst_n(rst_n),
      .count_clear(count_clear),
      .count_step(count_step),
      .count_value(count_value)
  );

  // Status words
  wire idle = er_idle && !sc_busy && (er_wait_count == 3'd0);
  wire [31:0] status_word = {
    3'b000,
    tb_free_count,
    5'd0,
    er_wait_count,
    1'b0,
    power_taken,
    er_floors_ok,
    idle,
    sc_busy,
    se_busy,
    se_collecting,
    tb_init_done
  };
  wire [31:0] outstanding_word = {7'd0, mv_in_use, 11'd0, ax_outstanding};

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
        read_value = {29'd0, hold, 1'b0, enable};
        writable   = 1'b1;
      end
      W_STATUS: read_value = status_word;
      W_GC_LOW: begin
        read_value = {{(32 - BZA_GC_FREE_CNT_W) {1'b0}}, gc_low};
        writable   = 1'b1;
      end
      W_GC_HIGH: begin
        read_value = {{(32 - BZA_GC_FREE_CNT_W) {1'b0}}, gc_high};
        writable   = 1'b1;
      end
      W_VICTIM_MAX: begin
        read_value = {{(32 - BZA_GC_PAGES_W) {1'b0}}, victim_max};
        writable   = 1'b1;
      end
      W_SB_PAGES: begin
        read_value = {{(32 - BZA_GC_PAGES_W) {1'b0}}, sb_pages};
        writable   = 1'b1;
      end
      W_MAX_INFLIGHT: begin
        read_value = {{(32 - BZA_GC_INFLIGHT_W) {1'b0}}, max_inflight};
        writable   = 1'b1;
      end
      W_COPY_RETRY: begin
        read_value = {{(32 - BZA_GC_RETRY_W) {1'b0}}, copy_retry};
        writable   = 1'b1;
      end
      W_RESCAN_LIMIT: begin
        read_value = {{(32 - BZA_GC_RESCAN_W) {1'b0}}, rescan_limit};
        writable   = 1'b1;
      end
      W_SETTLE: begin
        read_value = {{(32 - BZA_GC_SETTLE_W) {1'b0}}, settle};
        writable   = 1'b1;
      end
      W_DEBOUNCE: begin
        read_value = {{(32 - BZA_GC_DEBOUNCE_W) {1'b0}}, debounce};
        writable   = 1'b1;
      end
      W_P2L_BUF_LO: begin
        read_value = {p2l_lo, 12'd0};
        writable   = 1'b1;
      end
      W_P2L_BUF_HI: begin
        read_value = {{(32 - BASE_HI_W) {1'b0}}, p2l_hi};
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
      W_ERRLOG_STATUS: read_value = {23'd0, log_overflow, 3'd0, log_count};
      W_ERRLOG_HEAD0: read_value = {{(32 - BZA_GC_ERR_W) {1'b0}}, log_head_code};
      W_ERRLOG_HEAD1: read_value = log_head_info;
      W_ERRLOG_POP: begin
        readable = 1'b0;
        writable = 1'b1;
      end
      W_TBL_ARG: begin
        read_value = {{(32 - TBL_ARG_W) {1'b0}}, tbl_arg};
        writable   = 1'b1;
      end
      W_TBL_CMD: begin
        readable = 1'b0;
        writable = 1'b1;
      end
      W_TBL_RESULT: read_value = tbl_result;
      W_RECOUNT: begin
        readable = 1'b0;
        writable = 1'b1;
      end
      W_RECOUNT_RESULT: read_value = recount_result;
      W_OUTSTANDING: read_value = outstanding_word;
      default: begin
        if ((word >= W_COUNTER_FIRST) && (word <= W_COUNTER_LAST)) begin
          for (slot = 0; slot < COUNTERS; slot = slot + 1) begin
            if (word[4:0] == slot[4:0]) begin
              read_value = count_value[slot*32+:32];
            end
          end
        end else if (group == G_L2P_BASE) begin
          read_value = upper ? {{(32 - BASE_HI_W) {1'b0}}, l2p_hi[lane*BASE_HI_W+:BASE_HI_W]} :
              {l2p_lo[lane*BASE_LO_W+:BASE_LO_W], 12'd0};
          writable = 1'b1;
        end else if (group == G_HEAD_SEQ) begin
          read_value = upper ? head_hold[lane*32+:32] : head_lo[lane*32+:32];
          writable   = 1'b1;
        end else if (group == G_FLOOR) begin
          read_value = upper ? floor_hold[lane*32+:32] : floor_lo[lane*32+:32];
          writable   = 1'b1;
        end else if (group == G_REL_SEQ_MAX) begin
          read_value = upper ? max_hold[lane*32+:32] : er_rel_seq_max[lane*BZA_GC_SEQ_W+:32];
        end else begin
          readable = 1'b0;
        end
      end
    endcase
    if (!aligned) begin
      readable = 1'b0;
      writable = 1'b0;
    end
  end

  // Refused values
  // Each check merges the written bytes into its own register, so the read
  // mux stays off the setup-phase path.
  wire [BZA_GC_PAGES_W-1:0] sb_pages_new = (sb_pages & ~byte_mask[BZA_GC_PAGES_W-1:0]) |
      write_data[BZA_GC_PAGES_W-1:0];
  wire [BZA_GC_INFLIGHT_W-1:0] max_inflight_new = (max_inflight & ~byte_mask[BZA_GC_INFLIGHT_W-1:0]) |
      write_data[BZA_GC_INFLIGHT_W-1:0];
  wire [BZA_GC_DEBOUNCE_W-1:0] debounce_new = (debounce & ~byte_mask[BZA_GC_DEBOUNCE_W-1:0]) |
      write_data[BZA_GC_DEBOUNCE_W-1:0];
  wire sb_pages_bad = (sb_pages_new == {BZA_GC_PAGES_W{1'b0}}) || (sb_pages_new > SB_PAGES_MAX) ||
      (sb_pages_new[4:0] != 5'd0);
  wire max_inflight_bad = (max_inflight_new == {BZA_GC_INFLIGHT_W{1'b0}}) ||
      (max_inflight_new > MAX_INFLIGHT_MAX);
  wire debounce_bad = (debounce_new == {BZA_GC_DEBOUNCE_W{1'b0}});
  reg refused;

  always @(*) begin
    case (word)
      W_SB_PAGES: refused = sb_pages_bad;
      W_MAX_INFLIGHT: refused = max_inflight_bad;
      W_DEBOUNCE: refused = debounce_bad;
      W_TBL_CMD: refused = tbl_busy;
      W_RECOUNT: refused = recount_busy;
      default: refused = 1'b0;
    endcase
  end

  // Setup phase decode
  // Read data and PSLVERR are registered in the setup phase and shown in the
  // access phase, so the zero-wait read path starts from flops.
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
      rdata_q  <= (setup && !pwrite && transfer_ok) ? read_value : 32'd0;
      slverr_q <= setup && !transfer_ok;
      write_ok <= setup && pwrite && transfer_ok;
    end
  end

  assign prdata   = rdata_q;
  assign pslverr  = slverr_q;
  assign do_write = access && pwrite && write_ok;

  // Capture HI halves on LO reads
  wire lo_read = setup && !pwrite && aligned && !upper;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_hold  <= {SH * 32{1'b0}};
      floor_hold <= {SH * 32{1'b0}};
      max_hold   <= {SH * 32{1'b0}};
    end else if (lo_read) begin
      for (s = 0; s < SH; s = s + 1) begin
        if (lane == s[BZA_GC_SHARD_W-1:0]) begin
          if (group == G_HEAD_SEQ) begin
            head_hold[s*32+:32] <= head_hi[s*32+:32];
          end
          if (group == G_FLOOR) begin
            floor_hold[s*32+:32] <= floor_hi[s*32+:32];
          end
          if (group == G_REL_SEQ_MAX) begin
            max_hold[s*32+:32] <= er_rel_seq_max[s*BZA_GC_SEQ_W+32+:32];
          end
        end
      end
    end
  end

  // Register writes
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable <= 1'b0;
      // Keep the release and seal inputs closed until firmware has mounted
      // the table and clears HOLD
      hold <= 1'b1;
      gc_low <= GC_LOW_RESET;
      gc_high <= GC_HIGH_RESET;
      victim_max <= VICTIM_MAX_RESET;
      sb_pages <= SB_PAGES_RESET;
      max_inflight <= MAX_INFLIGHT_RESET;
      copy_retry <= COPY_RETRY_RESET;
      rescan_limit <= RESCAN_LIMIT_RESET;
      settle <= SETTLE_RESET;
      debounce <= BZA_GC_DEBOUNCE_DEFAULT[BZA_GC_DEBOUNCE_W-1:0];
      p2l_lo <= {BASE_LO_W{1'b0}};
      p2l_hi <= {BASE_HI_W{1'b0}};
      tbl_arg <= {TBL_ARG_W{1'b0}};
      irq_enable <= {IRQS{1'b0}};
      force_q <= 1'b0;
    end else begin
      force_q <= do_write && (word == W_CTRL) && write_data[1];
      if (do_write) begin
        case (word)
          W_CTRL: begin
            if (pstrb[0]) begin
              enable <= pwdata[0];
              hold   <= pwdata[2];
            end
          end
          W_GC_LOW:
          gc_low <= (gc_low & ~byte_mask[BZA_GC_FREE_CNT_W-1:0]) | write_data[BZA_GC_FREE_CNT_W-1:0];
          W_GC_HIGH:
          gc_high <= (gc_high & ~byte_mask[BZA_GC_FREE_CNT_W-1:0]) | write_data[BZA_GC_FREE_CNT_W-1:0];
          W_VICTIM_MAX:
          victim_max <= (victim_max & ~byte_mask[BZA_GC_PAGES_W-1:0]) | write_data[BZA_GC_PAGES_W-1:0];
          W_SB_PAGES: sb_pages <= sb_pages_new;
          W_MAX_INFLIGHT: max_inflight <= max_inflight_new;
          W_COPY_RETRY:
          copy_retry <= (copy_retry & ~byte_mask[BZA_GC_RETRY_W-1:0]) | write_data[BZA_GC_RETRY_W-1:0];
          W_RESCAN_LIMIT:
          rescan_limit <= (rescan_limit & ~byte_mask[BZA_GC_RESCAN_W-1:0]) | write_data[BZA_GC_RESCAN_W-1:0];
          W_SETTLE:
          settle <= (settle & ~byte_mask[BZA_GC_SETTLE_W-1:0]) | write_data[BZA_GC_SETTLE_W-1:0];
          W_DEBOUNCE: debounce <= debounce_new;
          W_P2L_BUF_LO: p2l_lo <= (p2l_lo & ~byte_mask[31:12]) | write_data[31:12];
          W_P2L_BUF_HI: p2l_hi <= (p2l_hi & ~byte_mask[BASE_HI_W-1:0]) | write_data[BASE_HI_W-1:0];
          W_TBL_ARG: tbl_arg <= (tbl_arg & ~byte_mask[TBL_ARG_W-1:0]) | write_data[TBL_ARG_W-1:0];
          W_IRQ_ENABLE: irq_enable <= (irq_enable & ~byte_mask[IRQS-1:0]) | write_data[IRQS-1:0];
          default: ;
        endcase
      end
    end
  end

  // Shard register writes
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l2p_lo <= {SH * BASE_LO_W{1'b0}};
      l2p_hi <= {SH * BASE_HI_W{1'b0}};
      head_lo <= {SH * 32{1'b0}};
      head_hi <= {SH * 32{1'b0}};
      head_stage <= {SH * 32{1'b0}};
      floor_lo <= {SH * 32{1'b0}};
      floor_hi <= {SH * 32{1'b0}};
      floor_stage <= {SH * 32{1'b0}};
      floor_write_q <= {SH{1'b0}};
    end else begin
      for (s = 0; s < SH; s = s + 1) begin
        floor_write_q[s] <= do_write && (group == G_FLOOR) && (lane == s[BZA_GC_SHARD_W-1:0]) && upper;
        if (do_write && (lane == s[BZA_GC_SHARD_W-1:0])) begin
          if (group == G_L2P_BASE) begin
            if (upper) begin
              l2p_hi[s*BASE_HI_W+:BASE_HI_W] <= (l2p_hi[s*BASE_HI_W+:BASE_HI_W] & ~byte_mask[BASE_HI_W-1:0]) |
                  write_data[BASE_HI_W-1:0];
            end else begin
              l2p_lo[s*BASE_LO_W+:BASE_LO_W] <= (l2p_lo[s*BASE_LO_W+:BASE_LO_W] & ~byte_mask[31:12]) |
                  write_data[31:12];
            end
          end

          // Stage LO, commit both halves on HI
          if (group == G_HEAD_SEQ) begin
            if (upper) begin
              head_hi[s*32+:32] <= (head_hi[s*32+:32] & ~byte_mask) | write_data;
              head_lo[s*32+:32] <= head_stage[s*32+:32];
            end else begin
              head_stage[s*32+:32] <= (head_stage[s*32+:32] & ~byte_mask) | write_data;
            end
          end
          if (group == G_FLOOR) begin
            if (upper) begin
              floor_hi[s*32+:32] <= (floor_hi[s*32+:32] & ~byte_mask) | write_data;
              floor_lo[s*32+:32] <= floor_stage[s*32+:32];
            end else begin
              floor_stage[s*32+:32] <= (floor_stage[s*32+:32] & ~byte_mask) | write_data;
            end
          end
        end
      end
    end
  end

  // Interrupt status
  // A new event wins over a clear in the same cycle.
  wire [IRQS-1:0] irq_set;
  wire [IRQS-1:0] irq_clear = (do_write && (word == W_IRQ_STATUS)) ? write_data[IRQS-1:0] : {IRQS{1'b0}};
  assign irq_set[IRQ_ERRLOG] = log_pushed;
  assign irq_set[IRQ_ERRLOG_OVERFLOW] = log_full_lost || (log_queue_lost != {SOURCES{1'b0}});
  assign irq_set[IRQ_STUCK] = er_evt_stuck;
  assign irq_set[IRQ_ERASE_FAIL] = er_evt_erase_fail;
  assign irq_set[IRQ_POWER_FAIL] = power_take;
  assign irq_set[IRQ_TABLE_DONE] = tbl_done;
  assign irq_set[IRQ_RECOUNT_DONE] = recount_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status <= {IRQS{1'b0}};
    end else begin
      irq_status <= (irq_status & ~irq_clear) | irq_set;
    end
  end

  assign irq = |(irq_status & irq_enable);

  // Outputs
  assign cr_frozen = power_taken;
  assign cr_enable = enable;
  assign cr_force = force_q;
  assign cr_hold = hold;
  assign cr_gc_low = gc_low;
  assign cr_gc_high = gc_high;
  assign cr_victim_max = victim_max;
  assign cr_sb_pages = sb_pages;
  assign cr_max_inflight = max_inflight;
  assign cr_copy_retry = copy_retry;
  assign cr_rescan_limit = rescan_limit;
  assign cr_settle = settle;
  assign cr_p2l_buf = {p2l_hi, p2l_lo, 12'd0};
  assign cr_floor_write = floor_write_q;

  genvar shard;
  generate
    for (shard = 0; shard < SH; shard = shard + 1) begin : g_shard_out
      assign cr_l2p_base[shard*BZA_GC_AXI_ADDR_W+:BZA_GC_AXI_ADDR_W] = {
        l2p_hi[shard*BASE_HI_W+:BASE_HI_W], l2p_lo[shard*BASE_LO_W+:BASE_LO_W], 12'd0
      };
      assign cr_head_seq[shard*BZA_GC_SEQ_W+:BZA_GC_SEQ_W] = {
        head_hi[shard*32+:32], head_lo[shard*32+:32]
      };
      assign cr_floor[shard*BZA_GC_SEQ_W+:BZA_GC_SEQ_W] = {
        floor_hi[shard*32+:32], floor_lo[shard*32+:32]
      };
    end
  endgenerate

  // Unused inputs
  // PPROT is ignored by this slave.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_inputs = ^pprot;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
