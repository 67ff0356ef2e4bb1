// Scanner and memory port bench

module bza_gc_scan_bench (
    clk,
    rst_n,
    cr_frozen,
    cr_sb_pages,
    cr_p2l_buf,
    cr_l2p_base,
    er_sc_valid,
    er_sc_sb,
    er_sc_slot,
    sc_er_ready,
    sc_done_valid,
    sc_done_slot,
    sc_done_ok,
    er_idle,
    cr_recount_valid,
    cr_recount_sb,
    sc_recount_ready,
    sc_recount_done,
    sc_recount_ok,
    sc_recount_count,
    sc_busy,
    sc_fl_valid,
    sc_fl_sb,
    fl_sc_ready,
    fl_sc_cpl_valid,
    fl_sc_cpl_status,
    sc_mv_valid,
    sc_mv_src,
    sc_mv_lpn,
    sc_mv_shard,
    sc_mv_slot,
    mv_sc_ready,
    sc_err_valid,
    sc_err_code,
    sc_err_info,
    sc_evt_valid_mu,
    ax_outstanding,
    axi_arready,
    axi_arvalid,
    axi_arid,
    axi_araddr,
    axi_arlen,
    axi_arsize,
    axi_arburst,
    axi_arlock,
    axi_arcache,
    axi_arprot,
    axi_rvalid,
    axi_rid,
    axi_rdata,
    axi_rresp,
    axi_rlast,
    axi_rready
);

  `include "bza_gc_params.vh"

  localparam integer SH = BZA_GC_SHARDS;

  input wire clk;
  input wire rst_n;
  input wire cr_frozen;
  input wire [BZA_GC_PAGES_W-1:0] cr_sb_pages;
  input wire [BZA_GC_AXI_ADDR_W-1:0] cr_p2l_buf;
  input wire [SH*BZA_GC_AXI_ADDR_W-1:0] cr_l2p_base;
  input wire er_sc_valid;
  input wire [BZA_GC_SB_W-1:0] er_sc_sb;
  input wire er_sc_slot;
  output wire sc_er_ready;
  output wire sc_done_valid;
  output wire sc_done_slot;
  output wire sc_done_ok;
  input wire er_idle;
  input wire cr_recount_valid;
  input wire [BZA_GC_SB_W-1:0] cr_recount_sb;
  output wire sc_recount_ready;
  output wire sc_recount_done;
  output wire sc_recount_ok;
  output wire [BZA_GC_PAGES_W-1:0] sc_recount_count;
  output wire sc_busy;
  output wire sc_fl_valid;
  output wire [BZA_GC_SB_W-1:0] sc_fl_sb;
  input wire fl_sc_ready;
  input wire fl_sc_cpl_valid;
  input wire [BZA_GC_FSTAT_W-1:0] fl_sc_cpl_status;
  output wire sc_mv_valid;
  output wire [BZA_GC_PPA_W-1:0] sc_mv_src;
  output wire [BZA_GC_LPN_W-1:0] sc_mv_lpn;
  output wire [BZA_GC_SHARD_W-1:0] sc_mv_shard;
  output wire sc_mv_slot;
  input wire mv_sc_ready;
  output wire sc_err_valid;
  output wire [BZA_GC_ERR_W-1:0] sc_err_code;
  output wire [BZA_GC_INFO_W-1:0] sc_err_info;
  output wire sc_evt_valid_mu;
  output wire [4:0] ax_outstanding;
  input wire axi_arready;
  output wire axi_arvalid;
  output wire [BZA_GC_AXI_ID_W-1:0] axi_arid;
  output wire [BZA_GC_AXI_ADDR_W-1:0] axi_araddr;
  output wire [BZA_GC_AXI_LEN_W-1:0] axi_arlen;
  output wire [2:0] axi_arsize;
  output wire [1:0] axi_arburst;
  output wire axi_arlock;
  output wire [3:0] axi_arcache;
  output wire [2:0] axi_arprot;
  input wire axi_rvalid;
  input wire [BZA_GC_AXI_ID_W-1:0] axi_rid;
  input wire [BZA_GC_AXI_DATA_W-1:0] axi_rdata;
  input wire [1:0] axi_rresp;
  input wire axi_rlast;
  output wire axi_rready;

  // Reads between the units
  wire sc_sum_valid;
  wire ax_sum_ready;
  wire [BZA_GC_AXI_ADDR_W-1:0] sc_sum_addr;
  wire [BZA_GC_SUM_SLOT_W-1:0] sc_sum_slot;
  wire ax_sum_rvalid;
  wire [BZA_GC_SUM_SLOT_W-1:0] ax_sum_rslot;
  wire [BZA_GC_AXI_DATA_W-1:0] ax_sum_rdata;
  wire ax_sum_rerr;
  wire ax_sum_rlast;
  wire sc_flt_valid;
  wire ax_flt_ready;
  wire [BZA_GC_AXI_ADDR_W-1:0] sc_flt_addr;
  wire [BZA_GC_FLT_SLOT_W-1:0] sc_flt_slot;
  wire ax_flt_rvalid;
  wire [BZA_GC_FLT_SLOT_W-1:0] ax_flt_rslot;
  wire [BZA_GC_AXI_DATA_W-1:0] ax_flt_rdata;
  wire ax_flt_rerr;

  // Scanner
  bza_gc_scan u_scan (
      .clk(clk),
      .rst_n(rst_n),
      .cr_frozen(cr_frozen),
      .cr_sb_pages(cr_sb_pages),
      .cr_p2l_buf(cr_p2l_buf),
      .cr_l2p_base(cr_l2p_base),
      .er_sc_valid(er_sc_valid),
      .er_sc_sb(er_sc_sb),
      .er_sc_slot(er_sc_slot),
      .sc_er_ready(sc_er_ready),
      .sc_done_valid(sc_done_valid),
      .sc_done_slot(sc_done_slot),
      .sc_done_ok(sc_done_ok),
      .er_idle(er_idle),
      .cr_recount_valid(cr_recount_valid),
      .cr_recount_sb(cr_recount_sb),
      .sc_recount_ready(sc_recount_ready),
      .sc_recount_done(sc_recount_done),
      .sc_recount_ok(sc_recount_ok),
      .sc_recount_count(sc_recount_count),
      .sc_busy(sc_busy),
      .sc_fl_valid(sc_fl_valid),
      .sc_fl_sb(sc_fl_sb),
      .fl_sc_ready(fl_sc_ready),
      .fl_sc_cpl_valid(fl_sc_cpl_valid),
      .fl_sc_cpl_status(fl_sc_cpl_status),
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
      .sc_mv_valid(sc_mv_valid),
      .sc_mv_src(sc_mv_src),
      .sc_mv_lpn(sc_mv_lpn),
      .sc_mv_shard(sc_mv_shard),
      .sc_mv_slot(sc_mv_slot),
      .mv_sc_ready(mv_sc_ready),
      .sc_err_valid(sc_err_valid),
      .sc_err_code(sc_err_code),
      .sc_err_info(sc_err_info),
      .sc_evt_valid_mu(sc_evt_valid_mu)
  );

  // Memory port
  bza_gc_axi_rd u_axi_rd (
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

endmodule
