// Mover entry proof harness

module bza_gc_move_formal (
    clk,
    rst_n,
    cr_frozen,
    cr_max_inflight,
    cr_copy_retry,
    sc_mv_valid,
    sc_mv_src,
    sc_mv_lpn,
    sc_mv_shard,
    sc_mv_slot,
    grant_valid,
    grant_ppa,
    fl_mv_ready,
    fl_mv_sent_valid,
    fl_mv_sent_tag,
    fl_mv_cpl_valid,
    fl_mv_cpl_tag,
    fl_mv_cpl_status,
    remap_req_ready,
    remap_rsp_valid,
    remap_rsp_tag,
    remap_rsp_result,
    tb_mv_ready,
    tb_mv_rsp_valid,
    tb_mv_rsp_ok,
    tb_mv_rsp_state,
    tb_mv_rsp_count
);

  `include "bza_gc_params.vh"
  `include "bza_gc_defs.vh"

  localparam integer INFLIGHT = 8;
  localparam integer IDX_W = 3;
  localparam integer SH = BZA_GC_SHARDS;
  localparam integer PPA_W = BZA_GC_PPA_W;
  localparam integer TAG_W = BZA_GC_RTAG_W;

  input logic clk;
  input logic rst_n;
  input logic cr_frozen;
  input logic [BZA_GC_INFLIGHT_W-1:0] cr_max_inflight;
  input logic [BZA_GC_RETRY_W-1:0] cr_copy_retry;
  input logic sc_mv_valid;
  input logic [PPA_W-1:0] sc_mv_src;
  input logic [BZA_GC_LPN_W-1:0] sc_mv_lpn;
  input logic [BZA_GC_SHARD_W-1:0] sc_mv_shard;
  input logic sc_mv_slot;
  input logic grant_valid;
  input logic [PPA_W-1:0] grant_ppa;
  input logic fl_mv_ready;
  input logic fl_mv_sent_valid;
  input logic [TAG_W-1:0] fl_mv_sent_tag;
  input logic fl_mv_cpl_valid;
  input logic [TAG_W-1:0] fl_mv_cpl_tag;
  input logic [BZA_GC_FSTAT_W-1:0] fl_mv_cpl_status;
  input logic [SH-1:0] remap_req_ready;
  input logic [SH-1:0] remap_rsp_valid;
  input logic [SH*TAG_W-1:0] remap_rsp_tag;
  input logic [SH*2-1:0] remap_rsp_result;
  input logic tb_mv_ready;
  input logic tb_mv_rsp_valid;
  input logic tb_mv_rsp_ok;
  input logic [BZA_GC_STATE_W-1:0] tb_mv_rsp_state;
  input logic [BZA_GC_CNT_W-1:0] tb_mv_rsp_count;

  wire mv_sc_ready;
  wire grant_ready;
  wire mv_fl_valid;
  wire [TAG_W-1:0] mv_fl_tag;
  wire [PPA_W-1:0] mv_fl_src;
  wire [PPA_W-1:0] mv_fl_dst;
  wire mv_fl_cpl_ready;
  wire [SH-1:0] remap_req_valid;
  wire [SH*TAG_W-1:0] remap_req_tag;
  wire [SH*BZA_GC_LPN_W-1:0] remap_req_lpn;
  wire [SH*PPA_W-1:0] remap_req_src_ppa;
  wire [SH*PPA_W-1:0] remap_req_dst_ppa;
  wire [SH-1:0] remap_rsp_ready;
  wire mv_tb_valid;
  wire [BZA_GC_OP_W-1:0] mv_tb_op;
  wire [BZA_GC_SB_W-1:0] mv_tb_sb;
  wire [BZA_GC_STATE_W-1:0] mv_tb_state;
  wire [7:0] mv_tb_expect;
  wire [BZA_GC_ARG_W-1:0] mv_tb_arg;
  wire mv_alloc_valid;
  wire mv_alloc_slot;
  wire mv_free_valid;
  wire mv_free_slot;
  wire mv_landed_valid;
  wire mv_landed_slot;
  wire [BZA_GC_INFLIGHT_W-1:0] mv_in_use;
  wire mv_err_valid;
  wire [BZA_GC_ERR_W-1:0] mv_err_code;
  wire [BZA_GC_INFO_W-1:0] mv_err_info;
  wire mv_evt_copy;
  wire mv_evt_landed;
  wire mv_evt_dropped;
  wire mv_evt_remap_error;
  wire mv_evt_program_fail;
  wire mv_evt_read_fail;

  bza_gc_move #(
      .INFLIGHT(INFLIGHT)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .cr_frozen(cr_frozen),
      .cr_max_inflight(cr_max_inflight),
      .cr_copy_retry(cr_copy_retry),
      .sc_mv_valid(sc_mv_valid),
      .sc_mv_src(sc_mv_src),
      .sc_mv_lpn(sc_mv_lpn),
      .sc_mv_shard(sc_mv_shard),
      .sc_mv_slot(sc_mv_slot),
      .grant_valid(grant_valid),
      .grant_ppa(grant_ppa),
      .fl_mv_ready(fl_mv_ready),
      .fl_mv_sent_valid(fl_mv_sent_valid),
      .fl_mv_sent_tag(fl_mv_sent_tag),
      .fl_mv_cpl_valid(fl_mv_cpl_valid),
      .fl_mv_cpl_tag(fl_mv_cpl_tag),
      .fl_mv_cpl_status(fl_mv_cpl_status),
      .remap_req_ready(remap_req_ready),
      .remap_rsp_valid(remap_rsp_valid),
      .remap_rsp_tag(remap_rsp_tag),
      .remap_rsp_result(remap_rsp_result),
      .tb_mv_ready(tb_mv_ready),
      .tb_mv_rsp_valid(tb_mv_rsp_valid),
      .tb_mv_rsp_ok(tb_mv_rsp_ok),
      .tb_mv_rsp_state(tb_mv_rsp_state),
      .tb_mv_rsp_count(tb_mv_rsp_count),
      .mv_sc_ready(mv_sc_ready),
      .grant_ready(grant_ready),
      .mv_fl_valid(mv_fl_valid),
      .mv_fl_tag(mv_fl_tag),
      .mv_fl_src(mv_fl_src),
      .mv_fl_dst(mv_fl_dst),
      .mv_fl_cpl_ready(mv_fl_cpl_ready),
      .remap_req_valid(remap_req_valid),
      .remap_req_tag(remap_req_tag),
      .remap_req_lpn(remap_req_lpn),
      .remap_req_src_ppa(remap_req_src_ppa),
      .remap_req_dst_ppa(remap_req_dst_ppa),
      .remap_rsp_ready(remap_rsp_ready),
      .mv_tb_valid(mv_tb_valid),
      .mv_tb_op(mv_tb_op),
      .mv_tb_sb(mv_tb_sb),
      .mv_tb_state(mv_tb_state),
      .mv_tb_expect(mv_tb_expect),
      .mv_tb_arg(mv_tb_arg),
      .mv_alloc_valid(mv_alloc_valid),
      .mv_alloc_slot(mv_alloc_slot),
      .mv_free_valid(mv_free_valid),
      .mv_free_slot(mv_free_slot),
      .mv_landed_valid(mv_landed_valid),
      .mv_landed_slot(mv_landed_slot),
      .mv_in_use(mv_in_use),
      .mv_err_valid(mv_err_valid),
      .mv_err_code(mv_err_code),
      .mv_err_info(mv_err_info),
      .mv_evt_copy(mv_evt_copy),
      .mv_evt_landed(mv_evt_landed),
      .mv_evt_dropped(mv_evt_dropped),
      .mv_evt_remap_error(mv_evt_remap_error),
      .mv_evt_program_fail(mv_evt_program_fail),
      .mv_evt_read_fail(mv_evt_read_fail)
  );

  // Start in reset
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // Neighbour rules
  // Two remap lanes carry traffic and the other two stay idle. The freeze
  // holds until reset, and inputs that wait hold their value.
  logic frozen_q;
  logic mu_waiting;
  logic grant_waiting;

  always @(posedge clk) begin
    if (!rst_n) begin
      frozen_q <= 1'b0;
      mu_waiting <= 1'b0;
      grant_waiting <= 1'b0;
    end else begin
      frozen_q <= cr_frozen;
      mu_waiting <= sc_mv_valid && !mv_sc_ready;
      grant_waiting <= grant_valid && !grant_ready;
    end
  end

  // Flash port command slice
  // The port holds up to two COPYs taken from the mover and reports each one
  // as it passes fcmd, in order and no earlier than the cycle after the take.
  logic [1:0] port_fill;
  logic [IDX_W-1:0] port_tag[2];

  wire copy_take = mv_fl_valid && fl_mv_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      port_fill <= 2'd0;
    end else begin
      case ({
        copy_take, fl_mv_sent_valid
      })
        2'b10: begin
          port_tag[port_fill[0]] <= mv_fl_tag[IDX_W-1:0];
          port_fill <= port_fill + 2'd1;
        end
        2'b01: begin
          port_tag[0] <= port_tag[1];
          port_fill <= port_fill - 2'd1;
        end
        2'b11: begin
          if (port_fill == 2'd1) port_tag[0] <= mv_fl_tag[IDX_W-1:0];
          else port_tag[0] <= port_tag[1];
          port_tag[1] <= mv_fl_tag[IDX_W-1:0];
        end
        default: ;
      endcase
    end
  end

  always @(*) begin
    if (!rst_n || port_fill == 2'd2) assume (!fl_mv_ready);
    if (!rst_n || port_fill == 2'd0) assume (!fl_mv_sent_valid);
    if (fl_mv_sent_valid) assume (fl_mv_sent_tag == TAG_W'(port_tag[0]));
`ifdef COVER
    // Send each COPY in the cycle after its take, which is all that the
    // covers need and keeps the cover tasks within the time limit
    if (rst_n && port_fill != 2'd0) assume (fl_mv_sent_valid);
`endif
  end

  // Completions and answers come only for commands and requests issued and
  // not yet answered, or carry a tag outside the table. The strays task
  // drops this rule, so any tag can come at any time. A stray tag that names
  // an entry waiting for exactly that event cannot be told from its own, but
  // one that names a COPY still in the flash port can.
  logic [INFLIGHT-1:0] copy_open;
  logic [2*INFLIGHT-1:0] remap_open;

  wire copy_done = fl_mv_cpl_valid && mv_fl_cpl_ready && fl_mv_cpl_tag < TAG_W'(INFLIGHT);

  always @(posedge clk) begin
    if (!rst_n) begin
      copy_open  <= '0;
      remap_open <= '0;
    end else begin
      if (copy_done) copy_open[fl_mv_cpl_tag[IDX_W-1:0]] <= 1'b0;
      if (fl_mv_sent_valid) copy_open[fl_mv_sent_tag[IDX_W-1:0]] <= 1'b1;
      for (int lane = 0; lane < 2; lane++) begin
        if (remap_rsp_valid[lane] && remap_rsp_ready[lane] &&
            remap_rsp_tag[lane*TAG_W+:TAG_W] < TAG_W'(INFLIGHT)) begin
          remap_open[lane*INFLIGHT+remap_rsp_tag[lane*TAG_W+:IDX_W]] <= 1'b0;
        end
        if (remap_req_valid[lane] && remap_req_ready[lane]) begin
          remap_open[lane*INFLIGHT+remap_req_tag[lane*TAG_W+:IDX_W]] <= 1'b1;
        end
      end
    end
  end

`ifndef STRAYS
  always @(*) begin
    if (fl_mv_cpl_valid && fl_mv_cpl_tag < TAG_W'(INFLIGHT)) begin
      assume (copy_open[fl_mv_cpl_tag[IDX_W-1:0]]);
    end
    for (int lane = 0; lane < 2; lane++) begin
      if (remap_rsp_valid[lane] && remap_rsp_tag[lane*TAG_W+:TAG_W] < TAG_W'(INFLIGHT)) begin
        assume (remap_open[lane*INFLIGHT+remap_rsp_tag[lane*TAG_W+:IDX_W]]);
      end
    end
  end
`endif

  // Judge every completion and answer as it arrives
  // The verdict is kept beside the queue slot that the event takes, and the
  // mover must act on the event exactly when the verdict says it is its own.
  logic cpl_verdict[2];
  logic ans_verdict[2][2];

  always @(posedge clk) begin
    if (fl_mv_cpl_valid && mv_fl_cpl_ready) begin
      cpl_verdict[u_dut.u_cpl_queue.wr_ptr] <= fl_mv_cpl_tag < TAG_W'(INFLIGHT) &&
          copy_open[fl_mv_cpl_tag[IDX_W-1:0]];
    end
    for (int lane = 0; lane < 2; lane++) begin
      if (remap_rsp_valid[lane] && remap_rsp_ready[lane]) begin
        ans_verdict[lane][lane == 0 ? u_dut.g_lane[0].u_ans_queue.wr_ptr :
                                      u_dut.g_lane[1].u_ans_queue.wr_ptr] <=
            remap_rsp_tag[lane*TAG_W+:TAG_W] < TAG_W'(INFLIGHT) &&
            remap_open[lane*INFLIGHT+remap_rsp_tag[lane*TAG_W+:IDX_W]];
      end
    end
  end

  always @(*) begin
    if (rst_n && started) begin
      if (u_dut.pick[0]) assert (u_dut.cpl_known == cpl_verdict[u_dut.u_cpl_queue.g_flops.rd_ptr]);
      if (u_dut.pick[1]) begin
        assert (u_dut.answer_known[0] ==
                ans_verdict[0][u_dut.g_lane[0].u_ans_queue.g_flops.rd_ptr]);
      end
      if (u_dut.pick[2]) begin
        assert (u_dut.answer_known[1] ==
                ans_verdict[1][u_dut.g_lane[1].u_ans_queue.g_flops.rd_ptr]);
      end
    end
  end

  always @(*) begin
    if (rst_n && frozen_q) assume (cr_frozen);
    if (rst_n && mu_waiting) assume (sc_mv_valid);
    if (rst_n && grant_waiting) assume (grant_valid);
    assume (!sc_mv_shard[1]);
    assume (remap_rsp_valid[3:2] == 2'b00);
    assume (cr_max_inflight != '0);
`ifdef COVER
`ifdef STRAYS
    // Keep one entry and no freeze, which is all that the stray covers need
    assume (cr_max_inflight == BZA_GC_INFLIGHT_W'(1));
    assume (!cr_frozen);
`endif
`ifdef REMAP
    // Keep one entry, which is all that the retry and freeze covers need
    assume (cr_max_inflight == BZA_GC_INFLIGHT_W'(1));
`endif
`endif
  end

  // Own record of the entries in use
  logic [INFLIGHT-1:0] held;

  wire alloc = u_dut.alloc;
  wire [IDX_W-1:0] alloc_index = u_dut.free_head;
  wire release_entry = u_dut.e1_free;
  wire [IDX_W-1:0] release_index = u_dut.e1_index;

  always @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      if (release_entry) held[release_index] <= 1'b0;
      if (alloc) held[alloc_index] <= 1'b1;
    end
  end

  function automatic [3:0] count_held(input [INFLIGHT-1:0] bits);
    count_held = '0;
    for (int entry = 0; entry < INFLIGHT; entry++) count_held = count_held + 4'(bits[entry]);
  endfunction

  // Entries are issued once and freed once
  always @(*) begin
    if (rst_n && started) begin
      if (alloc) assert (!u_dut.init_busy && !held[alloc_index]);
      if (release_entry) assert (held[release_index]);
      if (alloc && release_entry) assert (alloc_index != release_index);
      if (mv_fl_valid) assert (mv_fl_tag < TAG_W'(INFLIGHT) && held[mv_fl_tag[IDX_W-1:0]]);
      assert (u_dut.in_use == count_held(held));
      if (!u_dut.init_busy) assert (u_dut.free_count + u_dut.in_use == INFLIGHT);
    end
  end

  // Helper invariants for induction
  // Every entry in use sits in exactly one place for its state: an entry
  // waiting for a destination in the destination queue or the copy stage, a
  // copying entry in the COPY register, in the flash port, among the open
  // copies, in the completion queue or in the event stage, and a remapping
  // entry in its lane's request queue, among its open requests, in its
  // answer queue or in the event stage. Every free entry sits once in the
  // free list.
  localparam [1:0] ENT_FREE = 2'd0;
  localparam [1:0] ENT_WAIT_DEST = 2'd1;
  localparam [1:0] ENT_COPYING = 2'd2;
  localparam [1:0] ENT_REMAPPING = 2'd3;

  // Shadow of each entry's state, from the mover's own events
  logic [1:0] ent_state[INFLIGHT];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int entry = 0; entry < INFLIGHT; entry++) ent_state[entry] <= ENT_FREE;
    end else begin
      if (u_dut.alloc) ent_state[u_dut.free_head] <= ENT_WAIT_DEST;
      if (u_dut.grant_take) ent_state[u_dut.cp_index] <= ENT_COPYING;
      if (u_dut.e1_push_req) ent_state[u_dut.e1_index] <= ENT_REMAPPING;
      if (u_dut.e1_retry) ent_state[u_dut.e1_index] <= ENT_WAIT_DEST;
      if (u_dut.e1_free) ent_state[u_dut.e1_index] <= ENT_FREE;
    end
  end

  function automatic [3:0] in_free_list(input int entry);
    in_free_list = '0;
    for (int slot = 0; slot < INFLIGHT; slot++) begin
      if (slot < u_dut.u_free_list.fill &&
          u_dut.u_free_list.g_flops.mem[3'(u_dut.u_free_list.g_flops.rd_ptr + slot)] == 3'(entry)) begin
        in_free_list = in_free_list + 1'b1;
      end
    end
  endfunction

  function automatic [3:0] in_dest_queue(input int entry);
    in_dest_queue = '0;
    for (int slot = 0; slot < INFLIGHT; slot++) begin
      if (slot < u_dut.u_dest_queue.fill &&
          u_dut.u_dest_queue.g_flops.mem[3'(u_dut.u_dest_queue.g_flops.rd_ptr + slot)] == 3'(entry)) begin
        in_dest_queue = in_dest_queue + 1'b1;
      end
    end
  endfunction

  function automatic [1:0] in_cpl_queue(input int entry);
    in_cpl_queue = '0;
    for (int slot = 0; slot < 2; slot++) begin
      if (slot < u_dut.u_cpl_queue.fill &&
          {u_dut.u_cpl_queue.g_flops.mem[1'(u_dut.u_cpl_queue.g_flops.rd_ptr + slot)][12], u_dut.u_cpl_queue.g_flops.mem[1'(u_dut.u_cpl_queue.g_flops.rd_ptr + slot)][9:2]} == {1'b1, 8'(entry)}) begin
        in_cpl_queue = in_cpl_queue + 1'b1;
      end
    end
  endfunction

  function automatic [1:0] in_ans_queue(input int lane, input int entry);
    in_ans_queue = '0;
    for (int slot = 0; slot < 2; slot++) begin
      if (lane == 0 && slot < u_dut.g_lane[0].u_ans_queue.fill &&
          u_dut.g_lane[0].u_ans_queue.g_flops.mem[1'(u_dut.g_lane[0].u_ans_queue.g_flops.rd_ptr + slot)][10:2] == {1'b1, 8'(entry)}) begin
        in_ans_queue = in_ans_queue + 1'b1;
      end
      if (lane == 1 && slot < u_dut.g_lane[1].u_ans_queue.fill &&
          u_dut.g_lane[1].u_ans_queue.g_flops.mem[1'(u_dut.g_lane[1].u_ans_queue.g_flops.rd_ptr + slot)][10:2] == {1'b1, 8'(entry)}) begin
        in_ans_queue = in_ans_queue + 1'b1;
      end
    end
  endfunction

  function automatic [2:0] in_req_queue(input int lane, input int entry);
    in_req_queue = '0;
    for (int slot = 0; slot < 4; slot++) begin
      if (lane == 0 && slot < u_dut.g_lane[0].u_req_queue.fill &&
          u_dut.g_lane[0].u_req_queue.g_flops.mem[2'(u_dut.g_lane[0].u_req_queue.g_flops.rd_ptr + slot)][103:96] == 8'(entry)) begin
        in_req_queue = in_req_queue + 1'b1;
      end
      if (lane == 1 && slot < u_dut.g_lane[1].u_req_queue.fill &&
          u_dut.g_lane[1].u_req_queue.g_flops.mem[2'(u_dut.g_lane[1].u_req_queue.g_flops.rd_ptr + slot)][103:96] == 8'(entry)) begin
        in_req_queue = in_req_queue + 1'b1;
      end
    end
  endfunction

  // Events dropped at the freeze leave their entries nowhere, which is
  // allowed because nothing is acted on once frozen.
  wire in_copy_stage = u_dut.cp_read || u_dut.cp_valid;
  logic [3:0] copies;
  logic [3:0] remaps;
  wire e1_here = u_dut.e1_valid && u_dut.e1_known;

  // The covers need none of the induction helpers, so the cover tasks leave them out.
`ifndef COVER
  always @(*) begin
    if (rst_n && started) begin
      // Queue pointers
      assert (u_dut.u_free_list.fill <= 4'd8);
      assert (u_dut.u_free_list.wr_ptr == 3'(u_dut.u_free_list.g_flops.rd_ptr + u_dut.u_free_list.fill));
      assert (u_dut.u_dest_queue.fill <= 4'd8);
      assert (u_dut.u_dest_queue.wr_ptr == 3'(u_dut.u_dest_queue.g_flops.rd_ptr + u_dut.u_dest_queue.fill));
      assert (u_dut.u_cpl_queue.fill <= 2'd2);
      assert (u_dut.u_cpl_queue.wr_ptr == 1'(u_dut.u_cpl_queue.g_flops.rd_ptr + u_dut.u_cpl_queue.fill));
      assert (u_dut.g_lane[0].u_ans_queue.fill <= 2'd2);
      assert (u_dut.g_lane[0].u_ans_queue.wr_ptr == 1'(u_dut.g_lane[0].u_ans_queue.g_flops.rd_ptr + u_dut.g_lane[0].u_ans_queue.fill));
      assert (u_dut.g_lane[1].u_ans_queue.fill <= 2'd2);
      assert (u_dut.g_lane[1].u_ans_queue.wr_ptr == 1'(u_dut.g_lane[1].u_ans_queue.g_flops.rd_ptr + u_dut.g_lane[1].u_ans_queue.fill));
      assert (u_dut.g_lane[2].u_ans_queue.fill == 2'd0 && u_dut.g_lane[3].u_ans_queue.fill == 2'd0);
      assert (u_dut.g_lane[0].u_req_queue.fill <= 3'd4);
      assert (u_dut.g_lane[0].u_req_queue.wr_ptr == 2'(u_dut.g_lane[0].u_req_queue.g_flops.rd_ptr + u_dut.g_lane[0].u_req_queue.fill));
      assert (u_dut.g_lane[1].u_req_queue.fill <= 3'd4);
      assert (u_dut.g_lane[1].u_req_queue.wr_ptr == 2'(u_dut.g_lane[1].u_req_queue.g_flops.rd_ptr + u_dut.g_lane[1].u_req_queue.fill));
      assert (u_dut.g_lane[2].u_req_queue.fill == 3'd0 && u_dut.g_lane[3].u_req_queue.fill == 3'd0);
      assert (u_dut.tbq_count <= 3'd4);
      assert (port_fill <= 2'd2);
`ifndef STRAYS
      if (u_dut.e1_valid && u_dut.e1_tag < 8'(INFLIGHT)) assert (u_dut.e1_known);
      for (int slot = 0; slot < 2; slot++) begin
        if (slot < u_dut.u_cpl_queue.fill &&
            u_dut.u_cpl_queue.g_flops.mem[1'(u_dut.u_cpl_queue.g_flops.rd_ptr + slot)][9:2] < 8'(INFLIGHT)) begin
          assert (u_dut.u_cpl_queue.g_flops.mem[1'(u_dut.u_cpl_queue.g_flops.rd_ptr + slot)][12]);
        end
        if (slot < u_dut.g_lane[0].u_ans_queue.fill &&
            u_dut.g_lane[0].u_ans_queue.g_flops.mem[1'(u_dut.g_lane[0].u_ans_queue.g_flops.rd_ptr + slot)][9:2] < 8'(INFLIGHT)) begin
          assert (u_dut.g_lane[0].u_ans_queue.g_flops.mem[1'(u_dut.g_lane[0].u_ans_queue.g_flops.rd_ptr + slot)][10]);
        end
        if (slot < u_dut.g_lane[1].u_ans_queue.fill &&
            u_dut.g_lane[1].u_ans_queue.g_flops.mem[1'(u_dut.g_lane[1].u_ans_queue.g_flops.rd_ptr + slot)][9:2] < 8'(INFLIGHT)) begin
          assert (u_dut.g_lane[1].u_ans_queue.g_flops.mem[1'(u_dut.g_lane[1].u_ans_queue.g_flops.rd_ptr + slot)][10]);
        end
      end
`endif
      if (u_dut.e1_valid && u_dut.e1_known) assert (u_dut.e1_tag < 8'(INFLIGHT));

      // Verdicts in the queues
      for (int slot = 0; slot < 2; slot++) begin
        if (slot < u_dut.u_cpl_queue.fill) begin
          assert (u_dut.u_cpl_queue.g_flops.mem[1'(u_dut.u_cpl_queue.g_flops.rd_ptr + slot)][12] ==
                  cpl_verdict[1'(u_dut.u_cpl_queue.g_flops.rd_ptr + slot)]);
          if (u_dut.u_cpl_queue.g_flops.mem[1'(u_dut.u_cpl_queue.g_flops.rd_ptr + slot)][12]) begin
            assert (u_dut.u_cpl_queue.g_flops.mem[1'(u_dut.u_cpl_queue.g_flops.rd_ptr + slot)][9:2] < 8'(INFLIGHT));
            assert (u_dut.u_cpl_queue.g_flops.mem[1'(u_dut.u_cpl_queue.g_flops.rd_ptr + slot)][11:10] ==
                    u_dut.ent_shard[u_dut.u_cpl_queue.g_flops.mem[1'(u_dut.u_cpl_queue.g_flops.rd_ptr + slot)][4:2]]);
          end
        end
        if (slot < u_dut.g_lane[0].u_ans_queue.fill) begin
          assert (u_dut.g_lane[0].u_ans_queue.g_flops.mem[1'(u_dut.g_lane[0].u_ans_queue.g_flops.rd_ptr + slot)][10] ==
                  ans_verdict[0][1'(u_dut.g_lane[0].u_ans_queue.g_flops.rd_ptr + slot)]);
          if (u_dut.g_lane[0].u_ans_queue.g_flops.mem[1'(u_dut.g_lane[0].u_ans_queue.g_flops.rd_ptr + slot)][10]) begin
            assert (u_dut.g_lane[0].u_ans_queue.g_flops.mem[1'(u_dut.g_lane[0].u_ans_queue.g_flops.rd_ptr + slot)][9:2] < 8'(INFLIGHT));
          end
        end
        if (slot < u_dut.g_lane[1].u_ans_queue.fill) begin
          assert (u_dut.g_lane[1].u_ans_queue.g_flops.mem[1'(u_dut.g_lane[1].u_ans_queue.g_flops.rd_ptr + slot)][10] ==
                  ans_verdict[1][1'(u_dut.g_lane[1].u_ans_queue.g_flops.rd_ptr + slot)]);
          if (u_dut.g_lane[1].u_ans_queue.g_flops.mem[1'(u_dut.g_lane[1].u_ans_queue.g_flops.rd_ptr + slot)][10]) begin
            assert (u_dut.g_lane[1].u_ans_queue.g_flops.mem[1'(u_dut.g_lane[1].u_ans_queue.g_flops.rd_ptr + slot)][9:2] < 8'(INFLIGHT));
          end
        end
      end
      if (u_dut.e1_valid && !u_dut.e1_is_cpl) assert (u_dut.e1_lane[1] == 1'b0);
      if (u_dut.e1_push_req)
        assert (e1_here && u_dut.e1_is_cpl && u_dut.e1_status == BZA_GC_FST_PASS);

      for (int slot = 0; slot < 4; slot++) begin
        if (slot < u_dut.g_lane[0].u_req_queue.fill) begin
          assert (u_dut.g_lane[0].u_req_queue.g_flops.mem[2'(u_dut.g_lane[0].u_req_queue.g_flops.rd_ptr + slot)][103:96] < 8'(INFLIGHT));
        end
        if (slot < u_dut.g_lane[1].u_req_queue.fill) begin
          assert (u_dut.g_lane[1].u_req_queue.g_flops.mem[2'(u_dut.g_lane[1].u_req_queue.g_flops.rd_ptr + slot)][103:96] < 8'(INFLIGHT));
        end
      end

      // Filling after reset
      if (u_dut.init_busy) begin
        assert (held == '0 && u_dut.in_use == '0 && !(u_dut.e1_valid && u_dut.e1_known) && !in_copy_stage &&
                !u_dut.out_valid && u_dut.u_dest_queue.fill == '0 && port_fill == '0 && copy_open == '0 &&
                remap_open == '0);
        assert (u_dut.u_free_list.g_flops.rd_ptr == '0 &&
                u_dut.u_free_list.fill == {1'b0, u_dut.init_index[IDX_W-1:0]} &&
                u_dut.init_index < 4'd8);
        for (int slot = 0; slot < INFLIGHT; slot++) begin
          if (slot < u_dut.init_index) assert (u_dut.u_free_list.g_flops.mem[slot] == 3'(slot));
        end
        assert (u_dut.u_cpl_queue.fill == '0 || !u_dut.u_cpl_queue.g_flops.mem[u_dut.u_cpl_queue.g_flops.rd_ptr][12]);
      end

      // One place per entry
      for (int entry = 0; entry < INFLIGHT; entry++) begin
        assert (held[entry] == (ent_state[entry] != ENT_FREE));
        if (!u_dut.init_busy) begin
          assert (in_free_list(entry) == 4'(!held[entry]));
        end
        assert (5'(in_dest_queue(
            entry
        )) + 5'(in_copy_stage && u_dut.cp_index == 3'(entry)) ==
            5'(ent_state[entry] == ENT_WAIT_DEST));
        copies = 4'(u_dut.out_valid && u_dut.out_tag == 8'(entry)) +
            4'(port_fill >= 2'd1 && port_tag[0] == 3'(entry)) +
            4'(port_fill == 2'd2 && port_tag[1] == 3'(entry)) + 4'(copy_open[entry]) +
            4'(in_cpl_queue(entry)) + 4'(e1_here && u_dut.e1_is_cpl && u_dut.e1_tag == 8'(entry));
        if (ent_state[entry] == ENT_COPYING) begin
          assert (copies == 4'd1 || (frozen_q && copies == 4'd0));
        end else begin
          assert (copies == 4'd0);
        end
        for (int lane = 0; lane < 2; lane++) begin
          remaps = 4'(remap_open[lane*INFLIGHT+entry]) + 4'(in_req_queue(lane, entry)) +
              4'(in_ans_queue(lane, entry)) + 4'(e1_here && !u_dut.e1_is_cpl && u_dut.e1_lane ==
                                                 2'(lane) && u_dut.e1_tag == 8'(entry));
          if (ent_state[entry] == ENT_REMAPPING && u_dut.ent_shard[entry] == 2'(lane)) begin
            assert (remaps == 4'd1 || (frozen_q && remaps == 4'd0));
          end else begin
            assert (remaps == 4'd0);
          end
        end
        if (ent_state[entry] != ENT_FREE) assert (!u_dut.ent_shard[entry][1]);
        assert (u_dut.cpl_due[entry] == copy_open[entry]);
        assert (u_dut.ans_due[entry] == (remap_open[entry] || remap_open[INFLIGHT+entry]));
      end
    end
  end
`endif

  // Start nothing while frozen
  // A valid that rises, or a new request behind a transfer, must come from a
  // cycle that was not frozen.
  logic frozen_d1;
  logic copy_hold_d1;
  logic [SH-1:0] remap_hold_d1;

  always @(posedge clk) begin
    if (!rst_n) begin
      frozen_d1 <= 1'b0;
      copy_hold_d1 <= 1'b0;
      remap_hold_d1 <= '0;
    end else begin
      frozen_d1 <= cr_frozen;
      copy_hold_d1 <= mv_fl_valid && !fl_mv_ready;
      remap_hold_d1 <= remap_req_valid & ~remap_req_ready;
    end
  end

  always @(*) begin
    if (rst_n && started) begin
      assert (!(frozen_d1 && mv_fl_valid && !copy_hold_d1));
      assert (!(frozen_d1 && (remap_req_valid & ~remap_hold_d1) != '0));
    end
  end

  // Reach a full table, a retry and a reuse of a freed entry
  logic reused;

  always @(posedge clk) begin
    if (!rst_n) reused <= 1'b0;
    else if (alloc && u_dut.free_count == 4'd1 && held != '0) reused <= 1'b1;
  end

  always @(*) begin
    if (rst_n && started) begin
`ifdef STRAYS
      cover (u_dut.pick[0] && !u_dut.cpl_known && ent_state[u_dut.cpl_index] == ENT_COPYING);
      cover (fl_mv_cpl_valid && mv_fl_cpl_ready && !u_dut.cpl_in_known && port_fill != 2'd0 &&
             fl_mv_cpl_tag == 8'(port_tag[0]));
      cover (u_dut.pick[1] && !u_dut.answer_known[0] &&
             ent_state[u_dut.g_answer[0].ans_index] == ENT_REMAPPING &&
             u_dut.ent_shard[u_dut.g_answer[0].ans_index] == 2'd0);
`elsif REMAP
      cover (u_dut.e1_retry);
      cover (cr_frozen && remap_req_valid[0]);
`else
      cover (held == '1);
      cover (reused && mv_fl_valid);
`endif
    end
  end

endmodule
