// Freeze proof harness

module bza_gc_freeze_formal (
    clk,
    rst_n,
    cr_frozen,
    sc_fl_valid,
    sc_fl_sb,
    mv_fl_valid,
    mv_fl_tag,
    mv_fl_src,
    mv_fl_dst,
    mv_fl_cpl_ready,
    er_fl_valid,
    er_fl_sb,
    fcmd_ready,
    fcpl_valid,
    fcpl_tag,
    fcpl_status,
    sc_sum_valid,
    sc_sum_addr,
    sc_sum_slot,
    sc_flt_valid,
    sc_flt_addr,
    sc_flt_slot,
    axi_arready,
    axi_rvalid,
    axi_rid,
    axi_rdata,
    axi_rresp,
    axi_rlast,
    power_fail_n,
    debounce
);

  `include "bza_gc_params.vh"
  `include "bza_gc_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic cr_frozen;
  input logic sc_fl_valid;
  input logic [BZA_GC_SB_W-1:0] sc_fl_sb;
  input logic mv_fl_valid;
  input logic [BZA_GC_RTAG_W-1:0] mv_fl_tag;
  input logic [BZA_GC_PPA_W-1:0] mv_fl_src;
  input logic [BZA_GC_PPA_W-1:0] mv_fl_dst;
  input logic mv_fl_cpl_ready;
  input logic er_fl_valid;
  input logic [BZA_GC_SB_W-1:0] er_fl_sb;
  input logic fcmd_ready;
  input logic fcpl_valid;
  input logic [BZA_GC_FTAG_W-1:0] fcpl_tag;
  input logic [BZA_GC_FSTAT_W-1:0] fcpl_status;
  input logic sc_sum_valid;
  input logic [BZA_GC_AXI_ADDR_W-1:0] sc_sum_addr;
  input logic [BZA_GC_SUM_SLOT_W-1:0] sc_sum_slot;
  input logic sc_flt_valid;
  input logic [BZA_GC_AXI_ADDR_W-1:0] sc_flt_addr;
  input logic [BZA_GC_FLT_SLOT_W-1:0] sc_flt_slot;
  input logic axi_arready;
  input logic axi_rvalid;
  input logic [BZA_GC_AXI_ID_W-1:0] axi_rid;
  input logic [BZA_GC_AXI_DATA_W-1:0] axi_rdata;
  input logic [1:0] axi_rresp;
  input logic axi_rlast;
  input logic power_fail_n;
  input logic [BZA_GC_DEBOUNCE_W-1:0] debounce;

  wire fl_sc_ready;
  wire fl_sc_cpl_valid;
  wire [BZA_GC_FSTAT_W-1:0] fl_sc_cpl_status;
  wire fl_mv_ready;
  wire fl_mv_sent_valid;
  wire [BZA_GC_RTAG_W-1:0] fl_mv_sent_tag;
  wire fl_mv_cpl_valid;
  wire [BZA_GC_RTAG_W-1:0] fl_mv_cpl_tag;
  wire [BZA_GC_FSTAT_W-1:0] fl_mv_cpl_status;
  wire fl_er_ready;
  wire fl_er_cpl_valid;
  wire [BZA_GC_FSTAT_W-1:0] fl_er_cpl_status;
  wire fcmd_valid;
  wire [BZA_GC_FOP_W-1:0] fcmd_op;
  wire [BZA_GC_FTAG_W-1:0] fcmd_tag;
  wire [BZA_GC_PPA_W-1:0] fcmd_src;
  wire [BZA_GC_PPA_W-1:0] fcmd_dst;
  wire fcpl_ready;
  wire fl_err_valid;
  wire [BZA_GC_ERR_W-1:0] fl_err_code;
  wire [BZA_GC_INFO_W-1:0] fl_err_info;
  wire ax_sum_ready;
  wire ax_sum_rvalid;
  wire [BZA_GC_SUM_SLOT_W-1:0] ax_sum_rslot;
  wire [BZA_GC_AXI_DATA_W-1:0] ax_sum_rdata;
  wire ax_sum_rerr;
  wire ax_sum_rlast;
  wire ax_flt_ready;
  wire ax_flt_rvalid;
  wire [BZA_GC_FLT_SLOT_W-1:0] ax_flt_rslot;
  wire [BZA_GC_AXI_DATA_W-1:0] ax_flt_rdata;
  wire ax_flt_rerr;
  wire [4:0] ax_outstanding;
  wire axi_arvalid;
  wire [BZA_GC_AXI_ID_W-1:0] axi_arid;
  wire [BZA_GC_AXI_ADDR_W-1:0] axi_araddr;
  wire [BZA_GC_AXI_LEN_W-1:0] axi_arlen;
  wire [2:0] axi_arsize;
  wire [1:0] axi_arburst;
  wire axi_arlock;
  wire [3:0] axi_arcache;
  wire [2:0] axi_arprot;
  wire axi_rready;
  wire power_take;
  wire power_taken;
  wire power_glitch;

  bza_gc_flash u_flash (
      .clk(clk),
      .rst_n(rst_n),
      .cr_frozen(cr_frozen),
      .sc_fl_valid(sc_fl_valid),
      .sc_fl_sb(sc_fl_sb),
      .fl_sc_ready(fl_sc_ready),
      .fl_sc_cpl_valid(fl_sc_cpl_valid),
      .fl_sc_cpl_status(fl_sc_cpl_status),
      .mv_fl_valid(mv_fl_valid),
      .mv_fl_tag(mv_fl_tag),
      .mv_fl_src(mv_fl_src),
      .mv_fl_dst(mv_fl_dst),
      .fl_mv_ready(fl_mv_ready),
      .fl_mv_sent_valid(fl_mv_sent_valid),
      .fl_mv_sent_tag(fl_mv_sent_tag),
      .fl_mv_cpl_valid(fl_mv_cpl_valid),
      .fl_mv_cpl_tag(fl_mv_cpl_tag),
      .fl_mv_cpl_status(fl_mv_cpl_status),
      .mv_fl_cpl_ready(mv_fl_cpl_ready),
      .er_fl_valid(er_fl_valid),
      .er_fl_sb(er_fl_sb),
      .fl_er_ready(fl_er_ready),
      .fl_er_cpl_valid(fl_er_cpl_valid),
      .fl_er_cpl_status(fl_er_cpl_status),
      .fcmd_ready(fcmd_ready),
      .fcmd_valid(fcmd_valid),
      .fcmd_op(fcmd_op),
      .fcmd_tag(fcmd_tag),
      .fcmd_src(fcmd_src),
      .fcmd_dst(fcmd_dst),
      .fcpl_valid(fcpl_valid),
      .fcpl_tag(fcpl_tag),
      .fcpl_status(fcpl_status),
      .fcpl_ready(fcpl_ready),
      .fl_err_valid(fl_err_valid),
      .fl_err_code(fl_err_code),
      .fl_err_info(fl_err_info)
  );

  bza_gc_axi_rd u_axi (
      .clk(clk),
      .rst_n(rst_n),
      .cr_frozen(cr_frozen),
      .sc_sum_valid(sc_sum_valid),
      .sc_sum_addr(sc_sum_addr),
      .sc_sum_slot(sc_sum_slot),
      .ax_sum_ready(ax_sum_ready),
      .ax_sum_rvalid(ax_sum_rvalid),
      .ax_sum_rslot(ax_sum_rslot),
      .ax_sum_rdata(ax_sum_rdata),
      .ax_sum_rerr(ax_sum_rerr),
      .ax_sum_rlast(ax_sum_rlast),
      .sc_flt_valid(sc_flt_valid),
      .sc_flt_addr(sc_flt_addr),
      .sc_flt_slot(sc_flt_slot),
      .ax_flt_ready(ax_flt_ready),
      .ax_flt_rvalid(ax_flt_rvalid),
      .ax_flt_rslot(ax_flt_rslot),
      .ax_flt_rdata(ax_flt_rdata),
      .ax_flt_rerr(ax_flt_rerr),
      .ax_outstanding(ax_outstanding),
      .axi_arready(axi_arready),
      .axi_arvalid(axi_arvalid),
      .axi_arid(axi_arid),
      .axi_araddr(axi_araddr),
      .axi_arlen(axi_arlen),
      .axi_arsize(axi_arsize),
      .axi_arburst(axi_arburst),
      .axi_arlock(axi_arlock),
      .axi_arcache(axi_arcache),
      .axi_arprot(axi_arprot),
      .axi_rvalid(axi_rvalid),
      .axi_rid(axi_rid),
      .axi_rdata(axi_rdata),
      .axi_rresp(axi_rresp),
      .axi_rlast(axi_rlast),
      .axi_rready(axi_rready)
  );

  bza_gc_csr_power u_power (
      .clk(clk),
      .rst_n(rst_n),
      .power_fail_n(power_fail_n),
      .debounce(debounce),
      .power_take(power_take),
      .power_taken(power_taken),
      .power_glitch(power_glitch)
  );

  // Start in reset
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // The freeze holds until reset, and DEBOUNCE is never 0
  logic frozen_d1;
  logic frozen_d2;
  logic frozen_d3;
  logic cmd_hold_d1;
  logic ar_hold_d1;

  always @(posedge clk) begin
    if (!rst_n) begin
      frozen_d1   <= 1'b0;
      frozen_d2   <= 1'b0;
      frozen_d3   <= 1'b0;
      cmd_hold_d1 <= 1'b0;
      ar_hold_d1  <= 1'b0;
    end else begin
      frozen_d1   <= cr_frozen;
      frozen_d2   <= frozen_d1;
      frozen_d3   <= frozen_d2;
      cmd_hold_d1 <= fcmd_valid && !fcmd_ready;
      ar_hold_d1  <= axi_arvalid && !axi_arready;
    end
  end

  always @(*) begin
    if (rst_n && frozen_d1) assume (cr_frozen);
    assume (debounce != '0);
  end

  // No new command or read from the fourth cycle after the take
  // The take raises the freeze in the next cycle, so a word may start only
  // if the freeze was low three cycles before.
  wire cmd_start = fcmd_valid && !cmd_hold_d1;
  wire ar_start = axi_arvalid && !ar_hold_d1;

`ifdef PORTS
  always @(*) begin
    if (rst_n && started) begin
      assert (!(cmd_start && frozen_d3));
      assert (!(ar_start && frozen_d3));
    end
  end
`endif

  // The freeze follows the take by one cycle
  // The pin passes two synchronizer flops, so the take comes on the
  // DEBOUNCE-th cycle of a low run seen two cycles late, which is DEBOUNCE + 1
  // cycles after the pin falls.
  logic pin_d1;
  logic pin_d2;
  logic [BZA_GC_DEBOUNCE_W:0] low_run;
  logic take_d1;
  logic taken_seen;

  wire [BZA_GC_DEBOUNCE_W:0] low_run_now = pin_d2 ? '0 : low_run + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pin_d1 <= 1'b1;
      pin_d2 <= 1'b1;
      low_run <= '0;
      take_d1 <= 1'b0;
      taken_seen <= 1'b0;
    end else begin
      pin_d1 <= power_fail_n;
      pin_d2 <= pin_d1;
      if (!taken_seen) low_run <= low_run_now;
      take_d1 <= power_take;
      taken_seen <= taken_seen || power_take;
    end
  end

  always @(*) begin
    if (rst_n && started) begin
      assert (power_take == (!taken_seen && !pin_d2 && low_run_now >= {1'b0, debounce}));
      assert (power_taken == taken_seen);
      if (!taken_seen) assert (low_run == {1'b0, u_power.low_count});
    end
  end

  // Reach a held command at the freeze and a take
  always @(*) begin
    if (rst_n && started) begin
      cover (cr_frozen && fcmd_valid && !fcmd_ready && u_flash.u_cmd_slice.skid_valid);
      cover (cr_frozen && axi_arvalid && u_axi.u_ar_slice.skid_valid);
      cover (power_take && debounce == 8'd3);
    end
  end

endmodule
