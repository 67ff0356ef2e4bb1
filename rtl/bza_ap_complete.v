// Apply completion path

module bza_ap_complete (
    clk,
    rst_n,
    ax_ap_b_valid,
    ax_ap_b_resp,
    cq_valid,
    cq_ready,
    cq_win,
    cq_slot,
    cq_seq,
    cq_end_off,
    cq_first_group,
    cq_last_group,
    cq_mask,
    cq_rows,
    cq_gc,
    cq_landed,
    cq_gc_ppa,
    cq_gc_tag,
    pw_freeze,
    cp_old_rd_valid,
    cp_old_rd_addr,
    cp_old_rd_data,
    ap_rel_valid,
    ra_ap_rel_ready,
    ra_ap_rel_held,
    ap_rel_ppa,
    ap_rel_reason,
    ap_rel_seq,
    ap_row_free_valid,
    ap_row_free_row,
    ap_slot_free_valid,
    ap_slot_free_slot,
    cp_unlock_valid,
    cp_unlock_ready,
    cp_unlock_win,
    cp_unlock_slot,
    ap_applied_valid,
    ap_applied_seq,
    ap_applied_off,
    cp_gc_rsp_valid,
    cp_gc_rsp_free,
    cp_gc_rsp_tag,
    cp_gc_rsp_result,
    cp_gc_busy,
    ap_cnt_gc_landed,
    ap_cnt_gc_dropped,
    cp_write_error
);

  `include "bza_params.vh"
  `include "bza_defs.vh"

  localparam [2:0] CP_IDLE = 3'd0;
  localparam [2:0] CP_RUN = 3'd1;
  localparam [2:0] CP_SLOT = 3'd2;
  localparam [2:0] CP_UNLOCK = 3'd3;
  localparam [2:0] CP_APPLIED = 3'd4;
  localparam [2:0] CP_GC = 3'd5;
  localparam [2:0] CP_GC_WAIT = 3'd6;

  localparam [1:0] RL_LOAD = 2'd0;
  localparam [1:0] RL_SCAN = 2'd1;
  localparam [1:0] RL_DONE = 2'd2;

  localparam integer OK_W = 4;
  localparam integer OLD_ADDR_W = BZA_WIN_W + BZA_GROUP_W;

  input wire clk;
  input wire rst_n;
  input wire ax_ap_b_valid;
  input wire [1:0] ax_ap_b_resp;
  input wire cq_valid;
  output wire cq_ready;
  input wire [BZA_WIN_W-1:0] cq_win;
  input wire [BZA_SLOT_W-1:0] cq_slot;
  input wire [BZA_SEQ_W-1:0] cq_seq;
  input wire [BZA_RING_OFF_W-1:0] cq_end_off;
  input wire [BZA_GROUP_W-1:0] cq_first_group;
  input wire [BZA_GROUP_W-1:0] cq_last_group;
  input wire [BZA_CHUNK_MUS-1:0] cq_mask;
  input wire [BZA_ROWLIST_W-1:0] cq_rows;
  input wire cq_gc;
  input wire cq_landed;
  input wire [BZA_PPA_W-1:0] cq_gc_ppa;
  input wire [BZA_GC_TAG_W-1:0] cq_gc_tag;
  input wire pw_freeze;
  output wire cp_old_rd_valid;
  output wire [OLD_ADDR_W-1:0] cp_old_rd_addr;
  input wire [BZA_ROW_BITS-1:0] cp_old_rd_data;
  output wire ap_rel_valid;
  input wire ra_ap_rel_ready;
  input wire ra_ap_rel_held;
  output wire [BZA_PPA_W-1:0] ap_rel_ppa;
  output wire [2:0] ap_rel_reason;
  output wire [BZA_SEQ_W-1:0] ap_rel_seq;
  output wire ap_row_free_valid;
  output wire [BZA_ROW_W-1:0] ap_row_free_row;
  output wire ap_slot_free_valid;
  output wire [BZA_SLOT_W-1:0] ap_slot_free_slot;
  output wire cp_unlock_valid;
  input wire cp_unlock_ready;
  output wire [BZA_WIN_W-1:0] cp_unlock_win;
  output wire [BZA_SLOT_W-1:0] cp_unlock_slot;
  output wire ap_applied_valid;
  output wire [BZA_SEQ_W-1:0] ap_applied_seq;
  output wire [BZA_RING_OFF_W-1:0] ap_applied_off;
  output wire cp_gc_rsp_valid;
  input wire cp_gc_rsp_free;
  output wire [BZA_GC_TAG_W-1:0] cp_gc_rsp_tag;
  output wire [1:0] cp_gc_rsp_result;
  output wire cp_gc_busy;
  output reg ap_cnt_gc_landed;
  output reg ap_cnt_gc_dropped;
  output wire cp_write_error;

  reg [2:0] state;
  reg [1:0] release_phase;
  reg [OK_W-1:0] ok_count;
  reg write_error;
  reg freeing;
  reg [BZA_GROUP_W-1:0] free_group;
  reg [BZA_GROUP_W-1:0] release_group;
  reg [BZA_LANES-1:0] scan_pending;
  reg [BZA_ROW_BITS-1:0] scan_ppas;
  reg [BZA_SEQ_W-1:0] next_seq;

  // Release output register
  reg release_valid;
  reg [BZA_PPA_W-1:0] release_ppa;
  reg [2:0] release_reason;
  reg [BZA_SEQ_W-1:0] release_seq;

  // Write responses
  // A dropped GC remap wrote nothing, so it completes without a response.
  wire response_ok = ax_ap_b_valid && (ax_ap_b_resp == BZA_AXI_OKAY) && !write_error;
  wire cq_wrote = !cq_gc || cq_landed;
  wire start = (state == CP_IDLE) && cq_valid && (!cq_wrote || (ok_count != {OK_W{1'b0}}));

  // Lowest pending lane
  reg [BZA_LANES-1:0] lowest_lane;
  reg [BZA_PPA_W-1:0] lowest_ppa;
  integer lane;
  always @* begin
    lowest_lane = {BZA_LANES{1'b0}};
    lowest_ppa  = scan_ppas[BZA_PPA_W-1:0];
    for (lane = BZA_LANES - 1; lane >= 0; lane = lane - 1) begin
      if (scan_pending[lane]) begin
        lowest_lane = {BZA_LANES{1'b0}};
        lowest_lane[lane] = 1'b1;
        lowest_ppa = scan_ppas[lane*BZA_PPA_W+:BZA_PPA_W];
      end
    end
  end

  // Mapped lanes of the loaded row
  reg [BZA_LANES-1:0] mapped_lanes;
  always @* begin
    for (lane = 0; lane < BZA_LANES; lane = lane + 1) begin
      mapped_lanes[lane] = cq_mask[release_group*BZA_LANES+lane]
          && (cp_old_rd_data[lane*BZA_PPA_W+:BZA_PPA_W] != BZA_PPA_NONE);
    end
  end

  // Quiesce drops the releases still owed and stops waiting on the release
  // port, whose consumer is losing power too. A release already offered stays
  // valid until it is taken.
  wire [BZA_LANES-1:0] live_pending = pw_freeze ? {BZA_LANES{1'b0}} : scan_pending;
  wire output_free = !release_valid || ra_ap_rel_ready;

  // A record's releases are gone only once the port has taken them, not when
  // the arbiter takes them into its output stage.
  wire releases_gone = pw_freeze || (!release_valid && !ra_ap_rel_held);
  wire scanning = (state == CP_RUN) && (release_phase == RL_SCAN);
  wire emit = scanning && (|live_pending) && output_free;
  wire [BZA_LANES-1:0] remaining = live_pending & ~(emit ? lowest_lane : {BZA_LANES{1'b0}});
  wire group_done = scanning && (remaining == {BZA_LANES{1'b0}});
  wire more_groups = (release_group != cq_last_group);
  wire release_done = (release_phase == RL_DONE) && !freeing && releases_gone;

  // GC release and response
  wire gc_post = (state == CP_GC) && !pw_freeze && output_free && cp_gc_rsp_free;
  wire gc_finish = (state == CP_GC) && (pw_freeze || (output_free && cp_gc_rsp_free));

  // Old-PPA row reads
  assign cp_old_rd_valid = (start && !cq_gc) || (group_done && more_groups);
  assign cp_old_rd_addr  = start ? {cq_win, cq_first_group} : {cq_win, release_group + 1'b1};

  // Completion sequence
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= CP_IDLE;
      release_phase <= RL_DONE;
      freeing <= 1'b0;
      free_group <= {BZA_GROUP_W{1'b0}};
      release_group <= {BZA_GROUP_W{1'b0}};
      scan_pending <= {BZA_LANES{1'b0}};
    end else begin
      case (state)
        CP_IDLE: begin
          if (start) begin
            if (cq_gc) begin
              state <= CP_GC;
            end else begin
              state <= CP_RUN;
              release_phase <= RL_LOAD;
              release_group <= cq_first_group;
              freeing <= 1'b1;
              free_group <= cq_first_group;
            end
          end
        end
        CP_GC: begin
          if (gc_finish) begin
            state <= pw_freeze ? CP_UNLOCK : CP_GC_WAIT;
          end
        end
        CP_GC_WAIT: begin
          if (releases_gone) begin
            state <= CP_UNLOCK;
          end
        end
        CP_RUN: begin
          if (freeing) begin
            free_group <= free_group + 1'b1;
            if (free_group == cq_last_group) begin
              freeing <= 1'b0;
            end
          end
          case (release_phase)
            RL_LOAD: begin
              scan_pending  <= mapped_lanes;
              release_phase <= RL_SCAN;
            end
            RL_SCAN: begin
              scan_pending <= remaining;
              if (group_done) begin
                if (more_groups) begin
                  release_group <= release_group + 1'b1;
                  release_phase <= RL_LOAD;
                end else begin
                  release_phase <= RL_DONE;
                end
              end
            end
            default: begin
              release_phase <= RL_DONE;
            end
          endcase
          if (release_done) begin
            state <= CP_SLOT;
          end
        end
        CP_SLOT: begin
          state <= CP_UNLOCK;
        end
        CP_UNLOCK: begin
          if (cp_unlock_ready) begin
            state <= CP_APPLIED;
          end
        end
        CP_APPLIED: begin
          state <= CP_IDLE;
        end
        default: begin
          state <= CP_IDLE;
        end
      endcase
    end
  end

  // Datapath captures
  always @(posedge clk) begin
    if (start || ((state == CP_UNLOCK) && cp_unlock_ready)) begin
      next_seq <= start ? cq_seq : next_seq + 1'b1;
    end
    if ((state == CP_RUN) && (release_phase == RL_LOAD)) begin
      scan_ppas <= cp_old_rd_data;
    end
    if (emit) begin
      release_ppa <= lowest_ppa;
      release_reason <= BZA_REL_OVERWRITTEN;
      release_seq <= cq_seq;
    end else if (gc_post) begin
      release_ppa <= cq_gc_ppa;
      release_reason <= cq_landed ? BZA_REL_GC_SOURCE : BZA_REL_GC_DROPPED;
      release_seq <= cq_seq;
    end
  end

  // Release handshake
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_valid <= 1'b0;
    end else if (emit || gc_post) begin
      release_valid <= 1'b1;
    end else if (ra_ap_rel_ready) begin
      release_valid <= 1'b0;
    end
  end

  // GC counter pulses
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ap_cnt_gc_landed  <= 1'b0;
      ap_cnt_gc_dropped <= 1'b0;
    end else begin
      ap_cnt_gc_landed  <= gc_finish && cq_landed;
      ap_cnt_gc_dropped <= gc_finish && !cq_landed;
    end
  end

  // Response accounting
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ok_count <= {OK_W{1'b0}};
      write_error <= 1'b0;
    end else begin
      if (ax_ap_b_valid && (ax_ap_b_resp != BZA_AXI_OKAY)) begin
        write_error <= 1'b1;
      end
      ok_count <= ok_count + {{(OK_W - 1) {1'b0}}, response_ok}
                - {{(OK_W - 1) {1'b0}}, (state == CP_APPLIED) && cq_wrote};
    end
  end

  assign ap_rel_valid = release_valid;
  assign ap_rel_ppa = release_ppa;
  assign ap_rel_reason = release_reason;
  assign ap_rel_seq = release_seq;

  assign ap_row_free_valid = (state == CP_RUN) && freeing;
  assign ap_row_free_row = cq_rows[free_group*BZA_ROW_W+:BZA_ROW_W];

  assign ap_slot_free_valid = (state == CP_SLOT);
  assign ap_slot_free_slot = cq_slot;

  assign cp_unlock_valid = (state == CP_UNLOCK);
  assign cp_unlock_win = cq_win;
  assign cp_unlock_slot = cq_slot;

  assign ap_applied_valid = (state == CP_APPLIED);
  assign ap_applied_seq = next_seq;
  assign ap_applied_off = cq_end_off;
  assign cq_ready = (state == CP_APPLIED);

  assign cp_gc_rsp_valid = gc_post;
  assign cp_gc_rsp_tag = cq_gc_tag;
  assign cp_gc_rsp_result = cq_landed ? BZA_GC_LANDED : BZA_GC_DROPPED;
  assign cp_gc_busy = (state == CP_GC);

  assign cp_write_error = write_error;

endmodule
