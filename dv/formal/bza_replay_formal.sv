// Replay stop proof harness

module bza_replay_formal (
    clk,
    rst_n,
    cr_replay_start,
    cr_head_off,
    cr_head_seq,
    pw_taken,
    ax_rp_ar_ready,
    ax_rp_r_valid,
    ax_rp_r_data,
    ax_rp_r_resp,
    ax_rp_r_last,
    ax_rp_r_rtag,
    ax_rp_aw_ready,
    ax_rp_w_ready,
    ax_rp_b_valid,
    ax_rp_b_resp,
    ra_rp_rel_ready
);

  `include "bza_params.vh"
  `include "bza_defs.vh"

  parameter integer ACCEPT_BOUND = 2;
  parameter integer RESPONSE_BOUND = 4;

  // Take the memory port bounds from its proof
  localparam integer AW_BOUND = 2 * ACCEPT_BOUND - 1;
  localparam integer W_BOUND = 2 * ACCEPT_BOUND;
  localparam integer AR_BOUND = 3 * ACCEPT_BOUND - 1;
  localparam integer B_BOUND = 2 * ACCEPT_BOUND + RESPONSE_BOUND - 1;
  localparam integer R_BOUND = 2 * ACCEPT_BOUND + RESPONSE_BOUND;

  localparam integer CNT_W = 6;
  localparam integer AGE_W = 12;
  localparam integer TAGS = 16;
  localparam integer WRITES = 16;
  localparam [BZA_RTAG_W-1:0] RTAG_TABLE = 4'd8;

  input logic clk;
  input logic rst_n;
  input logic cr_replay_start;
  input logic [BZA_RING_OFF_W-1:0] cr_head_off;
  input logic [BZA_SEQ_W-1:0] cr_head_seq;
  input logic pw_taken;
  input logic ax_rp_ar_ready;
  input logic ax_rp_r_valid;
  input logic [BZA_AXI_DATA_W-1:0] ax_rp_r_data;
  input logic [1:0] ax_rp_r_resp;
  input logic ax_rp_r_last;
  input logic [BZA_RTAG_W-1:0] ax_rp_r_rtag;
  input logic ax_rp_aw_ready;
  input logic ax_rp_w_ready;
  input logic ax_rp_b_valid;
  input logic [1:0] ax_rp_b_resp;
  input logic ra_rp_rel_ready;

  wire rp_ar_valid;
  wire [BZA_AXI_ADDR_W-1:0] rp_ar_addr;
  wire [BZA_AXI_LEN_W-1:0] rp_ar_len;
  wire [BZA_RTAG_W-1:0] rp_ar_rtag;
  wire rp_aw_valid;
  wire [BZA_AXI_ADDR_W-1:0] rp_aw_addr;
  wire [BZA_AXI_LEN_W-1:0] rp_aw_len;
  wire rp_w_valid;
  wire [BZA_AXI_DATA_W-1:0] rp_w_data;
  wire [BZA_AXI_STRB_W-1:0] rp_w_strb;
  wire rp_w_last;
  wire rp_rel_valid;
  wire [BZA_PPA_W-1:0] rp_rel_ppa;
  wire [2:0] rp_rel_reason;
  wire [BZA_SEQ_W-1:0] rp_rel_seq;
  wire rp_busy;
  wire rp_done;
  wire rp_quiesced;
  wire [3:0] rp_stop_reason;
  wire [BZA_RING_OFF_W-1:0] rp_stop_off;
  wire [BZA_SEQ_W-1:0] rp_stop_seq;
  wire rp_init_valid;
  wire rp_cnt_replayed;
  wire rp_stop_valid;
  wire rp_fatal;
  wire rp_err_axi;

  bza_replay u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .cr_replay_start(cr_replay_start),
      .cr_jnl_base('0),
      .cr_l2p_base('0),
      .cr_head_off(cr_head_off),
      .cr_head_seq(cr_head_seq),
      .pw_taken(pw_taken),
      .rp_ar_valid(rp_ar_valid),
      .ax_rp_ar_ready(ax_rp_ar_ready),
      .rp_ar_addr(rp_ar_addr),
      .rp_ar_len(rp_ar_len),
      .rp_ar_rtag(rp_ar_rtag),
      .ax_rp_r_valid(ax_rp_r_valid),
      .ax_rp_r_data(ax_rp_r_data),
      .ax_rp_r_resp(ax_rp_r_resp),
      .ax_rp_r_last(ax_rp_r_last),
      .ax_rp_r_rtag(ax_rp_r_rtag),
      .rp_aw_valid(rp_aw_valid),
      .ax_rp_aw_ready(ax_rp_aw_ready),
      .rp_aw_addr(rp_aw_addr),
      .rp_aw_len(rp_aw_len),
      .rp_w_valid(rp_w_valid),
      .ax_rp_w_ready(ax_rp_w_ready),
      .rp_w_data(rp_w_data),
      .rp_w_strb(rp_w_strb),
      .rp_w_last(rp_w_last),
      .ax_rp_b_valid(ax_rp_b_valid),
      .ax_rp_b_resp(ax_rp_b_resp),
      .rp_rel_valid(rp_rel_valid),
      .ra_rp_rel_ready(ra_rp_rel_ready),
      .rp_rel_ppa(rp_rel_ppa),
      .rp_rel_reason(rp_rel_reason),
      .rp_rel_seq(rp_rel_seq),
      .rp_busy(rp_busy),
      .rp_done(rp_done),
      .rp_quiesced(rp_quiesced),
      .rp_stop_reason(rp_stop_reason),
      .rp_stop_off(rp_stop_off),
      .rp_stop_seq(rp_stop_seq),
      .rp_init_valid(rp_init_valid),
      .rp_cnt_replayed(rp_cnt_replayed),
      .rp_stop_valid(rp_stop_valid),
      .rp_fatal(rp_fatal),
      .rp_err_axi(rp_err_axi)
  );

  // Start in reset
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // Keep the take once it is made
  logic taken_d1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) taken_d1 <= 1'b0;
    else taken_d1 <= pw_taken;
  end

  always @(*) begin
    if (rst_n && taken_d1) assume (pw_taken);
  end

  // Name the handshakes
  wire ar_fire = rp_ar_valid && ax_rp_ar_ready;
  wire aw_fire = rp_aw_valid && ax_rp_aw_ready;
  wire w_fire = rp_w_valid && ax_rp_w_ready;
  wire wl_fire = w_fire && rp_w_last;
  wire r_last = ax_rp_r_valid && ax_rp_r_last;

  // Count request waits
  logic [CNT_W-1:0] ar_wait;
  logic [CNT_W-1:0] aw_wait;
  logic [CNT_W-1:0] w_wait;
  logic [CNT_W-1:0] owed;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_wait <= '0;
      aw_wait <= '0;
      w_wait  <= '0;
      owed    <= '0;
    end else begin
      ar_wait <= (rp_ar_valid && !ax_rp_ar_ready) ? ar_wait + 1'b1 : '0;
      aw_wait <= (rp_aw_valid && !ax_rp_aw_ready) ? aw_wait + 1'b1 : '0;
      w_wait  <= (rp_w_valid && !ax_rp_w_ready && owed != '0) ? w_wait + 1'b1 : '0;
      owed    <= owed + CNT_W'(aw_fire) - CNT_W'(wl_fire);
    end
  end

  // Track open reads by tag
  logic [TAGS-1:0] read_open;
  logic [CNT_W-1:0] read_age[TAGS];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_open <= '0;
      for (int tag = 0; tag < TAGS; tag++) read_age[tag] <= '0;
    end else begin
      for (int tag = 0; tag < TAGS; tag++) begin
        if (ar_fire && rp_ar_rtag == BZA_RTAG_W'(tag)) begin
          read_open[tag] <= 1'b1;
          read_age[tag]  <= '0;
        end else if (r_last && ax_rp_r_rtag == BZA_RTAG_W'(tag)) begin
          read_open[tag] <= 1'b0;
          read_age[tag]  <= '0;
        end else if (read_open[tag]) begin
          read_age[tag] <= read_age[tag] + 1'b1;
        end
      end
    end
  end

  // Track open writes in order
  // Replay writes carry one ID, so their responses come back in order.
  logic [CNT_W-1:0] write_count;
  logic [CNT_W-1:0] write_age[WRITES];
  wire b_take = ax_rp_b_valid && write_count != '0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_count <= '0;
      for (int entry = 0; entry < WRITES; entry++) write_age[entry] <= '0;
    end else begin
      write_count <= write_count + CNT_W'(wl_fire) - CNT_W'(b_take);
      for (int entry = 0; entry < WRITES; entry++) begin
        if (b_take) begin
          if (entry + 1 < WRITES && CNT_W'(entry + 1) < write_count)
            write_age[entry] <= write_age[entry+1] + 1'b1;
          else write_age[entry] <= '0;
        end else if (CNT_W'(entry) < write_count) begin
          write_age[entry] <= write_age[entry] + 1'b1;
        end else begin
          write_age[entry] <= '0;
        end
      end
    end
  end

  // Keep to the memory port bounds
  always @(*) begin
    if (rst_n) begin
      assume (ar_wait <= CNT_W'(AR_BOUND));
      assume (aw_wait <= CNT_W'(AW_BOUND));
      assume (w_wait <= CNT_W'(W_BOUND));
      assume (!ax_rp_w_ready || owed != '0);
      assume (!ax_rp_r_valid || read_open[ax_rp_r_rtag]);
      assume (!ax_rp_b_valid || write_count != '0);
      assume (write_count == '0 || write_age[0] <= CNT_W'(B_BOUND));
      for (int tag = 0; tag < TAGS; tag++) begin
        assume (!read_open[tag] || read_age[tag] <= CNT_W'(R_BOUND));
      end
    end
  end

  // Count the cycles from the take to the end of replay
  logic [AGE_W-1:0] walk_age;
  logic [AGE_W-1:0] finish_age;
  wire walking = u_dut.state == 2'd1;
  wire finishing = u_dut.state == 2'd2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_age   <= '0;
      finish_age <= '0;
    end else begin
      walk_age   <= (pw_taken && walking) ? walk_age + 1'b1 : '0;
      finish_age <= (pw_taken && finishing) ? finish_age + 1'b1 : '0;
    end
  end

  // Name the unit states
  localparam [4:0] S_IDLE = 5'd0;
  localparam [4:0] S_L2P_R = 5'd7;
  localparam [4:0] S_AW = 5'd9;
  localparam [4:0] S_W_LOAD = 5'd10;
  localparam [4:0] S_W_SEND = 5'd11;
  localparam [4:0] S_B = 5'd12;
  localparam integer RANK_W = 12;
  localparam integer BEAT_COST = W_BOUND + 2;
  localparam integer B_REST = B_BOUND + 3;
  localparam integer WALK_BOUND = AW_BOUND + 1 + BZA_GROUPS * BEAT_COST + B_REST;
  localparam integer ZERO_BEATS = 128;
  localparam integer FINISH_BOUND = AW_BOUND + 1 + ZERO_BEATS * (W_BOUND + 1) + B_BOUND + 2;
  localparam integer QUIESCE_BOUND = WALK_BOUND + FINISH_BOUND;

  wire [4:0] walk_state = u_dut.u_walk.state;
  wire walk_stop = u_dut.u_walk.wk_stop;
  wire idle = u_dut.state == 2'd0;
  wire table_in_stage = rp_ar_valid && rp_ar_rtag == RTAG_TABLE;
  wire fetch_in_stage = rp_ar_valid && rp_ar_rtag != RTAG_TABLE;
  wire walk_writing = walk_state == S_W_LOAD || walk_state == S_W_SEND;
  wire [RANK_W-1:0] beats_left = u_dut.u_walk.is_gc ? RANK_W'(1) :
      RANK_W'(u_dut.u_walk.groups_m1) - RANK_W'(u_dut.u_walk.group_index) + 1'b1;

  // Bound the cycles left in the walk
  logic [RANK_W-1:0] walk_rest;

  always @(*) begin
    if (walk_stop) begin
      walk_rest = 1;
    end else begin
      case (walk_state)
        S_L2P_R:
        walk_rest = table_in_stage ? RANK_W'(AR_BOUND - ar_wait + 1 + R_BOUND + 1 + 2) :
            RANK_W'(R_BOUND - read_age[RTAG_TABLE] + 1 + 2);
        S_AW: walk_rest = RANK_W'(AW_BOUND - aw_wait + 1) + beats_left * BEAT_COST + B_REST;
        S_W_LOAD: walk_rest = beats_left * BEAT_COST + B_REST;
        S_W_SEND: walk_rest = RANK_W'(W_BOUND - w_wait + 1) + (beats_left - 1'b1) * BEAT_COST + B_REST;
        S_B: walk_rest = RANK_W'(B_BOUND - write_age[0] + 3);
        default: walk_rest = 2;
      endcase
    end
  end

  // Bound the cycles left in the drain
  logic [RANK_W-1:0] youngest_age;
  logic [RANK_W-1:0] open_rest;
  logic [RANK_W-1:0] fetch_rest;
  logic [RANK_W-1:0] zero_rest;

  always @(*) begin
    youngest_age = '0;
    for (int entry = 0; entry < WRITES; entry++) begin
      if (CNT_W'(entry + 1) == write_count) youngest_age = RANK_W'(write_age[entry]);
    end
    open_rest = '0;
    for (int tag = 0; tag < 4; tag++) begin
      if (read_open[tag] && RANK_W'(R_BOUND - read_age[tag] + 1) > open_rest)
        open_rest = RANK_W'(R_BOUND - read_age[tag] + 1);
    end
    fetch_rest = open_rest;
    if (fetch_in_stage && RANK_W'(AR_BOUND - ar_wait + 1 + R_BOUND + 1) > fetch_rest)
      fetch_rest = RANK_W'(AR_BOUND - ar_wait + 1 + R_BOUND + 1);
    zero_rest = (u_dut.zero_aw_valid ? RANK_W'(AW_BOUND - aw_wait + 1) : '0);
    if (u_dut.zero_w_bursts != '0) begin
      zero_rest = zero_rest + (RANK_W'(u_dut.zero_w_bursts) * 16 - RANK_W'(u_dut.zero_w_beat)) *
          (W_BOUND + 1) - RANK_W'(w_wait) + RANK_W'(B_BOUND + 1);
    end else if (write_count != '0) begin
      zero_rest = zero_rest + RANK_W'(B_BOUND + 1) - youngest_age;
    end
  end

  // A held stop is reported a cycle after the ring reads drain
  wire stop_held = u_dut.stop_held;
  wire [RANK_W-1:0] finish_rest = stop_held ? fetch_rest + 2'd2 :
      ((zero_rest > fetch_rest) ? zero_rest : fetch_rest) + 1'b1;

  // Keep the zeroing bursts that still owe W beats
  // Each length is the one the W side will compute once the bursts ahead of
  // it are sent, which is what lets the induction trust the W beat count.
  localparam integer OFF_W = BZA_RING_OFF_W;
  localparam integer LEFT_W = BZA_RING_OFF_W + 1;

  function automatic logic [4:0] burst_length(input logic [OFF_W-1:0] offset,
                                              input logic [LEFT_W-1:0] left);
    logic [4:0] boundary;
    boundary = (offset[7:4] == 4'hF) ? 5'd16 - {1'b0, offset[3:0]} : 5'd16;
    burst_length = (left < LEFT_W'(boundary)) ? left[4:0] : boundary;
  endfunction

  logic [4:0] zero_length[8];
  logic [3:0] zero_queued;
  wire zero_load = u_dut.zero_load;
  wire zero_burst_done = u_dut.zero_w_fire && u_dut.zero_w_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zero_queued <= '0;
      for (int entry = 0; entry < 8; entry++) zero_length[entry] <= '0;
    end else begin
      zero_queued <= zero_queued + 4'(zero_load) - 4'(zero_burst_done);
      for (int entry = 0; entry < 8; entry++) begin
        if (zero_burst_done) zero_length[entry] <= (entry < 7) ? zero_length[entry+1] : '0;
        if (zero_load && 4'(entry) == zero_queued - 4'(zero_burst_done))
          zero_length[entry] <= u_dut.aw_burst;
      end
    end
  end

  logic [LEFT_W-1:0] zero_prefix[9];

  always @(*) begin
    zero_prefix[0] = '0;
    for (int entry = 0; entry < 8; entry++) begin
      zero_prefix[entry+1] = zero_prefix[entry] + ((4'(entry) < zero_queued) ?
          LEFT_W'(zero_length[entry]) : '0);
    end
  end

  // Count the whole stop
  logic [RANK_W-1:0] busy_age;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) busy_age <= '0;
    else busy_age <= (pw_taken && !idle) ? busy_age + 1'b1 : '0;
  end

  // Check the bound
  always @(*) begin
    if (rst_n && started) begin
      assert (32'(busy_age) <= QUIESCE_BOUND);
      if (pw_taken && idle && busy_age != '0) assert (rp_quiesced);
    end
  end

  // Relate the counters to the unit for induction
  always @(*) begin
    if (rst_n && started) begin
      assert (walk_age == '0 || pw_taken);
      assert (finish_age == '0 || pw_taken);
      assert (u_dut.state != 2'd3);
      assert (ar_wait == '0 || rp_ar_valid);
      assert (aw_wait == '0 || rp_aw_valid);
      assert (w_wait == '0 || (rp_w_valid && owed != '0));
      for (int tag = 0; tag < TAGS; tag++) begin
        assert (read_open[tag] || read_age[tag] == '0);
        if (tag >= 4 && tag != 8) assert (!read_open[tag]);
      end
      for (int slot = 0; slot < 4; slot++) begin
        assert (u_dut.u_fetch.slot_busy[slot] ==
            (read_open[slot] || (rp_ar_valid && rp_ar_rtag == BZA_RTAG_W'(slot))));
      end
      assert (!rp_ar_valid || rp_ar_rtag < 4 || rp_ar_rtag == RTAG_TABLE);
      assert (!(rp_ar_valid && read_open[rp_ar_rtag]));
      assert ((table_in_stage || read_open[RTAG_TABLE]) == (walking && walk_state == S_L2P_R));
      for (int entry = 0; entry < WRITES; entry++) begin
        if (CNT_W'(entry) >= write_count) assert (write_age[entry] == '0);
        if (entry + 1 < WRITES && CNT_W'(entry + 1) < write_count)
          assert (write_age[entry] >= write_age[entry+1]);
      end
      assert (write_count <= CNT_W'(9));
      assert (zero_queued == u_dut.zero_w_bursts);
      assert (zero_queued != '0 || u_dut.zero_w_beat == '0);
      if (!finishing) assert (!stop_held);
      if (idle) begin
        assert (walk_state == S_IDLE && !walk_stop);
        assert (u_dut.zero_w_bursts == '0 && !u_dut.zero_aw_valid && u_dut.zero_b_out == '0);
        assert (owed == '0 && write_count == '0);
        assert (u_dut.u_fetch.slot_busy == '0 && !rp_ar_valid);
      end
      if (walking) begin
        assert (walk_state != S_IDLE || walk_stop);
        assert (walk_state == S_IDLE || !walk_stop);
        assert (u_dut.zero_w_bursts == '0 && !u_dut.zero_aw_valid && u_dut.zero_b_out == '0);
        assert (owed == CNT_W'(walk_writing));
        assert (write_count == CNT_W'(walk_state == S_B));
        if (walk_writing || walk_state == S_AW) begin
          assert (u_dut.u_walk.is_gc || u_dut.u_walk.group_index <= u_dut.u_walk.groups_m1);
        end
        if (walk_state == S_AW) assert (u_dut.u_walk.group_index == '0);
        assert (32'(walk_age) + 32'(walk_rest) <= WALK_BOUND);
        assert (busy_age == walk_age);
      end
      if (finishing) begin
        assert (walk_state == S_IDLE && !walk_stop);
        if (stop_held) begin
          assert (u_dut.zero_w_bursts == '0 && !u_dut.zero_aw_valid && u_dut.zero_b_out == '0);
        end else begin
          assert (u_dut.u_fetch.slot_busy == '0);
        end
        assert (8'(u_dut.zero_b_out) == 8'(write_count) + 8'(u_dut.zero_w_bursts));
        assert (owed + CNT_W'(u_dut.zero_aw_valid) == CNT_W'(u_dut.zero_w_bursts));
        assert (u_dut.zero_b_out <= 4'd8);
        assert (u_dut.zero_w_left == u_dut.zero_aw_left + zero_prefix[8] ||
            (zero_queued == '0 && u_dut.zero_aw_left == '0));
        assert (u_dut.zero_aw_off == u_dut.zero_w_off + OFF_W'(zero_prefix[8]) ||
            (zero_queued == '0 && u_dut.zero_aw_left == '0));
        for (int entry = 0; entry < 8; entry++) begin
          if (4'(entry) < zero_queued) begin
            assert (zero_length[entry] != '0);
            assert (zero_length[entry] == burst_length(
                u_dut.zero_w_off + OFF_W'(zero_prefix[entry]),
                u_dut.zero_w_left - zero_prefix[entry]
            ));
          end
        end
        if (zero_queued != '0) assert (u_dut.zero_w_beat < u_dut.w_burst);
        assert (32'(finish_age) + 32'(finish_rest) <= FINISH_BOUND);
        assert (32'(busy_age) <= 32'(finish_age) + WALK_BOUND);
      end
    end
  end

  // Reach a take during a row write and during the zeroing, and a stop end
  always @(*) begin
    if (rst_n && started) begin
      cover (pw_taken && walking && walk_state == S_W_SEND);
      cover (pw_taken && finishing && zero_queued != '0);
      cover (pw_taken && idle && busy_age != '0);
    end
  end

endmodule
