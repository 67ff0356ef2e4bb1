// Memory port response bound harness

module bza_axi_port_formal (
    clk,
    rst_n,
    rd_ar_valid,
    rd_ar_len,
    rd_ar_rtag,
    ap_ar_valid,
    ap_ar_len,
    ap_ar_rtag,
    rp_ar_valid,
    rp_ar_len,
    rp_ar_rtag,
    jw_aw_valid,
    jw_aw_len,
    jw_w_valid,
    jw_w_last,
    ap_aw_valid,
    ap_aw_len,
    ap_w_valid,
    ap_w_last,
    rp_aw_valid,
    rp_aw_len,
    rp_w_valid,
    rp_w_last,
    axi_awready,
    axi_wready,
    axi_bvalid,
    axi_bid,
    axi_bresp,
    axi_arready,
    axi_rvalid,
    axi_rid,
    axi_rresp,
    axi_rlast,
    track_write,
    track_read
);

  `include "bza_params.vh"
  `include "bza_defs.vh"

  // Bound the memory, A to accept a request and R to answer it
  parameter integer ACCEPT_BOUND = 2;
  parameter integer RESPONSE_BOUND = 4;

  // Bound the requester ports
  localparam integer AW_BOUND = 2 * ACCEPT_BOUND - 1;
  localparam integer W_BOUND = ACCEPT_BOUND - 1;
  localparam integer RP_W_BOUND = 2 * ACCEPT_BOUND;
  localparam integer AR_BOUND = 3 * ACCEPT_BOUND - 1;
  localparam integer B_BOUND = 2 * ACCEPT_BOUND + RESPONSE_BOUND - 1;
  localparam integer R_BOUND = 2 * ACCEPT_BOUND + RESPONSE_BOUND;

  localparam integer CNT_W = 6;
  localparam integer OPEN_W = 6;

  input logic clk;
  input logic rst_n;
  input logic rd_ar_valid;
  input logic [BZA_AXI_LEN_W-1:0] rd_ar_len;
  input logic [BZA_RTAG_W-1:0] rd_ar_rtag;
  input logic ap_ar_valid;
  input logic [BZA_AXI_LEN_W-1:0] ap_ar_len;
  input logic [BZA_RTAG_W-1:0] ap_ar_rtag;
  input logic rp_ar_valid;
  input logic [BZA_AXI_LEN_W-1:0] rp_ar_len;
  input logic [BZA_RTAG_W-1:0] rp_ar_rtag;
  input logic jw_aw_valid;
  input logic [BZA_AXI_LEN_W-1:0] jw_aw_len;
  input logic jw_w_valid;
  input logic jw_w_last;
  input logic ap_aw_valid;
  input logic [BZA_AXI_LEN_W-1:0] ap_aw_len;
  input logic ap_w_valid;
  input logic ap_w_last;
  input logic rp_aw_valid;
  input logic [BZA_AXI_LEN_W-1:0] rp_aw_len;
  input logic rp_w_valid;
  input logic rp_w_last;
  input logic axi_awready;
  input logic axi_wready;
  input logic axi_bvalid;
  input logic [BZA_AXI_ID_W-1:0] axi_bid;
  input logic [1:0] axi_bresp;
  input logic axi_arready;
  input logic axi_rvalid;
  input logic [BZA_AXI_ID_W-1:0] axi_rid;
  input logic [1:0] axi_rresp;
  input logic axi_rlast;
  input logic track_write;
  input logic track_read;

  wire ax_rd_ar_ready;
  wire ax_ap_ar_ready;
  wire ax_rp_ar_ready;
  wire ax_rd_r_valid;
  wire ax_rd_r_last;
  wire [BZA_RTAG_W-1:0] ax_rd_r_rtag;
  wire ax_ap_r_valid;
  wire ax_ap_r_last;
  wire [BZA_RTAG_W-1:0] ax_ap_r_rtag;
  wire ax_rp_r_valid;
  wire ax_rp_r_last;
  wire [BZA_RTAG_W-1:0] ax_rp_r_rtag;
  wire ax_jw_aw_ready;
  wire ax_jw_w_ready;
  wire ax_jw_b_valid;
  wire ax_ap_aw_ready;
  wire ax_ap_w_ready;
  wire ax_ap_b_valid;
  wire ax_rp_aw_ready;
  wire ax_rp_w_ready;
  wire ax_rp_b_valid;
  wire axi_awvalid;
  wire [BZA_AXI_ID_W-1:0] axi_awid;
  wire [BZA_AXI_LEN_W-1:0] unused_awlen;
  wire axi_wvalid;
  wire axi_wlast;
  wire axi_bready;
  wire axi_arvalid;
  wire [BZA_AXI_ID_W-1:0] axi_arid;
  wire axi_rready;
  wire [4:0] ax_rd_outstanding;
  wire [4:0] ax_wr_outstanding;

  // Leave out data and addresses, which cannot affect progress
  wire [BZA_AXI_DATA_W-1:0] unused_rd_data;
  wire [BZA_AXI_DATA_W-1:0] unused_ap_data;
  wire [BZA_AXI_DATA_W-1:0] unused_rp_data;
  wire [1:0] unused_rd_resp;
  wire [1:0] unused_ap_resp;
  wire [1:0] unused_rp_resp;
  wire [1:0] unused_jw_bresp;
  wire [1:0] unused_ap_bresp;
  wire [1:0] unused_rp_bresp;
  wire [BZA_AXI_ADDR_W-1:0] unused_awaddr;
  wire [BZA_AXI_ADDR_W-1:0] unused_araddr;
  wire [BZA_AXI_DATA_W-1:0] unused_wdata;
  wire [BZA_AXI_STRB_W-1:0] unused_wstrb;
  wire [2:0] unused_awsize;
  wire [1:0] unused_awburst;
  wire unused_awlock;
  wire [3:0] unused_awcache;
  wire [2:0] unused_awprot;
  wire [2:0] unused_arsize;
  wire [1:0] unused_arburst;
  wire unused_arlock;
  wire [3:0] unused_arcache;
  wire [2:0] unused_arprot;
  wire [BZA_AXI_LEN_W-1:0] unused_arlen;
  wire unused_wr_err;
  wire [BZA_AXI_ID_W-1:0] unused_wr_err_id;

  bza_axi_port u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .rd_ar_valid(rd_ar_valid),
      .ax_rd_ar_ready(ax_rd_ar_ready),
      .rd_ar_addr('0),
      .rd_ar_len(rd_ar_len),
      .rd_ar_rtag(rd_ar_rtag),
      .ax_rd_r_valid(ax_rd_r_valid),
      .ax_rd_r_data(unused_rd_data),
      .ax_rd_r_resp(unused_rd_resp),
      .ax_rd_r_last(ax_rd_r_last),
      .ax_rd_r_rtag(ax_rd_r_rtag),
      .ap_ar_valid(ap_ar_valid),
      .ax_ap_ar_ready(ax_ap_ar_ready),
      .ap_ar_addr('0),
      .ap_ar_len(ap_ar_len),
      .ap_ar_rtag(ap_ar_rtag),
      .ax_ap_r_valid(ax_ap_r_valid),
      .ax_ap_r_data(unused_ap_data),
      .ax_ap_r_resp(unused_ap_resp),
      .ax_ap_r_last(ax_ap_r_last),
      .ax_ap_r_rtag(ax_ap_r_rtag),
      .rp_ar_valid(rp_ar_valid),
      .ax_rp_ar_ready(ax_rp_ar_ready),
      .rp_ar_addr('0),
      .rp_ar_len(rp_ar_len),
      .rp_ar_rtag(rp_ar_rtag),
      .ax_rp_r_valid(ax_rp_r_valid),
      .ax_rp_r_data(unused_rp_data),
      .ax_rp_r_resp(unused_rp_resp),
      .ax_rp_r_last(ax_rp_r_last),
      .ax_rp_r_rtag(ax_rp_r_rtag),
      .jw_aw_valid(jw_aw_valid),
      .ax_jw_aw_ready(ax_jw_aw_ready),
      .jw_aw_addr('0),
      .jw_aw_len(jw_aw_len),
      .jw_w_valid(jw_w_valid),
      .ax_jw_w_ready(ax_jw_w_ready),
      .jw_w_data('0),
      .jw_w_last(jw_w_last),
      .ax_jw_b_valid(ax_jw_b_valid),
      .ax_jw_b_resp(unused_jw_bresp),
      .ap_aw_valid(ap_aw_valid),
      .ax_ap_aw_ready(ax_ap_aw_ready),
      .ap_aw_addr('0),
      .ap_aw_len(ap_aw_len),
      .ap_w_valid(ap_w_valid),
      .ax_ap_w_ready(ax_ap_w_ready),
      .ap_w_data('0),
      .ap_w_strb('0),
      .ap_w_last(ap_w_last),
      .ax_ap_b_valid(ax_ap_b_valid),
      .ax_ap_b_resp(unused_ap_bresp),
      .rp_aw_valid(rp_aw_valid),
      .ax_rp_aw_ready(ax_rp_aw_ready),
      .rp_aw_addr('0),
      .rp_aw_len(rp_aw_len),
      .rp_w_valid(rp_w_valid),
      .ax_rp_w_ready(ax_rp_w_ready),
      .rp_w_data('0),
      .rp_w_strb('0),
      .rp_w_last(rp_w_last),
      .ax_rp_b_valid(ax_rp_b_valid),
      .ax_rp_b_resp(unused_rp_bresp),
      .axi_awvalid(axi_awvalid),
      .axi_awready(axi_awready),
      .axi_awid(axi_awid),
      .axi_awaddr(unused_awaddr),
      .axi_awlen(unused_awlen),
      .axi_awsize(unused_awsize),
      .axi_awburst(unused_awburst),
      .axi_awlock(unused_awlock),
      .axi_awcache(unused_awcache),
      .axi_awprot(unused_awprot),
      .axi_wvalid(axi_wvalid),
      .axi_wready(axi_wready),
      .axi_wdata(unused_wdata),
      .axi_wstrb(unused_wstrb),
      .axi_wlast(axi_wlast),
      .axi_bvalid(axi_bvalid),
      .axi_bready(axi_bready),
      .axi_bid(axi_bid),
      .axi_bresp(axi_bresp),
      .axi_arvalid(axi_arvalid),
      .axi_arready(axi_arready),
      .axi_arid(axi_arid),
      .axi_araddr(unused_araddr),
      .axi_arlen(unused_arlen),
      .axi_arsize(unused_arsize),
      .axi_arburst(unused_arburst),
      .axi_arlock(unused_arlock),
      .axi_arcache(unused_arcache),
      .axi_arprot(unused_arprot),
      .axi_rvalid(axi_rvalid),
      .axi_rready(axi_rready),
      .axi_rid(axi_rid),
      .axi_rdata('0),
      .axi_rresp(axi_rresp),
      .axi_rlast(axi_rlast),
      .ax_wr_err(unused_wr_err),
      .ax_wr_err_id(unused_wr_err_id),
      .ax_rd_outstanding(ax_rd_outstanding),
      .ax_wr_outstanding(ax_wr_outstanding)
  );

  // Start in reset
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // Name the handshakes
  wire aw_fire = axi_awvalid && axi_awready;
  wire w_fire = axi_wvalid && axi_wready;
  wire w_last_fire = w_fire && axi_wlast;
  wire b_fire = axi_bvalid && axi_bready;
  wire ar_fire = axi_arvalid && axi_arready;
  wire r_last_fire = axi_rvalid && axi_rready && axi_rlast;
  wire jw_aw_fire = jw_aw_valid && ax_jw_aw_ready;
  wire ap_aw_fire = ap_aw_valid && ax_ap_aw_ready;
  wire rp_aw_fire = rp_aw_valid && ax_rp_aw_ready;
  wire jw_wl_fire = jw_w_valid && ax_jw_w_ready && jw_w_last;
  wire ap_wl_fire = ap_w_valid && ax_ap_w_ready && ap_w_last;
  wire rp_wl_fire = rp_w_valid && ax_rp_w_ready && rp_w_last;
  wire port_wl_fire = jw_wl_fire || ap_wl_fire || rp_wl_fire;
  wire rd_ar_fire = rd_ar_valid && ax_rd_ar_ready;
  wire ap_ar_fire = ap_ar_valid && ax_ap_ar_ready;
  wire rp_ar_fire = rp_ar_valid && ax_rp_ar_ready;
  wire port_ar_fire = rd_ar_fire || ap_ar_fire || rp_ar_fire;

  // Accept every request within A cycles
  logic [CNT_W-1:0] aw_stall;
  logic [CNT_W-1:0] w_stall;
  logic [CNT_W-1:0] ar_stall;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_stall <= '0;
      w_stall  <= '0;
      ar_stall <= '0;
    end else begin
      aw_stall <= (axi_awvalid && !axi_awready) ? aw_stall + 1'b1 : '0;
      w_stall  <= (axi_wvalid && !axi_wready) ? w_stall + 1'b1 : '0;
      ar_stall <= (axi_arvalid && !axi_arready) ? ar_stall + 1'b1 : '0;
    end
  end

  always @(*) begin
    if (rst_n) begin
`ifndef READ_SIDE
      assume (aw_stall < CNT_W'(ACCEPT_BOUND));
      assume (w_stall < CNT_W'(ACCEPT_BOUND));
`endif
`ifndef WRITE_SIDE
      assume (ar_stall < CNT_W'(ACCEPT_BOUND));
`endif
    end
  end

  // Count reads open at the memory
  logic [BZA_AXI_IDS-1:0] read_open;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_open <= '0;
    end else begin
      read_open <= (read_open | ({BZA_AXI_IDS{ar_fire}} & (BZA_AXI_IDS'(1) << axi_arid)))
          & ~({BZA_AXI_IDS{r_last_fire}} & (BZA_AXI_IDS'(1) << axi_rid));
    end
  end

  // Count writes open at the memory
  // A write counts from its last beat at the port. That is weaker than
  // counting from AXI, because the beat reaches the port first.
  logic [OPEN_W-1:0] jw_axi_open;
  logic [OPEN_W-1:0] ap_axi_open;
  logic [OPEN_W-1:0] rp_axi_open;
  wire jw_b_fire = b_fire && axi_bid == BZA_AXI_ID_JOURNAL;
  wire ap_b_fire = b_fire && axi_bid == BZA_AXI_ID_L2P;
  wire rp_b_fire = b_fire && axi_bid == BZA_AXI_ID_REPLAY;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jw_axi_open <= '0;
      ap_axi_open <= '0;
      rp_axi_open <= '0;
    end else begin
      jw_axi_open <= jw_axi_open + OPEN_W'(jw_wl_fire) - OPEN_W'(jw_b_fire);
      ap_axi_open <= ap_axi_open + OPEN_W'(ap_wl_fire) - OPEN_W'(ap_b_fire);
      rp_axi_open <= rp_axi_open + OPEN_W'(rp_wl_fire) - OPEN_W'(rp_b_fire);
    end
  end

  // Answer only open requests
  always @(*) begin
    if (rst_n && axi_bvalid) begin
      assume (jw_b_fire || ap_b_fire || rp_b_fire);
      assume (!jw_b_fire || jw_axi_open != '0);
      assume (!ap_b_fire || ap_axi_open != '0);
      assume (!rp_b_fire || rp_axi_open != '0);
    end
`ifndef WRITE_SIDE
    if (rst_n && axi_rvalid) assume (read_open[axi_rid]);
`endif
  end

  // Track one write
  // Any last W beat taken from the chosen writer may start the tracking, so
  // the bound holds for every write. R is assumed for the tracked write only,
  // which is weaker than assuming it for all.
  (* anyconst *) logic [1:0] track_writer;
  always @(*) assume (track_writer < 2'd3);

  wire own_wl_fire = (track_writer == 2'd1) ? ap_wl_fire :
      (track_writer == 2'd2) ? rp_wl_fire : jw_wl_fire;
  wire own_b_valid = (track_writer == 2'd1) ? ax_ap_b_valid :
      (track_writer == 2'd2) ? ax_rp_b_valid : ax_jw_b_valid;
  wire own_axi_b = (track_writer == 2'd1) ? ap_b_fire : (track_writer == 2'd2) ? rp_b_fire : jw_b_fire;

  // Count last W beats in the W stage and open writes of the writer
  logic [OPEN_W-1:0] wl_in_stage;
  logic [OPEN_W-1:0] own_port_open;
  wire [OPEN_W-1:0] own_axi_open = (track_writer == 2'd1) ? ap_axi_open :
      (track_writer == 2'd2) ? rp_axi_open : jw_axi_open;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wl_in_stage   <= '0;
      own_port_open <= '0;
    end else begin
      wl_in_stage   <= wl_in_stage + OPEN_W'(port_wl_fire) - OPEN_W'(w_last_fire);
      own_port_open <= own_port_open + OPEN_W'(own_wl_fire) - OPEN_W'(own_b_valid);
    end
  end

  logic w_tracking;
  logic w_on_axi;
  logic w_answered;
  logic [CNT_W-1:0] w_age;
  logic [CNT_W-1:0] w_axi_age;
  logic [OPEN_W-1:0] w_stage_ahead;
  logic [OPEN_W-1:0] w_axi_ahead;
  logic [OPEN_W-1:0] w_port_ahead;
  wire w_start = !w_tracking && own_wl_fire && track_write;
  wire w_axi_hit = w_last_fire && w_stage_ahead == '0;
  wire w_answer_hit = own_axi_b && w_axi_ahead == '0;
  wire w_deliver_hit = own_b_valid && w_port_ahead == '0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_tracking <= 1'b0;
      w_on_axi <= 1'b0;
      w_answered <= 1'b0;
      w_age <= '0;
      w_axi_age <= '0;
      w_stage_ahead <= '0;
      w_axi_ahead <= '0;
      w_port_ahead <= '0;
    end else if (w_start) begin
      w_tracking <= 1'b1;
      w_on_axi <= 1'b0;
      w_answered <= 1'b0;
      w_age <= '0;
      w_axi_age <= '0;
      w_stage_ahead <= wl_in_stage - OPEN_W'(w_last_fire);
      w_axi_ahead <= own_axi_open - OPEN_W'(own_axi_b);
      w_port_ahead <= own_port_open - OPEN_W'(own_b_valid);
    end else if (w_tracking) begin
      if (w_deliver_hit) w_tracking <= 1'b0;
      if (!(&w_age)) w_age <= w_age + 1'b1;
      if (w_on_axi && !(&w_axi_age)) w_axi_age <= w_axi_age + 1'b1;
      if (w_axi_hit && !w_on_axi) w_on_axi <= 1'b1;
      if (w_answer_hit && !w_answered) w_answered <= 1'b1;
      if (w_last_fire && w_stage_ahead != '0) w_stage_ahead <= w_stage_ahead - 1'b1;
      if (own_axi_b && w_axi_ahead != '0) w_axi_ahead <= w_axi_ahead - 1'b1;
      if (own_b_valid && w_port_ahead != '0) w_port_ahead <= w_port_ahead - 1'b1;
    end
  end

  // Answer the tracked write within R cycles of its last W beat
`ifndef READ_SIDE
  always @(*) begin
    if (rst_n && w_tracking && w_on_axi && !w_answered) assume (w_axi_age < CNT_W'(RESPONSE_BOUND));
  end
`endif

  // Track one read
  logic r_tracking;
  logic r_on_axi;
  logic r_answered;
  logic [1:0] r_owner;
  logic [BZA_RTAG_W-1:0] r_tag;
  logic [BZA_AXI_ID_W-1:0] r_id;
  logic [CNT_W-1:0] r_age;
  logic [CNT_W-1:0] r_axi_age;
  logic [OPEN_W-1:0] ar_in_stage;
  logic [OPEN_W-1:0] r_stage_ahead;
  wire r_start = !r_tracking && port_ar_fire && track_read;
  wire r_axi_hit = ar_fire && r_stage_ahead == '0;
  wire r_answer_hit = r_last_fire && r_on_axi && axi_rid == r_id;
  wire own_r_last = (r_owner == 2'd1) ? ax_ap_r_valid && ax_ap_r_last && ax_ap_r_rtag == r_tag :
      (r_owner == 2'd2) ? ax_rp_r_valid && ax_rp_r_last && ax_rp_r_rtag == r_tag :
      ax_rd_r_valid && ax_rd_r_last && ax_rd_r_rtag == r_tag;
  logic [1:0] r_delivery;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_in_stage <= '0;
    end else begin
      ar_in_stage <= ar_in_stage + OPEN_W'(port_ar_fire) - OPEN_W'(ar_fire);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_tracking <= 1'b0;
      r_on_axi <= 1'b0;
      r_answered <= 1'b0;
      r_owner <= 2'd0;
      r_tag <= '0;
      r_id <= '0;
      r_age <= '0;
      r_axi_age <= '0;
      r_stage_ahead <= '0;
      r_delivery <= 2'd0;
    end else if (r_start) begin
      r_tracking <= 1'b1;
      r_on_axi <= 1'b0;
      r_answered <= 1'b0;
      r_owner <= ap_ar_fire ? 2'd1 : rp_ar_fire ? 2'd2 : 2'd0;
      r_tag <= ap_ar_fire ? ap_ar_rtag : rp_ar_fire ? rp_ar_rtag : rd_ar_rtag;
      r_age <= '0;
      r_axi_age <= '0;
      r_stage_ahead <= ar_in_stage - OPEN_W'(ar_fire);
      r_delivery <= 2'd0;
    end else if (r_tracking) begin
      if (!(&r_age)) r_age <= r_age + 1'b1;
      if (r_on_axi && !(&r_axi_age)) r_axi_age <= r_axi_age + 1'b1;
      if (r_axi_hit && !r_on_axi) begin
        r_on_axi <= 1'b1;
        r_id <= axi_arid;
      end
      if (ar_fire && r_stage_ahead != '0) r_stage_ahead <= r_stage_ahead - 1'b1;
      if (r_answer_hit) r_answered <= 1'b1;
      if (r_answered && r_delivery != 2'd3) r_delivery <= r_delivery + 1'b1;
      if (r_answered && r_delivery == 2'd1) r_tracking <= 1'b0;
    end
  end

  // Answer the tracked read within R cycles of its AR
`ifndef WRITE_SIDE
  always @(*) begin
    if (rst_n && r_tracking && r_on_axi && !r_answered) assume (r_axi_age < CNT_W'(RESPONSE_BOUND));
  end
`endif

  // Count waits with room at the port
  // A write request is counted while fewer than 16 writes are outstanding, a
  // read request while fewer than 16 reads are issued and not fully
  // delivered, and a W beat while its writer has the W turn, because W
  // follows AW order. Each count restarts when its condition falls.
  wire write_room = ax_wr_outstanding != 5'(BZA_AXI_WR_OUTSTANDING);

  // Count bursts whose address the port took and whose data it has not
  logic [OPEN_W-1:0] jw_owed;
  logic [OPEN_W-1:0] ap_owed;
  logic [OPEN_W-1:0] rp_owed;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jw_owed <= '0;
      ap_owed <= '0;
      rp_owed <= '0;
    end else begin
      jw_owed <= jw_owed + OPEN_W'(jw_aw_fire) - OPEN_W'(jw_wl_fire);
      ap_owed <= ap_owed + OPEN_W'(ap_aw_fire) - OPEN_W'(ap_wl_fire);
      rp_owed <= rp_owed + OPEN_W'(rp_aw_fire) - OPEN_W'(rp_wl_fire);
    end
  end
  logic [OPEN_W-1:0] port_reads_open;
  wire read_delivered = (ax_rd_r_valid && ax_rd_r_last) || (ax_ap_r_valid && ax_ap_r_last)
      || (ax_rp_r_valid && ax_rp_r_last);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_reads_open <= '0;
    end else begin
      port_reads_open <= port_reads_open + OPEN_W'(port_ar_fire) - OPEN_W'(read_delivered);
    end
  end

  wire read_room = port_reads_open < OPEN_W'(BZA_AXI_IDS);
  wire jw_w_turn = u_dut.word_valid && u_dut.word_owner == 2'd0;
  wire ap_w_turn = u_dut.word_valid && u_dut.word_owner == 2'd1;

  // Replay writes only while the other writers are idle, so its waits are
  // counted only then. Its W wait counts from the address being taken.
  wire rp_aw_room = write_room && !jw_aw_valid && !ap_aw_valid;
  wire rp_w_room = rp_owed != '0 && jw_owed == '0 && ap_owed == '0 && !jw_aw_fire && !ap_aw_fire;

  logic [CNT_W-1:0] jw_aw_wait;
  logic [CNT_W-1:0] ap_aw_wait;
  logic [CNT_W-1:0] jw_w_wait;
  logic [CNT_W-1:0] ap_w_wait;
  logic [CNT_W-1:0] rd_ar_wait;
  logic [CNT_W-1:0] ap_ar_wait;
  logic [CNT_W-1:0] rp_ar_wait;
  logic [CNT_W-1:0] rp_aw_wait;
  logic [CNT_W-1:0] rp_w_wait;

  function automatic logic [CNT_W-1:0] wait_next(input logic [CNT_W-1:0] count, input logic valid,
                                                 input logic ready, input logic room);
    if (!valid || ready || !room) wait_next = '0;
    else if (!(&count)) wait_next = count + 1'b1;
    else wait_next = count;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jw_aw_wait <= '0;
      ap_aw_wait <= '0;
      jw_w_wait  <= '0;
      ap_w_wait  <= '0;
      rd_ar_wait <= '0;
      ap_ar_wait <= '0;
      rp_ar_wait <= '0;
      rp_aw_wait <= '0;
      rp_w_wait  <= '0;
    end else begin
      jw_aw_wait <= wait_next(jw_aw_wait, jw_aw_valid, ax_jw_aw_ready, write_room);
      ap_aw_wait <= wait_next(ap_aw_wait, ap_aw_valid, ax_ap_aw_ready, write_room);
      jw_w_wait  <= wait_next(jw_w_wait, jw_w_valid, ax_jw_w_ready, jw_w_turn);
      ap_w_wait  <= wait_next(ap_w_wait, ap_w_valid, ax_ap_w_ready, ap_w_turn);
      rd_ar_wait <= wait_next(rd_ar_wait, rd_ar_valid, ax_rd_ar_ready, read_room);
      ap_ar_wait <= wait_next(ap_ar_wait, ap_ar_valid, ax_ap_ar_ready, read_room);
      rp_ar_wait <= wait_next(rp_ar_wait, rp_ar_valid, ax_rp_ar_ready, read_room);
      rp_aw_wait <= wait_next(rp_aw_wait, rp_aw_valid, ax_rp_aw_ready, rp_aw_room);
      rp_w_wait  <= wait_next(rp_w_wait, rp_w_valid, ax_rp_w_ready, rp_w_room);
    end
  end

  // Check the bounds
  always @(*) begin
    if (rst_n && started) begin
`ifndef READ_SIDE
      assert (!w_tracking || w_age <= CNT_W'(B_BOUND));
      assert (jw_aw_wait <= CNT_W'(AW_BOUND));
      assert (ap_aw_wait <= CNT_W'(AW_BOUND));
      assert (jw_w_wait <= CNT_W'(W_BOUND));
      assert (ap_w_wait <= CNT_W'(W_BOUND));
      assert (rp_aw_wait <= CNT_W'(AW_BOUND));
      assert (rp_w_wait <= CNT_W'(RP_W_BOUND));
`endif
`ifndef WRITE_SIDE
      assert (!r_tracking || r_age <= CNT_W'(R_BOUND));
      assert (!(r_tracking && r_answered && r_delivery == 2'd1) || own_r_last);
      assert (rd_ar_wait <= CNT_W'(AR_BOUND));
      assert (ap_ar_wait <= CNT_W'(AR_BOUND));
      assert (rp_ar_wait <= CNT_W'(AR_BOUND));
`endif
    end
  end

  // Relate the counters to the port for induction
  localparam integer AR_BITS = BZA_AXI_ID_W + BZA_AXI_ADDR_W + BZA_AXI_LEN_W;

  wire ar_main_valid = u_dut.u_ar_slice.main_valid;
  wire ar_skid_valid = u_dut.u_ar_slice.skid_valid;
  wire [BZA_AXI_ID_W-1:0] ar_main_id = u_dut.u_ar_slice.main_data[AR_BITS-1-:BZA_AXI_ID_W];
  wire [BZA_AXI_ID_W-1:0] ar_skid_id = u_dut.u_ar_slice.skid_data[AR_BITS-1-:BZA_AXI_ID_W];
  wire [BZA_AXI_ID_W-1:0] r_stage_id = (r_stage_ahead == '0) ? ar_main_id : ar_skid_id;
  wire r_release = u_dut.r_valid_s1 && u_dut.r_last_s1;

  always @(*) begin
    if (rst_n && started) begin
`ifndef WRITE_SIDE
      assert (ar_in_stage == OPEN_W'(ar_main_valid) + OPEN_W'(ar_skid_valid));
      assert (!ar_skid_valid || ar_main_valid);
      assert (!ar_skid_valid || !u_dut.u_ar_slice.ready_q);
      assert (!ar_skid_valid || ar_stall != '0);
      assert (ar_stall == '0 || ar_main_valid);
      assert (32'(u_dut.rd_count) == 32'($countones(read_open)));
      assert (!(ar_main_valid && ar_skid_valid && ar_main_id == ar_skid_id));
      assert (!r_release || !read_open[u_dut.r_id_s1]);
      assert (r_owner != 2'd3);
      assert (u_dut.ar_last != 2'd3);
      for (int id = 0; id < BZA_AXI_IDS; id++) begin
        assert (u_dut.id_owner[id] != 2'd3);
        assert (u_dut.id_free[id] || read_open[id] || (ar_main_valid && ar_main_id == 4'(id))
            || (ar_skid_valid && ar_skid_id == 4'(id)) || (r_release && u_dut.r_id_s1 == 4'(id)));
        assert (!(u_dut.id_free[id] && read_open[id]));
        assert (!(u_dut.id_free[id] && ar_main_valid && ar_main_id == 4'(id)));
        assert (!(u_dut.id_free[id] && ar_skid_valid && ar_skid_id == 4'(id)));
        assert (!(u_dut.id_free[id] && r_release && u_dut.r_id_s1 == 4'(id)));
        assert (!(read_open[id] && ar_main_valid && ar_main_id == 4'(id)));
        assert (!(read_open[id] && ar_skid_valid && ar_skid_id == 4'(id)));
        assert (!(ar_main_valid && ar_main_id == 4'(id) && r_release && u_dut.r_id_s1 == 4'(id)));
        assert (!(ar_skid_valid && ar_skid_id == 4'(id) && r_release && u_dut.r_id_s1 == 4'(id)));
      end
      assert (!u_dut.r_valid_s1 || u_dut.port_en);
      assert (32'(port_reads_open) == 32'(BZA_AXI_IDS) - 32'($countones(
          u_dut.id_free
      )) + 32'(u_dut.r_route_s2 != 3'b000 && u_dut.r_last_s2));
      assert ($countones(u_dut.r_route_s2) <= 1);
      if (r_tracking && !r_on_axi) begin
        assert (r_stage_ahead < ar_in_stage);
        assert (u_dut.id_owner[r_stage_id] == r_owner);
        assert (u_dut.id_tag[r_stage_id] == r_tag);
        assert (r_answered == 1'b0 && r_delivery == 2'd0 && r_axi_age == '0);
        if (r_stage_ahead == '0) begin
          assert (r_age + 1'b1 <= ar_stall + CNT_W'(ACCEPT_BOUND));
        end else begin
          assert (r_age + 1'b1 <= ar_stall);
        end
      end
      if (r_tracking && r_on_axi && !r_answered) begin
        assert (read_open[r_id]);
        assert (u_dut.id_owner[r_id] == r_owner);
        assert (u_dut.id_tag[r_id] == r_tag);
        assert (r_delivery == 2'd0);
        assert (r_age <= r_axi_age + CNT_W'(2 * ACCEPT_BOUND));
      end
      if (r_tracking && r_answered) begin
        assert (r_delivery <= 2'd1);
        assert (r_age <= CNT_W'(2 * ACCEPT_BOUND + RESPONSE_BOUND) + CNT_W'(r_delivery));
        if (r_delivery == 2'd0) begin
          assert (r_release && u_dut.r_id_s1 == r_id);
          assert (u_dut.id_owner[r_id] == r_owner);
          assert (u_dut.id_tag[r_id] == r_tag);
        end
      end
`endif
    end
  end

  localparam integer AW_BITS = 2 + BZA_AXI_ADDR_W + BZA_AXI_LEN_W;

  wire aw_main_valid = u_dut.u_aw_slice.main_valid;
  wire aw_skid_valid = u_dut.u_aw_slice.skid_valid;
  wire [1:0] aw_main_owner = u_dut.u_aw_slice.main_data[AW_BITS-1-:2];
  wire [1:0] aw_skid_owner = u_dut.u_aw_slice.skid_data[AW_BITS-1-:2];
  wire w_main_valid = u_dut.u_w_slice.main_valid;
  wire w_skid_valid = u_dut.u_w_slice.skid_valid;
  wire w_main_last = u_dut.u_w_slice.main_data[0];
  wire w_skid_last = u_dut.u_w_slice.skid_data[0];
  wire own_b_reg = (track_writer == 2'd1) ? u_dut.b_ap_valid :
      (track_writer == 2'd2) ? u_dut.b_rp_valid : u_dut.b_jw_valid;
  wire [OPEN_W-1:0] aw_in_stage = OPEN_W'(aw_main_valid) + OPEN_W'(aw_skid_valid);
  logic [4:0] word_position[0:15];
  wire tracked_in_skid = w_skid_valid && w_skid_last && (w_stage_ahead != '0 || !w_main_last);

  logic [OPEN_W-1:0] rp_queued;

  always @(*) begin
    rp_queued = '0;
    for (int entry = 0; entry < 16; entry++) begin
      word_position[entry] = {1'b0, 4'(4'(entry) - u_dut.u_word_fifo.g_flops.rd_ptr)};
      if (word_position[entry] < u_dut.u_word_fifo.fill &&
          u_dut.u_word_fifo.g_flops.mem[entry] == 2'd2)
        rp_queued = rp_queued + 1'b1;
    end
  end

  always @(*) begin
    if (rst_n && started) begin
`ifndef READ_SIDE
      assert (!aw_skid_valid || aw_main_valid);
      assert (!aw_skid_valid || !u_dut.u_aw_slice.ready_q);
      assert (!aw_skid_valid || aw_stall != '0);
      assert (!w_skid_valid || w_main_valid);
      assert (!w_skid_valid || !u_dut.u_w_slice.ready_q);
      assert (!w_skid_valid || w_stall != '0);
      assert (aw_stall == '0 || aw_main_valid);
      assert (w_stall == '0 || w_main_valid);
      assert (!aw_main_valid || aw_main_owner != 2'd3);
      assert (!aw_skid_valid || aw_skid_owner != 2'd3);
      assert (u_dut.u_word_fifo.fill <= 5'd16);
      for (int entry = 0; entry < 16; entry++) begin
        if (word_position[entry] < u_dut.u_word_fifo.fill)
          assert (u_dut.u_word_fifo.g_flops.mem[entry] != 2'd3);
      end
      assert (u_dut.u_word_fifo.wr_ptr
          == u_dut.u_word_fifo.g_flops.rd_ptr + 4'(u_dut.u_word_fifo.fill));
      assert (rp_owed == OPEN_W'(aw_main_valid && aw_main_owner == 2'd2)
          + OPEN_W'(aw_skid_valid && aw_skid_owner == 2'd2) + rp_queued);
      assert (jw_owed + ap_owed + rp_owed == aw_in_stage + OPEN_W'(u_dut.u_word_fifo.fill));
      if (rp_w_room && rp_w_wait != '0) begin
        if (u_dut.word_valid) begin
          assert (rp_w_wait <= w_stall + CNT_W'(ACCEPT_BOUND));
        end else begin
          assert (aw_main_valid && rp_w_wait <= aw_stall + CNT_W'(1));
        end
      end
      assert (wl_in_stage == OPEN_W'(w_main_valid && w_main_last) + OPEN_W'(w_skid_valid && w_skid_last));
      assert (jw_axi_open <= OPEN_W'(BZA_AXI_WR_OUTSTANDING));
      assert (ap_axi_open <= OPEN_W'(BZA_AXI_WR_OUTSTANDING));
      assert (rp_axi_open <= OPEN_W'(BZA_AXI_WR_OUTSTANDING));
      assert (8'(u_dut.wr_count) == 8'(aw_in_stage) + 8'(u_dut.u_word_fifo.fill) + 8'(jw_axi_open)
          + 8'(ap_axi_open) + 8'(rp_axi_open));
      assert (u_dut.wr_count <= 5'(BZA_AXI_WR_OUTSTANDING));
      assert (own_port_open == own_axi_open + OPEN_W'(own_b_reg));
      if (w_tracking && !w_on_axi) begin
        assert (w_stage_ahead < wl_in_stage || w_answered);
        assert (w_stage_ahead <= OPEN_W'(1));
        assert (w_axi_age == '0);
        if (tracked_in_skid) begin
          assert (w_age + 1'b1 <= w_stall);
        end else begin
          assert (w_age + 1'b1 <= w_stall + CNT_W'(ACCEPT_BOUND));
        end
        if (!tracked_in_skid) assert (w_main_valid && w_main_last && w_stage_ahead == '0);
      end
      if (w_tracking && !w_answered) begin
        assert (w_axi_ahead < own_axi_open);
        assert (w_port_ahead == w_axi_ahead + OPEN_W'(own_b_reg));
      end
      if (w_tracking && w_on_axi && !w_answered) begin
        assert (w_age <= w_axi_age + CNT_W'(2 * ACCEPT_BOUND - 1));
      end
      if (w_tracking && w_answered) begin
        assert (w_port_ahead == '0 && own_b_reg);
        assert (w_age <= CNT_W'(B_BOUND));
      end
`endif
    end
  end

  // Take W only for the oldest burst still owed
  // The harness keeps its own queue of the writers of the bursts whose
  // address the port took and whose last beat it has not, oldest first.
`ifdef W_ORDER
  localparam integer OWED_MAX = 18;

  logic [1:0] owed_writer[0:OWED_MAX-1];
  logic [4:0] owed_count;
  wire [1:0] aw_fire_writer = ap_aw_fire ? 2'd1 : rp_aw_fire ? 2'd2 : 2'd0;
  wire any_aw_fire = jw_aw_fire || ap_aw_fire || rp_aw_fire;
  wire [4:0] push_at = owed_count - 5'(port_wl_fire);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_count <= '0;
      for (int entry = 0; entry < OWED_MAX; entry++) owed_writer[entry] <= 2'd0;
    end else begin
      owed_count <= owed_count + 5'(any_aw_fire) - 5'(port_wl_fire);
      for (int entry = 0; entry < OWED_MAX; entry++) begin
        if (any_aw_fire && push_at == 5'(entry)) owed_writer[entry] <= aw_fire_writer;
        else if (port_wl_fire) owed_writer[entry] <= owed_writer[(entry+1)%OWED_MAX];
      end
    end
  end

  wire [3:0] word_read = u_dut.u_word_fifo.g_flops.rd_ptr;
  wire [4:0] word_fill = u_dut.u_word_fifo.fill;

  always @(*) begin
    if (rst_n && started) begin
      assert (!ax_jw_w_ready || (owed_count != '0 && owed_writer[0] == 2'd0));
      assert (!ax_ap_w_ready || (owed_count != '0 && owed_writer[0] == 2'd1));
      assert (!ax_rp_w_ready || (owed_count != '0 && owed_writer[0] == 2'd2));
      assert (!aw_skid_valid || aw_main_valid);
      assert (word_fill <= 5'd16);
      assert (u_dut.wr_count <= 5'(BZA_AXI_WR_OUTSTANDING));
      assert (jw_axi_open <= OPEN_W'(BZA_AXI_WR_OUTSTANDING));
      assert (ap_axi_open <= OPEN_W'(BZA_AXI_WR_OUTSTANDING));
      assert (rp_axi_open <= OPEN_W'(BZA_AXI_WR_OUTSTANDING));
      assert (8'(u_dut.wr_count) == 8'(owed_count) + 8'(jw_axi_open) + 8'(ap_axi_open)
          + 8'(rp_axi_open));
      assert (owed_count == word_fill + 5'(aw_main_valid) + 5'(aw_skid_valid));
      assert (u_dut.u_word_fifo.wr_ptr == word_read + 4'(word_fill));
      for (int entry = 0; entry < 16; entry++) begin
        if (5'(entry) < word_fill)
          assert (owed_writer[entry] == u_dut.u_word_fifo.g_flops.mem[4'(word_read+4'(entry))]);
      end
      if (aw_main_valid) assert (owed_writer[word_fill] == aw_main_owner);
      if (aw_skid_valid) assert (owed_writer[word_fill+1'b1] == aw_skid_owner);
      if (aw_main_valid) assert (aw_main_owner != 2'd3);
      if (aw_skid_valid) assert (aw_skid_owner != 2'd3);
      for (int entry = 0; entry < OWED_MAX; entry++) begin
        if (5'(entry) < owed_count) assert (owed_writer[entry] != 2'd3);
      end
    end
  end
`endif

  // Reach the bounds
  always @(*) begin
    if (rst_n && started) begin
      cover (w_tracking && w_age == CNT_W'(B_BOUND));
      cover (r_tracking && r_age == CNT_W'(R_BOUND));
      cover (jw_aw_wait == CNT_W'(AW_BOUND));
      cover (ap_w_wait == CNT_W'(W_BOUND));
      cover (rp_ar_wait == CNT_W'(AR_BOUND));
      cover (rp_aw_wait == CNT_W'(ACCEPT_BOUND - 1));
      cover (rp_w_wait == CNT_W'(RP_W_BOUND - 2));
    end
  end

endmodule
