// AXI4 memory port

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
    ax_rd_ar_sent,
    ax_rd_ar_sent_rtag,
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
    rp_aw_valid,
    ax_rp_aw_ready,
    rp_aw_addr,
    rp_aw_len,
    rp_w_valid,
    ax_rp_w_ready,
    rp_w_data,
    rp_w_strb,
    rp_w_last,
    ax_rp_b_valid,
    ax_rp_b_resp,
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
  output wire ax_rd_ar_sent;
  output wire [BZA_RTAG_W-1:0] ax_rd_ar_sent_rtag;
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
  input wire rp_aw_valid;
  output wire ax_rp_aw_ready;
  input wire [BZA_AXI_ADDR_W-1:0] rp_aw_addr;
  input wire [BZA_AXI_LEN_W-1:0] rp_aw_len;
  input wire rp_w_valid;
  output wire ax_rp_w_ready;
  input wire [BZA_AXI_DATA_W-1:0] rp_w_data;
  input wire [BZA_AXI_STRB_W-1:0] rp_w_strb;
  input wire rp_w_last;
  output wire ax_rp_b_valid;
  output wire [1:0] ax_rp_b_resp;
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

  localparam [1:0] REQ_RD = 2'd0;
  localparam [1:0] REQ_AP = 2'd1;
  localparam [1:0] REQ_RP = 2'd2;
  localparam [2:0] AXSIZE_16B = 3'b100;
  localparam [1:0] AXBURST_INCR = 2'b01;
  localparam [3:0] AXCACHE_MODIFIABLE = 4'b0011;
  localparam integer AR_BITS = BZA_AXI_ID_W + BZA_AXI_ADDR_W + BZA_AXI_LEN_W;
  localparam integer AW_BITS = 2 + BZA_AXI_ADDR_W + BZA_AXI_LEN_W;
  localparam integer W_BITS = BZA_AXI_DATA_W + BZA_AXI_STRB_W + 1;
  localparam [1:0] WR_JW = 2'd0;
  localparam [1:0] WR_AP = 2'd1;
  localparam [1:0] WR_RP = 2'd2;
  localparam [4:0] WR_LIMIT = BZA_AXI_WR_OUTSTANDING[4:0];

  integer i;

  // Port enable
  // Goes high one cycle after reset, so RREADY and BREADY are low in reset.
  reg port_en;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_en <= 1'b0;
    end else begin
      port_en <= 1'b1;
    end
  end

  // Read ID pool
  reg [BZA_AXI_IDS-1:0] id_free;
  reg [1:0] id_owner[0:BZA_AXI_IDS-1];
  reg [BZA_RTAG_W-1:0] id_tag[0:BZA_AXI_IDS-1];
  reg [BZA_AXI_ID_W-1:0] free_id;
  reg free_any;

  // Find first free ID
  always @(*) begin
    free_id  = {BZA_AXI_ID_W{1'b0}};
    free_any = 1'b0;
    for (i = BZA_AXI_IDS - 1; i >= 0; i = i - 1) begin
      if (id_free[i]) begin
        free_id  = i[BZA_AXI_ID_W-1:0];
        free_any = 1'b1;
      end
    end
  end

  // AR round robin
  wire [2:0] ar_req = {rp_ar_valid, ap_ar_valid, rd_ar_valid};
  reg [1:0] ar_last;
  wire ar_stage_ready;
  wire ar_can = ar_stage_ready && free_any;
  reg [2:0] ar_ready;

  always @(*) begin
    case (ar_last)
      REQ_RD: begin
        ar_ready[REQ_AP] = ar_can;
        ar_ready[REQ_RP] = ar_can && !ar_req[REQ_AP];
        ar_ready[REQ_RD] = ar_can && !ar_req[REQ_AP] && !ar_req[REQ_RP];
      end
      REQ_AP: begin
        ar_ready[REQ_RP] = ar_can;
        ar_ready[REQ_RD] = ar_can && !ar_req[REQ_RP];
        ar_ready[REQ_AP] = ar_can && !ar_req[REQ_RP] && !ar_req[REQ_RD];
      end
      default: begin
        ar_ready[REQ_RD] = ar_can;
        ar_ready[REQ_AP] = ar_can && !ar_req[REQ_RD];
        ar_ready[REQ_RP] = ar_can && !ar_req[REQ_RD] && !ar_req[REQ_AP];
      end
    endcase
  end

  assign ax_rd_ar_ready = ar_ready[REQ_RD];
  assign ax_ap_ar_ready = ar_ready[REQ_AP];
  assign ax_rp_ar_ready = ar_ready[REQ_RP];

  wire [2:0] ar_grant = ar_ready & ar_req;
  wire ar_fire = |ar_grant;

  // Select AR payload
  reg [1:0] ar_owner;
  reg [BZA_AXI_ADDR_W-1:0] ar_addr_sel;
  reg [BZA_AXI_LEN_W-1:0] ar_len_sel;
  reg [BZA_RTAG_W-1:0] ar_rtag_sel;
  always @(*) begin
    if (ar_grant[REQ_AP]) begin
      ar_owner = REQ_AP;
      ar_addr_sel = ap_ar_addr;
      ar_len_sel = ap_ar_len;
      ar_rtag_sel = ap_ar_rtag;
    end else if (ar_grant[REQ_RP]) begin
      ar_owner = REQ_RP;
      ar_addr_sel = rp_ar_addr;
      ar_len_sel = rp_ar_len;
      ar_rtag_sel = rp_ar_rtag;
    end else begin
      ar_owner = REQ_RD;
      ar_addr_sel = rd_ar_addr;
      ar_len_sel = rd_ar_len;
      ar_rtag_sel = rd_ar_rtag;
    end
  end

  wire [AR_BITS-1:0] ar_in = {free_id, ar_addr_sel, ar_len_sel};

  // Remember the AR winner
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_last <= REQ_RP;
    end else if (ar_fire) begin
      ar_last <= ar_owner;
    end
  end

  // AR output stage
  wire [AR_BITS-1:0] ar_main;

  bza_reg_slice #(
      .WIDTH(AR_BITS)
  ) u_ar_slice (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(ar_fire),
      .in_ready(ar_stage_ready),
      .in_data(ar_in),
      .out_valid(axi_arvalid),
      .out_ready(axi_arready),
      .out_data(ar_main)
  );

  assign axi_arid = ar_main[AR_BITS-1-:BZA_AXI_ID_W];
  assign axi_araddr = ar_main[BZA_AXI_LEN_W+:BZA_AXI_ADDR_W];
  assign axi_arlen = ar_main[BZA_AXI_LEN_W-1:0];
  assign axi_arsize = AXSIZE_16B;
  assign axi_arburst = AXBURST_INCR;
  assign axi_arlock = 1'b0;
  assign axi_arcache = AXCACHE_MODIFIABLE;
  assign axi_arprot = 3'b000;

  // Report the reader's AR handshakes
  wire [BZA_AXI_ID_W-1:0] sent_id = ar_main[AR_BITS-1-:BZA_AXI_ID_W];
  assign ax_rd_ar_sent = axi_arvalid && axi_arready && (id_owner[sent_id] == REQ_RD);
  assign ax_rd_ar_sent_rtag = id_tag[sent_id];

  // R input register
  reg r_valid_s1;
  reg [BZA_AXI_ID_W-1:0] r_id_s1;
  reg [BZA_AXI_DATA_W-1:0] r_data_s1;
  reg [1:0] r_resp_s1;
  reg r_last_s1;

  assign axi_rready = port_en;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_s1 <= 1'b0;
      r_id_s1 <= {BZA_AXI_ID_W{1'b0}};
      r_last_s1 <= 1'b0;
    end else begin
      r_valid_s1 <= axi_rvalid && port_en;
      if (axi_rvalid) begin
        r_id_s1   <= axi_rid;
        r_last_s1 <= axi_rlast;
      end
    end
  end

  always @(posedge clk) begin
    if (axi_rvalid) begin
      r_data_s1 <= axi_rdata;
      r_resp_s1 <= axi_rresp;
    end
  end

  wire r_release = r_valid_s1 && r_last_s1;

  // ID table update
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_free <= {BZA_AXI_IDS{1'b1}};
      for (i = 0; i < BZA_AXI_IDS; i = i + 1) begin
        id_owner[i] <= REQ_RD;
        id_tag[i]   <= {BZA_RTAG_W{1'b0}};
      end
    end else begin
      if (ar_fire) begin
        id_free[free_id]  <= 1'b0;
        id_owner[free_id] <= ar_owner;
        id_tag[free_id]   <= ar_rtag_sel;
      end
      if (r_release) begin
        id_free[r_id_s1] <= 1'b1;
      end
    end
  end

  // Route R beats
  reg [2:0] r_route_s2;
  reg [BZA_AXI_DATA_W-1:0] r_data_s2;
  reg [1:0] r_resp_s2;
  reg r_last_s2;
  reg [BZA_RTAG_W-1:0] r_tag_s2;
  wire [1:0] r_owner_s1 = id_owner[r_id_s1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_route_s2 <= 3'b000;
      r_resp_s2  <= BZA_AXI_OKAY;
      r_last_s2  <= 1'b0;
      r_tag_s2   <= {BZA_RTAG_W{1'b0}};
    end else begin
      r_route_s2[REQ_RD] <= r_valid_s1 && (r_owner_s1 == REQ_RD);
      r_route_s2[REQ_AP] <= r_valid_s1 && (r_owner_s1 == REQ_AP);
      r_route_s2[REQ_RP] <= r_valid_s1 && (r_owner_s1 == REQ_RP);
      if (r_valid_s1) begin
        r_resp_s2 <= r_resp_s1;
        r_last_s2 <= r_last_s1;
        r_tag_s2  <= id_tag[r_id_s1];
      end
    end
  end

  always @(posedge clk) begin
    if (r_valid_s1) begin
      r_data_s2 <= r_data_s1;
    end
  end

  assign ax_rd_r_valid = r_route_s2[REQ_RD];
  assign ax_ap_r_valid = r_route_s2[REQ_AP];
  assign ax_rp_r_valid = r_route_s2[REQ_RP];
  assign ax_rd_r_data  = r_data_s2;
  assign ax_ap_r_data  = r_data_s2;
  assign ax_rp_r_data  = r_data_s2;
  assign ax_rd_r_resp  = r_resp_s2;
  assign ax_ap_r_resp  = r_resp_s2;
  assign ax_rp_r_resp  = r_resp_s2;
  assign ax_rd_r_last  = r_last_s2;
  assign ax_ap_r_last  = r_last_s2;
  assign ax_rp_r_last  = r_last_s2;
  assign ax_rd_r_rtag  = r_tag_s2;
  assign ax_ap_r_rtag  = r_tag_s2;
  assign ax_rp_r_rtag  = r_tag_s2;

  // Count outstanding reads
  reg [4:0] rd_count;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_count <= 5'd0;
    end else begin
      case ({
        axi_arvalid && axi_arready, axi_rvalid && axi_rlast && port_en
      })
        2'b10:   rd_count <= rd_count + 5'd1;
        2'b01:   rd_count <= rd_count - 5'd1;
        default: rd_count <= rd_count;
      endcase
    end
  end

  assign ax_rd_outstanding = rd_count;

  // AW round robin
  // A write counts as outstanding from its arbitration win to its response.
  // Replay writes only while the other two writers are idle, so it takes
  // the lowest priority instead of a turn in the round robin.
  reg aw_last_ap;
  wire aw_stage_ready;
  reg [4:0] wr_count;
  wire aw_can = aw_stage_ready && (wr_count != WR_LIMIT);
  wire aw_jw_ready = aw_can && (aw_last_ap || !ap_aw_valid);
  wire aw_ap_ready = aw_can && (!aw_last_ap || !jw_aw_valid);
  wire aw_jw_fire = jw_aw_valid && aw_jw_ready;
  wire aw_ap_fire = ap_aw_valid && aw_ap_ready;
  wire aw_rp_ready = aw_can && !jw_aw_valid && !ap_aw_valid;
  wire aw_rp_fire = rp_aw_valid && aw_rp_ready;
  wire aw_fire = aw_jw_fire || aw_ap_fire || aw_rp_fire;

  assign ax_jw_aw_ready = aw_jw_ready;
  assign ax_ap_aw_ready = aw_ap_ready;
  assign ax_rp_aw_ready = aw_rp_ready;

  wire [AW_BITS-1:0] aw_in = aw_ap_fire ? {WR_AP, ap_aw_addr, ap_aw_len} :
      aw_rp_fire ? {WR_RP, rp_aw_addr, rp_aw_len} : {WR_JW, jw_aw_addr, jw_aw_len};

  // Remember the AW winner
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_last_ap <= 1'b1;
    end else if (aw_fire) begin
      aw_last_ap <= aw_ap_fire;
    end
  end

  // AW output stage
  wire [AW_BITS-1:0] aw_main;
  wire aw_issue = axi_awvalid && axi_awready;
  wire [1:0] aw_main_owner = aw_main[AW_BITS-1-:2];

  bza_reg_slice #(
      .WIDTH(AW_BITS)
  ) u_aw_slice (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(aw_fire),
      .in_ready(aw_stage_ready),
      .in_data(aw_in),
      .out_valid(axi_awvalid),
      .out_ready(axi_awready),
      .out_data(aw_main)
  );

  assign axi_awid = (aw_main_owner == WR_AP) ? BZA_AXI_ID_L2P :
      (aw_main_owner == WR_RP) ? BZA_AXI_ID_REPLAY : BZA_AXI_ID_JOURNAL;
  assign axi_awaddr = aw_main[BZA_AXI_LEN_W+:BZA_AXI_ADDR_W];
  assign axi_awlen = aw_main[BZA_AXI_LEN_W-1:0];
  assign axi_awsize = AXSIZE_16B;
  assign axi_awburst = AXBURST_INCR;
  assign axi_awlock = 1'b0;
  assign axi_awcache = AXCACHE_MODIFIABLE;
  assign axi_awprot = 3'b000;

  // W order queue
  // An entry is pushed when AW is issued, so W never leads its address.
  wire word_in_ready;
  wire word_valid;
  wire [1:0] word_owner;
  wire word_pop;
  wire [4:0] word_count;

  bza_fifo #(
      .WIDTH(2),
      .DEPTH(BZA_AXI_WR_OUTSTANDING)
  ) u_word_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(aw_issue),
      .in_ready(word_in_ready),
      .in_data(aw_main_owner),
      .out_valid(word_valid),
      .out_ready(word_pop),
      .out_data(word_owner),
      .count(word_count)
  );

  // W selection
  wire w_stage_ready;
  wire w_can = w_stage_ready && word_valid;
  assign ax_jw_w_ready = w_can && (word_owner == WR_JW);
  assign ax_ap_w_ready = w_can && (word_owner == WR_AP);
  assign ax_rp_w_ready = w_can && (word_owner == WR_RP);
  wire w_fire = (jw_w_valid && ax_jw_w_ready) || (ap_w_valid && ax_ap_w_ready) ||
      (rp_w_valid && ax_rp_w_ready);
  wire [W_BITS-1:0] w_in = (word_owner == WR_AP) ? {ap_w_data, ap_w_strb, ap_w_last} :
      (word_owner == WR_RP) ? {rp_w_data, rp_w_strb, rp_w_last} :
      {jw_w_data, {BZA_AXI_STRB_W{1'b1}}, jw_w_last};
  assign word_pop = w_fire && w_in[0];

  // W output stage
  wire [W_BITS-1:0] w_main;

  bza_reg_slice #(
      .WIDTH(W_BITS)
  ) u_w_slice (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(w_fire),
      .in_ready(w_stage_ready),
      .in_data(w_in),
      .out_valid(axi_wvalid),
      .out_ready(axi_wready),
      .out_data(w_main)
  );

  assign axi_wdata = w_main[W_BITS-1-:BZA_AXI_DATA_W];
  assign axi_wstrb = w_main[BZA_AXI_STRB_W:1];
  assign axi_wlast = w_main[0];

  // B routing
  reg b_jw_valid;
  reg b_ap_valid;
  reg b_rp_valid;
  reg [1:0] b_resp;
  reg wr_err;
  reg [BZA_AXI_ID_W-1:0] wr_err_id;
  wire b_fire = axi_bvalid && port_en;

  assign axi_bready = port_en;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_jw_valid <= 1'b0;
      b_ap_valid <= 1'b0;
      b_rp_valid <= 1'b0;
      b_resp <= BZA_AXI_OKAY;
      wr_err <= 1'b0;
      wr_err_id <= {BZA_AXI_ID_W{1'b0}};
    end else begin
      b_jw_valid <= b_fire && (axi_bid == BZA_AXI_ID_JOURNAL);
      b_ap_valid <= b_fire && (axi_bid == BZA_AXI_ID_L2P);
      b_rp_valid <= b_fire && (axi_bid == BZA_AXI_ID_REPLAY);
      wr_err <= b_fire && (axi_bresp != BZA_AXI_OKAY);
      if (b_fire) begin
        b_resp <= axi_bresp;
        wr_err_id <= axi_bid;
      end
    end
  end

  assign ax_jw_b_valid = b_jw_valid;
  assign ax_ap_b_valid = b_ap_valid;
  assign ax_jw_b_resp = b_resp;
  assign ax_ap_b_resp = b_resp;
  assign ax_rp_b_valid = b_rp_valid;
  assign ax_rp_b_resp = b_resp;
  assign ax_wr_err = wr_err;
  assign ax_wr_err_id = wr_err_id;

  // Count outstanding writes
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_count <= 5'd0;
    end else begin
      case ({
        aw_fire, b_fire
      })
        2'b10:   wr_count <= wr_count + 5'd1;
        2'b01:   wr_count <= wr_count - 5'd1;
        default: wr_count <= wr_count;
      endcase
    end
  end

  assign ax_wr_outstanding = wr_count;

  // Unused status
  // The W order queue cannot overflow because AW stops at the write limit.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_word = word_in_ready ^ (^word_count);
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
