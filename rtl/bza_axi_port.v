// axi port (interface stub)

module bza_axi_port (
    clk,
    rst_n,
    rd_ar_valid,
    ax_rd_ar_ready,
    rd_ar_addr,
    rd_ar_len,
    rd_ar_rtag,
    ax_rd_r_valid,
    ax_rd_r_data,
    ax_rd_r_resp,
    ax_rd_r_last,
    ax_rd_r_rtag,
    ap_ar_valid,
    ax_ap_ar_ready,
    ap_ar_addr,
    ap_ar_len,
    ap_ar_rtag,
    ax_ap_r_valid,
    ax_ap_r_data,
    ax_ap_r_resp,
    ax_ap_r_last,
    ax_ap_r_rtag,
    rp_ar_valid,
    ax_rp_ar_ready,
    rp_ar_addr,
    rp_ar_len,
    rp_ar_rtag,
    ax_rp_r_valid,
    ax_rp_r_data,
    ax_rp_r_resp,
    ax_rp_r_last,
    ax_rp_r_rtag,
    jw_aw_valid,
    ax_jw_aw_ready,
    jw_aw_addr,
    jw_aw_len,
    jw_w_valid,
    ax_jw_w_ready,
    jw_w_data,
    jw_w_last,
    ax_jw_b_valid,
    ax_jw_b_resp,
    ap_aw_valid,
    ax_ap_aw_ready,
    ap_aw_addr,
    ap_aw_len,
    ap_w_valid,
    ax_ap_w_ready,
    ap_w_data,
    ap_w_strb,
    ap_w_last,
    ax_ap_b_valid,
    ax_ap_b_resp,
    axi_awvalid,
    axi_awready,
    axi_awid,
    axi_awaddr,
    axi_awlen,
    axi_awsize,
    axi_awburst,
    axi_awlock,
    axi_awcache,
    axi_awprot,
    axi_wvalid,
    axi_wready,
    axi_wdata,
    axi_wstrb,
    axi_wlast,
    axi_bvalid,
    axi_bready,
    axi_bid,
    axi_bresp,
    axi_arvalid,
    axi_arready,
    axi_arid,
    axi_araddr,
    axi_arlen,
    axi_arsize,
    axi_arburst,
    axi_arlock,
    axi_arcache,
    axi_arprot,
    axi_rvalid,
    axi_rready,
    axi_rid,
    axi_rdata,
    axi_rresp,
    axi_rlast,
    ax_wr_err,
    ax_wr_err_id,
    ax_rd_outstanding,
    ax_wr_outstanding
);

