// Four Bzura-AWC shards under the collector

module bza_sys_tb (
    clk,
    awc_rst_n,
    gc_rst_n,
    s0_desc_valid,
    s0_desc_opcode,
    s0_desc_tag,
    s0_desc_lpn,
    s0_desc_count,
    s0_desc_ready,
    s0_cpl_ready,
    s0_cpl_valid,
    s0_cpl_tag,
    s0_cpl_opcode,
    s0_cpl_status,
    s0_cpl_ppas,
    s0_cpl_mask,
    s0_cpl_last,
    s0_grant_valid,
    s0_grant_ppa,
    s0_grant_ready,
    s0_prog_req_ready,
    s0_prog_req_valid,
    s0_prog_req_ppa,
    s0_prog_req_lpn,
    s0_prog_req_htag,
    s0_prog_req_offset,
    s0_prog_req_tag,
    s0_prog_cpl_valid,
    s0_prog_cpl_tag,
    s0_prog_cpl_ppa,
    s0_prog_cpl_status,
    s0_prog_cpl_ready,
    s0_axi_awready,
    s0_axi_awvalid,
    s0_axi_awid,
    s0_axi_awaddr,
    s0_axi_awlen,
    s0_axi_awsize,
    s0_axi_awburst,
    s0_axi_awlock,
    s0_axi_awcache,
    s0_axi_awprot,
    s0_axi_wready,
    s0_axi_wvalid,
    s0_axi_wdata,
    s0_axi_wstrb,
    s0_axi_wlast,
    s0_axi_bvalid,
    s0_axi_bid,
    s0_axi_bresp,
    s0_axi_bready,
    s0_axi_arready,
    s0_axi_arvalid,
    s0_axi_arid,
    s0_axi_araddr,
    s0_axi_arlen,
    s0_axi_arsize,
    s0_axi_arburst,
    s0_axi_arlock,
    s0_axi_arcache,
    s0_axi_arprot,
    s0_axi_rvalid,
    s0_axi_rid,
    s0_axi_rdata,
    s0_axi_rresp,
    s0_axi_rlast,
    s0_axi_rready,
    s0_psel,
    s0_penable,
    s0_pwrite,
    s0_paddr,
    s0_pwdata,
    s0_pstrb,
    s0_pprot,
    s0_pready,
    s0_prdata,
    s0_pslverr,
    s0_power_fail_n,
    s0_quiesce_done,
    s0_irq,
    s0_rel_valid,
    s0_rel_ready,
    s0_rel_ppa,
    s0_rel_reason,
    s0_rel_seq,
    s0_req_valid,
    s0_req_ready,
    s0_req_tag,
    s0_req_lpn,
    s0_req_src_ppa,
    s0_req_dst_ppa,
    s0_rsp_valid,
    s0_rsp_ready,
    s0_rsp_tag,
    s0_rsp_result,
    s1_desc_valid,
    s1_desc_opcode,
    s1_desc_tag,
    s1_desc_lpn,
    s1_desc_count,
    s1_desc_ready,
    s1_cpl_ready,
    s1_cpl_valid,
    s1_cpl_tag,
    s1_cpl_opcode,
    s1_cpl_status,
    s1_cpl_ppas,
    s1_cpl_mask,
    s1_cpl_last,
    s1_grant_valid,
    s1_grant_ppa,
    s1_grant_ready,
    s1_prog_req_ready,
    s1_prog_req_valid,
    s1_prog_req_ppa,
    s1_prog_req_lpn,
    s1_prog_req_htag,
    s1_prog_req_offset,
    s1_prog_req_tag,
    s1_prog_cpl_valid,
    s1_prog_cpl_tag,
    s1_prog_cpl_ppa,
    s1_prog_cpl_status,
    s1_prog_cpl_ready,
    s1_axi_awready,
    s1_axi_awvalid,
    s1_axi_awid,
    s1_axi_awaddr,
    s1_axi_awlen,
    s1_axi_awsize,
    s1_axi_awburst,
    s1_axi_awlock,
    s1_axi_awcache,
    s1_axi_awprot,
    s1_axi_wready,
    s1_axi_wvalid,
    s1_axi_wdata,
    s1_axi_wstrb,
    s1_axi_wlast,
    s1_axi_bvalid,
    s1_axi_bid,
    s1_axi_bresp,
    s1_axi_bready,
    s1_axi_arready,
    s1_axi_arvalid,
    s1_axi_arid,
    s1_axi_araddr,
    s1_axi_arlen,
    s1_axi_arsize,
    s1_axi_arburst,
    s1_axi_arlock,
    s1_axi_arcache,
    s1_axi_arprot,
    s1_axi_rvalid,
    s1_axi_rid,
    s1_axi_rdata,
    s1_axi_rresp,
    s1_axi_rlast,
    s1_axi_rready,
    s1_psel,
    s1_penable,
    s1_pwrite,
    s1_paddr,
    s1_pwdata,
    s1_pstrb,
    s1_pprot,
    s1_pready,
    s1_prdata,
    s1_pslverr,
    s1_power_fail_n,
    s1_quiesce_done,
    s1_irq,
    s1_rel_valid,
    s1_rel_ready,
    s1_rel_ppa,
    s1_rel_reason,
    s1_rel_seq,
    s1_req_valid,
    s1_req_ready,
    s1_req_tag,
    s1_req_lpn,
    s1_req_src_ppa,
    s1_req_dst_ppa,
    s1_rsp_valid,
    s1_rsp_ready,
    s1_rsp_tag,
    s1_rsp_result,
    s2_desc_valid,
    s2_desc_opcode,
    s2_desc_tag,
    s2_desc_lpn,
    s2_desc_count,
    s2_desc_ready,
    s2_cpl_ready,
    s2_cpl_valid,
    s2_cpl_tag,
    s2_cpl_opcode,
    s2_cpl_status,
    s2_cpl_ppas,
    s2_cpl_mask,
    s2_cpl_last,
    s2_grant_valid,
    s2_grant_ppa,
    s2_grant_ready,
    s2_prog_req_ready,
    s2_prog_req_valid,
    s2_prog_req_ppa,
    s2_prog_req_lpn,
    s2_prog_req_htag,
    s2_prog_req_offset,
    s2_prog_req_tag,
    s2_prog_cpl_valid,
    s2_prog_cpl_tag,
    s2_prog_cpl_ppa,
    s2_prog_cpl_status,
    s2_prog_cpl_ready,
    s2_axi_awready,
    s2_axi_awvalid,
    s2_axi_awid,
    s2_axi_awaddr,
    s2_axi_awlen,
    s2_axi_awsize,
    s2_axi_awburst,
    s2_axi_awlock,
    s2_axi_awcache,
    s2_axi_awprot,
    s2_axi_wready,
    s2_axi_wvalid,
    s2_axi_wdata,
    s2_axi_wstrb,
    s2_axi_wlast,
    s2_axi_bvalid,
    s2_axi_bid,
    s2_axi_bresp,
    s2_axi_bready,
    s2_axi_arready,
    s2_axi_arvalid,
    s2_axi_arid,
    s2_axi_araddr,
    s2_axi_arlen,
    s2_axi_arsize,
    s2_axi_arburst,
    s2_axi_arlock,
    s2_axi_arcache,
    s2_axi_arprot,
    s2_axi_rvalid,
    s2_axi_rid,
    s2_axi_rdata,
    s2_axi_rresp,
    s2_axi_rlast,
    s2_axi_rready,
    s2_psel,
    s2_penable,
    s2_pwrite,
    s2_paddr,
    s2_pwdata,
    s2_pstrb,
    s2_pprot,
    s2_pready,
    s2_prdata,
    s2_pslverr,
    s2_power_fail_n,
    s2_quiesce_done,
    s2_irq,
    s2_rel_valid,
    s2_rel_ready,
    s2_rel_ppa,
    s2_rel_reason,
    s2_rel_seq,
    s2_req_valid,
    s2_req_ready,
    s2_req_tag,
    s2_req_lpn,
    s2_req_src_ppa,
    s2_req_dst_ppa,
    s2_rsp_valid,
    s2_rsp_ready,
    s2_rsp_tag,
    s2_rsp_result,
    s3_desc_valid,
    s3_desc_opcode,
    s3_desc_tag,
    s3_desc_lpn,
    s3_desc_count,
    s3_desc_ready,
    s3_cpl_ready,
    s3_cpl_valid,
    s3_cpl_tag,
    s3_cpl_opcode,
    s3_cpl_status,
    s3_cpl_ppas,
    s3_cpl_mask,
    s3_cpl_last,
    s3_grant_valid,
    s3_grant_ppa,
    s3_grant_ready,
    s3_prog_req_ready,
    s3_prog_req_valid,
    s3_prog_req_ppa,
    s3_prog_req_lpn,
    s3_prog_req_htag,
    s3_prog_req_offset,
    s3_prog_req_tag,
    s3_prog_cpl_valid,
    s3_prog_cpl_tag,
    s3_prog_cpl_ppa,
    s3_prog_cpl_status,
    s3_prog_cpl_ready,
    s3_axi_awready,
    s3_axi_awvalid,
    s3_axi_awid,
    s3_axi_awaddr,
    s3_axi_awlen,
    s3_axi_awsize,
    s3_axi_awburst,
    s3_axi_awlock,
    s3_axi_awcache,
    s3_axi_awprot,
    s3_axi_wready,
    s3_axi_wvalid,
    s3_axi_wdata,
    s3_axi_wstrb,
    s3_axi_wlast,
    s3_axi_bvalid,
    s3_axi_bid,
    s3_axi_bresp,
    s3_axi_bready,
    s3_axi_arready,
    s3_axi_arvalid,
    s3_axi_arid,
    s3_axi_araddr,
    s3_axi_arlen,
    s3_axi_arsize,
    s3_axi_arburst,
    s3_axi_arlock,
    s3_axi_arcache,
    s3_axi_arprot,
    s3_axi_rvalid,
    s3_axi_rid,
    s3_axi_rdata,
    s3_axi_rresp,
    s3_axi_rlast,
    s3_axi_rready,
    s3_psel,
    s3_penable,
    s3_pwrite,
    s3_paddr,
    s3_pwdata,
    s3_pstrb,
    s3_pprot,
    s3_pready,
    s3_prdata,
    s3_pslverr,
    s3_power_fail_n,
    s3_quiesce_done,
    s3_irq,
    s3_rel_valid,
    s3_rel_ready,
    s3_rel_ppa,
    s3_rel_reason,
    s3_rel_seq,
    s3_req_valid,
    s3_req_ready,
    s3_req_tag,
    s3_req_lpn,
    s3_req_src_ppa,
    s3_req_dst_ppa,
    s3_rsp_valid,
    s3_rsp_ready,
    s3_rsp_tag,
    s3_rsp_result,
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

  input wire clk;
  input wire awc_rst_n;
  input wire gc_rst_n;
  // Shard 0 ports and lane copies
  input wire s0_desc_valid;
  input wire s0_desc_opcode;
  input wire [BZA_HTAG_W-1:0] s0_desc_tag;
  input wire [BZA_LPN_W-1:0] s0_desc_lpn;
  input wire [BZA_COUNT_W-1:0] s0_desc_count;
  output wire s0_desc_ready;
  input wire s0_cpl_ready;
  output wire s0_cpl_valid;
  output wire [BZA_HTAG_W-1:0] s0_cpl_tag;
  output wire s0_cpl_opcode;
  output wire [2:0] s0_cpl_status;
  output wire [BZA_ROW_BITS-1:0] s0_cpl_ppas;
  output wire [BZA_LANES-1:0] s0_cpl_mask;
  output wire s0_cpl_last;
  input wire s0_grant_valid;
  input wire [BZA_PPA_W-1:0] s0_grant_ppa;
  output wire s0_grant_ready;
  input wire s0_prog_req_ready;
  output wire s0_prog_req_valid;
  output wire [BZA_PPA_W-1:0] s0_prog_req_ppa;
  output wire [BZA_LPN_W-1:0] s0_prog_req_lpn;
  output wire [BZA_HTAG_W-1:0] s0_prog_req_htag;
  output wire [BZA_MU_OFF_W-1:0] s0_prog_req_offset;
  output wire [BZA_PTAG_W-1:0] s0_prog_req_tag;
  input wire s0_prog_cpl_valid;
  input wire [BZA_PTAG_W-1:0] s0_prog_cpl_tag;
  input wire [BZA_PPA_W-1:0] s0_prog_cpl_ppa;
  input wire s0_prog_cpl_status;
  output wire s0_prog_cpl_ready;
  input wire s0_axi_awready;
  output wire s0_axi_awvalid;
  output wire [BZA_AXI_ID_W-1:0] s0_axi_awid;
  output wire [BZA_AXI_ADDR_W-1:0] s0_axi_awaddr;
  output wire [BZA_AXI_LEN_W-1:0] s0_axi_awlen;
  output wire [2:0] s0_axi_awsize;
  output wire [1:0] s0_axi_awburst;
  output wire s0_axi_awlock;
  output wire [3:0] s0_axi_awcache;
  output wire [2:0] s0_axi_awprot;
  input wire s0_axi_wready;
  output wire s0_axi_wvalid;
  output wire [BZA_AXI_DATA_W-1:0] s0_axi_wdata;
  output wire [BZA_AXI_STRB_W-1:0] s0_axi_wstrb;
  output wire s0_axi_wlast;
  input wire s0_axi_bvalid;
  input wire [BZA_AXI_ID_W-1:0] s0_axi_bid;
  input wire [1:0] s0_axi_bresp;
  output wire s0_axi_bready;
  input wire s0_axi_arready;
  output wire s0_axi_arvalid;
  output wire [BZA_AXI_ID_W-1:0] s0_axi_arid;
  output wire [BZA_AXI_ADDR_W-1:0] s0_axi_araddr;
  output wire [BZA_AXI_LEN_W-1:0] s0_axi_arlen;
  output wire [2:0] s0_axi_arsize;
  output wire [1:0] s0_axi_arburst;
  output wire s0_axi_arlock;
  output wire [3:0] s0_axi_arcache;
  output wire [2:0] s0_axi_arprot;
  input wire s0_axi_rvalid;
  input wire [BZA_AXI_ID_W-1:0] s0_axi_rid;
  input wire [BZA_AXI_DATA_W-1:0] s0_axi_rdata;
  input wire [1:0] s0_axi_rresp;
  input wire s0_axi_rlast;
  output wire s0_axi_rready;
  input wire s0_psel;
  input wire s0_penable;
  input wire s0_pwrite;
  input wire [BZA_APB_ADDR_W-1:0] s0_paddr;
  input wire [BZA_APB_DATA_W-1:0] s0_pwdata;
  input wire [3:0] s0_pstrb;
  input wire [2:0] s0_pprot;
  output wire s0_pready;
  output wire [BZA_APB_DATA_W-1:0] s0_prdata;
  output wire s0_pslverr;
  input wire s0_power_fail_n;
  output wire s0_quiesce_done;
  output wire s0_irq;
  output wire s0_rel_valid;
  output wire s0_rel_ready;
  output wire [BZA_PPA_W-1:0] s0_rel_ppa;
  output wire [2:0] s0_rel_reason;
  output wire [BZA_SEQ_W-1:0] s0_rel_seq;
  output wire s0_req_valid;
  output wire s0_req_ready;
  output wire [BZA_GC_RTAG_W-1:0] s0_req_tag;
  output wire [BZA_GC_LPN_W-1:0] s0_req_lpn;
  output wire [BZA_GC_PPA_W-1:0] s0_req_src_ppa;
  output wire [BZA_GC_PPA_W-1:0] s0_req_dst_ppa;
  output wire s0_rsp_valid;
  output wire s0_rsp_ready;
  output wire [BZA_GC_RTAG_W-1:0] s0_rsp_tag;
  output wire [1:0] s0_rsp_result;

  // Shard 1 ports and lane copies
  input wire s1_desc_valid;
  input wire s1_desc_opcode;
  input wire [BZA_HTAG_W-1:0] s1_desc_tag;
  input wire [BZA_LPN_W-1:0] s1_desc_lpn;
  input wire [BZA_COUNT_W-1:0] s1_desc_count;
  output wire s1_desc_ready;
  input wire s1_cpl_ready;
  output wire s1_cpl_valid;
  output wire [BZA_HTAG_W-1:0] s1_cpl_tag;
  output wire s1_cpl_opcode;
  output wire [2:0] s1_cpl_status;
  output wire [BZA_ROW_BITS-1:0] s1_cpl_ppas;
  output wire [BZA_LANES-1:0] s1_cpl_mask;
  output wire s1_cpl_last;
  input wire s1_grant_valid;
  input wire [BZA_PPA_W-1:0] s1_grant_ppa;
  output wire s1_grant_ready;
  input wire s1_prog_req_ready;
  output wire s1_prog_req_valid;
  output wire [BZA_PPA_W-1:0] s1_prog_req_ppa;
  output wire [BZA_LPN_W-1:0] s1_prog_req_lpn;
  output wire [BZA_HTAG_W-1:0] s1_prog_req_htag;
  output wire [BZA_MU_OFF_W-1:0] s1_prog_req_offset;
  output wire [BZA_PTAG_W-1:0] s1_prog_req_tag;
  input wire s1_prog_cpl_valid;
  input wire [BZA_PTAG_W-1:0] s1_prog_cpl_tag;
  input wire [BZA_PPA_W-1:0] s1_prog_cpl_ppa;
  input wire s1_prog_cpl_status;
  output wire s1_prog_cpl_ready;
  input wire s1_axi_awready;
  output wire s1_axi_awvalid;
  output wire [BZA_AXI_ID_W-1:0] s1_axi_awid;
  output wire [BZA_AXI_ADDR_W-1:0] s1_axi_awaddr;
  output wire [BZA_AXI_LEN_W-1:0] s1_axi_awlen;
  output wire [2:0] s1_axi_awsize;
  output wire [1:0] s1_axi_awburst;
  output wire s1_axi_awlock;
  output wire [3:0] s1_axi_awcache;
  output wire [2:0] s1_axi_awprot;
  input wire s1_axi_wready;
  output wire s1_axi_wvalid;
  output wire [BZA_AXI_DATA_W-1:0] s1_axi_wdata;
  output wire [BZA_AXI_STRB_W-1:0] s1_axi_wstrb;
  output wire s1_axi_wlast;
  input wire s1_axi_bvalid;
  input wire [BZA_AXI_ID_W-1:0] s1_axi_bid;
  input wire [1:0] s1_axi_bresp;
  output wire s1_axi_bready;
  input wire s1_axi_arready;
  output wire s1_axi_arvalid;
  output wire [BZA_AXI_ID_W-1:0] s1_axi_arid;
  output wire [BZA_AXI_ADDR_W-1:0] s1_axi_araddr;
  output wire [BZA_AXI_LEN_W-1:0] s1_axi_arlen;
  output wire [2:0] s1_axi_arsize;
  output wire [1:0] s1_axi_arburst;
  output wire s1_axi_arlock;
  output wire [3:0] s1_axi_arcache;
  output wire [2:0] s1_axi_arprot;
  input wire s1_axi_rvalid;
  input wire [BZA_AXI_ID_W-1:0] s1_axi_rid;
  input wire [BZA_AXI_DATA_W-1:0] s1_axi_rdata;
  input wire [1:0] s1_axi_rresp;
  input wire s1_axi_rlast;
  output wire s1_axi_rready;
  input wire s1_psel;
  input wire s1_penable;
  input wire s1_pwrite;
  input wire [BZA_APB_ADDR_W-1:0] s1_paddr;
  input wire [BZA_APB_DATA_W-1:0] s1_pwdata;
  input wire [3:0] s1_pstrb;
  input wire [2:0] s1_pprot;
  output wire s1_pready;
  output wire [BZA_APB_DATA_W-1:0] s1_prdata;
  output wire s1_pslverr;
  input wire s1_power_fail_n;
  output wire s1_quiesce_done;
  output wire s1_irq;
  output wire s1_rel_valid;
  output wire s1_rel_ready;
  output wire [BZA_PPA_W-1:0] s1_rel_ppa;
  output wire [2:0] s1_rel_reason;
  output wire [BZA_SEQ_W-1:0] s1_rel_seq;
  output wire s1_req_valid;
  output wire s1_req_ready;
  output wire [BZA_GC_RTAG_W-1:0] s1_req_tag;
  output wire [BZA_GC_LPN_W-1:0] s1_req_lpn;
  output wire [BZA_GC_PPA_W-1:0] s1_req_src_ppa;
  output wire [BZA_GC_PPA_W-1:0] s1_req_dst_ppa;
  output wire s1_rsp_valid;
  output wire s1_rsp_ready;
  output wire [BZA_GC_RTAG_W-1:0] s1_rsp_tag;
  output wire [1:0] s1_rsp_result;

  // Shard 2 ports and lane copies
  input wire s2_desc_valid;
  input wire s2_desc_opcode;
  input wire [BZA_HTAG_W-1:0] s2_desc_tag;
  input wire [BZA_LPN_W-1:0] s2_desc_lpn;
  input wire [BZA_COUNT_W-1:0] s2_desc_count;
  output wire s2_desc_ready;
  input wire s2_cpl_ready;
  output wire s2_cpl_valid;
  output wire [BZA_HTAG_W-1:0] s2_cpl_tag;
  output wire s2_cpl_opcode;
  output wire [2:0] s2_cpl_status;
  output wire [BZA_ROW_BITS-1:0] s2_cpl_ppas;
  output wire [BZA_LANES-1:0] s2_cpl_mask;
  output wire s2_cpl_last;
  input wire s2_grant_valid;
  input wire [BZA_PPA_W-1:0] s2_grant_ppa;
  output wire s2_grant_ready;
  input wire s2_prog_req_ready;
  output wire s2_prog_req_valid;
  output wire [BZA_PPA_W-1:0] s2_prog_req_ppa;
  output wire [BZA_LPN_W-1:0] s2_prog_req_lpn;
  output wire [BZA_HTAG_W-1:0] s2_prog_req_htag;
  output wire [BZA_MU_OFF_W-1:0] s2_prog_req_offset;
  output wire [BZA_PTAG_W-1:0] s2_prog_req_tag;
  input wire s2_prog_cpl_valid;
  input wire [BZA_PTAG_W-1:0] s2_prog_cpl_tag;
  input wire [BZA_PPA_W-1:0] s2_prog_cpl_ppa;
  input wire s2_prog_cpl_status;
  output wire s2_prog_cpl_ready;
  input wire s2_axi_awready;
  output wire s2_axi_awvalid;
  output wire [BZA_AXI_ID_W-1:0] s2_axi_awid;
  output wire [BZA_AXI_ADDR_W-1:0] s2_axi_awaddr;
  output wire [BZA_AXI_LEN_W-1:0] s2_axi_awlen;
  output wire [2:0] s2_axi_awsize;
  output wire [1:0] s2_axi_awburst;
  output wire s2_axi_awlock;
  output wire [3:0] s2_axi_awcache;
  output wire [2:0] s2_axi_awprot;
  input wire s2_axi_wready;
  output wire s2_axi_wvalid;
  output wire [BZA_AXI_DATA_W-1:0] s2_axi_wdata;
  output wire [BZA_AXI_STRB_W-1:0] s2_axi_wstrb;
  output wire s2_axi_wlast;
  input wire s2_axi_bvalid;
  input wire [BZA_AXI_ID_W-1:0] s2_axi_bid;
  input wire [1:0] s2_axi_bresp;
  output wire s2_axi_bready;
  input wire s2_axi_arready;
  output wire s2_axi_arvalid;
  output wire [BZA_AXI_ID_W-1:0] s2_axi_arid;
  output wire [BZA_AXI_ADDR_W-1:0] s2_axi_araddr;
  output wire [BZA_AXI_LEN_W-1:0] s2_axi_arlen;
  output wire [2:0] s2_axi_arsize;
  output wire [1:0] s2_axi_arburst;
  output wire s2_axi_arlock;
  output wire [3:0] s2_axi_arcache;
  output wire [2:0] s2_axi_arprot;
  input wire s2_axi_rvalid;
  input wire [BZA_AXI_ID_W-1:0] s2_axi_rid;
  input wire [BZA_AXI_DATA_W-1:0] s2_axi_rdata;
  input wire [1:0] s2_axi_rresp;
  input wire s2_axi_rlast;
  output wire s2_axi_rready;
  input wire s2_psel;
  input wire s2_penable;
  input wire s2_pwrite;
  input wire [BZA_APB_ADDR_W-1:0] s2_paddr;
  input wire [BZA_APB_DATA_W-1:0] s2_pwdata;
  input wire [3:0] s2_pstrb;
  input wire [2:0] s2_pprot;
  output wire s2_pready;
  output wire [BZA_APB_DATA_W-1:0] s2_prdata;
  output wire s2_pslverr;
  input wire s2_power_fail_n;
  output wire s2_quiesce_done;
  output wire s2_irq;
  output wire s2_rel_valid;
  output wire s2_rel_ready;
  output wire [BZA_PPA_W-1:0] s2_rel_ppa;
  output wire [2:0] s2_rel_reason;
  output wire [BZA_SEQ_W-1:0] s2_rel_seq;
  output wire s2_req_valid;
  output wire s2_req_ready;
  output wire [BZA_GC_RTAG_W-1:0] s2_req_tag;
  output wire [BZA_GC_LPN_W-1:0] s2_req_lpn;
  output wire [BZA_GC_PPA_W-1:0] s2_req_src_ppa;
  output wire [BZA_GC_PPA_W-1:0] s2_req_dst_ppa;
  output wire s2_rsp_valid;
  output wire s2_rsp_ready;
  output wire [BZA_GC_RTAG_W-1:0] s2_rsp_tag;
  output wire [1:0] s2_rsp_result;

  // Shard 3 ports and lane copies
  input wire s3_desc_valid;
  input wire s3_desc_opcode;
  input wire [BZA_HTAG_W-1:0] s3_desc_tag;
  input wire [BZA_LPN_W-1:0] s3_desc_lpn;
  input wire [BZA_COUNT_W-1:0] s3_desc_count;
  output wire s3_desc_ready;
  input wire s3_cpl_ready;
  output wire s3_cpl_valid;
  output wire [BZA_HTAG_W-1:0] s3_cpl_tag;
  output wire s3_cpl_opcode;
  output wire [2:0] s3_cpl_status;
  output wire [BZA_ROW_BITS-1:0] s3_cpl_ppas;
  output wire [BZA_LANES-1:0] s3_cpl_mask;
  output wire s3_cpl_last;
  input wire s3_grant_valid;
  input wire [BZA_PPA_W-1:0] s3_grant_ppa;
  output wire s3_grant_ready;
  input wire s3_prog_req_ready;
  output wire s3_prog_req_valid;
  output wire [BZA_PPA_W-1:0] s3_prog_req_ppa;
  output wire [BZA_LPN_W-1:0] s3_prog_req_lpn;
  output wire [BZA_HTAG_W-1:0] s3_prog_req_htag;
  output wire [BZA_MU_OFF_W-1:0] s3_prog_req_offset;
  output wire [BZA_PTAG_W-1:0] s3_prog_req_tag;
  input wire s3_prog_cpl_valid;
  input wire [BZA_PTAG_W-1:0] s3_prog_cpl_tag;
  input wire [BZA_PPA_W-1:0] s3_prog_cpl_ppa;
  input wire s3_prog_cpl_status;
  output wire s3_prog_cpl_ready;
  input wire s3_axi_awready;
  output wire s3_axi_awvalid;
  output wire [BZA_AXI_ID_W-1:0] s3_axi_awid;
  output wire [BZA_AXI_ADDR_W-1:0] s3_axi_awaddr;
  output wire [BZA_AXI_LEN_W-1:0] s3_axi_awlen;
  output wire [2:0] s3_axi_awsize;
  output wire [1:0] s3_axi_awburst;
  output wire s3_axi_awlock;
  output wire [3:0] s3_axi_awcache;
  output wire [2:0] s3_axi_awprot;
  input wire s3_axi_wready;
  output wire s3_axi_wvalid;
  output wire [BZA_AXI_DATA_W-1:0] s3_axi_wdata;
  output wire [BZA_AXI_STRB_W-1:0] s3_axi_wstrb;
  output wire s3_axi_wlast;
  input wire s3_axi_bvalid;
  input wire [BZA_AXI_ID_W-1:0] s3_axi_bid;
  input wire [1:0] s3_axi_bresp;
  output wire s3_axi_bready;
  input wire s3_axi_arready;
  output wire s3_axi_arvalid;
  output wire [BZA_AXI_ID_W-1:0] s3_axi_arid;
  output wire [BZA_AXI_ADDR_W-1:0] s3_axi_araddr;
  output wire [BZA_AXI_LEN_W-1:0] s3_axi_arlen;
  output wire [2:0] s3_axi_arsize;
  output wire [1:0] s3_axi_arburst;
  output wire s3_axi_arlock;
  output wire [3:0] s3_axi_arcache;
  output wire [2:0] s3_axi_arprot;
  input wire s3_axi_rvalid;
  input wire [BZA_AXI_ID_W-1:0] s3_axi_rid;
  input wire [BZA_AXI_DATA_W-1:0] s3_axi_rdata;
  input wire [1:0] s3_axi_rresp;
  input wire s3_axi_rlast;
  output wire s3_axi_rready;
  input wire s3_psel;
  input wire s3_penable;
  input wire s3_pwrite;
  input wire [BZA_APB_ADDR_W-1:0] s3_paddr;
  input wire [BZA_APB_DATA_W-1:0] s3_pwdata;
  input wire [3:0] s3_pstrb;
  input wire [2:0] s3_pprot;
  output wire s3_pready;
  output wire [BZA_APB_DATA_W-1:0] s3_prdata;
  output wire s3_pslverr;
  input wire s3_power_fail_n;
  output wire s3_quiesce_done;
  output wire s3_irq;
  output wire s3_rel_valid;
  output wire s3_rel_ready;
  output wire [BZA_PPA_W-1:0] s3_rel_ppa;
  output wire [2:0] s3_rel_reason;
  output wire [BZA_SEQ_W-1:0] s3_rel_seq;
  output wire s3_req_valid;
  output wire s3_req_ready;
  output wire [BZA_GC_RTAG_W-1:0] s3_req_tag;
  output wire [BZA_GC_LPN_W-1:0] s3_req_lpn;
  output wire [BZA_GC_PPA_W-1:0] s3_req_src_ppa;
  output wire [BZA_GC_PPA_W-1:0] s3_req_dst_ppa;
  output wire s3_rsp_valid;
  output wire s3_rsp_ready;
  output wire [BZA_GC_RTAG_W-1:0] s3_rsp_tag;
  output wire [1:0] s3_rsp_result;

  // Collector ports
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
  input wire gc_fence_ack;
  output wire gc_fence_req;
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
  wire [BZA_GC_SHARDS-1:0] lane_rel_valid;
  wire [BZA_GC_SHARDS-1:0] lane_rel_ready;
  wire [BZA_GC_SHARDS*BZA_GC_PPA_W-1:0] lane_rel_ppa;
  wire [BZA_GC_SHARDS*3-1:0] lane_rel_reason;
  wire [BZA_GC_SHARDS*BZA_GC_SEQ_W-1:0] lane_rel_seq;
  wire [BZA_GC_SHARDS-1:0] lane_req_valid;
  wire [BZA_GC_SHARDS-1:0] lane_req_ready;
  wire [BZA_GC_SHARDS*BZA_GC_RTAG_W-1:0] lane_req_tag;
  wire [BZA_GC_SHARDS*BZA_GC_LPN_W-1:0] lane_req_lpn;
  wire [BZA_GC_SHARDS*BZA_GC_PPA_W-1:0] lane_req_src_ppa;
  wire [BZA_GC_SHARDS*BZA_GC_PPA_W-1:0] lane_req_dst_ppa;
  wire [BZA_GC_SHARDS-1:0] lane_rsp_valid;
  wire [BZA_GC_SHARDS-1:0] lane_rsp_ready;
  wire [BZA_GC_SHARDS*BZA_GC_RTAG_W-1:0] lane_rsp_tag;
  wire [BZA_GC_SHARDS*2-1:0] lane_rsp_result;

  // Lane 0 copies for the testbench
  assign s0_rel_valid = lane_rel_valid[0];
  assign s0_rel_ready = lane_rel_ready[0];
  assign s0_rel_ppa = lane_rel_ppa[0*BZA_GC_PPA_W+:BZA_GC_PPA_W];
  assign s0_rel_reason = lane_rel_reason[0*3+:3];
  assign s0_rel_seq = lane_rel_seq[0*BZA_GC_SEQ_W+:BZA_GC_SEQ_W];
  assign s0_req_valid = lane_req_valid[0];
  assign s0_req_ready = lane_req_ready[0];
  assign s0_req_tag = lane_req_tag[0*BZA_GC_RTAG_W+:BZA_GC_RTAG_W];
  assign s0_req_lpn = lane_req_lpn[0*BZA_GC_LPN_W+:BZA_GC_LPN_W];
  assign s0_req_src_ppa = lane_req_src_ppa[0*BZA_GC_PPA_W+:BZA_GC_PPA_W];
  assign s0_req_dst_ppa = lane_req_dst_ppa[0*BZA_GC_PPA_W+:BZA_GC_PPA_W];
  assign s0_rsp_valid = lane_rsp_valid[0];
  assign s0_rsp_ready = lane_rsp_ready[0];
  assign s0_rsp_tag = lane_rsp_tag[0*BZA_GC_RTAG_W+:BZA_GC_RTAG_W];
  assign s0_rsp_result = lane_rsp_result[0*2+:2];

  // Lane 1 copies for the testbench
  assign s1_rel_valid = lane_rel_valid[1];
  assign s1_rel_ready = lane_rel_ready[1];
  assign s1_rel_ppa = lane_rel_ppa[1*BZA_GC_PPA_W+:BZA_GC_PPA_W];
  assign s1_rel_reason = lane_rel_reason[1*3+:3];
  assign s1_rel_seq = lane_rel_seq[1*BZA_GC_SEQ_W+:BZA_GC_SEQ_W];
  assign s1_req_valid = lane_req_valid[1];
  assign s1_req_ready = lane_req_ready[1];
  assign s1_req_tag = lane_req_tag[1*BZA_GC_RTAG_W+:BZA_GC_RTAG_W];
  assign s1_req_lpn = lane_req_lpn[1*BZA_GC_LPN_W+:BZA_GC_LPN_W];
  assign s1_req_src_ppa = lane_req_src_ppa[1*BZA_GC_PPA_W+:BZA_GC_PPA_W];
  assign s1_req_dst_ppa = lane_req_dst_ppa[1*BZA_GC_PPA_W+:BZA_GC_PPA_W];
  assign s1_rsp_valid = lane_rsp_valid[1];
  assign s1_rsp_ready = lane_rsp_ready[1];
  assign s1_rsp_tag = lane_rsp_tag[1*BZA_GC_RTAG_W+:BZA_GC_RTAG_W];
  assign s1_rsp_result = lane_rsp_result[1*2+:2];

  // Lane 2 copies for the testbench
  assign s2_rel_valid = lane_rel_valid[2];
  assign s2_rel_ready = lane_rel_ready[2];
  assign s2_rel_ppa = lane_rel_ppa[2*BZA_GC_PPA_W+:BZA_GC_PPA_W];
  assign s2_rel_reason = lane_rel_reason[2*3+:3];
  assign s2_rel_seq = lane_rel_seq[2*BZA_GC_SEQ_W+:BZA_GC_SEQ_W];
  assign s2_req_valid = lane_req_valid[2];
  assign s2_req_ready = lane_req_ready[2];
  assign s2_req_tag = lane_req_tag[2*BZA_GC_RTAG_W+:BZA_GC_RTAG_W];
  assign s2_req_lpn = lane_req_lpn[2*BZA_GC_LPN_W+:BZA_GC_LPN_W];
  assign s2_req_src_ppa = lane_req_src_ppa[2*BZA_GC_PPA_W+:BZA_GC_PPA_W];
  assign s2_req_dst_ppa = lane_req_dst_ppa[2*BZA_GC_PPA_W+:BZA_GC_PPA_W];
  assign s2_rsp_valid = lane_rsp_valid[2];
  assign s2_rsp_ready = lane_rsp_ready[2];
  assign s2_rsp_tag = lane_rsp_tag[2*BZA_GC_RTAG_W+:BZA_GC_RTAG_W];
  assign s2_rsp_result = lane_rsp_result[2*2+:2];

  // Lane 3 copies for the testbench
  assign s3_rel_valid = lane_rel_valid[3];
  assign s3_rel_ready = lane_rel_ready[3];
  assign s3_rel_ppa = lane_rel_ppa[3*BZA_GC_PPA_W+:BZA_GC_PPA_W];
  assign s3_rel_reason = lane_rel_reason[3*3+:3];
  assign s3_rel_seq = lane_rel_seq[3*BZA_GC_SEQ_W+:BZA_GC_SEQ_W];
  assign s3_req_valid = lane_req_valid[3];
  assign s3_req_ready = lane_req_ready[3];
  assign s3_req_tag = lane_req_tag[3*BZA_GC_RTAG_W+:BZA_GC_RTAG_W];
  assign s3_req_lpn = lane_req_lpn[3*BZA_GC_LPN_W+:BZA_GC_LPN_W];
  assign s3_req_src_ppa = lane_req_src_ppa[3*BZA_GC_PPA_W+:BZA_GC_PPA_W];
  assign s3_req_dst_ppa = lane_req_dst_ppa[3*BZA_GC_PPA_W+:BZA_GC_PPA_W];
  assign s3_rsp_valid = lane_rsp_valid[3];
  assign s3_rsp_ready = lane_rsp_ready[3];
  assign s3_rsp_tag = lane_rsp_tag[3*BZA_GC_RTAG_W+:BZA_GC_RTAG_W];
  assign s3_rsp_result = lane_rsp_result[3*2+:2];

  bza_awc_top u_awc0 (
      .clk(clk),
      .rst_n(awc_rst_n),
      .desc_valid(s0_desc_valid),
      .desc_opcode(s0_desc_opcode),
      .desc_tag(s0_desc_tag),
      .desc_lpn(s0_desc_lpn),
      .desc_count(s0_desc_count),
      .desc_ready(s0_desc_ready),
      .cpl_ready(s0_cpl_ready),
      .cpl_valid(s0_cpl_valid),
      .cpl_tag(s0_cpl_tag),
      .cpl_opcode(s0_cpl_opcode),
      .cpl_status(s0_cpl_status),
      .cpl_ppas(s0_cpl_ppas),
      .cpl_mask(s0_cpl_mask),
      .cpl_last(s0_cpl_last),
      .grant_valid(s0_grant_valid),
      .grant_ppa(s0_grant_ppa),
      .grant_ready(s0_grant_ready),
      .prog_req_ready(s0_prog_req_ready),
      .prog_req_valid(s0_prog_req_valid),
      .prog_req_ppa(s0_prog_req_ppa),
      .prog_req_lpn(s0_prog_req_lpn),
      .prog_req_htag(s0_prog_req_htag),
      .prog_req_offset(s0_prog_req_offset),
      .prog_req_tag(s0_prog_req_tag),
      .prog_cpl_valid(s0_prog_cpl_valid),
      .prog_cpl_tag(s0_prog_cpl_tag),
      .prog_cpl_ppa(s0_prog_cpl_ppa),
      .prog_cpl_status(s0_prog_cpl_status),
      .prog_cpl_ready(s0_prog_cpl_ready),
      .rel_ready(lane_rel_ready[0]),
      .rel_valid(lane_rel_valid[0]),
      .rel_ppa(lane_rel_ppa[0*BZA_GC_PPA_W+:BZA_GC_PPA_W]),
      .rel_reason(lane_rel_reason[0*3+:3]),
      .rel_seq(lane_rel_seq[0*BZA_GC_SEQ_W+:BZA_GC_SEQ_W]),
      .gc_req_valid(lane_req_valid[0]),
      .gc_req_tag(lane_req_tag[0*BZA_GC_RTAG_W+:BZA_GC_RTAG_W]),
      .gc_req_lpn(lane_req_lpn[0*BZA_GC_LPN_W+:BZA_GC_LPN_W]),
      .gc_req_src_ppa(lane_req_src_ppa[0*BZA_GC_PPA_W+:BZA_GC_PPA_W]),
      .gc_req_dst_ppa(lane_req_dst_ppa[0*BZA_GC_PPA_W+:BZA_GC_PPA_W]),
      .gc_req_ready(lane_req_ready[0]),
      .gc_rsp_ready(lane_rsp_ready[0]),
      .gc_rsp_valid(lane_rsp_valid[0]),
      .gc_rsp_tag(lane_rsp_tag[0*BZA_GC_RTAG_W+:BZA_GC_RTAG_W]),
      .gc_rsp_result(lane_rsp_result[0*2+:2]),
      .axi_awready(s0_axi_awready),
      .axi_awvalid(s0_axi_awvalid),
      .axi_awid(s0_axi_awid),
      .axi_awaddr(s0_axi_awaddr),
      .axi_awlen(s0_axi_awlen),
      .axi_awsize(s0_axi_awsize),
      .axi_awburst(s0_axi_awburst),
      .axi_awlock(s0_axi_awlock),
      .axi_awcache(s0_axi_awcache),
      .axi_awprot(s0_axi_awprot),
      .axi_wready(s0_axi_wready),
      .axi_wvalid(s0_axi_wvalid),
      .axi_wdata(s0_axi_wdata),
      .axi_wstrb(s0_axi_wstrb),
      .axi_wlast(s0_axi_wlast),
      .axi_bvalid(s0_axi_bvalid),
      .axi_bid(s0_axi_bid),
      .axi_bresp(s0_axi_bresp),
      .axi_bready(s0_axi_bready),
      .axi_arready(s0_axi_arready),
      .axi_arvalid(s0_axi_arvalid),
      .axi_arid(s0_axi_arid),
      .axi_araddr(s0_axi_araddr),
      .axi_arlen(s0_axi_arlen),
      .axi_arsize(s0_axi_arsize),
      .axi_arburst(s0_axi_arburst),
      .axi_arlock(s0_axi_arlock),
      .axi_arcache(s0_axi_arcache),
      .axi_arprot(s0_axi_arprot),
      .axi_rvalid(s0_axi_rvalid),
      .axi_rid(s0_axi_rid),
      .axi_rdata(s0_axi_rdata),
      .axi_rresp(s0_axi_rresp),
      .axi_rlast(s0_axi_rlast),
      .axi_rready(s0_axi_rready),
      .psel(s0_psel),
      .penable(s0_penable),
      .pwrite(s0_pwrite),
      .paddr(s0_paddr),
      .pwdata(s0_pwdata),
      .pstrb(s0_pstrb),
      .pprot(s0_pprot),
      .pready(s0_pready),
      .prdata(s0_prdata),
      .pslverr(s0_pslverr),
      .power_fail_n(s0_power_fail_n),
      .quiesce_done(s0_quiesce_done),
      .irq(s0_irq)
  );

  bza_awc_top u_awc1 (
      .clk(clk),
      .rst_n(awc_rst_n),
      .desc_valid(s1_desc_valid),
      .desc_opcode(s1_desc_opcode),
      .desc_tag(s1_desc_tag),
      .desc_lpn(s1_desc_lpn),
      .desc_count(s1_desc_count),
      .desc_ready(s1_desc_ready),
      .cpl_ready(s1_cpl_ready),
      .cpl_valid(s1_cpl_valid),
      .cpl_tag(s1_cpl_tag),
      .cpl_opcode(s1_cpl_opcode),
      .cpl_status(s1_cpl_status),
      .cpl_ppas(s1_cpl_ppas),
      .cpl_mask(s1_cpl_mask),
      .cpl_last(s1_cpl_last),
      .grant_valid(s1_grant_valid),
      .grant_ppa(s1_grant_ppa),
      .grant_ready(s1_grant_ready),
      .prog_req_ready(s1_prog_req_ready),
      .prog_req_valid(s1_prog_req_valid),
      .prog_req_ppa(s1_prog_req_ppa),
      .prog_req_lpn(s1_prog_req_lpn),
      .prog_req_htag(s1_prog_req_htag),
      .prog_req_offset(s1_prog_req_offset),
      .prog_req_tag(s1_prog_req_tag),
      .prog_cpl_valid(s1_prog_cpl_valid),
      .prog_cpl_tag(s1_prog_cpl_tag),
      .prog_cpl_ppa(s1_prog_cpl_ppa),
      .prog_cpl_status(s1_prog_cpl_status),
      .prog_cpl_ready(s1_prog_cpl_ready),
      .rel_ready(lane_rel_ready[1]),
      .rel_valid(lane_rel_valid[1]),
      .rel_ppa(lane_rel_ppa[1*BZA_GC_PPA_W+:BZA_GC_PPA_W]),
      .rel_reason(lane_rel_reason[1*3+:3]),
      .rel_seq(lane_rel_seq[1*BZA_GC_SEQ_W+:BZA_GC_SEQ_W]),
      .gc_req_valid(lane_req_valid[1]),
      .gc_req_tag(lane_req_tag[1*BZA_GC_RTAG_W+:BZA_GC_RTAG_W]),
      .gc_req_lpn(lane_req_lpn[1*BZA_GC_LPN_W+:BZA_GC_LPN_W]),
      .gc_req_src_ppa(lane_req_src_ppa[1*BZA_GC_PPA_W+:BZA_GC_PPA_W]),
      .gc_req_dst_ppa(lane_req_dst_ppa[1*BZA_GC_PPA_W+:BZA_GC_PPA_W]),
      .gc_req_ready(lane_req_ready[1]),
      .gc_rsp_ready(lane_rsp_ready[1]),
      .gc_rsp_valid(lane_rsp_valid[1]),
      .gc_rsp_tag(lane_rsp_tag[1*BZA_GC_RTAG_W+:BZA_GC_RTAG_W]),
      .gc_rsp_result(lane_rsp_result[1*2+:2]),
      .axi_awready(s1_axi_awready),
      .axi_awvalid(s1_axi_awvalid),
      .axi_awid(s1_axi_awid),
      .axi_awaddr(s1_axi_awaddr),
      .axi_awlen(s1_axi_awlen),
      .axi_awsize(s1_axi_awsize),
      .axi_awburst(s1_axi_awburst),
      .axi_awlock(s1_axi_awlock),
      .axi_awcache(s1_axi_awcache),
      .axi_awprot(s1_axi_awprot),
      .axi_wready(s1_axi_wready),
      .axi_wvalid(s1_axi_wvalid),
      .axi_wdata(s1_axi_wdata),
      .axi_wstrb(s1_axi_wstrb),
      .axi_wlast(s1_axi_wlast),
      .axi_bvalid(s1_axi_bvalid),
      .axi_bid(s1_axi_bid),
      .axi_bresp(s1_axi_bresp),
      .axi_bready(s1_axi_bready),
      .axi_arready(s1_axi_arready),
      .axi_arvalid(s1_axi_arvalid),
      .axi_arid(s1_axi_arid),
      .axi_araddr(s1_axi_araddr),
      .axi_arlen(s1_axi_arlen),
      .axi_arsize(s1_axi_arsize),
      .axi_arburst(s1_axi_arburst),
      .axi_arlock(s1_axi_arlock),
      .axi_arcache(s1_axi_arcache),
      .axi_arprot(s1_axi_arprot),
      .axi_rvalid(s1_axi_rvalid),
      .axi_rid(s1_axi_rid),
      .axi_rdata(s1_axi_rdata),
      .axi_rresp(s1_axi_rresp),
      .axi_rlast(s1_axi_rlast),
      .axi_rready(s1_axi_rready),
      .psel(s1_psel),
      .penable(s1_penable),
      .pwrite(s1_pwrite),
      .paddr(s1_paddr),
      .pwdata(s1_pwdata),
      .pstrb(s1_pstrb),
      .pprot(s1_pprot),
      .pready(s1_pready),
      .prdata(s1_prdata),
      .pslverr(s1_pslverr),
      .power_fail_n(s1_power_fail_n),
      .quiesce_done(s1_quiesce_done),
      .irq(s1_irq)
  );

  bza_awc_top u_awc2 (
      .clk(clk),
      .rst_n(awc_rst_n),
      .desc_valid(s2_desc_valid),
      .desc_opcode(s2_desc_opcode),
      .desc_tag(s2_desc_tag),
      .desc_lpn(s2_desc_lpn),
      .desc_count(s2_desc_count),
      .desc_ready(s2_desc_ready),
      .cpl_ready(s2_cpl_ready),
      .cpl_valid(s2_cpl_valid),
      .cpl_tag(s2_cpl_tag),
      .cpl_opcode(s2_cpl_opcode),
      .cpl_status(s2_cpl_status),
      .cpl_ppas(s2_cpl_ppas),
      .cpl_mask(s2_cpl_mask),
      .cpl_last(s2_cpl_last),
      .grant_valid(s2_grant_valid),
      .grant_ppa(s2_grant_ppa),
      .grant_ready(s2_grant_ready),
      .prog_req_ready(s2_prog_req_ready),
      .prog_req_valid(s2_prog_req_valid),
      .prog_req_ppa(s2_prog_req_ppa),
      .prog_req_lpn(s2_prog_req_lpn),
      .prog_req_htag(s2_prog_req_htag),
      .prog_req_offset(s2_prog_req_offset),
      .prog_req_tag(s2_prog_req_tag),
      .prog_cpl_valid(s2_prog_cpl_valid),
      .prog_cpl_tag(s2_prog_cpl_tag),
      .prog_cpl_ppa(s2_prog_cpl_ppa),
      .prog_cpl_status(s2_prog_cpl_status),
      .prog_cpl_ready(s2_prog_cpl_ready),
      .rel_ready(lane_rel_ready[2]),
      .rel_valid(lane_rel_valid[2]),
      .rel_ppa(lane_rel_ppa[2*BZA_GC_PPA_W+:BZA_GC_PPA_W]),
      .rel_reason(lane_rel_reason[2*3+:3]),
      .rel_seq(lane_rel_seq[2*BZA_GC_SEQ_W+:BZA_GC_SEQ_W]),
      .gc_req_valid(lane_req_valid[2]),
      .gc_req_tag(lane_req_tag[2*BZA_GC_RTAG_W+:BZA_GC_RTAG_W]),
      .gc_req_lpn(lane_req_lpn[2*BZA_GC_LPN_W+:BZA_GC_LPN_W]),
      .gc_req_src_ppa(lane_req_src_ppa[2*BZA_GC_PPA_W+:BZA_GC_PPA_W]),
      .gc_req_dst_ppa(lane_req_dst_ppa[2*BZA_GC_PPA_W+:BZA_GC_PPA_W]),
      .gc_req_ready(lane_req_ready[2]),
      .gc_rsp_ready(lane_rsp_ready[2]),
      .gc_rsp_valid(lane_rsp_valid[2]),
      .gc_rsp_tag(lane_rsp_tag[2*BZA_GC_RTAG_W+:BZA_GC_RTAG_W]),
      .gc_rsp_result(lane_rsp_result[2*2+:2]),
      .axi_awready(s2_axi_awready),
      .axi_awvalid(s2_axi_awvalid),
      .axi_awid(s2_axi_awid),
      .axi_awaddr(s2_axi_awaddr),
      .axi_awlen(s2_axi_awlen),
      .axi_awsize(s2_axi_awsize),
      .axi_awburst(s2_axi_awburst),
      .axi_awlock(s2_axi_awlock),
      .axi_awcache(s2_axi_awcache),
      .axi_awprot(s2_axi_awprot),
      .axi_wready(s2_axi_wready),
      .axi_wvalid(s2_axi_wvalid),
      .axi_wdata(s2_axi_wdata),
      .axi_wstrb(s2_axi_wstrb),
      .axi_wlast(s2_axi_wlast),
      .axi_bvalid(s2_axi_bvalid),
      .axi_bid(s2_axi_bid),
      .axi_bresp(s2_axi_bresp),
      .axi_bready(s2_axi_bready),
      .axi_arready(s2_axi_arready),
      .axi_arvalid(s2_axi_arvalid),
      .axi_arid(s2_axi_arid),
      .axi_araddr(s2_axi_araddr),
      .axi_arlen(s2_axi_arlen),
      .axi_arsize(s2_axi_arsize),
      .axi_arburst(s2_axi_arburst),
      .axi_arlock(s2_axi_arlock),
      .axi_arcache(s2_axi_arcache),
      .axi_arprot(s2_axi_arprot),
      .axi_rvalid(s2_axi_rvalid),
      .axi_rid(s2_axi_rid),
      .axi_rdata(s2_axi_rdata),
      .axi_rresp(s2_axi_rresp),
      .axi_rlast(s2_axi_rlast),
      .axi_rready(s2_axi_rready),
      .psel(s2_psel),
      .penable(s2_penable),
      .pwrite(s2_pwrite),
      .paddr(s2_paddr),
      .pwdata(s2_pwdata),
      .pstrb(s2_pstrb),
      .pprot(s2_pprot),
      .pready(s2_pready),
      .prdata(s2_prdata),
      .pslverr(s2_pslverr),
      .power_fail_n(s2_power_fail_n),
      .quiesce_done(s2_quiesce_done),
      .irq(s2_irq)
  );

  bza_awc_top u_awc3 (
      .clk(clk),
      .rst_n(awc_rst_n),
      .desc_valid(s3_desc_valid),
      .desc_opcode(s3_desc_opcode),
      .desc_tag(s3_desc_tag),
      .desc_lpn(s3_desc_lpn),
      .desc_count(s3_desc_count),
      .desc_ready(s3_desc_ready),
      .cpl_ready(s3_cpl_ready),
      .cpl_valid(s3_cpl_valid),
      .cpl_tag(s3_cpl_tag),
      .cpl_opcode(s3_cpl_opcode),
      .cpl_status(s3_cpl_status),
      .cpl_ppas(s3_cpl_ppas),
      .cpl_mask(s3_cpl_mask),
      .cpl_last(s3_cpl_last),
      .grant_valid(s3_grant_valid),
      .grant_ppa(s3_grant_ppa),
      .grant_ready(s3_grant_ready),
      .prog_req_ready(s3_prog_req_ready),
      .prog_req_valid(s3_prog_req_valid),
      .prog_req_ppa(s3_prog_req_ppa),
      .prog_req_lpn(s3_prog_req_lpn),
      .prog_req_htag(s3_prog_req_htag),
      .prog_req_offset(s3_prog_req_offset),
      .prog_req_tag(s3_prog_req_tag),
      .prog_cpl_valid(s3_prog_cpl_valid),
      .prog_cpl_tag(s3_prog_cpl_tag),
      .prog_cpl_ppa(s3_prog_cpl_ppa),
      .prog_cpl_status(s3_prog_cpl_status),
      .prog_cpl_ready(s3_prog_cpl_ready),
      .rel_ready(lane_rel_ready[3]),
      .rel_valid(lane_rel_valid[3]),
      .rel_ppa(lane_rel_ppa[3*BZA_GC_PPA_W+:BZA_GC_PPA_W]),
      .rel_reason(lane_rel_reason[3*3+:3]),
      .rel_seq(lane_rel_seq[3*BZA_GC_SEQ_W+:BZA_GC_SEQ_W]),
      .gc_req_valid(lane_req_valid[3]),
      .gc_req_tag(lane_req_tag[3*BZA_GC_RTAG_W+:BZA_GC_RTAG_W]),
      .gc_req_lpn(lane_req_lpn[3*BZA_GC_LPN_W+:BZA_GC_LPN_W]),
      .gc_req_src_ppa(lane_req_src_ppa[3*BZA_GC_PPA_W+:BZA_GC_PPA_W]),
      .gc_req_dst_ppa(lane_req_dst_ppa[3*BZA_GC_PPA_W+:BZA_GC_PPA_W]),
      .gc_req_ready(lane_req_ready[3]),
      .gc_rsp_ready(lane_rsp_ready[3]),
      .gc_rsp_valid(lane_rsp_valid[3]),
      .gc_rsp_tag(lane_rsp_tag[3*BZA_GC_RTAG_W+:BZA_GC_RTAG_W]),
      .gc_rsp_result(lane_rsp_result[3*2+:2]),
      .axi_awready(s3_axi_awready),
      .axi_awvalid(s3_axi_awvalid),
      .axi_awid(s3_axi_awid),
      .axi_awaddr(s3_axi_awaddr),
      .axi_awlen(s3_axi_awlen),
      .axi_awsize(s3_axi_awsize),
      .axi_awburst(s3_axi_awburst),
      .axi_awlock(s3_axi_awlock),
      .axi_awcache(s3_axi_awcache),
      .axi_awprot(s3_axi_awprot),
      .axi_wready(s3_axi_wready),
      .axi_wvalid(s3_axi_wvalid),
      .axi_wdata(s3_axi_wdata),
      .axi_wstrb(s3_axi_wstrb),
      .axi_wlast(s3_axi_wlast),
      .axi_bvalid(s3_axi_bvalid),
      .axi_bid(s3_axi_bid),
      .axi_bresp(s3_axi_bresp),
      .axi_bready(s3_axi_bready),
      .axi_arready(s3_axi_arready),
      .axi_arvalid(s3_axi_arvalid),
      .axi_arid(s3_axi_arid),
      .axi_araddr(s3_axi_araddr),
      .axi_arlen(s3_axi_arlen),
      .axi_arsize(s3_axi_arsize),
      .axi_arburst(s3_axi_arburst),
      .axi_arlock(s3_axi_arlock),
      .axi_arcache(s3_axi_arcache),
      .axi_arprot(s3_axi_arprot),
      .axi_rvalid(s3_axi_rvalid),
      .axi_rid(s3_axi_rid),
      .axi_rdata(s3_axi_rdata),
      .axi_rresp(s3_axi_rresp),
      .axi_rlast(s3_axi_rlast),
      .axi_rready(s3_axi_rready),
      .psel(s3_psel),
      .penable(s3_penable),
      .pwrite(s3_pwrite),
      .paddr(s3_paddr),
      .pwdata(s3_pwdata),
      .pstrb(s3_pstrb),
      .pprot(s3_pprot),
      .pready(s3_pready),
      .prdata(s3_prdata),
      .pslverr(s3_pslverr),
      .power_fail_n(s3_power_fail_n),
      .quiesce_done(s3_quiesce_done),
      .irq(s3_irq)
  );

  bza_gc_top u_gc (
      .clk(clk),
      .rst_n(gc_rst_n),
      .rel_valid(lane_rel_valid),
      .rel_ppa(lane_rel_ppa),
      .rel_reason(lane_rel_reason),
      .rel_seq(lane_rel_seq),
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
      .remap_req_ready(lane_req_ready),
      .remap_req_valid(lane_req_valid),
      .remap_req_tag(lane_req_tag),
      .remap_req_lpn(lane_req_lpn),
      .remap_req_src_ppa(lane_req_src_ppa),
      .remap_req_dst_ppa(lane_req_dst_ppa),
      .remap_rsp_valid(lane_rsp_valid),
      .remap_rsp_tag(lane_rsp_tag),
      .remap_rsp_result(lane_rsp_result),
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
