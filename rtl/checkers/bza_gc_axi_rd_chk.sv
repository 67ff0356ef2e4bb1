// Bzura-GC memory port checker

module bza_gc_axi_rd_chk (
    clk,
    rst_n,
    cr_frozen,
    sc_sum_valid,
    sc_sum_addr,
    sc_sum_slot,
    ax_sum_ready,
    ax_sum_rvalid,
    ax_sum_rslot,
    ax_sum_rerr,
    ax_sum_rlast,
    sc_flt_valid,
    sc_flt_addr,
    sc_flt_slot,
    ax_flt_ready,
    ax_flt_rvalid,
    ax_flt_rslot,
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
    axi_rlast,
    axi_rready,
    id_open
);

  `include "bza_gc_params.vh"
  `include "bza_gc_defs.vh"

  localparam integer IDS = 1 << BZA_GC_AXI_ID_W;

  input logic clk;
  input logic rst_n;
  input logic cr_frozen;
  input logic sc_sum_valid;
  input logic [BZA_GC_AXI_ADDR_W-1:0] sc_sum_addr;
  input logic [BZA_GC_SUM_SLOT_W-1:0] sc_sum_slot;
  input logic ax_sum_ready;
  input logic ax_sum_rvalid;
  input logic [BZA_GC_SUM_SLOT_W-1:0] ax_sum_rslot;
  input logic ax_sum_rerr;
  input logic ax_sum_rlast;
  input logic sc_flt_valid;
  input logic [BZA_GC_AXI_ADDR_W-1:0] sc_flt_addr;
  input logic [BZA_GC_FLT_SLOT_W-1:0] sc_flt_slot;
  input logic ax_flt_ready;
  input logic ax_flt_rvalid;
  input logic [BZA_GC_FLT_SLOT_W-1:0] ax_flt_rslot;
  input logic ax_flt_rerr;
  input logic [4:0] ax_outstanding;
  input logic axi_arready;
  input logic axi_arvalid;
  input logic [BZA_GC_AXI_ID_W-1:0] axi_arid;
  input logic [BZA_GC_AXI_ADDR_W-1:0] axi_araddr;
  input logic [BZA_GC_AXI_LEN_W-1:0] axi_arlen;
  input logic [2:0] axi_arsize;
  input logic [1:0] axi_arburst;
  input logic axi_arlock;
  input logic [3:0] axi_arcache;
  input logic [2:0] axi_arprot;
  input logic axi_rvalid;
  input logic [BZA_GC_AXI_ID_W-1:0] axi_rid;
  input logic axi_rlast;
  input logic axi_rready;
  input logic [IDS-1:0] id_open;

  // The checker samples rst_n on the clock to check reset behaviour
  /* verilator lint_off SYNCASYNCNET */

  wire sum_take = sc_sum_valid && ax_sum_ready;
  wire flt_take = sc_flt_valid && ax_flt_ready;
  wire ar_take = axi_arvalid && axi_arready;
  wire r_take = axi_rvalid && axi_rready;
  wire r_known;

  // Quiet in reset
  always @(posedge clk) begin
    if (!rst_n) begin
      quiet_in_reset :
      assert (!axi_arvalid && !axi_rready && !ax_sum_ready && !ax_flt_ready &&
          !ax_sum_rvalid && !ax_flt_rvalid)
      else $error("memory port valid or ready high in reset");
    end
  end

  // Requests hold until taken
  sum_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      sc_sum_valid && !ax_sum_ready |=> sc_sum_valid && $stable(
      {sc_sum_addr, sc_sum_slot}
  ))
  else $error("summary request changed while waiting");

  flt_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      sc_flt_valid && !ax_flt_ready |=> sc_flt_valid && $stable(
      {sc_flt_addr, sc_flt_slot}
  ))
  else $error("filter request changed while waiting");

  ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_arvalid && !axi_arready |=> axi_arvalid && $stable(
      {axi_arid, axi_araddr, axi_arlen, axi_arsize, axi_arburst, axi_arlock, axi_arcache, axi_arprot}
  ))
  else $error("AR changed while waiting");

  // Summary first, nothing taken while frozen
  sum_first :
  assert property (@(posedge clk) disable iff (!rst_n) !(sum_take && flt_take))
  else $error("both requesters taken at once");

  flt_waits_for_sum :
  assert property (@(posedge clk) disable iff (!rst_n) sc_sum_valid |-> !ax_flt_ready)
  else $error("filter request taken ahead of a waiting summary request");

  frozen_takes_nothing :
  assert property (@(posedge clk) disable iff (!rst_n) cr_frozen |-> !ax_sum_ready && !ax_flt_ready)
  else $error("request taken while frozen");

  // A new AR follows a request taken before the freeze
  // Only the two words in the slice can still appear once the port is frozen.
  logic [1:0] ar_held;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_held <= 2'd0;
    end else begin
      ar_held <= ar_held + 2'(sum_take || flt_take) - 2'(ar_take);
    end
  end

  ar_from_request :
  assert property (@(posedge clk) disable iff (!rst_n) axi_arvalid |-> ar_held != 2'd0)
  else $error("AR valid with no request taken");

  ar_no_rise_frozen :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      cr_frozen
  ) && $past(
      ar_held == 2'd0
  ) |-> !axi_arvalid)
  else $error("AR valid rose while frozen");

  // Fixed burst attributes
  ar_attributes :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_arvalid |-> axi_arsize == 3'd4 && axi_arburst == 2'b01 && !axi_arlock &&
          axi_arcache == 4'b0011 && axi_arprot == 3'b000)
  else $error("AR attributes wrong");

  ar_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_arvalid |-> axi_arlen == ((axi_arid < BZA_GC_FLT_ID_BASE) ? 8'd7 : 8'd0))
  else $error("AR length %0d wrong for ID %0d", axi_arlen, axi_arid);

  // Read data always taken
  rready_high :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> axi_rready)
  else $error("RREADY low out of reset");

  // IDs in use
  // The checker keeps its own set of open IDs and beat counts.
  logic [IDS-1:0] open;
  logic [3:0] beats[0:IDS-1];
  logic [4:0] open_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open <= '0;
      open_count <= '0;
      for (int id = 0; id < IDS; id++) begin
        beats[id] <= '0;
      end
    end else begin
      if (ar_take) begin
        id_not_reused :
        assert (!open[axi_arid])
        else $error("AR ID %0d reused before its RLAST", axi_arid);
        open[axi_arid]  <= 1'b1;
        beats[axi_arid] <= '0;
      end
      if (r_take && open[axi_rid]) begin
        beats[axi_rid] <= beats[axi_rid] + 4'd1;
        rlast_on_last_beat :
        assert (axi_rlast == (beats[axi_rid] == 4'((axi_rid < BZA_GC_FLT_ID_BASE) ? 7 : 0)))
        else $error("RLAST wrong on beat %0d of ID %0d", beats[axi_rid], axi_rid);
        if (axi_rlast) begin
          open[axi_rid] <= 1'b0;
        end
      end
      open_count <= open_count + 5'(ar_take) - 5'(r_take && open[axi_rid] && axi_rlast);
    end
  end

  assign r_known = r_take && open[axi_rid];

  open_ids_match :
  assert property (@(posedge clk) disable iff (!rst_n) id_open == open)
  else $error("open ID set %h, expected %h", id_open, open);

  outstanding_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      ax_outstanding == open_count && open_count <= 5'd16)
  else $error("outstanding %0d, expected %0d", ax_outstanding, open_count);

  // Beats delivered to the reader of their ID
  sum_route :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_known && !cr_frozen && axi_rid < BZA_GC_FLT_ID_BASE |=>
      cr_frozen || (ax_sum_rvalid && ax_sum_rslot == $past(
      axi_rid[BZA_GC_SUM_SLOT_W-1:0]
  ) && ax_sum_rlast == $past(
      axi_rlast
  )))
  else $error("summary beat not delivered");

  flt_route :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_known && !cr_frozen && axi_rid >= BZA_GC_FLT_ID_BASE |=>
      cr_frozen || (ax_flt_rvalid && 5'(ax_flt_rslot) + 5'(BZA_GC_FLT_ID_BASE) == 5'($past(
      axi_rid
  ))))
  else $error("filter beat not delivered");

  one_delivery :
  assert property (@(posedge clk) disable iff (!rst_n) !(ax_sum_rvalid && ax_flt_rvalid))
  else $error("two readers given a beat at once");

  nothing_delivered_frozen :
  assert property (@(posedge clk) disable iff (!rst_n) cr_frozen |-> !ax_sum_rvalid && !ax_flt_rvalid)
  else $error("beat delivered while frozen");

  delivered_from_beat :
  assert property (@(posedge clk) disable iff (!rst_n) ax_sum_rvalid || ax_flt_rvalid |-> $past(
      r_known
  ))
  else $error("beat delivered with none taken");

  // Coverage
  c_sixteen_open :
  cover property (@(posedge clk) disable iff (!rst_n) open_count == 5'd16);
  c_both_waiting :
  cover property (@(posedge clk) disable iff (!rst_n) sc_sum_valid && sc_flt_valid && ax_sum_ready);
  c_ar_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) axi_arvalid && !axi_arready ##1 axi_arvalid);
  c_interleaved :
  cover property (@(posedge clk) disable iff (!rst_n)
      r_take && !axi_rlast && axi_rid < BZA_GC_FLT_ID_BASE ##1 r_take && axi_rid != $past(
      axi_rid
  ));
  c_summary_error :
  cover property (@(posedge clk) disable iff (!rst_n) ax_sum_rvalid && ax_sum_rerr);
  c_filter_error :
  cover property (@(posedge clk) disable iff (!rst_n) ax_flt_rvalid && ax_flt_rerr);
  c_dropped_frozen :
  cover property (@(posedge clk) disable iff (!rst_n) r_take && cr_frozen);

  // No read starts from the fourth cycle after the take
  // The freeze rises the cycle after the take, so an AR that is not held
  // over from the cycle before must come while the freeze was low three
  // cycles earlier. A word behind a transfer counts as a new read.
  logic [2:0] frozen_history;
  logic ar_waiting;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frozen_history <= 3'd0;
      ar_waiting <= 1'b0;
    end else begin
      frozen_history <= {frozen_history[1:0], cr_frozen};
      ar_waiting <= axi_arvalid && !axi_arready;
    end
  end

  read_start_before_freeze :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(axi_arvalid && !ar_waiting && frozen_history[2]))
  else $error("AR started after the freeze");

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind bza_gc_axi_rd bza_gc_axi_rd_chk u_axi_rd_chk (.*);