`include "bza_params.vh"
`include "bza_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire rd_ar_valid;
  output wire ax_rd_ar_ready;
  input wire [BZA_AXI_ADDR_W-1:0] rd_ar_addr;
  input wire [BZA_AXI_LEN_W-1:0] rd_ar_len;
  input wire [BZA_RTAG_W-1:0] rd_ar_rtag;
  output wire ax_rd_r_valid;
  output wire [BZA_AXI_DATA_W-1:0] ax_rd_r_data;
  output wire [1:0] ax_rd_r_resp;
  output wire ax_rd_r_last;
  output wire [BZA_RTAG_W-1:0] ax_rd_r_rtag;
  input wire ap_ar_valid;
  output wire ax_ap_ar_ready;
  input wire [BZA_AXI_ADDR_W-1:0] ap_ar_addr;
  input wire [BZA_AXI_LEN_W-1:0] ap_ar_len;
  input wire [BZA_RTAG_W-1:0] ap_ar_rtag;
  output wire ax_ap_r_valid;
  output wire [BZA_AXI_DATA_W-1:0] ax_ap_r_data;
  output wire [1:0] ax_ap_r_resp;
  output wire ax_ap_r_last;
  output wire [BZA_RTAG_W-1:0] ax_ap_r_rtag;
  input wire rp_ar_valid;
  output wire ax_rp_ar_ready;
  input wire [BZA_AXI_ADDR_W-1:0] rp_ar_addr;
  input wire [BZA_AXI_LEN_W-1:0] rp_ar_len;
  input wire [BZA_RTAG_W-1:0] rp_ar_rtag;
  output wire ax_rp_r_valid;
  output wire [BZA_AXI_DATA_W-1:0] ax_rp_r_data;
  output wire [1:0] ax_rp_r_resp;
  output wire ax_rp_r_last;
  output wire [BZA_RTAG_W-1:0] ax_rp_r_rtag;
  input wire jw_aw_valid;
  output wire ax_jw_aw_ready;
  input wire [BZA_AXI_ADDR_W-1:0] jw_aw_addr;
  input wire [BZA_AXI_LEN_W-1:0] jw_aw_len;
  input wire jw_w_valid;
  output wire ax_jw_w_ready;
  input wire [BZA_AXI_DATA_W-1:0] jw_w_data;
  input wire jw_w_last;
  output wire ax_jw_b_valid;
  output wire [1:0] ax_jw_b_resp;
  input wire ap_aw_valid;
  output wire ax_ap_aw_ready;
  input wire [BZA_AXI_ADDR_W-1:0] ap_aw_addr;
  input wire [BZA_AXI_LEN_W-1:0] ap_aw_len;
  input wire ap_w_valid;
  output wire ax_ap_w_ready;
  input wire [BZA_AXI_DATA_W-1:0] ap_w_data;
  input wire [BZA_AXI_STRB_W-1:0] ap_w_strb;
  input wire ap_w_last;
  output wire ax_ap_b_valid;
  output wire [1:0] ax_ap_b_resp;
  output wire axi_awvalid;
  input wire axi_awready;
  output wire [BZA_AXI_ID_W-1:0] axi_awid;
  output wire [BZA_AXI_ADDR_W-1:0] axi_awaddr;
  output wire [BZA_AXI_LEN_W-1:0] axi_awlen;
  output wire [2:0] axi_awsize;
  output wire [1:0] axi_awburst;
  output wire axi_awlock;
  output wire [3:0] axi_awcache;
  output wire [2:0] axi_awprot;
  output wire axi_wvalid;
  input wire axi_wready;
  output wire [BZA_AXI_DATA_W-1:0] axi_wdata;
  output wire [BZA_AXI_STRB_W-1:0] axi_wstrb;
  output wire axi_wlast;
  input wire axi_bvalid;
  output wire axi_bready;
  input wire [BZA_AXI_ID_W-1:0] axi_bid;
  input wire [1:0] axi_bresp;
  output wire axi_arvalid;
  input wire axi_arready;
  output wire [BZA_AXI_ID_W-1:0] axi_arid;
  output wire [BZA_AXI_ADDR_W-1:0] axi_araddr;
  output wire [BZA_AXI_LEN_W-1:0] axi_arlen;
  output wire [2:0] axi_arsize;
  output wire [1:0] axi_arburst;
  output wire axi_arlock;
  output wire [3:0] axi_arcache;
  output wire [2:0] axi_arprot;
  input wire axi_rvalid;
  output wire axi_rready;
  input wire [BZA_AXI_ID_W-1:0] axi_rid;
  input wire [BZA_AXI_DATA_W-1:0] axi_rdata;
  input wire [1:0] axi_rresp;
  input wire axi_rlast;
  output wire ax_wr_err;
  output wire [BZA_AXI_ID_W-1:0] ax_wr_err_id;
  output wire [4:0] ax_rd_outstanding;
  output wire [4:0] ax_wr_outstanding;

  assign ax_rd_ar_ready = 1'b0;
  assign ax_rd_r_valid = 1'b0;
  assign ax_rd_r_data = {BZA_AXI_DATA_W{1'b0}};
  assign ax_rd_r_resp = {2{1'b0}};
  assign ax_rd_r_last = 1'b0;
  assign ax_rd_r_rtag = {BZA_RTAG_W{1'b0}};
  assign ax_ap_ar_ready = 1'b0;
  assign ax_ap_r_valid = 1'b0;
  assign ax_ap_r_data = {BZA_AXI_DATA_W{1'b0}};
  assign ax_ap_r_resp = {2{1'b0}};
  assign ax_ap_r_last = 1'b0;
  assign ax_ap_r_rtag = {BZA_RTAG_W{1'b0}};
  assign ax_rp_ar_ready = 1'b0;
  assign ax_rp_r_valid = 1'b0;
  assign ax_rp_r_data = {BZA_AXI_DATA_W{1'b0}};
  assign ax_rp_r_resp = {2{1'b0}};
  assign ax_rp_r_last = 1'b0;
  assign ax_rp_r_rtag = {BZA_RTAG_W{1'b0}};
  assign ax_jw_aw_ready = 1'b0;
  assign ax_jw_w_ready = 1'b0;
  assign ax_jw_b_valid = 1'b0;
  assign ax_jw_b_resp = {2{1'b0}};
  assign ax_ap_aw_ready = 1'b0;
  assign ax_ap_w_ready = 1'b0;
  assign ax_ap_b_valid = 1'b0;
  assign ax_ap_b_resp = {2{1'b0}};
  assign axi_awvalid = 1'b0;
  assign axi_awid = {BZA_AXI_ID_W{1'b0}};
  assign axi_awaddr = {BZA_AXI_ADDR_W{1'b0}};
  assign axi_awlen = {BZA_AXI_LEN_W{1'b0}};
  assign axi_awsize = {3{1'b0}};
  assign axi_awburst = {2{1'b0}};
  assign axi_awlock = 1'b0;
  assign axi_awcache = {4{1'b0}};
  assign axi_awprot = {3{1'b0}};
  assign axi_wvalid = 1'b0;
  assign axi_wdata = {BZA_AXI_DATA_W{1'b0}};
  assign axi_wstrb = {BZA_AXI_STRB_W{1'b0}};
  assign axi_wlast = 1'b0;
  assign axi_bready = 1'b0;
  assign axi_arvalid = 1'b0;
  assign axi_arid = {BZA_AXI_ID_W{1'b0}};
  assign axi_araddr = {BZA_AXI_ADDR_W{1'b0}};
  assign axi_arlen = {BZA_AXI_LEN_W{1'b0}};
  assign axi_arsize = {3{1'b0}};
  assign axi_arburst = {2{1'b0}};
  assign axi_arlock = 1'b0;
  assign axi_arcache = {4{1'b0}};
  assign axi_arprot = {3{1'b0}};
  assign axi_rready = 1'b0;
  assign ax_wr_err = 1'b0;
  assign ax_wr_err_id = {BZA_AXI_ID_W{1'b0}};
  assign ax_rd_outstanding = {5{1'b0}};
  assign ax_wr_outstanding = {5{1'b0}};

endmodule
