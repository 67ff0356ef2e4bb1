// Top-level port checker

module bza_awc_top_chk (
    clk,
    rst_n,
    desc_valid,
    desc_opcode,
    desc_tag,
    desc_lpn,
    desc_count,
    desc_ready,
    cpl_ready,
    cpl_valid,
    cpl_tag,
    cpl_opcode,
    cpl_status,
    cpl_ppas,
    cpl_mask,
    cpl_last,
    grant_valid,
    grant_ppa,
    grant_ready,
    prog_req_ready,
    prog_req_valid,
    prog_req_ppa,
    prog_req_lpn,
    prog_req_htag,
    prog_req_offset,
    prog_req_tag,
    prog_cpl_valid,
    prog_cpl_tag,
    prog_cpl_ppa,
    prog_cpl_status,
    prog_cpl_ready,
    rel_ready,
    rel_valid,
    rel_ppa,
    rel_reason,
    rel_seq,
    gc_req_valid,
    gc_req_tag,
    gc_req_lpn,
    gc_req_src_ppa,
    gc_req_dst_ppa,
    gc_req_ready,
    gc_rsp_ready,
    gc_rsp_valid,
    gc_rsp_tag,
    gc_rsp_result,
    axi_awready,
    axi_awvalid,
    axi_awid,
    axi_awaddr,
    axi_awlen,
    axi_awsize,
    axi_awburst,
    axi_awlock,
    axi_awcache,
    axi_awprot,
    axi_wready,
    axi_wvalid,
    axi_wdata,
    axi_wstrb,
    axi_wlast,
    axi_bvalid,
    axi_bid,
    axi_bresp,
    axi_bready,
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
    axi_rready,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pprot,
    pready,
    prdata,
    pslverr,
    power_fail_n,
    quiesce_done,
    irq,
    cr_init,
    rp_init_valid,
    cr_fatal,
    cs_rl_seq_valid,
    cs_rl_seq_slot,
    rd_rl_valid,
    rl_rd_ready,
    rd_rl_unlock,
    rd_rl_class,
    rd_rl_slot,
    rd_rl_lock,
    ax_rd_r_valid,
    ax_rd_r_resp,
    ax_rd_r_rtag,
    ap_slot_free_valid,
    ap_slot_free_slot,
    jw_slot_free_valid,
    jw_slot_free_slot
);

  `include "bza_params.vh"
  `include "bza_defs.vh"

  // The checker takes every port so that the bind connects by name, and reads
  // only the handshakes and the fields it checks.
  /* verilator lint_off UNUSEDSIGNAL */
  input logic clk;
  input logic rst_n;
  input logic desc_valid;
  input logic desc_opcode;
  input logic [BZA_HTAG_W-1:0] desc_tag;
  input logic [BZA_LPN_W-1:0] desc_lpn;
  input logic [BZA_COUNT_W-1:0] desc_count;
  input logic desc_ready;
  input logic cpl_ready;
  input logic cpl_valid;
  input logic [BZA_HTAG_W-1:0] cpl_tag;
  input logic cpl_opcode;
  input logic [2:0] cpl_status;
  input logic [BZA_ROW_BITS-1:0] cpl_ppas;
  input logic [BZA_LANES-1:0] cpl_mask;
  input logic cpl_last;
  input logic grant_valid;
  input logic [BZA_PPA_W-1:0] grant_ppa;
  input logic grant_ready;
  input logic prog_req_ready;
  input logic prog_req_valid;
  input logic [BZA_PPA_W-1:0] prog_req_ppa;
  input logic [BZA_LPN_W-1:0] prog_req_lpn;
  input logic [BZA_HTAG_W-1:0] prog_req_htag;
  input logic [BZA_MU_OFF_W-1:0] prog_req_offset;
  input logic [BZA_PTAG_W-1:0] prog_req_tag;
  input logic prog_cpl_valid;
  input logic [BZA_PTAG_W-1:0] prog_cpl_tag;
  input logic [BZA_PPA_W-1:0] prog_cpl_ppa;
  input logic prog_cpl_status;
  input logic prog_cpl_ready;
  input logic rel_ready;
  input logic rel_valid;
  input logic [BZA_PPA_W-1:0] rel_ppa;
  input logic [2:0] rel_reason;
  input logic [BZA_SEQ_W-1:0] rel_seq;
  input logic gc_req_valid;
  input logic [BZA_GC_TAG_W-1:0] gc_req_tag;
  input logic [BZA_LPN_W-1:0] gc_req_lpn;
  input logic [BZA_PPA_W-1:0] gc_req_src_ppa;
  input logic [BZA_PPA_W-1:0] gc_req_dst_ppa;
  input logic gc_req_ready;
  input logic gc_rsp_ready;
  input logic gc_rsp_valid;
  input logic [BZA_GC_TAG_W-1:0] gc_rsp_tag;
  input logic [1:0] gc_rsp_result;
  input logic axi_awready;
  input logic axi_awvalid;
  input logic [BZA_AXI_ID_W-1:0] axi_awid;
  input logic [BZA_AXI_ADDR_W-1:0] axi_awaddr;
  input logic [BZA_AXI_LEN_W-1:0] axi_awlen;
  input logic [2:0] axi_awsize;
  input logic [1:0] axi_awburst;
  input logic axi_awlock;
  input logic [3:0] axi_awcache;
  input logic [2:0] axi_awprot;
  input logic axi_wready;
  input logic axi_wvalid;
  input logic [BZA_AXI_DATA_W-1:0] axi_wdata;
  input logic [BZA_AXI_STRB_W-1:0] axi_wstrb;
  input logic axi_wlast;
  input logic axi_bvalid;
  input logic [BZA_AXI_ID_W-1:0] axi_bid;
  input logic [1:0] axi_bresp;
  input logic axi_bready;
  input logic axi_arready;
  input logic axi_arvalid;
  input logic [BZA_AXI_ID_W-1:0] axi_arid;
  input logic [BZA_AXI_ADDR_W-1:0] axi_araddr;
  input logic [BZA_AXI_LEN_W-1:0] axi_arlen;
  input logic [2:0] axi_arsize;
  input logic [1:0] axi_arburst;
  input logic axi_arlock;
  input logic [3:0] axi_arcache;
  input logic [2:0] axi_arprot;
  input logic axi_rvalid;
  input logic [BZA_AXI_ID_W-1:0] axi_rid;
  input logic [BZA_AXI_DATA_W-1:0] axi_rdata;
  input logic [1:0] axi_rresp;
  input logic axi_rlast;
  input logic axi_rready;
  input logic psel;
  input logic penable;
  input logic pwrite;
  input logic [BZA_APB_ADDR_W-1:0] paddr;
  input logic [BZA_APB_DATA_W-1:0] pwdata;
  input logic [3:0] pstrb;
  input logic [2:0] pprot;
  input logic pready;
  input logic [BZA_APB_DATA_W-1:0] prdata;
  input logic pslverr;
  input logic power_fail_n;
  input logic quiesce_done;
  input logic irq;
  input logic cr_init;
  input logic rp_init_valid;
  input logic cr_fatal;
  input logic cs_rl_seq_valid;
  input logic [BZA_SLOT_W-1:0] cs_rl_seq_slot;
  input logic rd_rl_valid;
  input logic rl_rd_ready;
  input logic rd_rl_unlock;
  input logic rd_rl_class;
  input logic [BZA_SLOT_W-1:0] rd_rl_slot;
  input logic [BZA_RLOCK_W-1:0] rd_rl_lock;
  input logic ax_rd_r_valid;
  input logic [1:0] ax_rd_r_resp;
  input logic [BZA_RTAG_W-1:0] ax_rd_r_rtag;
  input logic ap_slot_free_valid;
  input logic [BZA_SLOT_W-1:0] ap_slot_free_slot;
  input logic jw_slot_free_valid;
  input logic [BZA_SLOT_W-1:0] jw_slot_free_slot;
  /* verilator lint_on UNUSEDSIGNAL */

  localparam [2:0] AXI_SIZE_16B = 3'b100;
  localparam [1:0] AXI_BURST_INCR = 2'b01;
  localparam [3:0] AXI_CACHE = 4'b0011;
  localparam integer PAGE_BYTES = 4096;
  localparam integer OUTSTANDING = 16;
  localparam integer BURST_SLOTS = 32;
  localparam integer BURST_SLOT_W = 5;
  localparam integer COUNT_W = 6;

  // The checker samples rst_n on the clock to check reset behaviour
  /* verilator lint_off SYNCASYNCNET */

  // Transfers on every port
  wire aw_fire = axi_awvalid && axi_awready;
  wire w_fire = axi_wvalid && axi_wready;
  wire b_fire = axi_bvalid && axi_bready;
  wire ar_fire = axi_arvalid && axi_arready;
  wire r_fire = axi_rvalid && axi_rready;
  wire cpl_fire = cpl_valid && cpl_ready;

  // Quiet in reset
  quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !(
      {
        desc_ready,
        cpl_valid,
        grant_ready,
        prog_req_valid,
        prog_cpl_ready,
        rel_valid,
        gc_req_ready,
        gc_rsp_valid,
        axi_awvalid,
        axi_wvalid,
        axi_bready,
        axi_arvalid,
        axi_rready,
        pready
      } != 0
  ))
  else $error("valid or ready output high in reset");

  // Readies of the response channels stay high
  responses_always_ready :
  assert property (@(posedge clk) rst_n && $past(rst_n) |-> axi_rready && axi_bready)
  else $error("RREADY or BREADY low out of reset");

  // Hold valid and payload until taken
  cpl_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_valid && !cpl_ready |=> cpl_valid && $stable(
      {cpl_tag, cpl_opcode, cpl_status, cpl_ppas, cpl_mask, cpl_last}
  ))
  else $error("completion changed while waiting");

  prog_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      prog_req_valid && !prog_req_ready |=> prog_req_valid && $stable(
      {prog_req_ppa, prog_req_lpn, prog_req_htag, prog_req_offset, prog_req_tag}
  ))
  else $error("program request changed while waiting");

  rel_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rel_valid && !rel_ready |=> rel_valid && $stable(
      {rel_ppa, rel_reason, rel_seq}
  ))
  else $error("release changed while waiting");

  gc_rsp_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      gc_rsp_valid && !gc_rsp_ready |=> gc_rsp_valid && $stable(
      {gc_rsp_tag, gc_rsp_result}
  ))
  else $error("GC response changed while waiting");

  aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_awvalid && !axi_awready |=> axi_awvalid && $stable(
      {
        axi_awid,
        axi_awaddr,
        axi_awlen,
        axi_awsize,
        axi_awburst,
        axi_awlock,
        axi_awcache,
        axi_awprot
      }
  ))
  else $error("AW changed while stalled");

  w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_wvalid && !axi_wready |=> axi_wvalid && $stable(
      {axi_wdata, axi_wstrb, axi_wlast}
  ))
  else $error("W changed while stalled");

  ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_arvalid && !axi_arready |=> axi_arvalid && $stable(
      {
        axi_arid,
        axi_araddr,
        axi_arlen,
        axi_arsize,
        axi_arburst,
        axi_arlock,
        axi_arcache,
        axi_arprot
      }
  ))
  else $error("AR changed while stalled");

  // Fixed AXI attributes
  aw_attributes :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_awvalid |-> axi_awsize == AXI_SIZE_16B && axi_awburst == AXI_BURST_INCR &&
      axi_awcache == AXI_CACHE && axi_awprot == 3'b000 && !axi_awlock)
  else $error("AW size, burst, cache, prot or lock not as specified");

  ar_attributes :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_arvalid |-> axi_arsize == AXI_SIZE_16B && axi_arburst == AXI_BURST_INCR &&
      axi_arcache == AXI_CACHE && axi_arprot == 3'b000 && !axi_arlock)
  else $error("AR size, burst, cache, prot or lock not as specified");

  write_ids :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_awvalid |-> axi_awid == BZA_AXI_ID_JOURNAL || axi_awid == BZA_AXI_ID_L2P ||
      axi_awid == BZA_AXI_ID_REPLAY)
  else $error("write ID other than journal, L2P or replay");

  // Bursts stay inside one 4 KiB page
  wire [12:0] aw_end = {1'b0, axi_awaddr[11:0]} + {axi_awlen + 8'd1, 4'b0000};
  wire [12:0] ar_end = {1'b0, axi_araddr[11:0]} + {axi_arlen + 8'd1, 4'b0000};

  aw_in_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_awvalid |-> aw_end <= 13'(PAGE_BYTES) && axi_awaddr[3:0] == 4'b0000)
  else $error("write burst crosses 4 KiB or is not beat aligned");

  ar_in_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_arvalid |-> ar_end <= 13'(PAGE_BYTES) && axi_araddr[3:0] == 4'b0000)
  else $error("read burst crosses 4 KiB or is not beat aligned");

  // Count outstanding reads and writes
  logic [COUNT_W-1:0] reads_out;
  logic [COUNT_W-1:0] writes_out;
  logic [BZA_AXI_IDS-1:0] read_ids_busy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_out <= '0;
      writes_out <= '0;
      read_ids_busy <= '0;
    end else begin
      reads_out  <= reads_out + COUNT_W'(ar_fire) - COUNT_W'(r_fire && axi_rlast);
      writes_out <= writes_out + COUNT_W'(aw_fire) - COUNT_W'(b_fire);
      if (r_fire && axi_rlast) begin
        read_ids_busy[axi_rid] <= 1'b0;
      end
      if (ar_fire) begin
        read_ids_busy[axi_arid] <= 1'b1;
      end
    end
  end

  reads_limit :
  assert property (@(posedge clk) disable iff (!rst_n) reads_out <= COUNT_W'(OUTSTANDING))
  else $error("more than 16 reads outstanding");

  writes_limit :
  assert property (@(posedge clk) disable iff (!rst_n) writes_out <= COUNT_W'(OUTSTANDING))
  else $error("more than 16 writes outstanding");

  read_id_reuse :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_arvalid |-> !read_ids_busy[axi_arid] || (r_fire && axi_rlast && axi_rid == axi_arid))
  else $error("read ID reused before RLAST");

  // Match W bursts to AW lengths in order
  // W may run ahead of its AW, so both sides are kept by burst number and
  // checked when the second of the pair arrives.
  logic [BZA_AXI_LEN_W-1:0] aw_lens[BURST_SLOTS];
  logic [BZA_AXI_LEN_W-1:0] w_lens[BURST_SLOTS];
  logic [BURST_SLOT_W:0] aw_bursts;
  logic [BURST_SLOT_W:0] w_bursts;
  logic [BZA_AXI_LEN_W-1:0] w_beat;

  wire aw_known = aw_bursts != w_bursts && !(aw_bursts - w_bursts > (BURST_SLOT_W + 1)'(BURST_SLOTS));
  wire w_ahead = w_bursts != aw_bursts && (w_bursts - aw_bursts) <= (BURST_SLOT_W + 1)'(BURST_SLOTS);
  wire [BZA_AXI_LEN_W-1:0] aw_len_now = aw_lens[w_bursts[BURST_SLOT_W-1:0]];
  wire [BZA_AXI_LEN_W-1:0] w_len_then = w_lens[aw_bursts[BURST_SLOT_W-1:0]];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_bursts <= '0;
      w_bursts <= '0;
      w_beat <= '0;
    end else begin
      if (aw_fire) begin
        aw_bursts <= aw_bursts + 1'b1;
      end
      if (w_fire) begin
        w_beat <= axi_wlast ? '0 : w_beat + 1'b1;
        if (axi_wlast) begin
          w_bursts <= w_bursts + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (aw_fire) begin
      aw_lens[aw_bursts[BURST_SLOT_W-1:0]] <= axi_awlen;
    end
    if (w_fire && axi_wlast) begin
      w_lens[w_bursts[BURST_SLOT_W-1:0]] <= w_beat;
    end
  end

  wlast_on_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_fire && aw_known |-> axi_wlast == (w_beat == aw_len_now))
  else $error("WLAST not on the last beat of its burst");

  aw_matches_early_w :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_fire && w_ahead |-> axi_awlen == w_len_then)
  else $error("AW length differs from the W burst sent ahead of it");

  // Read completions run whole
  logic cpl_in_run;
  logic [BZA_HTAG_W-1:0] cpl_run_tag;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_in_run  <= 1'b0;
      cpl_run_tag <= '0;
    end else if (cpl_fire) begin
      cpl_in_run  <= !cpl_last;
      cpl_run_tag <= cpl_tag;
    end
  end

  cpl_run_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_valid && cpl_in_run |-> cpl_opcode == BZA_OP_READ && cpl_tag == cpl_run_tag)
  else $error("another completion between the beats of a read");

  cpl_write_single :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_valid && cpl_opcode == BZA_OP_WRITE |-> cpl_last && cpl_mask == '0)
  else $error("write completion with more than one beat or a lane mask");

  // Intake before the journal starts
  // The checker keeps its own record of CTRL.INIT and of a finished replay.
  logic journal_started;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) journal_started <= 1'b0;
    else if (cr_init || rp_init_valid) journal_started <= 1'b1;
  end

  intake_closed_until_started :
  assert property (@(posedge clk) disable iff (!rst_n) desc_ready |-> journal_started)
  else $error("descriptor can be taken before the journal started");

  // Nothing on the AXI port after quiesce_done
  quiet_after_quiesce :
  assert property (@(posedge clk) disable iff (!rst_n)
      quiesce_done |-> !axi_awvalid && !axi_wvalid && !axi_arvalid)
  else $error("AXI request after quiesce_done");

  // Never sequence a write whose prefetch read failed
  // A lock whose read had an error response marks its slot at the unlock of
  // a prefetch, and the mark clears when the slot is freed.
  logic [BZA_RLOCKS-1:0] lock_failed;
  logic [BZA_SLOTS-1:0] slot_failed;
  wire read_unlock = rd_rl_valid && rl_rd_ready && rd_rl_unlock;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_failed <= '0;
      slot_failed <= '0;
    end else begin
      if (read_unlock) begin
        lock_failed[rd_rl_lock] <= 1'b0;
        if (rd_rl_class == BZA_RL_PREFETCH && lock_failed[rd_rl_lock]) begin
          slot_failed[rd_rl_slot] <= 1'b1;
        end
      end
      if (ax_rd_r_valid && ax_rd_r_resp != BZA_AXI_OKAY) begin
        lock_failed[ax_rd_r_rtag[BZA_RLOCK_W-1:0]] <= 1'b1;
      end
      if (ap_slot_free_valid) slot_failed[ap_slot_free_slot] <= 1'b0;
      if (jw_slot_free_valid) slot_failed[jw_slot_free_slot] <= 1'b0;
    end
  end

  failed_prefetch_not_sequenced :
  assert property (@(posedge clk) disable iff (!rst_n)
      cs_rl_seq_valid |-> !slot_failed[cs_rl_seq_slot] && !cr_fatal)
  else
    $error(
        "slot %0d sequenced after its prefetch read failed or after a fatal error", cs_rl_seq_slot
    );

  // Judge the memory against the conditions of the quiesce bound
  // A transfer must be taken by the second edge after its valid rises, so a
  // second waiting edge in a row breaks the condition. A write must be
  // answered within MEMORY_RESPONSE cycles of its last W beat, and a read's
  // last beat must arrive within MEMORY_RESPONSE cycles of its AR. The power
  // controller's checker reads the result.
  localparam longint MEMORY_RESPONSE = 110;
  longint cycle;
  logic aw_waited;
  logic w_waited;
  logic ar_waited;
  int aw_order[$];
  longint write_last[BZA_AXI_IDS][$];
  longint read_start[BZA_AXI_IDS];
  logic [BZA_AXI_IDS-1:0] read_open;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= 0;
      aw_waited <= 1'b0;
      w_waited <= 1'b0;
      ar_waited <= 1'b0;
      read_open <= '0;
      aw_order.delete();
      for (int id = 0; id < BZA_AXI_IDS; id++) write_last[id].delete();
    end else begin
      cycle <= cycle + 1;
      aw_waited <= axi_awvalid && !axi_awready;
      w_waited <= axi_wvalid && !axi_wready;
      ar_waited <= axi_arvalid && !axi_arready;
      if (aw_fire) aw_order.push_back(int'(axi_awid));
      if (w_fire && axi_wlast && aw_order.size() != 0) begin
        write_last[aw_order[0]].push_back(cycle);
        void'(aw_order.pop_front());
      end
      if (b_fire && write_last[axi_bid].size() != 0) void'(write_last[axi_bid].pop_front());
      if (r_fire && axi_rlast) read_open[axi_rid] <= 1'b0;
      if (ar_fire) begin
        read_open[axi_arid]  <= 1'b1;
        read_start[axi_arid] <= cycle;
      end
    end
  end

  logic memory_late;
  always_comb begin
    memory_late = (aw_waited && axi_awvalid && !axi_awready) ||
        (w_waited && axi_wvalid && !axi_wready) || (ar_waited && axi_arvalid && !axi_arready);
    for (int id = 0; id < BZA_AXI_IDS; id++) begin
      if (write_last[id].size() != 0 && cycle - write_last[id][0] > MEMORY_RESPONSE) begin
        memory_late = 1'b1;
      end
      if (read_open[id] && cycle - read_start[id] > MEMORY_RESPONSE) memory_late = 1'b1;
    end
    bza_pwr_ctl_chk_pkg::memory_late = memory_late;
  end

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind bza_awc_top bza_awc_top_chk u_awc_top_chk (.*);
