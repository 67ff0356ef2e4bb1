// Memory port checker

module bza_axi_port_chk (
    clk,
    rst_n,
    axi_awvalid,
    axi_awready,
    axi_awid,
    axi_awaddr,
    axi_awlen,
    axi_awsize,
    axi_awburst,
    axi_wvalid,
    axi_wready,
    axi_wdata,
    axi_wstrb,
    axi_wlast,
    axi_bvalid,
    axi_bready,
    axi_bid,
    axi_arvalid,
    axi_arready,
    axi_arid,
    axi_araddr,
    axi_arlen,
    axi_arsize,
    axi_arburst,
    axi_rvalid,
    axi_rready,
    axi_rid,
    axi_rlast,
    ax_rd_ar_ready,
    ax_ap_ar_ready,
    ax_rp_ar_ready,
    ax_jw_aw_ready,
    ax_ap_aw_ready,
    ax_jw_w_ready,
    ax_ap_w_ready,
    rd_ar_valid,
    ap_ar_valid,
    rp_ar_valid,
    jw_aw_valid,
    ap_aw_valid,
    ax_rd_r_valid,
    ax_ap_r_valid,
    ax_rp_r_valid,
    ax_jw_b_valid,
    ax_ap_b_valid,
    ax_wr_outstanding,
    ax_rd_outstanding,
    id_free,
    aw_issue,
    word_in_ready
);

  `include "bza_params.vh"
  `include "bza_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic axi_awvalid;
  input logic axi_awready;
  input logic [BZA_AXI_ID_W-1:0] axi_awid;
  input logic [BZA_AXI_ADDR_W-1:0] axi_awaddr;
  input logic [BZA_AXI_LEN_W-1:0] axi_awlen;
  input logic [2:0] axi_awsize;
  input logic [1:0] axi_awburst;
  input logic axi_wvalid;
  input logic axi_wready;
  input logic [BZA_AXI_DATA_W-1:0] axi_wdata;
  input logic [BZA_AXI_STRB_W-1:0] axi_wstrb;
  input logic axi_wlast;
  input logic axi_bvalid;
  input logic axi_bready;
  input logic [BZA_AXI_ID_W-1:0] axi_bid;
  input logic axi_arvalid;
  input logic axi_arready;
  input logic [BZA_AXI_ID_W-1:0] axi_arid;
  input logic [BZA_AXI_ADDR_W-1:0] axi_araddr;
  input logic [BZA_AXI_LEN_W-1:0] axi_arlen;
  input logic [2:0] axi_arsize;
  input logic [1:0] axi_arburst;
  input logic axi_rvalid;
  input logic axi_rready;
  input logic [BZA_AXI_ID_W-1:0] axi_rid;
  input logic axi_rlast;
  input logic ax_rd_ar_ready;
  input logic ax_ap_ar_ready;
  input logic ax_rp_ar_ready;
  input logic ax_jw_aw_ready;
  input logic ax_ap_aw_ready;
  input logic ax_jw_w_ready;
  input logic ax_ap_w_ready;
  input logic rd_ar_valid;
  input logic ap_ar_valid;
  input logic rp_ar_valid;
  input logic jw_aw_valid;
  input logic ap_aw_valid;
  input logic ax_rd_r_valid;
  input logic ax_ap_r_valid;
  input logic ax_rp_r_valid;
  input logic ax_jw_b_valid;
  input logic ax_ap_b_valid;
  input logic [4:0] ax_wr_outstanding;
  input logic [4:0] ax_rd_outstanding;
  input logic [BZA_AXI_IDS-1:0] id_free;
  input logic aw_issue;
  input logic word_in_ready;

  // The checker samples rst_n on the clock to check reset behaviour
  /* verilator lint_off SYNCASYNCNET */

  // Quiet in reset
  always @(posedge clk) begin
    if (!rst_n) begin
      quiet_in_reset :
      assert (!axi_awvalid && !axi_wvalid && !axi_arvalid && !axi_rready && !axi_bready &&
          !ax_rd_ar_ready && !ax_ap_ar_ready && !ax_rp_ar_ready && !ax_jw_aw_ready &&
          !ax_ap_aw_ready && !ax_jw_w_ready && !ax_ap_w_ready && !ax_rd_r_valid &&
          !ax_ap_r_valid && !ax_rp_r_valid && !ax_jw_b_valid && !ax_ap_b_valid)
      else $error("memory port valid or ready high in reset");
    end
  end

  // Channels hold until taken
  aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_awvalid && !axi_awready |=> axi_awvalid && $stable(
      {axi_awid, axi_awaddr, axi_awlen, axi_awsize, axi_awburst}
  ))
  else $error("AW changed while waiting");

  w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_wvalid && !axi_wready |=> axi_wvalid && $stable(
      {axi_wdata, axi_wstrb, axi_wlast}
  ))
  else $error("W changed while waiting");

  ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_arvalid && !axi_arready |=> axi_arvalid && $stable(
      {axi_arid, axi_araddr, axi_arlen, axi_arsize, axi_arburst}
  ))
  else $error("AR changed while waiting");

  // Bursts stay inside 4 KiB
  aw_in_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_awvalid |-> int'(axi_awaddr[11:0]) + 16 * (int'(axi_awlen) + 1) <= 4096)
  else $error("write burst at %h crosses 4 KiB", axi_awaddr);

  ar_in_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_arvalid |-> int'(axi_araddr[11:0]) + 16 * (int'(axi_arlen) + 1) <= 4096)
  else $error("read burst at %h crosses 4 KiB", axi_araddr);

  // Read data always taken
  rready_high :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> axi_rready && axi_bready)
  else $error("RREADY or BREADY low out of reset");

  // One grant per arbiter
  ar_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {rd_ar_valid && ax_rd_ar_ready, ap_ar_valid && ax_ap_ar_ready, rp_ar_valid && ax_rp_ar_ready}
  ))
  else $error("two AR requesters granted at once");

  aw_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) !(jw_aw_valid && ax_jw_aw_ready &&
      ap_aw_valid && ax_ap_aw_ready))
  else $error("two AW requesters granted at once");

  // Read IDs in use
  r_id_allocated :
  assert property (@(posedge clk) disable iff (!rst_n) axi_rvalid |-> !id_free[axi_rid])
  else $error("R beat for free ID %0d", axi_rid);

  ar_id_allocated :
  assert property (@(posedge clk) disable iff (!rst_n) axi_arvalid |-> !id_free[axi_arid])
  else $error("AR issued with free ID %0d", axi_arid);

  b_id_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_bvalid |-> axi_bid == BZA_AXI_ID_JOURNAL || axi_bid == BZA_AXI_ID_L2P ||
          axi_bid == BZA_AXI_ID_REPLAY)
  else $error("B with unknown ID %0d", axi_bid);

  word_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) aw_issue |-> word_in_ready)
  else $error("W order queue overflow");

  // Outstanding limits and WLAST
  // The checker keeps its own queue of issued burst lengths.
  logic [BZA_AXI_LEN_W-1:0] len_queue[0:31];
  logic [4:0] len_head;
  logic [4:0] len_tail;
  logic [5:0] len_fill;
  logic [BZA_AXI_LEN_W-1:0] beat;
  int writes_open;
  int reads_open;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      len_head <= '0;
      len_tail <= '0;
      len_fill <= '0;
      beat <= '0;
      writes_open <= 0;
      reads_open <= 0;
    end else begin
      if (axi_awvalid && axi_awready) begin
        len_queue[len_tail] <= axi_awlen;
        len_tail <= len_tail + 1'b1;
      end
      if (axi_wvalid && axi_wready) begin
        w_after_aw :
        assert (len_fill != 0)
        else $error("W beat before its AW");
        wlast_on_last_beat :
        assert (axi_wlast == (beat == len_queue[len_head]))
        else
          $error(
              "WLAST %0d on beat %0d of a %0d-beat burst", axi_wlast, beat, len_queue[len_head] + 1
          );
        if (axi_wlast) begin
          beat <= '0;
          len_head <= len_head + 1'b1;
        end else begin
          beat <= beat + 1'b1;
        end
      end
      len_fill <= len_fill + 6'(axi_awvalid && axi_awready) - 6'(axi_wvalid && axi_wready && axi_wlast);
      writes_open <= writes_open + int'(axi_awvalid && axi_awready) - int'(axi_bvalid && axi_bready);
      reads_open <= reads_open + int'(axi_arvalid && axi_arready) -
          int'(axi_rvalid && axi_rready && axi_rlast);
      write_limit :
      assert (writes_open <= BZA_AXI_WR_OUTSTANDING)
      else $error("%0d writes outstanding", writes_open);
      read_limit :
      assert (reads_open <= BZA_AXI_IDS)
      else $error("%0d reads outstanding", reads_open);
      write_count_covers :
      assert (int'(ax_wr_outstanding) >= writes_open)
      else $error("write count %0d below open writes %0d", ax_wr_outstanding, writes_open);
      read_count_matches :
      assert (int'(ax_rd_outstanding) == reads_open)
      else $error("read count %0d, expected %0d", ax_rd_outstanding, reads_open);
    end
  end

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind bza_axi_port bza_axi_port_chk u_axi_port_chk (.*);
