// Bzura-GC memory port

module bza_gc_axi_rd (
    clk,
    rst_n,
    cr_frozen,
    sc_sum_valid,
    sc_sum_addr,
    sc_sum_slot,
    ax_sum_ready,
    ax_sum_rvalid,
    ax_sum_rslot,
    ax_sum_rdata,
    ax_sum_rerr,
    ax_sum_rlast,
    sc_flt_valid,
    sc_flt_addr,
    sc_flt_slot,
    ax_flt_ready,
    ax_flt_rvalid,
    ax_flt_rslot,
    ax_flt_rdata,
    ax_flt_rerr,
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
  `include "bza_gc_defs.vh"

  localparam integer IDS = 1 << BZA_GC_AXI_ID_W;
  localparam integer AR_BITS = BZA_GC_AXI_ID_W + BZA_GC_AXI_ADDR_W + 1;
  localparam integer SUM_LEN_N = BZA_GC_SUM_BEATS - 1;
  localparam [BZA_GC_AXI_LEN_W-1:0] SUM_LEN = SUM_LEN_N[BZA_GC_AXI_LEN_W-1:0];
  localparam [BZA_GC_AXI_LEN_W-1:0] FLT_LEN = 0;
  localparam [2:0] AXSIZE_16B = 3'd4;
  localparam [1:0] AXBURST_INCR = 2'b01;
  localparam [3:0] AXCACHE_MODIFIABLE = 4'b0011;

  input wire clk;
  input wire rst_n;
  input wire cr_frozen;

  // Summary reader
  input wire sc_sum_valid;
  input wire [BZA_GC_AXI_ADDR_W-1:0] sc_sum_addr;
  input wire [BZA_GC_SUM_SLOT_W-1:0] sc_sum_slot;
  output wire ax_sum_ready;
  output wire ax_sum_rvalid;
  output wire [BZA_GC_SUM_SLOT_W-1:0] ax_sum_rslot;
  output wire [BZA_GC_AXI_DATA_W-1:0] ax_sum_rdata;
  output wire ax_sum_rerr;
  output wire ax_sum_rlast;

  // Filter reader
  input wire sc_flt_valid;
  input wire [BZA_GC_AXI_ADDR_W-1:0] sc_flt_addr;
  input wire [BZA_GC_FLT_SLOT_W-1:0] sc_flt_slot;
  output wire ax_flt_ready;
  output wire ax_flt_rvalid;
  output wire [BZA_GC_FLT_SLOT_W-1:0] ax_flt_rslot;
  output wire [BZA_GC_AXI_DATA_W-1:0] ax_flt_rdata;
  output wire ax_flt_rerr;

  output wire [4:0] ax_outstanding;

  // AXI4 read channels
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

  // Enable the R channel after reset
  reg port_en;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_en <= 1'b0;
    end else begin
      port_en <= 1'b1;
    end
  end

  assign axi_rready = port_en;

  // Choose the requester
  // Summary bursts go first. A request is taken only while the slice has
  // room and the collector is not frozen.
  wire ar_slice_ready;
  wire ar_open = ar_slice_ready && !cr_frozen;
  wire ar_take_sum = sc_sum_valid && ar_open;
  wire ar_take_flt = sc_flt_valid && !sc_sum_valid && ar_open;

  assign ax_sum_ready = ar_open;
  assign ax_flt_ready = ar_open && !sc_sum_valid;

  wire [BZA_GC_AXI_ID_W-1:0] sum_id = {{(BZA_GC_AXI_ID_W - BZA_GC_SUM_SLOT_W) {1'b0}}, sc_sum_slot};
  wire [BZA_GC_AXI_ID_W-1:0] flt_id = BZA_GC_FLT_ID_BASE + sc_flt_slot;
  wire [AR_BITS-1:0] ar_in = ar_take_sum ? {sum_id, sc_sum_addr, 1'b1} : {flt_id, sc_flt_addr, 1'b0};

  // AR output stage
  wire [AR_BITS-1:0] ar_main;

  wire ar_slice_valid;
  wire ar_slice_take;

  bza_reg_slice #(
      .WIDTH(AR_BITS)
  ) u_ar_slice (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(ar_take_sum || ar_take_flt),
      .in_ready(ar_slice_ready),
      .in_data(ar_in),
      .out_valid(ar_slice_valid),
      .out_ready(ar_slice_take),
      .out_data(ar_main)
  );

  // Start no read after the freeze
  // The slice can hold a second read behind the one on the port.
  bza_gc_out_stage u_ar_out (
      .clk(clk),
      .rst_n(rst_n),
      .cr_frozen(cr_frozen),
      .src_valid(ar_slice_valid),
      .src_take(ar_slice_take),
      .out_valid(axi_arvalid),
      .out_ready(axi_arready)
  );

  assign axi_arid = ar_main[AR_BITS-1-:BZA_GC_AXI_ID_W];
  assign axi_araddr = ar_main[1+:BZA_GC_AXI_ADDR_W];
  assign axi_arlen = ar_main[0] ? SUM_LEN : FLT_LEN;
  assign axi_arsize = AXSIZE_16B;
  assign axi_arburst = AXBURST_INCR;
  assign axi_arlock = 1'b0;
  assign axi_arcache = AXCACHE_MODIFIABLE;
  assign axi_arprot = 3'b000;

  // Track the open IDs
  // A beat whose ID has no read open is taken and dropped, so a stray
  // beat never reaches a reader or moves the count.
  reg [IDS-1:0] id_open;
  reg [4:0] open_count;

  wire ar_issue = axi_arvalid && axi_arready;
  wire r_known = axi_rvalid && port_en && id_open[axi_rid];
  wire r_done = r_known && axi_rlast;
  wire [IDS-1:0] id_set = ar_issue ? ({{(IDS - 1) {1'b0}}, 1'b1} << axi_arid) : {IDS{1'b0}};
  wire [IDS-1:0] id_clear = r_done ? ({{(IDS - 1) {1'b0}}, 1'b1} << axi_rid) : {IDS{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_open <= {IDS{1'b0}};
      open_count <= 5'd0;
    end else begin
      id_open <= (id_open & ~id_clear) | id_set;
      open_count <= open_count + {4'd0, ar_issue} - {4'd0, r_done};
    end
  end

  assign ax_outstanding = open_count;

  // R input register
  // Beats taken while frozen are dropped here.
  reg r_valid_s1;
  reg [BZA_GC_AXI_ID_W-1:0] r_id_s1;
  reg [BZA_GC_AXI_DATA_W-1:0] r_data_s1;
  reg r_err_s1;
  reg r_last_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_s1 <= 1'b0;
      r_id_s1 <= {BZA_GC_AXI_ID_W{1'b0}};
      r_err_s1 <= 1'b0;
      r_last_s1 <= 1'b0;
    end else begin
      r_valid_s1 <= r_known && !cr_frozen;
      if (r_known) begin
        r_id_s1   <= axi_rid;
        r_err_s1  <= axi_rresp != BZA_GC_AXI_OKAY;
        r_last_s1 <= axi_rlast;
      end
    end
  end

  always @(posedge clk) begin
    if (r_known) begin
      r_data_s1 <= axi_rdata;
    end
  end

  // Route the beat by ID
  wire r_to_flt = r_id_s1 >= BZA_GC_FLT_ID_BASE;
  wire [BZA_GC_AXI_ID_W-1:0] r_flt_slot = r_id_s1 - BZA_GC_FLT_ID_BASE;

  assign ax_sum_rvalid = r_valid_s1 && !r_to_flt && !cr_frozen;
  assign ax_sum_rslot  = r_id_s1[BZA_GC_SUM_SLOT_W-1:0];
  assign ax_sum_rdata  = r_data_s1;
  assign ax_sum_rerr   = r_err_s1;
  assign ax_sum_rlast  = r_last_s1;
  assign ax_flt_rvalid = r_valid_s1 && r_to_flt && !cr_frozen;
  assign ax_flt_rslot  = r_flt_slot[BZA_GC_FLT_SLOT_W-1:0];
  assign ax_flt_rdata  = r_data_s1;
  assign ax_flt_rerr   = r_err_s1;

endmodule
