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
    word_in_ready,
    rd_ar_rtag,
    ap_ar_rtag,
    rp_ar_rtag,
    ax_rd_r_last,
    ax_ap_r_last,
    ax_rp_r_last,
    ax_rd_r_rtag,
    ax_ap_r_rtag,
    ax_rp_r_rtag,
    rp_aw_valid,
    ax_rp_aw_ready,
    jw_w_valid,
    ap_w_valid,
    rp_w_valid,
    ax_rp_w_ready,
    jw_w_last,
    ap_w_last,
    rp_w_last,
    ax_rp_b_valid,
    word_valid,
    word_owner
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
  input logic [BZA_RTAG_W-1:0] rd_ar_rtag;
  input logic [BZA_RTAG_W-1:0] ap_ar_rtag;
  input logic [BZA_RTAG_W-1:0] rp_ar_rtag;
  input logic ax_rd_r_last;
  input logic ax_ap_r_last;
  input logic ax_rp_r_last;
  input logic [BZA_RTAG_W-1:0] ax_rd_r_rtag;
  input logic [BZA_RTAG_W-1:0] ax_ap_r_rtag;
  input logic [BZA_RTAG_W-1:0] ax_rp_r_rtag;
  input logic rp_aw_valid;
  input logic ax_rp_aw_ready;
  input logic jw_w_valid;
  input logic ap_w_valid;
  input logic rp_w_valid;
  input logic ax_rp_w_ready;
  input logic jw_w_last;
  input logic ap_w_last;
  input logic rp_w_last;
  input logic ax_rp_b_valid;
  input logic word_valid;
  input logic [1:0] word_owner;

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

  // Check the response bounds
  // These are the bounds proved for the port, checked here only while the
  // memory keeps to its own bounds (every AW, W and AR accepted within
  // ACCEPT_BOUND cycles, the tracked write and read answered within
  // RESPONSE_BOUND cycles). A wait or tracked transfer is skipped from the
  // cycle in which the memory breaks one of these bounds on it, as the proof
  // drops a trace at the step that breaks an assumption.
  localparam integer ACCEPT_BOUND = 8;
  localparam integer RESPONSE_BOUND = 256;
  localparam integer AW_BOUND = 2 * ACCEPT_BOUND - 1;
  localparam integer W_BOUND = ACCEPT_BOUND - 1;
  localparam integer AR_BOUND = 3 * ACCEPT_BOUND - 1;
  localparam integer B_BOUND = 2 * ACCEPT_BOUND + RESPONSE_BOUND - 1;
  localparam integer R_BOUND = 2 * ACCEPT_BOUND + RESPONSE_BOUND;

  int  aw_stall;
  int  w_stall;
  int  ar_stall;
  wire aw_late = aw_stall >= ACCEPT_BOUND;
  wire w_late = w_stall >= ACCEPT_BOUND;
  wire ar_late = ar_stall >= ACCEPT_BOUND;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_stall <= 0;
      w_stall  <= 0;
      ar_stall <= 0;
    end else begin
      aw_stall <= (axi_awvalid && !axi_awready) ? aw_stall + 1 : 0;
      w_stall  <= (axi_wvalid && !axi_wready) ? w_stall + 1 : 0;
      ar_stall <= (axi_arvalid && !axi_arready) ? ar_stall + 1 : 0;
    end
  end

  // Count the waits at the requester ports
  // A request is counted while it has room: fewer than the limit of writes
  // outstanding, fewer than 16 reads issued and not fully delivered, or the
  // W turn for a W beat.
  int reads_open_port;
  wire read_delivered = (ax_rd_r_valid && ax_rd_r_last) || (ax_ap_r_valid && ax_ap_r_last) ||
      (ax_rp_r_valid && ax_rp_r_last);
  wire port_ar_fire = (rd_ar_valid && ax_rd_ar_ready) || (ap_ar_valid && ax_ap_ar_ready) ||
      (rp_ar_valid && ax_rp_ar_ready);
  wire write_room = ax_wr_outstanding != 5'(BZA_AXI_WR_OUTSTANDING);
  wire read_room = reads_open_port < BZA_AXI_IDS;
  wire [6:0] wait_valid = {
    rp_ar_valid, ap_ar_valid, rd_ar_valid, ap_w_valid, jw_w_valid, ap_aw_valid, jw_aw_valid
  };
  wire [6:0] wait_ready = {
    ax_rp_ar_ready,
    ax_ap_ar_ready,
    ax_rd_ar_ready,
    ax_ap_w_ready,
    ax_jw_w_ready,
    ax_ap_aw_ready,
    ax_jw_aw_ready
  };
  wire [6:0] wait_room = {
    read_room,
    read_room,
    read_room,
    word_valid && word_owner == 2'd1,
    word_valid && word_owner == 2'd0,
    write_room,
    write_room
  };
  wire [6:0] wait_stall_late = {ar_late, ar_late, ar_late, w_late, w_late, aw_late, aw_late};
  int wait_count[7];
  logic [6:0] wait_late;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_open_port <= 0;
      wait_late <= '0;
      for (int port = 0; port < 7; port++) wait_count[port] <= 0;
    end else begin
      reads_open_port <= reads_open_port + int'(port_ar_fire) - int'(read_delivered);
      for (int port = 0; port < 7; port++) begin
        if (!wait_valid[port] || wait_ready[port] || !wait_room[port]) begin
          wait_count[port] <= 0;
          wait_late[port]  <= 1'b0;
        end else begin
          wait_count[port] <= wait_count[port] + 1;
          wait_late[port]  <= wait_late[port] || wait_stall_late[port];
        end
      end
    end
  end

  jw_aw_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      wait_count[0] <= AW_BOUND || wait_late[0] || aw_late)
  else $error("journal AW waited %0d cycles with room", wait_count[0]);

  ap_aw_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      wait_count[1] <= AW_BOUND || wait_late[1] || aw_late)
  else $error("L2P AW waited %0d cycles with room", wait_count[1]);

  jw_w_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      wait_count[2] <= W_BOUND || wait_late[2] || w_late)
  else $error("journal W waited %0d cycles on its turn", wait_count[2]);

  ap_w_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      wait_count[3] <= W_BOUND || wait_late[3] || w_late)
  else $error("L2P W waited %0d cycles on its turn", wait_count[3]);

  ar_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      (wait_count[4] <= AR_BOUND || wait_late[4] || ar_late) &&
      (wait_count[5] <= AR_BOUND || wait_late[5] || ar_late) &&
      (wait_count[6] <= AR_BOUND || wait_late[6] || ar_late))
  else
    $error("AR waited %0d, %0d, %0d cycles with room", wait_count[4], wait_count[5], wait_count[6]);

  // Count replay waits while the other writers are idle
  // Replay W beats are counted from the address being taken, so the bound
  // includes the address issue and the W order queue.
  localparam integer RP_W_BOUND = 2 * ACCEPT_BOUND;

  int writer_owed[3];
  int rp_aw_count;
  int rp_w_count;
  logic rp_aw_late;
  logic rp_w_late;
  wire [2:0] aw_taken = {
    rp_aw_valid && ax_rp_aw_ready, ap_aw_valid && ax_ap_aw_ready, jw_aw_valid && ax_jw_aw_ready
  };
  wire [2:0] last_taken = {
    rp_w_valid && ax_rp_w_ready && rp_w_last,
    ap_w_valid && ax_ap_w_ready && ap_w_last,
    jw_w_valid && ax_jw_w_ready && jw_w_last
  };
  wire rp_aw_room = write_room && !jw_aw_valid && !ap_aw_valid;
  wire rp_w_room = writer_owed[2] != 0 && writer_owed[1] == 0 && writer_owed[0] == 0 &&
      aw_taken[1:0] == 2'b00;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int writer = 0; writer < 3; writer++) writer_owed[writer] <= 0;
      rp_aw_count <= 0;
      rp_w_count  <= 0;
      rp_aw_late  <= 1'b0;
      rp_w_late   <= 1'b0;
    end else begin
      for (int writer = 0; writer < 3; writer++) begin
        writer_owed[writer] <= writer_owed[writer] + int'(aw_taken[writer]) -
            int'(last_taken[writer]);
      end
      if (!rp_aw_valid || ax_rp_aw_ready || !rp_aw_room) begin
        rp_aw_count <= 0;
        rp_aw_late  <= 1'b0;
      end else begin
        rp_aw_count <= rp_aw_count + 1;
        rp_aw_late  <= rp_aw_late || aw_late;
      end
      if (!rp_w_valid || ax_rp_w_ready || !rp_w_room) begin
        rp_w_count <= 0;
        rp_w_late  <= 1'b0;
      end else begin
        rp_w_count <= rp_w_count + 1;
        rp_w_late  <= rp_w_late || aw_late || w_late;
      end
    end
  end

  rp_aw_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      rp_aw_count <= AW_BOUND || rp_aw_late || aw_late)
  else $error("replay AW waited %0d cycles with the other writers idle", rp_aw_count);

  rp_w_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      rp_w_count <= RP_W_BOUND || rp_w_late || aw_late || w_late)
  else $error("replay W waited %0d cycles with only replay bursts owed", rp_w_count);

  // Track one write of each writer at a time
  // Tracking starts at a last W beat taken from the writer and ends when its
  // response reaches the writer. Beats and responses ahead of it are counted
  // off at the W stage, at AXI B and at the writer's B port.
  wire [2:0] writer_last = {
    rp_w_valid && ax_rp_w_ready && rp_w_last,
    ap_w_valid && ax_ap_w_ready && ap_w_last,
    jw_w_valid && ax_jw_w_ready && jw_w_last
  };
  wire [2:0] writer_b = {ax_rp_b_valid, ax_ap_b_valid, ax_jw_b_valid};
  wire axi_b_fire = axi_bvalid && axi_bready;
  wire [2:0] writer_axi_b = {
    axi_b_fire && axi_bid == BZA_AXI_ID_REPLAY,
    axi_b_fire && axi_bid == BZA_AXI_ID_L2P,
    axi_b_fire && axi_bid == BZA_AXI_ID_JOURNAL
  };
  wire axi_w_last_fire = axi_wvalid && axi_wready && axi_wlast;
  int lasts_in_stage;
  int port_open[3];
  int axi_open[3];
  logic [2:0] track_on;
  logic [2:0] track_on_axi;
  logic [2:0] track_answered;
  logic [2:0] track_late;
  int track_age[3];
  int track_axi_age[3];
  int stage_ahead[3];
  int axi_ahead[3];
  int port_ahead[3];

  // Mark a tracked write late from the cycle the memory breaks a bound on it
  logic [2:0] track_late_now;

  always_comb begin
    for (int writer = 0; writer < 3; writer++) begin
      track_late_now[writer] = track_on_axi[writer] ?
          !track_answered[writer] && track_axi_age[writer] >= RESPONSE_BOUND : w_late;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lasts_in_stage <= 0;
      track_on <= '0;
      track_on_axi <= '0;
      track_answered <= '0;
      track_late <= '0;
      for (int writer = 0; writer < 3; writer++) begin
        port_open[writer] <= 0;
        axi_open[writer] <= 0;
        track_age[writer] <= 0;
        track_axi_age[writer] <= 0;
        stage_ahead[writer] <= 0;
        axi_ahead[writer] <= 0;
        port_ahead[writer] <= 0;
      end
    end else begin
      lasts_in_stage <= lasts_in_stage + int'(|writer_last) - int'(axi_w_last_fire);
      for (int writer = 0; writer < 3; writer++) begin
        port_open[writer] <= port_open[writer] + int'(writer_last[writer]) - int'(writer_b[writer]);
        axi_open[writer] <= axi_open[writer] + int'(writer_last[writer]) -
            int'(writer_axi_b[writer]);
        if (!track_on[writer]) begin
          if (writer_last[writer]) begin
            track_on[writer] <= 1'b1;
            track_on_axi[writer] <= 1'b0;
            track_answered[writer] <= 1'b0;
            track_late[writer] <= 1'b0;
            track_age[writer] <= 0;
            track_axi_age[writer] <= 0;
            stage_ahead[writer] <= lasts_in_stage - int'(axi_w_last_fire);
            axi_ahead[writer] <= axi_open[writer] - int'(writer_axi_b[writer]);
            port_ahead[writer] <= port_open[writer] - int'(writer_b[writer]);
          end
        end else begin
          if (writer_b[writer] && port_ahead[writer] == 0) track_on[writer] <= 1'b0;
          if (writer_b[writer] && port_ahead[writer] != 0)
            port_ahead[writer] <= port_ahead[writer] - 1;
          if (axi_w_last_fire && stage_ahead[writer] == 0) track_on_axi[writer] <= 1'b1;
          if (axi_w_last_fire && stage_ahead[writer] != 0)
            stage_ahead[writer] <= stage_ahead[writer] - 1;
          if (writer_axi_b[writer] && axi_ahead[writer] == 0) track_answered[writer] <= 1'b1;
          if (writer_axi_b[writer] && axi_ahead[writer] != 0)
            axi_ahead[writer] <= axi_ahead[writer] - 1;
          track_age[writer] <= track_age[writer] + 1;
          if (track_on_axi[writer]) track_axi_age[writer] <= track_axi_age[writer] + 1;
          if (track_late_now[writer]) track_late[writer] <= 1'b1;
        end
      end
    end
  end

  write_response_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!track_on[0] || track_age[0] <= B_BOUND || track_late[0] || track_late_now[0]) &&
      (!track_on[1] || track_age[1] <= B_BOUND || track_late[1] || track_late_now[1]) &&
      (!track_on[2] || track_age[2] <= B_BOUND || track_late[2] || track_late_now[2]))
  else $error("write response not delivered within %0d cycles of its last W beat", B_BOUND);

  // Track one read at a time
  // The tracked read's last beat must reach its own requester with its tag
  // two cycles after AXI delivers it.
  int ars_in_stage;
  logic read_on;
  logic read_on_axi;
  logic read_answered;
  logic read_late;
  logic [1:0] read_owner;
  logic [BZA_RTAG_W-1:0] read_tag;
  logic [BZA_AXI_ID_W-1:0] read_id;
  int read_age;
  int read_axi_age;
  int read_ahead;
  int read_delivery;
  wire axi_ar_fire = axi_arvalid && axi_arready;
  wire axi_r_last_fire = axi_rvalid && axi_rready && axi_rlast;
  wire read_at_owner = (read_owner == 2'd1) ?
      ax_ap_r_valid && ax_ap_r_last && ax_ap_r_rtag == read_tag :
      (read_owner == 2'd2) ? ax_rp_r_valid && ax_rp_r_last && ax_rp_r_rtag == read_tag :
      ax_rd_r_valid && ax_rd_r_last && ax_rd_r_rtag == read_tag;
  wire read_late_now = read_on_axi ? !read_answered && read_axi_age >= RESPONSE_BOUND : ar_late;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ars_in_stage <= 0;
      read_on <= 1'b0;
      read_on_axi <= 1'b0;
      read_answered <= 1'b0;
      read_late <= 1'b0;
      read_owner <= 2'd0;
      read_tag <= '0;
      read_id <= '0;
      read_age <= 0;
      read_axi_age <= 0;
      read_ahead <= 0;
      read_delivery <= 0;
    end else begin
      ars_in_stage <= ars_in_stage + int'(port_ar_fire) - int'(axi_ar_fire);
      if (!read_on) begin
        if (port_ar_fire) begin
          read_on <= 1'b1;
          read_on_axi <= 1'b0;
          read_answered <= 1'b0;
          read_late <= 1'b0;
          read_owner <= (ap_ar_valid && ax_ap_ar_ready) ? 2'd1 :
              (rp_ar_valid && ax_rp_ar_ready) ? 2'd2 : 2'd0;
          read_tag <= (ap_ar_valid && ax_ap_ar_ready) ? ap_ar_rtag :
              (rp_ar_valid && ax_rp_ar_ready) ? rp_ar_rtag : rd_ar_rtag;
          read_age <= 0;
          read_axi_age <= 0;
          read_ahead <= ars_in_stage - int'(axi_ar_fire);
          read_delivery <= 0;
        end
      end else begin
        read_age <= read_age + 1;
        if (read_on_axi) read_axi_age <= read_axi_age + 1;
        if (axi_ar_fire && read_ahead == 0 && !read_on_axi) begin
          read_on_axi <= 1'b1;
          read_id <= axi_arid;
        end
        if (axi_ar_fire && read_ahead != 0) read_ahead <= read_ahead - 1;
        if (axi_r_last_fire && read_on_axi && axi_rid == read_id) read_answered <= 1'b1;
        if (read_answered) read_delivery <= read_delivery + 1;
        if (read_answered && read_delivery == 1) read_on <= 1'b0;
        if (read_late_now) read_late <= 1'b1;
      end
    end
  end

  read_response_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      !read_on || read_age <= R_BOUND || read_late || read_late_now)
  else $error("read not delivered within %0d cycles of its AR", R_BOUND);

  read_delivered_to_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_on && read_answered && read_delivery == 1 |-> read_at_owner)
  else $error("last R beat of read tag %0d not delivered to requester %0d", read_tag, read_owner);

  // Take W only for the oldest burst still owed
  // The checker keeps the writers of the bursts whose address the port took
  // and whose last beat it has not, oldest first.
  logic [1:0] owed_writer[18];
  int owed_count;
  wire [2:0] writer_aw = {
    rp_aw_valid && ax_rp_aw_ready, ap_aw_valid && ax_ap_aw_ready, jw_aw_valid && ax_jw_aw_ready
  };
  wire owed_push = |writer_aw;
  wire owed_pop = |writer_last;
  wire [2:0] writer_w_ready = {ax_rp_w_ready, ax_ap_w_ready, ax_jw_w_ready};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_count <= 0;
      for (int entry = 0; entry < 18; entry++) owed_writer[entry] <= 2'd0;
    end else begin
      owed_count <= owed_count + int'(owed_push) - int'(owed_pop);
      for (int entry = 0; entry < 18; entry++) begin
        if (owed_push && owed_count - int'(owed_pop) == entry)
          owed_writer[entry] <= writer_aw[1] ? 2'd1 : writer_aw[2] ? 2'd2 : 2'd0;
        else if (owed_pop && entry < 17) owed_writer[entry] <= owed_writer[entry+1];
      end
    end
  end

  jw_w_for_oldest_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      writer_w_ready[0] |-> owed_count != 0 && owed_writer[0] == 2'd0)
  else $error("journal W taken while it owes no oldest burst");

  ap_w_for_oldest_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      writer_w_ready[1] |-> owed_count != 0 && owed_writer[0] == 2'd1)
  else $error("L2P W taken while it owes no oldest burst");

  rp_w_for_oldest_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      writer_w_ready[2] |-> owed_count != 0 && owed_writer[0] == 2'd2)
  else $error("replay W taken while it owes no oldest burst");

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind bza_axi_port bza_axi_port_chk u_axi_port_chk (.*);
