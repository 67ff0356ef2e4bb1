// Replay record walk and apply

module bza_rp_walk (
    clk,
    rst_n,
    rp_start,
    cr_head_off,
    cr_head_seq,
    cr_l2p_page,
    pw_taken,
    wk_fe_start,
    wk_fe_off,
    wk_fe_budget,
    fe_s_valid,
    wk_s_ready,
    fe_s_data,
    fe_r_err,
    wk_ar_req,
    wk_ar_addr,
    wk_ar_len,
    wk_ar_take,
    wk_r_valid,
    ax_rp_r_data,
    ax_rp_r_resp,
    ax_rp_r_last,
    wk_aw_valid,
    ax_rp_aw_ready,
    wk_aw_addr,
    wk_aw_len,
    wk_w_valid,
    ax_rp_w_ready,
    wk_w_data,
    wk_w_strb,
    wk_w_last,
    wk_b_valid,
    ax_rp_b_resp,
    rp_rel_valid,
    ra_rp_rel_ready,
    rp_rel_ppa,
    rp_rel_reason,
    rp_rel_seq,
    wk_stop,
    wk_stop_reason,
    wk_stop_fatal,
    wk_rec_off,
    wk_exp_seq,
    wk_room,
    wk_applied,
    wk_l2p_err
);

  `include "bza_params.vh"
  `include "bza_defs.vh"

  localparam integer BUDGET_W = BZA_RING_OFF_W + 1;
  localparam [BUDGET_W-1:0] RING_BEATS = BZA_RING_BEATS[BUDGET_W-1:0];
  localparam [BZA_REC_LEN_W-1:0] RELEASE_MAX_LEN = BZA_SUMMARY_RESERVE[BZA_REC_LEN_W-1:0];
  localparam integer CHUNK_GROUPS = BZA_GROUPS;
  localparam [BZA_REC_LEN_W-1:0] GC_LEN = 3;
  localparam [BZA_REC_LEN_W-1:0] COMMIT_MIN_LEN = 3;
  localparam [BZA_REC_LEN_W-1:0] BARE_LEN = 2;
  localparam [BZA_COUNT_W-1:0] COUNT_MAX = BZA_CHUNK_MUS[BZA_COUNT_W-1:0];
  localparam [BZA_COUNT_W:0] RANGE_END = BZA_CHUNK_MUS[BZA_COUNT_W:0];

  // Stop reasons
  localparam [3:0] STOP_MAGIC = 4'd1;
  localparam [3:0] STOP_TYPE = 4'd2;
  localparam [3:0] STOP_LENGTH = 4'd3;
  localparam [3:0] STOP_SEQ = 4'd4;
  localparam [3:0] STOP_CRC = 4'd5;
  localparam [3:0] STOP_AXI = 4'd6;
  localparam [3:0] STOP_POWER = 4'd7;

  // Walk states
  localparam [4:0] S_IDLE = 5'd0;
  localparam [4:0] S_HEAD = 5'd1;
  localparam [4:0] S_CHECK = 5'd2;
  localparam [4:0] S_VERDICT = 5'd3;
  localparam [4:0] S_BODY = 5'd4;
  localparam [4:0] S_CRC = 5'd5;
  localparam [4:0] S_L2P_AR = 5'd6;
  localparam [4:0] S_L2P_R = 5'd7;
  localparam [4:0] S_DECIDE = 5'd8;
  localparam [4:0] S_AW = 5'd9;
  localparam [4:0] S_W_LOAD = 5'd10;
  localparam [4:0] S_W_SEND = 5'd11;
  localparam [4:0] S_B = 5'd12;
  localparam [4:0] S_REL_LOAD = 5'd13;
  localparam [4:0] S_REL_PREP = 5'd14;
  localparam [4:0] S_LANES = 5'd15;
  localparam [4:0] S_REWIND = 5'd16;
  localparam [4:0] S_PAY_BEAT = 5'd17;
  localparam [4:0] S_PAY_SKIP = 5'd18;
  localparam [4:0] S_NEXT = 5'd19;

  input wire clk;
  input wire rst_n;
  input wire rp_start;
  input wire [BZA_RING_OFF_W-1:0] cr_head_off;
  input wire [BZA_SEQ_W-1:0] cr_head_seq;
  input wire [BZA_AXI_ADDR_W-13:0] cr_l2p_page;
  input wire pw_taken;
  output wire wk_fe_start;
  output wire [BZA_RING_OFF_W-1:0] wk_fe_off;
  output wire [BUDGET_W-1:0] wk_fe_budget;
  input wire fe_s_valid;
  output wire wk_s_ready;
  input wire [BZA_AXI_DATA_W-1:0] fe_s_data;
  input wire fe_r_err;
  output wire wk_ar_req;
  output wire [BZA_AXI_ADDR_W-1:0] wk_ar_addr;
  output wire [BZA_AXI_LEN_W-1:0] wk_ar_len;
  input wire wk_ar_take;
  input wire wk_r_valid;
  input wire [BZA_AXI_DATA_W-1:0] ax_rp_r_data;
  input wire [1:0] ax_rp_r_resp;
  input wire ax_rp_r_last;
  output wire wk_aw_valid;
  input wire ax_rp_aw_ready;
  output wire [BZA_AXI_ADDR_W-1:0] wk_aw_addr;
  output wire [BZA_AXI_LEN_W-1:0] wk_aw_len;
  output wire wk_w_valid;
  input wire ax_rp_w_ready;
  output wire [BZA_AXI_DATA_W-1:0] wk_w_data;
  output wire [BZA_AXI_STRB_W-1:0] wk_w_strb;
  output wire wk_w_last;
  input wire wk_b_valid;
  input wire [1:0] ax_rp_b_resp;
  output reg rp_rel_valid;
  input wire ra_rp_rel_ready;
  output reg [BZA_PPA_W-1:0] rp_rel_ppa;
  output reg [2:0] rp_rel_reason;
  output reg [BZA_SEQ_W-1:0] rp_rel_seq;
  output reg wk_stop;
  output reg [3:0] wk_stop_reason;
  output reg wk_stop_fatal;
  output wire [BZA_RING_OFF_W-1:0] wk_rec_off;
  output wire [BZA_SEQ_W-1:0] wk_exp_seq;
  output wire [BUDGET_W-1:0] wk_room;
  output wire wk_applied;
  output reg wk_l2p_err;

  integer lane;
  integer mu;

  reg [4:0] state;

  // Walk position
  reg [BZA_SEQ_W-1:0] exp_seq;
  reg [BZA_RING_OFF_W-1:0] rec_off;
  reg [BUDGET_W-1:0] room;

  // Header fields
  reg [7:0] hdr_magic;
  reg [1:0] hdr_type;
  reg [BZA_REC_LEN_W-1:0] hdr_len;
  reg [BZA_COUNT_W-1:0] hdr_count;
  reg [BZA_LPN_W-1:0] hdr_aux;
  reg [BZA_SEQ_W-1:0] hdr_seq;

  wire [BZA_MU_OFF_W-1:0] mu_first = hdr_aux[BZA_MU_OFF_W-1:0];
  wire [BZA_GROUP_W-1:0] group_first = hdr_aux[BZA_MU_OFF_W-1:2];
  wire [3:0] hdr_retired = hdr_aux[BZA_HDR_NRETIRED_LSB-BZA_HDR_LPN_LSB+:4];
  wire [11:0] hdr_rolled = hdr_aux[BZA_HDR_NROLLED_LSB-BZA_HDR_LPN_LSB+:12];
  wire [3:0] hdr_gcdrop = hdr_aux[BZA_HDR_NGCDROP_LSB-BZA_HDR_LPN_LSB+:4];
  wire is_commit = (hdr_type == BZA_REC_COMMIT);
  wire is_gc = (hdr_type == BZA_REC_GC);

  // First check stage
  reg magic_ok;
  reg type_ok;
  reg seq_ok;
  reg fits_ok;
  reg count_ok;
  reg range_ok;
  reg [BZA_MU_OFF_W-1:0] mu_last;
  reg [3:0] retired_beats;
  reg [11:0] rolled_beats;
  reg [3:0] gcdrop_beats;

  // Second check stage
  wire [BZA_GROUP_W-1:0] group_last = mu_last[BZA_MU_OFF_W-1:2];
  wire [BZA_GROUP_W-1:0] group_span = group_last - group_first;
  wire [BZA_REC_LEN_W-1:0] commit_len = {{(BZA_REC_LEN_W - BZA_GROUP_W) {1'b0}}, group_span} + COMMIT_MIN_LEN;
  // The RELEASE section counts are in beats
  wire [12:0] retired_end = {9'd0, retired_beats};
  wire [12:0] rolled_end = retired_end + {1'b0, rolled_beats};
  wire [12:0] release_len = rolled_end + {9'd0, gcdrop_beats} + {1'b0, BARE_LEN};
  reg len_ok;
  always @(*) begin
    case (hdr_type)
      BZA_REC_COMMIT: len_ok = count_ok && range_ok && (hdr_len == commit_len);
      BZA_REC_GC: len_ok = (hdr_len == GC_LEN);
      default: len_ok = (release_len == {1'b0, hdr_len}) && (hdr_len <= RELEASE_MAX_LEN);
    endcase
  end

  // Record registers
  reg [BZA_CHUNK_MUS-1:0] mu_mask;
  reg [BZA_AXI_ADDR_W-1:0] l2p_addr;
  reg [BZA_GROUP_W-1:0] groups_m1;
  reg [BZA_REC_LEN_W-1:0] pay_beats;
  reg [10:0] sec_retired_end;
  reg [10:0] sec_rolled_end;
  reg [BZA_REC_LEN_W-1:0] beat_index;
  reg [BZA_GROUP_W-1:0] group_index;
  reg [BZA_PPA_W-1:0] gc_src;
  reg [BZA_PPA_W-1:0] gc_dst;
  reg [BZA_PPA_W-1:0] gc_entry;
  reg r_err;

  // CRC result
  reg crc_done;
  reg [31:0] crc_result;
  reg [31:0] crc_expect;
  reg crc_tail_zero;

  // Lanes waiting for release
  reg [BZA_ROW_BITS-1:0] lane_ppa;
  reg [BZA_LANES-1:0] lane_sel;
  reg [2:0] lane_reason;

  // Stream consume
  wire head_take = (state == S_HEAD) && (room != {BUDGET_W{1'b0}}) && fe_s_valid;
  wire body_take = (state == S_BODY) && fe_s_valid;
  wire body_payload = body_take && (beat_index != pay_beats);
  assign wk_s_ready = ((state == S_HEAD) && (room != {BUDGET_W{1'b0}})) || (state == S_BODY) ||
      (state == S_PAY_BEAT) || (state == S_PAY_SKIP);

  // A power failure or a ring error may stop the walk where no AXI transaction is open
  reg stop_safe;
  always @(*) begin
    case (state)
      S_HEAD, S_CHECK, S_VERDICT, S_BODY, S_CRC, S_L2P_AR, S_DECIDE, S_REL_LOAD, S_REL_PREP,
          S_LANES, S_REWIND, S_PAY_BEAT, S_PAY_SKIP:
      stop_safe = 1'b1;
      default: stop_safe = 1'b0;
    endcase
  end

  // Keep every ring read error of the run
  // A rewind or a stale slot drops a beat with its response, and beats read
  // ahead past the stop are never used, so the error is taken from the
  // response and not from the beat.
  reg  ring_fault;
  wire ring_seen = !rp_start && (ring_fault || fe_r_err);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_fault <= 1'b0;
    end else if (rp_start) begin
      ring_fault <= 1'b0;
    end else if (fe_r_err) begin
      ring_fault <= 1'b1;
    end
  end

  // CRC over every beat before the last
  wire crc_in_valid = head_take || body_payload;
  wire crc_in_last = (state == S_HEAD) ? (fe_s_data[BZA_HDR_LEN_LSB+:BZA_REC_LEN_W] == BARE_LEN) :
      (beat_index == pay_beats - 1'b1);
  wire crc_valid;
  wire [31:0] crc_value;

  bza_crc32c u_crc (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(crc_in_valid),
      .in_first(state == S_HEAD),
      .in_last(crc_in_last),
      .in_data(fe_s_data),
      .crc_valid(crc_valid),
      .crc_value(crc_value)
  );

  // New PPA rows of a COMMIT
  wire new_wr = body_payload && is_commit;
  wire new_rd = (state == S_W_LOAD) || (state == S_REL_LOAD);
  wire [BZA_ROW_BITS-1:0] new_row;

  bza_ram_1r1w #(
      .DEPTH(CHUNK_GROUPS),
      .WIDTH(BZA_ROW_BITS),
      .LANES(1)
  ) u_new_rows (
      .clk(clk),
      .wr_en(new_wr),
      .wr_addr(beat_index[BZA_GROUP_W-1:0]),
      .wr_lane_en(1'b1),
      .wr_data(fe_s_data),
      .rd_en(new_rd),
      .rd_addr(group_index),
      .rd_data(new_row)
  );

  // Old L2P rows read back
  wire old_wr = (state == S_L2P_R) && wk_r_valid;
  wire [BZA_ROW_BITS-1:0] old_row;

  bza_ram_1r1w #(
      .DEPTH(CHUNK_GROUPS),
      .WIDTH(BZA_ROW_BITS),
      .LANES(1)
  ) u_old_rows (
      .clk(clk),
      .wr_en(old_wr),
      .wr_addr(group_index),
      .wr_lane_en(1'b1),
      .wr_data(ax_rp_r_data),
      .rd_en(state == S_REL_LOAD),
      .rd_addr(group_index),
      .rd_data(old_row)
  );

  // Lanes of the current group
  wire [BZA_GROUP_W-1:0] group_abs = group_first + group_index;
  wire [  BZA_LANES-1:0] group_mus = mu_mask[{group_abs, 2'b00}+:BZA_LANES];
  wire [  BZA_LANES-1:0] gc_lane = 4'b0001 << hdr_aux[1:0];
  wire [  BZA_LANES-1:0] write_lanes = is_gc ? gc_lane : group_mus;

  reg  [  BZA_LANES-1:0] overwritten;
  reg  [  BZA_LANES-1:0] beat_used;
  always @(*) begin
    for (lane = 0; lane < BZA_LANES; lane = lane + 1) begin
      overwritten[lane] = group_mus[lane] && (old_row[lane*BZA_PPA_W+:BZA_PPA_W] != BZA_PPA_NONE) &&
          (old_row[lane*BZA_PPA_W+:BZA_PPA_W] != new_row[lane*BZA_PPA_W+:BZA_PPA_W]);
      beat_used[lane] = (fe_s_data[lane*BZA_PPA_W+:BZA_PPA_W] != BZA_PPA_NONE);
    end
  end

  // Section of a RELEASE payload beat
  wire [10:0] pay_index = beat_index[10:0];
  wire [2:0] section_reason = (pay_index < sec_retired_end) ? BZA_REL_RETIRED :
      (pay_index < sec_rolled_end) ? BZA_REL_ROLLED_BACK : BZA_REL_GC_DROPPED;

  // First lane to release
  wire [1:0] lane_pick = lane_sel[0] ? 2'd0 : lane_sel[1] ? 2'd1 : lane_sel[2] ? 2'd2 : 2'd3;
  wire rel_free = !rp_rel_valid || ra_rp_rel_ready;

  // Requests to the memory port
  assign wk_ar_req   = (state == S_L2P_AR) && !pw_taken && !ring_seen;
  assign wk_ar_addr  = l2p_addr;
  assign wk_ar_len   = {{(BZA_AXI_LEN_W - BZA_GROUP_W) {1'b0}}, is_commit ? groups_m1 : 3'd0};
  assign wk_aw_valid = (state == S_AW);
  assign wk_aw_addr  = l2p_addr;
  assign wk_aw_len   = wk_ar_len;
  assign wk_w_valid  = (state == S_W_SEND);
  assign wk_w_data   = is_gc ? {BZA_LANES{gc_dst}} : new_row;
  assign wk_w_last   = is_gc || (group_index == groups_m1);

  genvar strobe_lane;
  generate
    for (strobe_lane = 0; strobe_lane < BZA_LANES; strobe_lane = strobe_lane + 1) begin : g_strobe
      assign wk_w_strb[strobe_lane*4+:4] = {4{write_lanes[strobe_lane]}};
    end
  endgenerate

  // Fetch restarts
  // A RELEASE record is read a second time once its CRC has passed, because
  // its payload is too long to hold.
  assign wk_fe_start = rp_start || ((state == S_REWIND) && !pw_taken);
  assign wk_fe_off = (state == S_REWIND) ? rec_off + 1'b1 : cr_head_off;
  assign wk_fe_budget = (state == S_REWIND) ? room - 1'b1 : RING_BEATS;

  assign wk_rec_off = rec_off;
  assign wk_exp_seq = exp_seq;
  assign wk_room = room;
  assign wk_applied = (state == S_NEXT);

  // Add one to the sequence a cycle ahead, in two halves
  // A 64-bit increment in one cycle misses the period, and the sequence is
  // stable for several cycles before every advance.
  reg [32:0] seq_low_next;
  reg [31:0] seq_high_next;
  always @(posedge clk) begin
    seq_low_next  <= {1'b0, exp_seq[31:0]} + 33'd1;
    seq_high_next <= exp_seq[63:32] + 32'd1;
  end

  // CRC capture
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_done <= 1'b0;
    end else if (head_take) begin
      crc_done <= 1'b0;
    end else if (crc_valid) begin
      crc_done <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (crc_valid) begin
      crc_result <= crc_value;
    end
  end

  // Flag the first error response of a table read
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wk_l2p_err <= 1'b0;
    end else begin
      wk_l2p_err <= old_wr && (ax_rp_r_resp != BZA_AXI_OKAY) && !r_err;
    end
  end

  // Release output
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rp_rel_valid  <= 1'b0;
      rp_rel_ppa    <= {BZA_PPA_W{1'b0}};
      rp_rel_reason <= BZA_REL_OVERWRITTEN;
      rp_rel_seq    <= {BZA_SEQ_W{1'b0}};
    end else if ((state == S_LANES) && (lane_sel != {BZA_LANES{1'b0}}) && rel_free) begin
      rp_rel_valid  <= 1'b1;
      rp_rel_ppa    <= lane_ppa[{lane_pick, 5'b00000}+:BZA_PPA_W];
      rp_rel_reason <= lane_reason;
      rp_rel_seq    <= exp_seq;
    end else if (ra_rp_rel_ready) begin
      rp_rel_valid <= 1'b0;
    end
  end

  // Walk control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= S_IDLE;
      exp_seq <= {BZA_SEQ_W{1'b0}};
      rec_off <= {BZA_RING_OFF_W{1'b0}};
      room <= {BUDGET_W{1'b0}};
      hdr_magic <= 8'd0;
      hdr_type <= 2'd0;
      hdr_len <= {BZA_REC_LEN_W{1'b0}};
      hdr_count <= {BZA_COUNT_W{1'b0}};
      hdr_aux <= {BZA_LPN_W{1'b0}};
      hdr_seq <= {BZA_SEQ_W{1'b0}};
      beat_index <= {BZA_REC_LEN_W{1'b0}};
      group_index <= {BZA_GROUP_W{1'b0}};
      r_err <= 1'b0;
      lane_sel <= {BZA_LANES{1'b0}};
      lane_reason <= BZA_REL_OVERWRITTEN;
      wk_stop <= 1'b0;
      wk_stop_reason <= 4'd0;
      wk_stop_fatal <= 1'b0;
    end else begin
      wk_stop <= 1'b0;
      case (state)
        S_IDLE: begin
          if (rp_start) begin
            state <= S_HEAD;
            exp_seq <= cr_head_seq;
            rec_off <= cr_head_off;
            room <= RING_BEATS;
            wk_stop_fatal <= 1'b0;
          end
        end

        // Take the header, or stop after a full lap
        S_HEAD: begin
          if (room == {BUDGET_W{1'b0}}) begin
            state <= S_IDLE;
            wk_stop <= 1'b1;
            wk_stop_reason <= STOP_LENGTH;
            wk_stop_fatal <= 1'b0;
          end else if (fe_s_valid) begin
            state <= S_CHECK;
            hdr_magic <= fe_s_data[BZA_HDR_MAGIC_LSB+:8];
            hdr_type <= fe_s_data[BZA_HDR_TYPE_LSB+:2];
            hdr_len <= fe_s_data[BZA_HDR_LEN_LSB+:BZA_REC_LEN_W];
            hdr_count <= fe_s_data[BZA_HDR_COUNT_LSB+:BZA_COUNT_W];
            hdr_aux <= fe_s_data[BZA_HDR_LPN_LSB+:BZA_LPN_W];
            hdr_seq <= fe_s_data[BZA_HDR_SEQ_LSB+:BZA_SEQ_W];
          end
        end

        S_CHECK: state <= S_VERDICT;

        // Stop at the first failed header check
        S_VERDICT: begin
          beat_index <= {BZA_REC_LEN_W{1'b0}};
          if (!magic_ok || !type_ok || !len_ok || !fits_ok || !seq_ok) begin
            state <= S_IDLE;
            wk_stop <= 1'b1;
            wk_stop_fatal <= 1'b0;
            if (!magic_ok) begin
              wk_stop_reason <= STOP_MAGIC;
            end else if (!type_ok) begin
              wk_stop_reason <= STOP_TYPE;
            end else if (!len_ok || !fits_ok) begin
              wk_stop_reason <= STOP_LENGTH;
            end else begin
              wk_stop_reason <= STOP_SEQ;
            end
          end else begin
            state <= S_BODY;
          end
        end

        // Take the payload and the CRC beat
        S_BODY: begin
          if (fe_s_valid) begin
            if (beat_index != pay_beats) begin
              beat_index <= beat_index + 1'b1;
            end else begin
              state <= S_CRC;
            end
          end
        end

        // Check the CRC and start the apply
        S_CRC: begin
          if (crc_done) begin
            if ((crc_result != crc_expect) || !crc_tail_zero) begin
              state <= S_IDLE;
              wk_stop <= 1'b1;
              wk_stop_reason <= STOP_CRC;
              wk_stop_fatal <= 1'b0;
            end else if (!is_commit && !is_gc) begin
              state <= (pay_beats == {BZA_REC_LEN_W{1'b0}}) ? S_NEXT : S_REWIND;
            end else begin
              state <= S_L2P_AR;
            end
          end
        end

        S_L2P_AR: begin
          group_index <= {BZA_GROUP_W{1'b0}};
          r_err <= 1'b0;
          if (wk_ar_take) begin
            state <= S_L2P_R;
          end
        end

        // Store the old rows
        S_L2P_R: begin
          if (wk_r_valid) begin
            group_index <= group_index + 1'b1;
            if (ax_rp_r_resp != BZA_AXI_OKAY) begin
              r_err <= 1'b1;
            end
            if (ax_rp_r_last) begin
              state <= S_DECIDE;
            end
          end
        end

        // Write the table, or drop a GC remap
        S_DECIDE: begin
          group_index <= {BZA_GROUP_W{1'b0}};
          if (r_err) begin
            state <= S_IDLE;
            wk_stop <= 1'b1;
            wk_stop_reason <= STOP_AXI;
            wk_stop_fatal <= 1'b1;
          end else if (is_commit || (gc_entry == gc_src)) begin
            state <= S_AW;
          end else begin
            state <= S_LANES;
            lane_sel <= 4'b0001;
            lane_reason <= BZA_REL_GC_DROPPED;
          end
        end

        S_AW: begin
          if (ax_rp_aw_ready) begin
            state <= S_W_LOAD;
          end
        end

        S_W_LOAD: state <= S_W_SEND;

        S_W_SEND: begin
          if (ax_rp_w_ready) begin
            if (wk_w_last) begin
              state <= S_B;
            end else begin
              state <= S_W_LOAD;
              group_index <= group_index + 1'b1;
            end
          end
        end

        // Release after the write response
        S_B: begin
          group_index <= {BZA_GROUP_W{1'b0}};
          if (wk_b_valid) begin
            if (ax_rp_b_resp != BZA_AXI_OKAY) begin
              state <= S_IDLE;
              wk_stop <= 1'b1;
              wk_stop_reason <= STOP_AXI;
              wk_stop_fatal <= 1'b1;
            end else if (is_gc) begin
              state <= S_LANES;
              lane_sel <= 4'b0001;
              lane_reason <= BZA_REL_GC_SOURCE;
            end else begin
              state <= S_REL_LOAD;
            end
          end
        end

        S_REL_LOAD: state <= S_REL_PREP;

        S_REL_PREP: begin
          state <= S_LANES;
          lane_sel <= overwritten;
          lane_reason <= BZA_REL_OVERWRITTEN;
        end

        // Send the selected lanes in lane order
        S_LANES: begin
          if (lane_sel == {BZA_LANES{1'b0}}) begin
            if (is_commit) begin
              if (group_index == groups_m1) begin
                state <= S_NEXT;
              end else begin
                state <= S_REL_LOAD;
                group_index <= group_index + 1'b1;
              end
            end else if (is_gc) begin
              state <= S_NEXT;
            end else if (beat_index + 1'b1 == pay_beats) begin
              state <= S_PAY_SKIP;
            end else begin
              state <= S_PAY_BEAT;
              beat_index <= beat_index + 1'b1;
            end
          end else if (rel_free) begin
            lane_sel[lane_pick] <= 1'b0;
          end
        end

        S_REWIND: begin
          state <= S_PAY_BEAT;
          beat_index <= {BZA_REC_LEN_W{1'b0}};
        end

        // Second pass over a RELEASE payload
        S_PAY_BEAT, S_PAY_SKIP: begin
          if (fe_s_valid) begin
            if (state == S_PAY_SKIP) begin
              state <= S_NEXT;
            end else begin
              state <= S_LANES;
              lane_sel <= beat_used;
              lane_reason <= section_reason;
            end
          end
        end

        // Advance to the next record
        S_NEXT: begin
          state   <= S_HEAD;
          exp_seq <= {seq_low_next[32] ? seq_high_next : exp_seq[63:32], seq_low_next[31:0]};
          rec_off <= rec_off + {{(BZA_RING_OFF_W - BZA_REC_LEN_W) {1'b0}}, hdr_len};
          room    <= room - {{(BUDGET_W - BZA_REC_LEN_W) {1'b0}}, hdr_len};
        end

        default: state <= S_IDLE;
      endcase

      // Stop at a ring read error where no transaction is open
      // Elsewhere, and after the stop, only the reason and the fatal flag are
      // set at once, so FATAL never waits for a table transaction or for the
      // drain.
      if (ring_seen && stop_safe) begin
        state <= S_IDLE;
        wk_stop <= 1'b1;
        wk_stop_reason <= STOP_AXI;
        wk_stop_fatal <= 1'b1;
      end else if (ring_seen) begin
        wk_stop_reason <= STOP_AXI;
        wk_stop_fatal  <= 1'b1;
      end

      // Stop at a power failure where no transaction is open

      if (pw_taken && stop_safe) begin
        state <= S_IDLE;
        wk_stop <= 1'b1;
        wk_stop_reason <= STOP_POWER;
        wk_stop_fatal <= 1'b0;
      end
    end
  end

  // Header checks and record datapath
  always @(posedge clk) begin
    if (state == S_CHECK) begin
      magic_ok <= (hdr_magic == BZA_REC_MAGIC);
      type_ok <= (hdr_type != 2'd0);
      seq_ok <= (hdr_seq == exp_seq);
      fits_ok <= ({{(BUDGET_W - BZA_REC_LEN_W) {1'b0}}, hdr_len} <= room);
      count_ok <= (hdr_count != {BZA_COUNT_W{1'b0}}) && (hdr_count <= COUNT_MAX);
      range_ok <= (({2'b00, mu_first} + {1'b0, hdr_count}) <= RANGE_END);
      mu_last <= mu_first + hdr_count[BZA_MU_OFF_W-1:0] - 1'b1;
      retired_beats <= hdr_retired;
      rolled_beats <= hdr_rolled;
      gcdrop_beats <= hdr_gcdrop;
    end

    if (state == S_VERDICT) begin
      for (mu = 0; mu < BZA_CHUNK_MUS; mu = mu + 1) begin
        mu_mask[mu] <= (mu >= mu_first) && (mu <= mu_last);
      end
      l2p_addr <= {
        cr_l2p_page + {{(BZA_AXI_ADDR_W - 34) {1'b0}}, hdr_aux[31:10]}, hdr_aux[9:2], 4'b0000
      };
      groups_m1 <= group_span;
      pay_beats <= hdr_len - BARE_LEN;
      sec_retired_end <= retired_end[10:0];
      sec_rolled_end <= rolled_end[10:0];
    end

    if (body_payload && is_gc) begin
      gc_src <= fe_s_data[BZA_PPA_W-1:0];
      gc_dst <= fe_s_data[2*BZA_PPA_W-1:BZA_PPA_W];
    end

    if (body_take && (beat_index == pay_beats)) begin
      crc_expect <= fe_s_data[31:0];
      crc_tail_zero <= (fe_s_data[BZA_AXI_DATA_W-1:32] == {(BZA_AXI_DATA_W - 32) {1'b0}});
    end

    if (old_wr) begin
      gc_entry <= ax_rp_r_data[{hdr_aux[1:0], 5'b00000}+:BZA_PPA_W];
    end

    // Load the lanes to release
    case (state)
      S_REL_PREP: lane_ppa <= old_row;
      S_PAY_BEAT: lane_ppa <= fe_s_data;
      S_DECIDE: lane_ppa <= {BZA_LANES{gc_dst}};
      S_B: lane_ppa <= {BZA_LANES{gc_src}};
      default: lane_ppa <= lane_ppa;
    endcase
  end

endmodule
