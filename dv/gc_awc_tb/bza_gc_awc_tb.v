// Collector with a Bzura-AWC shard

module bza_gc_awc_tb (
    clk,
    awc_rst_n,
    gc_rst_n,
    awc_desc_valid,
    awc_desc_opcode,
    awc_desc_tag,
    awc_desc_lpn,
    awc_desc_count,
    awc_desc_ready,
    awc_cpl_ready,
    awc_cpl_valid,
    awc_cpl_tag,
    awc_cpl_opcode,
    awc_cpl_status,
    awc_cpl_ppas,
    awc_cpl_mask,
    awc_cpl_last,
    awc_grant_valid,
    awc_grant_ppa,
    awc_grant_ready,
    awc_prog_req_ready,
    awc_prog_req_valid,
    awc_prog_req_ppa,
    awc_prog_req_lpn,
    awc_prog_req_htag,
    awc_prog_req_offset,
    awc_prog_req_tag,
    awc_prog_cpl_valid,
    awc_prog_cpl_tag,
    awc_prog_cpl_ppa,
    awc_prog_cpl_status,
    awc_prog_cpl_ready,
    awc_axi_awready,
    awc_axi_awvalid,
    awc_axi_awid,
    awc_axi_awaddr,
    awc_axi_awlen,
    awc_axi_awsize,
    awc_axi_awburst,
    awc_axi_awlock,
    awc_axi_awcache,
    awc_axi_awprot,
    awc_axi_wready,
    awc_axi_wvalid,
    awc_axi_wdata,
    awc_axi_wstrb,
    awc_axi_wlast,
    awc_axi_bvalid,
    awc_axi_bid,
    awc_axi_bresp,
    awc_axi_bready,
    awc_axi_arready,
    awc_axi_arvalid,
    awc_axi_arid,
    awc_axi_araddr,
    awc_axi_arlen,
    awc_axi_arsize,
    awc_axi_arburst,
    awc_axi_arlock,
    awc_axi_arcache,
    awc_axi_arprot,
    awc_axi_rvalid,
    awc_axi_rid,
    awc_axi_rdata,
    awc_axi_rresp,
    awc_axi_rlast,
    awc_axi_rready,
    awc_psel,
    awc_penable,
    awc_pwrite,
    awc_paddr,
    awc_pwdata,
    awc_pstrb,
    awc_pprot,
    awc_pready,
    awc_prdata,
    awc_pslverr,
    awc_power_fail_n,
    awc_quiesce_done,
    awc_irq,
    shard0_rel_valid,
    shard0_rel_ready,
    shard0_rel_ppa,
    shard0_rel_reason,
    shard0_rel_seq,
    shard0_req_valid,
    shard0_req_ready,
    shard0_req_tag,
    shard0_req_lpn,
    shard0_req_src_ppa,
    shard0_req_dst_ppa,
    shard0_rsp_valid,
    shard0_rsp_ready,
    shard0_rsp_tag,
    shard0_rsp_result,
    other_rel_valid,
    other_rel_ppa,
    other_rel_reason,
    other_rel_seq,
    other_rel_ready,
    other_req_ready,
    other_req_valid,
    other_req_tag,
    other_req_lpn,
    other_req_src_ppa,
    other_req_dst_ppa,
    other_rsp_valid,
    other_rsp_tag,
    other_rsp_result,
    other_rsp_ready,
    gc_seal_valid,
    gc_seal_sb,
    gc_seal_count,
    gc_seal_ready,
    gc_free_ready,
    gc_free_valid,
    gc_free_sb,
    gc_grant_valid,
    gc_grant_ppa,
    gc_grant_ready,
    gc_bad_ready,
    gc_bad_valid,
    gc_bad_ppa,
    gc_fcmd_ready,
    gc_fcmd_valid,
    gc_fcmd_op,
    gc_fcmd_tag,
    gc_fcmd_src,
    gc_fcmd_dst,
    gc_fcpl_valid,
    gc_fcpl_tag,
    gc_fcpl_status,
    gc_fcpl_ready,
    gc_fence_ack,
    gc_fence_req,
    gc_axi_arready,
    gc_axi_arvalid,
    gc_axi_arid,
    gc_axi_araddr,
    gc_axi_arlen,
    gc_axi_arsize,
    gc_axi_arburst,
    gc_axi_arlock,
    gc_axi_arcache,
    gc_axi_arprot,
    gc_axi_rvalid,
    gc_axi_rid,
    gc_axi_rdata,
    gc_axi_rresp,
    gc_axi_rlast,
    gc_axi_rready,
    gc_psel,
    gc_penable,
    gc_pwrite,
    gc_paddr,
    gc_pwdata,
    gc_pstrb,
    gc_pprot,
    gc_pready,
    gc_prdata,
    gc_pslverr,
    gc_power_fail_n,
    gc_irq
);

  `include "bza_params.vh"
  `include "bza_gc_params.vh"

  // Shards 1 to 3 are driven by the testbench
  localparam integer OTHERS = BZA_GC_SHARDS - 1;

  input wire clk;
  input wire awc_rst_n;
  input wire gc_rst_n;

  // Shard 0 descriptors and completions
  input wire awc_desc_valid;
  input wire awc_desc_opcode;
  input wire [BZA_HTAG_W-1:0] awc_desc_tag;
  input wire [BZA_LPN_W-1:0] awc_desc_lpn;
  input wire [BZA_COUNT_W-1:0] awc_desc_count;
  output wire awc_desc_ready;
  input wire awc_cpl_ready;
  output wire awc_cpl_valid;
  output wire [BZA_HTAG_W-1:0] awc_cpl_tag;
  output wire awc_cpl_opcode;
  output wire [2:0] awc_cpl_status;
  output wire [BZA_ROW_BITS-1:0] awc_cpl_ppas;
  output wire [BZA_LANES-1:0] awc_cpl_mask;
  output wire awc_cpl_last;

  // Shard 0 grants and programs
  input wire awc_grant_valid;
  input wire [BZA_PPA_W-1:0] awc_grant_ppa;
  output wire awc_grant_ready;
  input wire awc_prog_req_ready;
  output wire awc_prog_req_valid;
  output wire [BZA_PPA_W-1:0] awc_prog_req_ppa;
  output wire [BZA_LPN_W-1:0] awc_prog_req_lpn;
  output wire [BZA_HTAG_W-1:0] awc_prog_req_htag;
  output wire [BZA_MU_OFF_W-1:0] awc_prog_req_offset;
  output wire [BZA_PTAG_W-1:0] awc_prog_req_tag;
  input wire awc_prog_cpl_valid;
  input wire [BZA_PTAG_W-1:0] awc_prog_cpl_tag;
  input wire [BZA_PPA_W-1:0] awc_prog_cpl_ppa;
  input wire awc_prog_cpl_status;
  output wire awc_prog_cpl_ready;

  // Shard 0 AXI4 master
  input wire awc_axi_awready;
  output wire awc_axi_awvalid;
  output wire [BZA_AXI_ID_W-1:0] awc_axi_awid;
  output wire [BZA_AXI_ADDR_W-1:0] awc_axi_awaddr;
  output wire [BZA_AXI_LEN_W-1:0] awc_axi_awlen;
  output wire [2:0] awc_axi_awsize;
  output wire [1:0] awc_axi_awburst;
  output wire awc_axi_awlock;
  output wire [3:0] awc_axi_awcache;
  output wire [2:0] awc_axi_awprot;
  input wire awc_axi_wready;
  output wire awc_axi_wvalid;
  output wire [BZA_AXI_DATA_W-1:0] awc_axi_wdata;
  output wire [BZA_AXI_STRB_W-1:0] awc_axi_wstrb;
  output wire awc_axi_wlast;
  input wire awc_axi_bvalid;
  input wire [BZA_AXI_ID_W-1:0] awc_axi_bid;
  input wire [1:0] awc_axi_bresp;
  output wire awc_axi_bready;
  input wire awc_axi_arready;
  output wire awc_axi_arvalid;
  output wire [BZA_AXI_ID_W-1:0] awc_axi_arid;
  output wire [BZA_AXI_ADDR_W-1:0] awc_axi_araddr;
  output wire [BZA_AXI_LEN_W-1:0] awc_axi_arlen;
  output wire [2:0] awc_axi_arsize;
  output wire [1:0] awc_axi_arburst;
  output wire awc_axi_arlock;
  output wire [3:0] awc_axi_arcache;
  output wire [2:0] awc_axi_arprot;
  input wire awc_axi_rvalid;
  input wire [BZA_AXI_ID_W-1:0] awc_axi_rid;
  input wire [BZA_AXI_DATA_W-1:0] awc_axi_rdata;
  input wire [1:0] awc_axi_rresp;
  input wire awc_axi_rlast;
  output wire awc_axi_rready;

  // Shard 0 APB4, power and interrupt
  input wire awc_psel;
  input wire awc_penable;
  input wire awc_pwrite;
  input wire [BZA_APB_ADDR_W-1:0] awc_paddr;
  input wire [BZA_APB_DATA_W-1:0] awc_pwdata;
  input wire [3:0] awc_pstrb;
  input wire [2:0] awc_pprot;
  output wire awc_pready;
  output wire [BZA_APB_DATA_W-1:0] awc_prdata;
  output wire awc_pslverr;
  input wire awc_power_fail_n;
  output wire awc_quiesce_done;
  output wire awc_irq;

  // Copies of the shard 0 lanes, for the testbench to watch
  output wire shard0_rel_valid;
  output wire shard0_rel_ready;
  output wire [BZA_PPA_W-1:0] shard0_rel_ppa;
  output wire [2:0] shard0_rel_reason;
  output wire [BZA_SEQ_W-1:0] shard0_rel_seq;
  output wire shard0_req_valid;
  output wire shard0_req_ready;
  output wire [BZA_GC_RTAG_W-1:0] shard0_req_tag;
  output wire [BZA_GC_LPN_W-1:0] shard0_req_lpn;
  output wire [BZA_GC_PPA_W-1:0] shard0_req_src_ppa;
  output wire [BZA_GC_PPA_W-1:0] shard0_req_dst_ppa;
  output wire shard0_rsp_valid;
  output wire shard0_rsp_ready;
  output wire [BZA_GC_RTAG_W-1:0] shard0_rsp_tag;
  output wire [1:0] shard0_rsp_result;

  // Release and remap lanes of shards 1 to 3
  input wire [OTHERS-1:0] other_rel_valid;
  input wire [OTHERS*BZA_GC_PPA_W-1:0] other_rel_ppa;
  input wire [OTHERS*3-1:0] other_rel_reason;
  input wire [OTHERS*BZA_GC_SEQ_W-1:0] other_rel_seq;
  output wire [OTHERS-1:0] other_rel_ready;
  input wire [OTHERS-1:0] other_req_ready;
  output wire [OTHERS-1:0] other_req_valid;
  output wire [OTHERS*BZA_GC_RTAG_W-1:0] other_req_tag;
  output wire [OTHERS*BZA_GC_LPN_W-1:0] other_req_lpn;
  output wire [OTHERS*BZA_GC_PPA_W-1:0] other_req_src_ppa;
  output wire [OTHERS*BZA_GC_PPA_W-1:0] other_req_dst_ppa;
  input wire [OTHERS-1:0] other_rsp_valid;
  input wire [OTHERS*BZA_GC_RTAG_W-1:0] other_rsp_tag;
  input wire [OTHERS*2-1:0] other_rsp_result;
  output wire [OTHERS-1:0] other_rsp_ready;

  // Collector seal, free, grant and bad-page streams
  input wire gc_seal_valid;
  input wire [BZA_GC_SB_W-1:0] gc_seal_sb;
  input wire [BZA_GC_PAGES_W-1:0] gc_seal_count;
  output wire gc_seal_ready;
  input wire gc_free_ready;
  output wire gc_free_valid;
  output wire [BZA_GC_SB_W-1:0] gc_free_sb;
  input wire gc_grant_valid;
  input wire [BZA_GC_PPA_W-1:0] gc_grant_ppa;
  output wire gc_grant_ready;
  input wire gc_bad_ready;
  output wire gc_bad_valid;
  output wire [BZA_GC_PPA_W-1:0] gc_bad_ppa;

  // Collector flash command and completion
  input wire gc_fcmd_ready;
  output wire gc_fcmd_valid;
  output wire [BZA_GC_FOP_W-1:0] gc_fcmd_op;
  output wire [BZA_GC_FTAG_W-1:0] gc_fcmd_tag;
  output wire [BZA_GC_PPA_W-1:0] gc_fcmd_src;
  output wire [BZA_GC_PPA_W-1:0] gc_fcmd_dst;
  input wire gc_fcpl_valid;
  input wire [BZA_GC_FTAG_W-1:0] gc_fcpl_tag;
  input wire [BZA_GC_FSTAT_W-1:0] gc_fcpl_status;
  output wire gc_fcpl_ready;

  // Collector read fence
  input wire gc_fence_ack;
  output wire gc_fence_req;

  // Collector AXI4 read master
  input wire gc_axi_arready;
  output wire gc_axi_arvalid;
  output wire [BZA_GC_AXI_ID_W-1:0] gc_axi_arid;
  output wire [BZA_GC_AXI_ADDR_W-1:0] gc_axi_araddr;
  output wire [BZA_GC_AXI_LEN_W-1:0] gc_axi_arlen;
  output wire [2:0] gc_axi_arsize;
  output wire [1:0] gc_axi_arburst;
  output wire gc_axi_arlock;
  output wire [3:0] gc_axi_arcache;
  output wire [2:0] gc_axi_arprot;
  input wire gc_axi_rvalid;
  input wire [BZA_GC_AXI_ID_W-1:0] gc_axi_rid;
  input wire [BZA_GC_AXI_DATA_W-1:0] gc_axi_rdata;
  input wire [1:0] gc_axi_rresp;
  input wire gc_axi_rlast;
  output wire gc_axi_rready;

  // Collector APB4, power and interrupt
  input wire gc_psel;
  input wire gc_penable;
  input wire gc_pwrite;
  input wire [BZA_GC_APB_ADDR_W-1:0] gc_paddr;
  input wire [BZA_GC_APB_DATA_W-1:0] gc_pwdata;
  input wire [3:0] gc_pstrb;
  input wire [2:0] gc_pprot;
  output wire gc_pready;
  output wire [BZA_GC_APB_DATA_W-1:0] gc_prdata;
  output wire gc_pslverr;
  input wire gc_power_fail_n;
  output wire gc_irq;

  // Packed lanes of the collector
  wire [BZA_GC_SHARDS-1:0] lane_rel_ready;
  wire [BZA_GC_SHARDS-1:0] lane_req_valid;
  wire [BZA_GC_SHARDS*BZA_GC_RTAG_W-1:0] lane_req_tag;
  wire [BZA_GC_SHARDS*BZA_GC_LPN_W-1:0] lane_req_lpn;
  wire [BZA_GC_SHARDS*BZA_GC_PPA_W-1:0] lane_req_src_ppa;
  wire [BZA_GC_SHARDS*BZA_GC_PPA_W-1:0] lane_req_dst_ppa;
  wire [BZA_GC_SHARDS-1:0] lane_rsp_ready;

  // Connect lane 0 to shard 0
  assign shard0_rel_ready = lane_rel_ready[0];
  assign shard0_req_valid = lane_req_valid[0];
  assign shard0_req_tag = lane_req_tag[BZA_GC_RTAG_W-1:0];
  assign shard0_req_lpn = lane_req_lpn[BZA_GC_LPN_W-1:0];
  assign shard0_req_src_ppa = lane_req_src_ppa[BZA_GC_PPA_W-1:0];
  assign shard0_req_dst_ppa = lane_req_dst_ppa[BZA_GC_PPA_W-1:0];
  assign shard0_rsp_ready = lane_rsp_ready[0];

  // Hand lanes 1 to 3 to the testbench
  assign other_rel_ready = lane_rel_ready[BZA_GC_SHARDS-1:1];
  assign other_req_valid = lane_req_valid[BZA_GC_SHARDS-1:1];
  assign other_req_tag = lane_req_tag[BZA_GC_SHARDS*BZA_GC_RTAG_W-1:BZA_GC_RTAG_W];
  assign other_req_lpn = lane_req_lpn[BZA_GC_SHARDS*BZA_GC_LPN_W-1:BZA_GC_LPN_W];
  assign other_req_src_ppa = lane_req_src_ppa[BZA_GC_SHARDS*BZA_GC_PPA_W-1:BZA_GC_PPA_W];
  assign other_req_dst_ppa = lane_req_dst_ppa[BZA_GC_SHARDS*BZA_GC_PPA_W-1:BZA_GC_PPA_W];
  assign other_rsp_ready = lane_rsp_ready[BZA_GC_SHARDS-1:1];

  bza_awc_top u_awc (
      .clk(clk),
      .rst_n(awc_rst_n),
      .desc_valid(awc_desc_valid),
      .desc_opcode(awc_desc_opcode),
      .desc_tag(awc_desc_tag),
      .desc_lpn(awc_desc_lpn),
      .desc_count(awc_desc_count),
      .desc_ready(awc_desc_ready),
      .cpl_ready(awc_cpl_ready),
      .cpl_valid(awc_cpl_valid),
      .cpl_tag(awc_cpl_tag),
      .cpl_opcode(awc_cpl_opcode),
      .cpl_status(awc_cpl_status),
      .cpl_ppas(awc_cpl_ppas),
      .cpl_mask(awc_cpl_mask),
      .cpl_last(awc_cpl_last),
      .grant_valid(awc_grant_valid),
      .grant_ppa(awc_grant_ppa),
      .grant_ready(awc_grant_ready),
      .prog_req_ready(awc_prog_req_ready),
      .prog_req_valid(awc_prog_req_valid),
      .prog_req_ppa(awc_prog_req_ppa),
      .prog_req_lpn(awc_prog_req_lpn),
      .prog_req_htag(awc_prog_req_htag),
      .prog_req_offset(awc_prog_req_offset),
      .prog_req_tag(awc_prog_req_tag),
      .prog_cpl_valid(awc_prog_cpl_valid),
      .prog_cpl_tag(awc_prog_cpl_tag),
      .prog_cpl_ppa(awc_prog_cpl_ppa),
      .prog_cpl_status(awc_prog_cpl_status),
      .prog_cpl_ready(awc_prog_cpl_ready),
      .rel_ready(lane_rel_ready[0]),
      .rel_valid(shard0_rel_valid),
      .rel_ppa(shard0_rel_ppa),
      .rel_reason(shard0_rel_reason),
      .rel_seq(shard0_rel_seq),
      .gc_req_valid(lane_req_valid[0]),
      .gc_req_tag(lane_req_tag[BZA_GC_RTAG_W-1:0]),
      .gc_req_lpn(lane_req_lpn[BZA_GC_LPN_W-1:0]),
      .gc_req_src_ppa(lane_req_src_ppa[BZA_GC_PPA_W-1:0]),
      .gc_req_dst_ppa(lane_req_dst_ppa[BZA_GC_PPA_W-1:0]),
      .gc_req_ready(shard0_req_ready),
      .gc_rsp_ready(lane_rsp_ready[0]),
      .gc_rsp_valid(shard0_rsp_valid),
      .gc_rsp_tag(shard0_rsp_tag),
      .gc_rsp_result(shard0_rsp_result),
      .axi_awready(awc_axi_awready),
      .axi_awvalid(awc_axi_awvalid),
      .axi_awid(awc_axi_awid),
      .axi_awaddr(awc_axi_awaddr),
      .axi_awlen(awc_axi_awlen),
      .axi_awsize(awc_axi_awsize),
      .axi_awburst(awc_axi_awburst),
      .axi_awlock(awc_axi_awlock),
      .axi_awcache(awc_axi_awcache),
      .axi_awprot(awc_axi_awprot),
      .axi_wready(awc_axi_wready),
      .axi_wvalid(awc_axi_wvalid),
      .axi_wdata(awc_axi_wdata),
      .axi_wstrb(awc_axi_wstrb),
      .axi_wlast(awc_axi_wlast),
      .axi_bvalid(awc_axi_bvalid),
      .axi_bid(awc_axi_bid),
      .axi_bresp(awc_axi_bresp),
      .axi_bready(awc_axi_bready),
      .axi_arready(awc_axi_arready),
      .axi_arvalid(awc_axi_arvalid),
      .axi_arid(awc_axi_arid),
      .axi_araddr(awc_axi_araddr),
      .axi_arlen(awc_axi_arlen),
      .axi_arsize(awc_axi_arsize),
      .axi_arburst(awc_axi_arburst),
      .axi_arlock(awc_axi_arlock),
      .axi_arcache(awc_axi_arcache),
      .axi_arprot(awc_axi_arprot),
      .axi_rvalid(awc_axi_rvalid),
      .axi_rid(awc_axi_rid),
      .axi_rdata(awc_axi_rdata),
      .axi_rresp(awc_axi_rresp),
      .axi_rlast(awc_axi_rlast),
      .axi_rready(awc_axi_rready),
      .psel(awc_psel),
      .penable(awc_penable),
      .pwrite(awc_pwrite),
      .paddr(awc_paddr),
      .pwdata(awc_pwdata),
      .pstrb(awc_pstrb),
      .pprot(awc_pprot),
      .pready(awc_pready),
      .prdata(awc_prdata),
      .pslverr(awc_pslverr),
      .power_fail_n(awc_power_fail_n),
      .quiesce_done(awc_quiesce_done),
      .irq(awc_irq)
  );

  bza_gc_top u_gc (
      .clk(clk),
      .rst_n(gc_rst_n),
      .rel_valid({other_rel_valid, shard0_rel_valid}),
      .rel_ppa({other_rel_ppa, shard0_rel_ppa}),
      .rel_reason({other_rel_reason, shard0_rel_reason}),
      .rel_seq({other_rel_seq, shard0_rel_seq}),
      .rel_ready(lane_rel_ready),
      .seal_valid(gc_seal_valid),
      .seal_sb(gc_seal_sb),
      .seal_count(gc_seal_count),
      .seal_ready(gc_seal_ready),
      .free_ready(gc_free_ready),
      .free_valid(gc_free_valid),
      .free_sb(gc_free_sb),
      .grant_valid(gc_grant_valid),
      .grant_ppa(gc_grant_ppa),
      .grant_ready(gc_grant_ready),
      .bad_ready(gc_bad_ready),
      .bad_valid(gc_bad_valid),
      .bad_ppa(gc_bad_ppa),
      .fcmd_ready(gc_fcmd_ready),
      .fcmd_valid(gc_fcmd_valid),
      .fcmd_op(gc_fcmd_op),
      .fcmd_tag(gc_fcmd_tag),
      .fcmd_src(gc_fcmd_src),
      .fcmd_dst(gc_fcmd_dst),
      .fcpl_valid(gc_fcpl_valid),
      .fcpl_tag(gc_fcpl_tag),
      .fcpl_status(gc_fcpl_status),
      .fcpl_ready(gc_fcpl_ready),
      .remap_req_ready({other_req_ready, shard0_req_ready}),
      .remap_req_valid(lane_req_valid),
      .remap_req_tag(lane_req_tag),
      .remap_req_lpn(lane_req_lpn),
      .remap_req_src_ppa(lane_req_src_ppa),
      .remap_req_dst_ppa(lane_req_dst_ppa),
      .remap_rsp_valid({other_rsp_valid, shard0_rsp_valid}),
      .remap_rsp_tag({other_rsp_tag, shard0_rsp_tag}),
      .remap_rsp_result({other_rsp_result, shard0_rsp_result}),
      .remap_rsp_ready(lane_rsp_ready),
      .fence_ack(gc_fence_ack),
      .fence_req(gc_fence_req),
      .axi_arready(gc_axi_arready),
      .axi_arvalid(gc_axi_arvalid),
      .axi_arid(gc_axi_arid),
      .axi_araddr(gc_axi_araddr),
      .axi_arlen(gc_axi_arlen),
      .axi_arsize(gc_axi_arsize),
      .axi_arburst(gc_axi_arburst),
      .axi_arlock(gc_axi_arlock),
      .axi_arcache(gc_axi_arcache),
      .axi_arprot(gc_axi_arprot),
      .axi_rvalid(gc_axi_rvalid),
      .axi_rid(gc_axi_rid),
      .axi_rdata(gc_axi_rdata),
      .axi_rresp(gc_axi_rresp),
      .axi_rlast(gc_axi_rlast),
      .axi_rready(gc_axi_rready),
      .psel(gc_psel),
      .penable(gc_penable),
      .pwrite(gc_pwrite),
      .paddr(gc_paddr),
      .pwdata(gc_pwdata),
      .pstrb(gc_pstrb),
      .pprot(gc_pprot),
      .pready(gc_pready),
      .prdata(gc_prdata),
      .pslverr(gc_pslverr),
      .power_fail_n(gc_power_fail_n),
      .irq(gc_irq)
  );

endmodule
