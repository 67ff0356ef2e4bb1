// Replay engine checker

module bza_replay_chk (
    input logic clk,
    input logic rst_n,
    input logic pw_taken,
    input logic [39:0] cr_jnl_base,
    input logic rp_ar_valid,
    input logic ax_rp_ar_ready,
    input logic [39:0] rp_ar_addr,
    input logic [7:0] rp_ar_len,
    input logic [3:0] rp_ar_rtag,
    input logic ax_rp_r_valid,
    input logic [1:0] ax_rp_r_resp,
    input logic ax_rp_r_last,
    input logic [3:0] ax_rp_r_rtag,
    input logic rp_aw_valid,
    input logic ax_rp_aw_ready,
    input logic [39:0] rp_aw_addr,
    input logic [7:0] rp_aw_len,
    input logic rp_w_valid,
    input logic ax_rp_w_ready,
    input logic [127:0] rp_w_data,
    input logic [15:0] rp_w_strb,
    input logic rp_w_last,
    input logic ax_rp_b_valid,
    input logic [1:0] ax_rp_b_resp,
    input logic rp_rel_valid,
    input logic ra_rp_rel_ready,
    input logic ra_rp_rel_held,
    input logic [31:0] rp_rel_ppa,
    input logic [2:0] rp_rel_reason,
    input logic [63:0] rp_rel_seq,
    input logic rp_busy,
    input logic rp_done,
    input logic rp_quiesced,
    input logic rp_init_valid,
    input logic rp_cnt_replayed,
    input logic [13:0] rp_stop_off,
    input logic rp_stop_valid,
    input logic [3:0] rp_stop_reason,
    input logic rp_fatal,
    input logic rp_err_axi,
    input logic zero_phase,
    input logic [4:0] walk_state,
    input logic [63:0] exp_seq,
    input logic [14:0] walk_room,
    input logic [3:0] fetch_slots,
    input logic [6:0] fetch_held,
    input logic fetch_idle
);

  localparam logic [3:0] RTAG_TABLE = 4'd8;
  localparam logic [4:0] S_IDLE = 5'd0;
  localparam logic [4:0] S_L2P_R = 5'd7;
  localparam logic [4:0] S_NEXT = 5'd19;
  localparam logic [3:0] STOP_AXI = 4'd6;
  localparam int RING_BEATS = 16384;
  localparam int BURSTS = 16;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Handshake stability
  a_ar_stable :
  assert property (rp_ar_valid && !ax_rp_ar_ready |=> rp_ar_valid && $stable(
      {rp_ar_addr, rp_ar_len, rp_ar_rtag}
  ));
  a_aw_stable :
  assert property (rp_aw_valid && !ax_rp_aw_ready |=> rp_aw_valid && $stable(
      {rp_aw_addr, rp_aw_len}
  ));
  a_w_stable :
  assert property (rp_w_valid && !ax_rp_w_ready |=> rp_w_valid && $stable(
      {rp_w_data, rp_w_strb, rp_w_last}
  ));
  a_rel_stable :
  assert property (rp_rel_valid && !ra_rp_rel_ready |=> rp_rel_valid && $stable(
      {rp_rel_ppa, rp_rel_reason, rp_rel_seq}
  ));

  // Bursts stay inside 16 beats and one 4 KiB page
  a_ar_burst :
  assert property (rp_ar_valid |-> rp_ar_len < 8'd16 &&
                   ({1'b0, rp_ar_addr[11:4]} + {1'b0, rp_ar_len}) < 9'd256);
  a_aw_burst :
  assert property (rp_aw_valid |-> rp_aw_len < 8'd16 &&
                   ({1'b0, rp_aw_addr[11:4]} + {1'b0, rp_aw_len}) < 9'd256);

  // Read data only for bursts in flight
  a_ring_tag :
  assert property (ax_rp_r_valid && ax_rp_r_rtag != RTAG_TABLE |->
                   ax_rp_r_rtag < 4'd4 && fetch_slots[ax_rp_r_rtag[1:0]]);
  a_table_tag :
  assert property (ax_rp_r_valid && ax_rp_r_rtag == RTAG_TABLE |-> walk_state == S_L2P_R);
  a_table_last :
  assert property (ax_rp_r_valid && ax_rp_r_rtag == RTAG_TABLE && ax_rp_r_last |=>
                   walk_state != S_L2P_R);
  a_held :
  assert property (fetch_held <= 7'd64);

  // W beats follow their addresses and B follows W
  logic [7:0] len_queue[BURSTS];
  logic [3:0] len_wr;
  logic [3:0] len_rd;
  logic [4:0] w_open;
  logic [7:0] w_beat;
  logic [4:0] b_open;

  wire aw_fire = rp_aw_valid && ax_rp_aw_ready;
  wire w_fire = rp_w_valid && ax_rp_w_ready;
  wire w_done = w_fire && rp_w_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      len_wr <= '0;
      len_rd <= '0;
      w_open <= '0;
      w_beat <= '0;
      b_open <= '0;
    end else begin
      if (aw_fire) begin
        len_queue[len_wr] <= rp_aw_len;
        len_wr <= len_wr + 1'b1;
      end
      if (w_fire) begin
        w_beat <= rp_w_last ? 8'd0 : w_beat + 1'b1;
      end
      if (w_done) begin
        len_rd <= len_rd + 1'b1;
      end
      w_open <= w_open + 5'(aw_fire) - 5'(w_done);
      b_open <= b_open + 5'(w_done) - 5'(ax_rp_b_valid);
    end
  end

  a_w_after_aw :
  assert property (w_fire |-> w_open != 0 || aw_fire);
  a_w_length :
  assert property (w_fire && w_open != 0 |-> rp_w_last == (w_beat == len_queue[len_rd]));
  a_b_after_w :
  assert property (ax_rp_b_valid |-> b_open != 0);
  a_w_bursts :
  assert property (w_open <= 5'd16);

  // Sequence moves by one for each applied record
  a_seq_step :
  assert property (walk_state == S_NEXT |=> exp_seq == $past(exp_seq) + 64'd1);
  a_seq_hold :
  assert property (walk_state != S_NEXT && walk_state != S_IDLE |=> $stable(exp_seq));
  a_applied_pulse :
  assert property (rp_cnt_replayed |-> walk_state == S_NEXT);
  a_rel_seq :
  assert property ($rose(rp_rel_valid) |-> rp_rel_seq == exp_seq);
  a_rel_reason :
  assert property (rp_rel_valid |-> rp_rel_reason <= 3'd4);

  // Ring writes only from the stop point up to the head
  wire [39:0] aw_delta = rp_aw_addr - cr_jnl_base;
  wire [13:0] aw_off = aw_delta[17:4];
  wire in_ring = (rp_aw_addr >= cr_jnl_base) && (aw_delta < 40'(RING_BEATS * 16));
  wire [13:0] from_stop = aw_off - rp_stop_off;

  a_table_write_off_ring :
  assert property (rp_aw_valid && !zero_phase |-> !in_ring);
  a_zero_in_range :
  assert property (rp_aw_valid && zero_phase |->
                   in_ring && ({1'b0, from_stop} + 15'(rp_aw_len) + 15'd1) <= walk_room);
  a_zero_data :
  assert property (rp_w_valid && zero_phase |-> rp_w_data == '0 && rp_w_strb == '1);

  // Nothing new starts after a power failure
  a_power_ar :
  assert property (pw_taken && (!rp_ar_valid || ax_rp_ar_ready) |=> !rp_ar_valid);
  a_power_aw :
  assert property (pw_taken && (!rp_aw_valid || ax_rp_aw_ready) |=> !rp_aw_valid);

  // Completion status
  a_done_or_quiesced :
  assert property (!(rp_done && rp_quiesced));
  a_init_with_done :
  assert property (rp_init_valid |-> rp_done);

  // Move the pointer only after the port has taken every release
  a_init_after_releases :
  assert property (rp_init_valid |-> !rp_rel_valid && !ra_rp_rel_held);
  a_quiesced_drained :
  assert property ($rose(
      rp_quiesced
  ) |-> fetch_idle && w_open == 0 && b_open == 0 && !rp_ar_valid && !rp_aw_valid);
  a_done_drained :
  assert property ($rose(
      rp_done
  ) |-> fetch_idle && w_open == 0 && b_open == 0 && !rp_ar_valid && !rp_aw_valid);

  // Error responses of one replay
  // Every read error, used or not, and every table write error stop the walk
  // with reason 6. Responses end before the stop is reported.
  wire  read_error = ax_rp_r_valid && ax_rp_r_resp != 2'b00;
  wire  table_read_error = read_error && ax_rp_r_rtag == RTAG_TABLE;
  wire  ring_read_error = read_error && ax_rp_r_rtag != RTAG_TABLE;
  wire  walk_write_error = ax_rp_b_valid && !zero_phase && ax_rp_b_resp != 2'b00;
  wire  zero_write_error = ax_rp_b_valid && zero_phase && ax_rp_b_resp != 2'b00;

  // Track the errors and the stop report
  logic error_seen;
  logic table_error_seen;
  logic zero_failed;
  logic stop_reported;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_seen <= 1'b0;
      table_error_seen <= 1'b0;
      zero_failed <= 1'b0;
      stop_reported <= 1'b0;
    end else if (!rp_busy) begin
      error_seen <= 1'b0;
      table_error_seen <= 1'b0;
      zero_failed <= 1'b0;
      stop_reported <= 1'b0;
    end else begin
      if (read_error || walk_write_error) error_seen <= 1'b1;
      if (table_read_error) table_error_seen <= 1'b1;
      if (zero_write_error) zero_failed <= 1'b1;
      if (rp_stop_valid) stop_reported <= 1'b1;
    end
  end

  a_error_stop :
  assert property (rp_stop_valid && error_seen |-> rp_stop_reason == STOP_AXI && rp_fatal);
  a_error_no_zero :
  assert property (rp_aw_valid && zero_phase |-> !error_seen);

  // Apply nothing more once an error response has come
  // The record at the stop point may finish a table write that was already
  // issued, but no record is counted and no table write starts.
  a_error_no_apply :
  assert property (error_seen |-> !rp_cnt_replayed);
  a_error_no_table_write :
  assert property ($rose(rp_aw_valid && !zero_phase) |-> !error_seen);

  // Raise FATAL two cycles after a ring read error
  a_ring_error_fatal :
  assert property (ring_read_error |-> ##2 rp_fatal);
  a_no_read_after_stop :
  assert property (stop_reported |-> !ax_rp_r_valid);
  a_stop_before_end :
  assert property ($rose(rp_done || rp_quiesced) |-> stop_reported);
  a_stop_once :
  assert property (rp_stop_valid |-> !stop_reported);

  // A zeroing write error keeps the stop reason and ends the zeroing
  a_zero_error_fatal :
  assert property (zero_write_error |=> rp_fatal && $stable(rp_stop_reason));
  a_zero_error_halt :
  assert property (zero_phase && $rose(rp_aw_valid) |-> !$past(zero_failed));

  // Log the first error of a table read once
  a_table_error_logged :
  assert property (table_read_error && !table_error_seen |=> rp_err_axi);
  a_table_error_once :
  assert property (rp_err_axi |-> $past(table_read_error && !table_error_seen));

  // Stop within the bound after a power failure
  // The bound is 280 A + 2 R + 147 cycles, where the memory accepts every
  // request within A cycles and answers within R (A = 8, R = 256, as in the
  // memory port checker). It holds only while the replay ports see the waits
  // and response times that the memory port gives at those values, so a stop
  // during which the memory or a unit testbench broke one of them is not
  // judged.
  localparam int ACCEPT_BOUND = 8;
  localparam int RESPONSE_BOUND = 256;
  localparam int AR_BOUND = 3 * ACCEPT_BOUND - 1;
  localparam int AW_BOUND = 2 * ACCEPT_BOUND - 1;
  localparam int W_BOUND = 2 * ACCEPT_BOUND;
  localparam int B_BOUND = 2 * ACCEPT_BOUND + RESPONSE_BOUND - 1;
  localparam int R_BOUND = 2 * ACCEPT_BOUND + RESPONSE_BOUND;
  localparam int QUIESCE_BOUND = 280 * ACCEPT_BOUND + 2 * RESPONSE_BOUND + 147;
  localparam int TAGS = 16;

  // Count the request waits
  int ar_wait;
  int aw_wait;
  int w_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_wait <= 0;
      aw_wait <= 0;
      w_wait  <= 0;
    end else begin
      ar_wait <= (rp_ar_valid && !ax_rp_ar_ready) ? ar_wait + 1 : 0;
      aw_wait <= (rp_aw_valid && !ax_rp_aw_ready) ? aw_wait + 1 : 0;
      w_wait  <= (rp_w_valid && !ax_rp_w_ready && w_open != 0) ? w_wait + 1 : 0;
    end
  end

  // Time the open reads and the oldest open write
  // Ages count from the cycle after the AR or the last W beat.
  logic [31:0] now;
  logic [TAGS-1:0] read_open;
  logic [31:0] read_start[TAGS];
  logic [31:0] write_start[BURSTS];
  logic [3:0] write_wr;
  logic [3:0] write_rd;

  wire ar_fire = rp_ar_valid && ax_rp_ar_ready;
  wire r_done = ax_rp_r_valid && ax_rp_r_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now <= '0;
      read_open <= '0;
      write_wr <= '0;
      write_rd <= '0;
    end else begin
      now <= now + 32'd1;
      for (int tag = 0; tag < TAGS; tag++) begin
        if (ar_fire && rp_ar_rtag == 4'(tag)) begin
          read_open[tag]  <= 1'b1;
          read_start[tag] <= now + 32'd1;
        end else if (r_done && ax_rp_r_rtag == 4'(tag)) begin
          read_open[tag] <= 1'b0;
        end
      end
      if (w_done) begin
        write_start[write_wr] <= now + 32'd1;
        write_wr <= write_wr + 1'b1;
      end
      if (ax_rp_b_valid && b_open != 0) begin
        write_rd <= write_rd + 1'b1;
      end
    end
  end

  // Flag a wait or response past the port bounds
  logic read_over;

  always_comb begin
    read_over = 1'b0;
    for (int tag = 0; tag < TAGS; tag++) begin
      if (read_open[tag] && now - read_start[tag] > R_BOUND) read_over = 1'b1;
    end
  end

  wire write_over = b_open != 0 && now - write_start[write_rd] > B_BOUND;
  wire envelope_broken = ar_wait > AR_BOUND || aw_wait > AW_BOUND || w_wait > W_BOUND ||
      read_over || write_over;

  // Judge a stop only while the envelope held since the take
  int busy_taken;
  logic envelope_kept;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_taken <= 0;
      envelope_kept <= 1'b1;
    end else if (pw_taken && rp_busy) begin
      busy_taken <= busy_taken + 1;
      if (envelope_broken) envelope_kept <= 1'b0;
    end else begin
      busy_taken <= 0;
      envelope_kept <= 1'b1;
    end
  end

  a_quiesce_bound :
  assert property (busy_taken <= QUIESCE_BOUND || !envelope_kept || envelope_broken)
  else $error("replay still busy %0d cycles after the power failure", busy_taken);
  a_quiesced_at_stop :
  assert property (pw_taken && $fell(rp_busy) |-> rp_quiesced);

  // Cover the main outcomes
  c_release :
  cover property (rp_rel_valid && ra_rp_rel_ready);
  c_zero_write :
  cover property (zero_phase && rp_aw_valid && ax_rp_aw_ready);
  c_done :
  cover property ($rose(rp_done));
  c_quiesced :
  cover property ($rose(rp_quiesced));
  c_quiesce_judged :
  cover property (pw_taken && $fell(rp_busy) && envelope_kept);
  c_error_stop :
  cover property (rp_stop_valid && error_seen);
  c_table_error_logged :
  cover property (rp_err_axi);

endmodule

bind bza_replay bza_replay_chk u_replay_chk (
    .clk(clk),
    .rst_n(rst_n),
    .pw_taken(pw_taken),
    .cr_jnl_base(cr_jnl_base),
    .rp_ar_valid(rp_ar_valid),
    .ax_rp_ar_ready(ax_rp_ar_ready),
    .rp_ar_addr(rp_ar_addr),
    .rp_ar_len(rp_ar_len),
    .rp_ar_rtag(rp_ar_rtag),
    .ax_rp_r_valid(ax_rp_r_valid),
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
    .ra_rp_rel_held(ra_rp_rel_held),
    .rp_rel_ppa(rp_rel_ppa),
    .rp_rel_reason(rp_rel_reason),
    .rp_rel_seq(rp_rel_seq),
    .rp_busy(rp_busy),
    .rp_done(rp_done),
    .rp_quiesced(rp_quiesced),
    .rp_init_valid(rp_init_valid),
    .rp_cnt_replayed(rp_cnt_replayed),
    .rp_stop_off(rp_stop_off),
    .rp_stop_valid(rp_stop_valid),
    .rp_stop_reason(rp_stop_reason),
    .rp_fatal(rp_fatal),
    .rp_err_axi(rp_err_axi),
    .zero_phase(zero_phase),
    .walk_state(u_walk.state),
    .exp_seq(u_walk.exp_seq),
    .walk_room(u_walk.room),
    .fetch_slots(u_fetch.slot_busy),
    .fetch_held(u_fetch.held),
    .fetch_idle(u_fetch.fe_idle)
);
