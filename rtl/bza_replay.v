// Journal replay engine

module bza_replay (
    clk,
    rst_n,
    cr_replay_start,
    cr_jnl_base,
    cr_l2p_base,
    cr_head_off,
    cr_head_seq,
    pw_taken,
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
    rp_rel_valid,
    ra_rp_rel_ready,
    ra_rp_rel_held,
    rp_rel_ppa,
    rp_rel_reason,
    rp_rel_seq,
    rp_busy,
    rp_done,
    rp_quiesced,
    rp_stop_reason,
    rp_stop_off,
    rp_stop_seq,
    rp_init_valid,
    rp_cnt_replayed,
    rp_stop_valid,
    rp_fatal,
    rp_err_axi
);

  `include "bza_params.vh"
  `include "bza_defs.vh"

  localparam integer BUDGET_W = BZA_RING_OFF_W + 1;
  localparam integer SLOT_W = 2;
  localparam integer BEAT_W = 4;
  localparam integer BURST_W = BEAT_W + 1;
  localparam [BURST_W-1:0] BURST_MAX = 5'd16;
  localparam [3:0] ZERO_OUTSTANDING = 4'd8;
  localparam [3:0] STOP_POWER = 4'd7;

  // Ring reads use tags 0 to 3 and table reads tag 8
  localparam [BZA_RTAG_W-1:0] RTAG_TABLE = 4'd8;

  // Engine states
  localparam [1:0] T_IDLE = 2'd0;
  localparam [1:0] T_WALK = 2'd1;
  localparam [1:0] T_FINISH = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire cr_replay_start;
  // The bases are 4 KiB aligned, so their low 12 bits are never read
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [BZA_AXI_ADDR_W-1:0] cr_jnl_base;
  input wire [BZA_AXI_ADDR_W-1:0] cr_l2p_base;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [BZA_RING_OFF_W-1:0] cr_head_off;
  input wire [BZA_SEQ_W-1:0] cr_head_seq;
  input wire pw_taken;
  output reg rp_ar_valid;
  input wire ax_rp_ar_ready;
  output reg [BZA_AXI_ADDR_W-1:0] rp_ar_addr;
  output reg [BZA_AXI_LEN_W-1:0] rp_ar_len;
  output reg [BZA_RTAG_W-1:0] rp_ar_rtag;
  input wire ax_rp_r_valid;
  input wire [BZA_AXI_DATA_W-1:0] ax_rp_r_data;
  input wire [1:0] ax_rp_r_resp;
  input wire ax_rp_r_last;
  input wire [BZA_RTAG_W-1:0] ax_rp_r_rtag;
  output wire rp_aw_valid;
  input wire ax_rp_aw_ready;
  output wire [BZA_AXI_ADDR_W-1:0] rp_aw_addr;
  output wire [BZA_AXI_LEN_W-1:0] rp_aw_len;
  output wire rp_w_valid;
  input wire ax_rp_w_ready;
  output wire [BZA_AXI_DATA_W-1:0] rp_w_data;
  output wire [BZA_AXI_STRB_W-1:0] rp_w_strb;
  output wire rp_w_last;
  input wire ax_rp_b_valid;
  input wire [1:0] ax_rp_b_resp;
  output wire rp_rel_valid;
  input wire ra_rp_rel_ready;
  input wire ra_rp_rel_held;
  output wire [BZA_PPA_W-1:0] rp_rel_ppa;
  output wire [2:0] rp_rel_reason;
  output wire [BZA_SEQ_W-1:0] rp_rel_seq;
  output wire rp_busy;
  output reg rp_done;
  output reg rp_quiesced;
  output reg [3:0] rp_stop_reason;
  output reg [BZA_RING_OFF_W-1:0] rp_stop_off;
  output reg [BZA_SEQ_W-1:0] rp_stop_seq;
  output reg rp_init_valid;
  output wire rp_cnt_replayed;
  output reg rp_stop_valid;
  output reg rp_fatal;
  output wire rp_err_axi;

  reg [1:0] state;
  reg run_fatal;
  reg stop_held;
  wire start = cr_replay_start && (state == T_IDLE);
  wire zero_phase = (state == T_FINISH);

  // Fetch and walk wires
  wire wk_fe_start;
  wire [BZA_RING_OFF_W-1:0] wk_fe_off;
  wire [BUDGET_W-1:0] wk_fe_budget;
  wire fe_ar_req;
  wire fe_ar_take;
  wire [BZA_AXI_ADDR_W-1:0] fe_ar_addr;
  wire [BZA_AXI_LEN_W-1:0] fe_ar_len;
  wire [SLOT_W-1:0] fe_ar_slot;
  wire fe_s_valid;
  wire wk_s_ready;
  wire [BZA_AXI_DATA_W-1:0] fe_s_data;
  wire fe_idle;
  wire wk_ar_req;
  wire wk_ar_take;
  wire [BZA_AXI_ADDR_W-1:0] wk_ar_addr;
  wire [BZA_AXI_LEN_W-1:0] wk_ar_len;
  wire wk_aw_valid;
  wire [BZA_AXI_ADDR_W-1:0] wk_aw_addr;
  wire [BZA_AXI_LEN_W-1:0] wk_aw_len;
  wire wk_w_valid;
  wire [BZA_AXI_DATA_W-1:0] wk_w_data;
  wire [BZA_AXI_STRB_W-1:0] wk_w_strb;
  wire wk_w_last;
  wire wk_stop;
  wire [3:0] wk_stop_reason;
  wire wk_stop_fatal;
  wire [BZA_RING_OFF_W-1:0] wk_rec_off;
  wire [BZA_SEQ_W-1:0] wk_exp_seq;
  wire [BUDGET_W-1:0] wk_room;

  // Route read data by tag
  wire table_beat = (ax_rp_r_rtag == RTAG_TABLE);
  wire wk_r_valid = ax_rp_r_valid && table_beat;
  wire fe_r_valid = ax_rp_r_valid && !table_beat;
  wire fe_r_err = fe_r_valid && (ax_rp_r_resp != BZA_AXI_OKAY);

  // Route write responses by phase
  wire wk_b_valid = ax_rp_b_valid && !zero_phase;
  wire zero_b = ax_rp_b_valid && zero_phase;

  bza_rp_fetch u_fetch (
      .clk(clk),
      .rst_n(rst_n),
      .wk_fe_start(wk_fe_start),
      .wk_fe_off(wk_fe_off),
      .wk_fe_budget(wk_fe_budget),
      .fe_halt((state != T_WALK) || pw_taken),
      .cr_jnl_page(cr_jnl_base[BZA_AXI_ADDR_W-1:12]),
      .fe_ar_req(fe_ar_req),
      .fe_ar_addr(fe_ar_addr),
      .fe_ar_len(fe_ar_len),
      .fe_ar_slot(fe_ar_slot),
      .fe_ar_take(fe_ar_take),
      .fe_r_valid(fe_r_valid),
      .fe_r_slot(ax_rp_r_rtag[SLOT_W-1:0]),
      .ax_rp_r_data(ax_rp_r_data),
      .ax_rp_r_last(ax_rp_r_last),
      .fe_s_valid(fe_s_valid),
      .wk_s_ready(wk_s_ready),
      .fe_s_data(fe_s_data),
      .fe_idle(fe_idle)
  );

  bza_rp_walk u_walk (
      .clk(clk),
      .rst_n(rst_n),
      .rp_start(start),
      .cr_head_off(cr_head_off),
      .cr_head_seq(cr_head_seq),
      .cr_l2p_page(cr_l2p_base[BZA_AXI_ADDR_W-1:12]),
      .pw_taken(pw_taken),
      .wk_fe_start(wk_fe_start),
      .wk_fe_off(wk_fe_off),
      .wk_fe_budget(wk_fe_budget),
      .fe_s_valid(fe_s_valid),
      .wk_s_ready(wk_s_ready),
      .fe_s_data(fe_s_data),
      .fe_r_err(fe_r_err),
      .wk_ar_req(wk_ar_req),
      .wk_ar_addr(wk_ar_addr),
      .wk_ar_len(wk_ar_len),
      .wk_ar_take(wk_ar_take),
      .wk_r_valid(wk_r_valid),
      .ax_rp_r_data(ax_rp_r_data),
      .ax_rp_r_resp(ax_rp_r_resp),
      .ax_rp_r_last(ax_rp_r_last),
      .wk_aw_valid(wk_aw_valid),
      .ax_rp_aw_ready(ax_rp_aw_ready),
      .wk_aw_addr(wk_aw_addr),
      .wk_aw_len(wk_aw_len),
      .wk_w_valid(wk_w_valid),
      .ax_rp_w_ready(ax_rp_w_ready),
      .wk_w_data(wk_w_data),
      .wk_w_strb(wk_w_strb),
      .wk_w_last(wk_w_last),
      .wk_b_valid(wk_b_valid),
      .ax_rp_b_resp(ax_rp_b_resp),
      .rp_rel_valid(rp_rel_valid),
      .ra_rp_rel_ready(ra_rp_rel_ready),
      .rp_rel_ppa(rp_rel_ppa),
      .rp_rel_reason(rp_rel_reason),
      .rp_rel_seq(rp_rel_seq),
      .wk_stop(wk_stop),
      .wk_stop_reason(wk_stop_reason),
      .wk_stop_fatal(wk_stop_fatal),
      .wk_rec_off(wk_rec_off),
      .wk_exp_seq(wk_exp_seq),
      .wk_room(wk_room),
      .wk_applied(rp_cnt_replayed),
      .wk_l2p_err(rp_err_axi)
  );

  // AR output stage
  // Table reads go first. A source counts its burst as issued when the stage
  // takes it, which is also when its buffer space is reserved.
  wire ar_load = (!rp_ar_valid || ax_rp_ar_ready) && (wk_ar_req || fe_ar_req);
  assign wk_ar_take = ar_load && wk_ar_req;
  assign fe_ar_take = ar_load && !wk_ar_req;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rp_ar_valid <= 1'b0;
    end else if (ar_load) begin
      rp_ar_valid <= 1'b1;
    end else if (ax_rp_ar_ready) begin
      rp_ar_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (ar_load) begin
      rp_ar_addr <= wk_ar_req ? wk_ar_addr : fe_ar_addr;
      rp_ar_len  <= wk_ar_req ? wk_ar_len : fe_ar_len;
      rp_ar_rtag <= wk_ar_req ? RTAG_TABLE : {{(BZA_RTAG_W - SLOT_W) {1'b0}}, fe_ar_slot};
    end
  end

  // Zeroing of the ring past the stop point
  reg zero_aw_valid;
  reg [BZA_AXI_ADDR_W-1:0] zero_aw_addr;
  reg [BEAT_W-1:0] zero_aw_len;
  reg [BZA_RING_OFF_W-1:0] zero_aw_off;
  reg [BUDGET_W-1:0] zero_aw_left;
  reg [BZA_RING_OFF_W-1:0] zero_w_off;
  reg [BUDGET_W-1:0] zero_w_left;
  reg [BEAT_W-1:0] zero_w_beat;
  reg [3:0] zero_w_bursts;
  reg [3:0] zero_b_out;

  // Burst sizes on both sides
  wire [BURST_W-1:0] aw_boundary = (zero_aw_off[7:4] == 4'hF) ?
      (BURST_MAX - {1'b0, zero_aw_off[3:0]}) : BURST_MAX;
  wire [BURST_W-1:0] aw_burst = (zero_aw_left < {{(BUDGET_W - BURST_W) {1'b0}}, aw_boundary}) ?
      zero_aw_left[BURST_W-1:0] : aw_boundary;
  wire [BURST_W-1:0] w_boundary = (zero_w_off[7:4] == 4'hF) ?
      (BURST_MAX - {1'b0, zero_w_off[3:0]}) : BURST_MAX;
  wire [BURST_W-1:0] w_burst = (zero_w_left < {{(BUDGET_W - BURST_W) {1'b0}}, w_boundary}) ?
      zero_w_left[BURST_W-1:0] : w_boundary;

  wire zero_halt = pw_taken || run_fatal;
  wire zero_load = zero_phase && !zero_halt && !zero_aw_valid &&
      (zero_aw_left != {BUDGET_W{1'b0}}) && (zero_b_out != ZERO_OUTSTANDING) && !stop_held;
  wire zero_w_valid = (zero_w_bursts != 4'd0);
  wire zero_w_last = ({1'b0, zero_w_beat} == w_burst - 1'b1);
  wire zero_w_fire = zero_phase && zero_w_valid && ax_rp_w_ready;
  wire zero_drained = !zero_aw_valid && (zero_w_bursts == 4'd0) && (zero_b_out == 4'd0) && fe_idle;
  wire zero_complete = zero_drained && !stop_held &&
      (zero_halt || (zero_aw_left == {BUDGET_W{1'b0}}));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zero_aw_valid <= 1'b0;
      zero_aw_len   <= {BEAT_W{1'b0}};
      zero_aw_off   <= {BZA_RING_OFF_W{1'b0}};
      zero_aw_left  <= {BUDGET_W{1'b0}};
      zero_w_off    <= {BZA_RING_OFF_W{1'b0}};
      zero_w_left   <= {BUDGET_W{1'b0}};
      zero_w_beat   <= {BEAT_W{1'b0}};
      zero_w_bursts <= 4'd0;
      zero_b_out    <= 4'd0;
    end else begin
      // Take the region at the stop
      if (wk_stop) begin
        zero_aw_off <= wk_rec_off;
        zero_w_off <= wk_rec_off;
        zero_aw_left <= (wk_stop_fatal || (wk_stop_reason == STOP_POWER)) ? {BUDGET_W{1'b0}} :
            wk_room;
        zero_w_left <= wk_room;
        zero_w_beat <= {BEAT_W{1'b0}};
      end

      // Issue an address
      if (zero_load) begin
        zero_aw_valid <= 1'b1;
        zero_aw_len   <= aw_burst[BEAT_W-1:0] - 1'b1;
        zero_aw_off   <= zero_aw_off + {{(BZA_RING_OFF_W - BURST_W) {1'b0}}, aw_burst};
        zero_aw_left  <= zero_aw_left - {{(BUDGET_W - BURST_W) {1'b0}}, aw_burst};
      end else if (ax_rp_aw_ready) begin
        zero_aw_valid <= 1'b0;
      end

      // Send the data beats
      if (zero_w_fire) begin
        if (zero_w_last) begin
          zero_w_beat <= {BEAT_W{1'b0}};
          zero_w_off  <= zero_w_off + {{(BZA_RING_OFF_W - BURST_W) {1'b0}}, w_burst};
          zero_w_left <= zero_w_left - {{(BUDGET_W - BURST_W) {1'b0}}, w_burst};
        end else begin
          zero_w_beat <= zero_w_beat + 1'b1;
        end
      end

      case ({
        zero_load, zero_w_fire && zero_w_last
      })
        2'b10:   zero_w_bursts <= zero_w_bursts + 1'b1;
        2'b01:   zero_w_bursts <= zero_w_bursts - 1'b1;
        default: zero_w_bursts <= zero_w_bursts;
      endcase

      case ({
        zero_load, zero_b
      })
        2'b10:   zero_b_out <= zero_b_out + 1'b1;
        2'b01:   zero_b_out <= zero_b_out - 1'b1;
        default: zero_b_out <= zero_b_out;
      endcase
    end
  end

  always @(posedge clk) begin
    if (zero_load) begin
      zero_aw_addr <= {
        cr_jnl_base[BZA_AXI_ADDR_W-1:12] + {{(BZA_AXI_ADDR_W - 18) {1'b0}}, zero_aw_off[13:8]},
        zero_aw_off[7:0],
        4'b0000
      };
    end
  end

  // Write channel select
  assign rp_aw_valid = zero_phase ? zero_aw_valid : wk_aw_valid;
  assign rp_aw_addr = zero_phase ? zero_aw_addr : wk_aw_addr;
  assign rp_aw_len = zero_phase ? {{(BZA_AXI_LEN_W - BEAT_W) {1'b0}}, zero_aw_len} : wk_aw_len;
  assign rp_w_valid = zero_phase ? zero_w_valid : wk_w_valid;
  assign rp_w_data = zero_phase ? {BZA_AXI_DATA_W{1'b0}} : wk_w_data;
  assign rp_w_strb = zero_phase ? {BZA_AXI_STRB_W{1'b1}} : wk_w_strb;
  assign rp_w_last = zero_phase ? zero_w_last : wk_w_last;

  assign rp_busy = (state != T_IDLE);

  // Engine control and status
  wire releases_gone = !rp_rel_valid && !ra_rp_rel_held;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= T_IDLE;
      run_fatal <= 1'b0;
      stop_held <= 1'b0;
      rp_done <= 1'b0;
      rp_quiesced <= 1'b0;
      rp_stop_reason <= 4'd0;
      rp_stop_off <= {BZA_RING_OFF_W{1'b0}};
      rp_stop_seq <= {BZA_SEQ_W{1'b0}};
      rp_init_valid <= 1'b0;
      rp_stop_valid <= 1'b0;
      rp_fatal <= 1'b0;
    end else begin
      rp_init_valid <= 1'b0;
      rp_stop_valid <= 1'b0;

      if (zero_b && (ax_rp_b_resp != BZA_AXI_OKAY)) begin
        run_fatal <= 1'b1;
        rp_fatal  <= 1'b1;
      end

      // Follow the walk's fatal flag
      // A ring read error raises it before the walk has stopped.
      if ((state != T_IDLE) && wk_stop_fatal) begin
        run_fatal <= 1'b1;
        rp_fatal  <= 1'b1;
      end

      case (state)
        T_IDLE: begin
          if (start) begin
            state <= T_WALK;
            run_fatal <= 1'b0;
            rp_done <= 1'b0;
            rp_quiesced <= 1'b0;
            rp_stop_reason <= 4'd0;
          end
        end

        // Hold the stop point
        T_WALK: begin
          if (wk_stop) begin
            state <= T_FINISH;
            stop_held <= 1'b1;
          end
        end

        // Report the stop point once every ring read has returned
        // An error on a read still open at the stop makes the walk's stop
        // fatal, so the reason is settled, and the zeroing starts, only after
        // the drain.
        T_FINISH: begin
          if (stop_held && fe_idle) begin
            stop_held <= 1'b0;
            rp_stop_valid <= 1'b1;
            rp_stop_reason <= wk_stop_reason;
            rp_stop_off <= wk_rec_off;
            rp_stop_seq <= wk_exp_seq;
          end

          // Zero the stale ring and drain every transaction
          // The stop point becomes the applied pointer, so a good stop also
          // waits until the port has taken every release of the walk.
          if (zero_complete && (pw_taken || run_fatal || releases_gone)) begin
            state <= T_IDLE;
            if (pw_taken) begin
              rp_quiesced <= 1'b1;
              rp_stop_reason <= STOP_POWER;
            end else begin
              rp_done <= 1'b1;
              rp_init_valid <= !run_fatal;
            end
          end
        end

        default: state <= T_IDLE;
      endcase
    end
  end

endmodule
