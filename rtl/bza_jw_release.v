// Durable release record processing

module bza_jw_release (
    clk,
    rst_n,
    pw_freeze,
    job_valid,
    job_pop,
    job_seq,
    job_retire_cnt,
    job_retire_first,
    job_has_slot,
    job_slot,
    job_mask,
    job_tag,
    retire_ring,
    rows_rd_valid,
    rows_rd_taken,
    rows_rd_slot,
    rows_data,
    new_rd_valid,
    new_rd_taken,
    new_rd_row,
    new_data_valid,
    new_data,
    new_state,
    jw_rel_valid,
    ra_jw_rel_ready,
    jw_rel_ppa,
    jw_rel_reason,
    jw_rel_seq,
    jw_pt_retire_pop_valid,
    jw_pt_retire_pop_cnt,
    jw_row_free_valid,
    jw_row_free_row,
    jw_slot_free_valid,
    jw_slot_free_slot,
    cpl_push_ok,
    cpl_push,
    cpl_tag
);

  `include "bza_params.vh"
  `include "bza_defs.vh"

  localparam integer RETIRE_IDX_W = 3;
  localparam integer RING_W = BZA_RETIRE_DEPTH * BZA_PPA_W;
  localparam integer STATE_BITS = 2 * BZA_LANES;

  input wire clk;
  input wire rst_n;
  input wire pw_freeze;
  input wire job_valid;
  output wire job_pop;
  input wire [BZA_SEQ_W-1:0] job_seq;
  input wire [3:0] job_retire_cnt;
  input wire [RETIRE_IDX_W-1:0] job_retire_first;
  input wire job_has_slot;
  input wire [BZA_SLOT_W-1:0] job_slot;
  input wire [BZA_CHUNK_MUS-1:0] job_mask;
  input wire [BZA_HTAG_W-1:0] job_tag;
  input wire [RING_W-1:0] retire_ring;
  output wire rows_rd_valid;
  input wire rows_rd_taken;
  output wire [BZA_SLOT_W-1:0] rows_rd_slot;
  input wire [BZA_ROWLIST_W-1:0] rows_data;
  output wire new_rd_valid;
  input wire new_rd_taken;
  output wire [BZA_ROW_W-1:0] new_rd_row;
  input wire new_data_valid;
  input wire [BZA_ROW_BITS-1:0] new_data;
  input wire [STATE_BITS-1:0] new_state;
  output wire jw_rel_valid;
  input wire ra_jw_rel_ready;
  output wire [BZA_PPA_W-1:0] jw_rel_ppa;
  output wire [2:0] jw_rel_reason;
  output wire [BZA_SEQ_W-1:0] jw_rel_seq;
  output wire jw_pt_retire_pop_valid;
  output wire [3:0] jw_pt_retire_pop_cnt;
  output wire jw_row_free_valid;
  output wire [BZA_ROW_W-1:0] jw_row_free_row;
  output wire jw_slot_free_valid;
  output wire [BZA_SLOT_W-1:0] jw_slot_free_slot;
  input wire cpl_push_ok;
  output wire cpl_push;
  output wire [BZA_HTAG_W-1:0] cpl_tag;

  // Release states
  localparam [3:0] REL_IDLE = 4'd0;
  localparam [3:0] REL_RETIRED = 4'd1;
  localparam [3:0] REL_ROWS = 4'd2;
  localparam [3:0] REL_ROWS_DATA = 4'd3;
  localparam [3:0] REL_READ = 4'd4;
  localparam [3:0] REL_DATA = 4'd5;
  localparam [3:0] REL_LANES = 4'd6;
  localparam [3:0] REL_ROW_FREE = 4'd7;
  localparam [3:0] REL_DONE = 4'd8;

  // Touched groups of the slot
  function [BZA_GROUPS-1:0] touched;
    input [BZA_CHUNK_MUS-1:0] mask;
    integer group;
    begin
      touched = {BZA_GROUPS{1'b0}};
      for (group = 0; group < BZA_GROUPS; group = group + 1) begin
        touched[group] = |mask[group*BZA_LANES+:BZA_LANES];
      end
    end
  endfunction

  // Lowest set lane
  function [1:0] lowest_lane;
    input [BZA_LANES-2:0] lanes;
    begin
      if (lanes[0]) lowest_lane = 2'd0;
      else if (lanes[1]) lowest_lane = 2'd1;
      else if (lanes[2]) lowest_lane = 2'd2;
      else lowest_lane = 2'd3;
    end
  endfunction

  reg [3:0] state_q;
  reg [BZA_SEQ_W-1:0] seq_q;
  reg [3:0] retire_cnt_q;
  reg [RETIRE_IDX_W-1:0] retire_next_q;
  reg [3:0] retire_done_q;
  reg has_slot_q;
  reg [BZA_SLOT_W-1:0] slot_q;
  reg [BZA_CHUNK_MUS-1:0] mask_q;
  reg [BZA_HTAG_W-1:0] tag_q;
  reg [BZA_GROUPS-1:0] groups_left_q;
  reg [BZA_GROUP_W-1:0] group_q;
  reg [BZA_ROWLIST_W-1:0] rows_q;
  reg [BZA_ROW_BITS-1:0] ppas_q;
  reg [BZA_LANES-1:0] lanes_q;

  wire start = (state_q == REL_IDLE) && job_valid && !pw_freeze;
  wire [BZA_ROW_W-1:0] group_row = rows_q[group_q*BZA_ROW_W+:BZA_ROW_W];

  // Offer releases
  wire retired_release = (state_q == REL_RETIRED);
  wire rolled_release = (state_q == REL_LANES) && (lanes_q != {BZA_LANES{1'b0}});
  wire [1:0] lane = lowest_lane(lanes_q[BZA_LANES-2:0]);
  assign jw_rel_valid = (retired_release || rolled_release) && !pw_freeze;
  assign jw_rel_ppa = retired_release ? retire_ring[retire_next_q*BZA_PPA_W+:BZA_PPA_W]
      : ppas_q[lane*BZA_PPA_W+:BZA_PPA_W];
  assign jw_rel_reason = retired_release ? BZA_REL_RETIRED : BZA_REL_ROLLED_BACK;
  assign jw_rel_seq = seq_q;
  wire released = jw_rel_valid && ra_jw_rel_ready;
  wire retired_last = (retire_done_q == retire_cnt_q - 1'b1);

  // Pop the retire queue after its last PPA is released
  assign jw_pt_retire_pop_valid = released && retired_release && retired_last;
  assign jw_pt_retire_pop_cnt = retire_cnt_q;

  // Read the shadow map
  assign rows_rd_valid = (state_q == REL_ROWS);
  assign rows_rd_slot = slot_q;
  assign new_rd_valid = (state_q == REL_READ);
  assign new_rd_row = group_row;

  // Free the rows and the slot
  wire groups_last = ((groups_left_q & ~({{(BZA_GROUPS - 1) {1'b0}}, 1'b1} << group_q))
      == {BZA_GROUPS{1'b0}});
  assign jw_row_free_valid = (state_q == REL_ROW_FREE) && !pw_freeze;
  assign jw_row_free_row   = group_row;
  wire finish = (state_q == REL_DONE) && (!has_slot_q || cpl_push_ok);
  assign jw_slot_free_valid = finish && has_slot_q && !pw_freeze;
  assign jw_slot_free_slot = slot_q;
  assign cpl_push = finish && has_slot_q && !pw_freeze;
  assign cpl_tag = tag_q;

  // Drop jobs after the freeze, when nothing new may be released
  assign job_pop = finish || (pw_freeze && job_valid && (state_q == REL_IDLE));

  always @(posedge clk) begin
    if (start) begin
      seq_q <= job_seq;
      retire_cnt_q <= job_retire_cnt;
      slot_q <= job_slot;
      mask_q <= job_mask;
      tag_q <= job_tag;
    end
    if (state_q == REL_ROWS_DATA) begin
      rows_q <= rows_data;
    end
    if ((state_q == REL_DATA) && new_data_valid) begin
      ppas_q <= new_data;
    end
  end

  // Step the release
  integer lane_index;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= REL_IDLE;
      has_slot_q <= 1'b0;
      retire_next_q <= {RETIRE_IDX_W{1'b0}};
      retire_done_q <= 4'd0;
      groups_left_q <= {BZA_GROUPS{1'b0}};
      group_q <= {BZA_GROUP_W{1'b0}};
      lanes_q <= {BZA_LANES{1'b0}};
    end else if (pw_freeze && (state_q != REL_READ)) begin
      // Stop at the freeze, except for a new-PPA read that must stay until taken
      state_q <= REL_IDLE;
    end else begin
      case (state_q)
        REL_IDLE: begin
          if (start) begin
            has_slot_q <= job_has_slot;
            retire_next_q <= job_retire_first;
            retire_done_q <= 4'd0;
            state_q <= (job_retire_cnt != 4'd0) ? REL_RETIRED : (job_has_slot ? REL_ROWS : REL_DONE);
          end
        end
        REL_RETIRED: begin
          if (released) begin
            retire_next_q <= retire_next_q + 1'b1;
            retire_done_q <= retire_done_q + 1'b1;
            if (retired_last) begin
              state_q <= has_slot_q ? REL_ROWS : REL_DONE;
            end
          end
        end
        REL_ROWS: begin
          if (rows_rd_taken) begin
            state_q <= REL_ROWS_DATA;
          end
        end
        REL_ROWS_DATA: begin
          state_q <= REL_READ;
          groups_left_q <= touched(mask_q);
          group_q <= {BZA_GROUP_W{1'b0}};
          for (lane_index = BZA_GROUPS - 1; lane_index >= 0; lane_index = lane_index - 1) begin
            if (mask_q[lane_index*BZA_LANES+:BZA_LANES] != {BZA_LANES{1'b0}}) begin
              group_q <= lane_index[BZA_GROUP_W-1:0];
            end
          end
        end
        REL_READ: begin
          if (new_rd_taken) begin
            state_q <= REL_DATA;
          end
        end
        REL_DATA: begin
          // Keep the programmed entries of the command
          state_q <= REL_LANES;
          for (lane_index = 0; lane_index < BZA_LANES; lane_index = lane_index + 1) begin
            lanes_q[lane_index] <= mask_q[group_q*BZA_LANES+lane_index]
                && (new_state[2*lane_index+:2] == BZA_ENT_PROGRAMMED);
          end
        end
        REL_LANES: begin
          if (lanes_q == {BZA_LANES{1'b0}}) begin
            state_q <= REL_ROW_FREE;
          end else if (released) begin
            lanes_q[lane] <= 1'b0;
          end
        end
        REL_ROW_FREE: begin
          groups_left_q[group_q] <= 1'b0;
          group_q <= group_q + 1'b1;
          state_q <= groups_last ? REL_DONE : REL_READ;
        end
        REL_DONE: begin
          if (finish) begin
            state_q <= REL_IDLE;
          end
        end
        default: state_q <= REL_IDLE;
      endcase
    end
  end

endmodule
