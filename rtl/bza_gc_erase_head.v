// Bzura-GC erase-wait queue head

module bza_gc_erase_head (
    clk,
    rst_n,
    cr_frozen,
    cr_head_seq,
    floors_ok,
    head_valid,
    head_sb,
    head_snap,
    head_pop,
    req_valid,
    req_op,
    req_state,
    req_grant,
    rsp_valid,
    rsp_ok,
    rsp_state,
    rsp_count,
    fence_ack,
    fence_req,
    er_fl_valid,
    er_fl_sb,
    fl_er_ready,
    fl_er_cpl_valid,
    fl_er_cpl_status,
    evt_erase,
    evt_erase_fail,
    evt_stuck
);

  `include "bza_gc_params.vh"
  `include "bza_gc_defs.vh"

  localparam integer SH = BZA_GC_SHARDS;
  localparam integer SEQ_W = BZA_GC_SEQ_W;
  localparam integer SB_W = BZA_GC_SB_W;
  localparam integer CNT_W = BZA_GC_CNT_W;
  localparam integer ST_W = BZA_GC_STATE_W;
  localparam integer OP_W = BZA_GC_OP_W;

  // Head states
  localparam [2:0] H_IDLE = 3'd0;
  localparam [2:0] H_READ = 3'd1;
  localparam [2:0] H_FENCE = 3'd2;
  localparam [2:0] H_ERASE = 3'd3;
  localparam [2:0] H_CPL = 3'd4;
  localparam [2:0] H_FREE = 3'd5;
  localparam [2:0] H_BAD = 3'd6;
  localparam [2:0] H_STUCK = 3'd7;

  input wire clk;
  input wire rst_n;
  input wire cr_frozen;
  input wire [SH*SEQ_W-1:0] cr_head_seq;
  input wire floors_ok;

  // Queue head
  input wire head_valid;
  input wire [SB_W-1:0] head_sb;
  input wire [SH*SEQ_W-1:0] head_snap;
  output wire head_pop;

  // Table requests
  output wire req_valid;
  output wire [OP_W-1:0] req_op;
  output wire [ST_W-1:0] req_state;
  input wire req_grant;
  input wire rsp_valid;
  input wire rsp_ok;
  input wire [ST_W-1:0] rsp_state;
  input wire [CNT_W-1:0] rsp_count;

  // Fence and flash
  input wire fence_ack;
  output wire fence_req;
  output wire er_fl_valid;
  output wire [SB_W-1:0] er_fl_sb;
  input wire fl_er_ready;
  input wire fl_er_cpl_valid;
  input wire [BZA_GC_FSTAT_W-1:0] fl_er_cpl_status;

  // Events
  output wire evt_erase;
  output wire evt_erase_fail;
  output wire evt_stuck;

  reg [2:0] state;
  reg req_q;
  reg wait_q;
  reg fence_q;
  reg erase_q;

  wire rsp_here = rsp_valid && wait_q;

  // Register the head's snapshot
  // The compares work from a copy of the snapshot to keep the queue's read
  // multiplexer off the 64-bit compares. The copy's valid and the result both
  // clear behind a pop, so the result always belongs to the entry now at the
  // head.
  reg snap_valid;
  reg [SH*SEQ_W-1:0] snap_held;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_valid <= 1'b0;
    end else begin
      snap_valid <= head_valid && !head_pop;
    end
  end

  always @(posedge clk) begin
    snap_held <= head_snap;
  end

  // Compare HEAD_SEQ with the snapshot
  reg head_passed;
  reg [SH-1:0] shard_passed;
  integer shard;

  always @* begin
    for (shard = 0; shard < SH; shard = shard + 1) begin
      shard_passed[shard] = cr_head_seq[shard*SEQ_W+:SEQ_W] > snap_held[shard*SEQ_W+:SEQ_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_passed <= 1'b0;
    end else begin
      head_passed <= snap_valid && !head_pop && (&shard_passed);
    end
  end

  // Decode the events
  wire fence_done = fence_q && fence_ack;
  wire erase_take = erase_q && fl_er_ready;
  wire erase_pass = (fl_er_cpl_status == BZA_GC_FST_PASS);
  wire cpl_here = (state == H_CPL) && fl_er_cpl_valid;
  wire reread_clean = (rsp_count == {CNT_W{1'b0}}) && (rsp_state == BZA_GC_ERASING);

  assign head_pop = ((state == H_FREE) || (state == H_BAD) || (state == H_STUCK)) && rsp_here;

  // Step the head
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state   <= H_IDLE;
      req_q   <= 1'b0;
      wait_q  <= 1'b0;
      fence_q <= 1'b0;
      erase_q <= 1'b0;
    end else begin

      // Hand the request over
      if (req_grant) begin
        req_q  <= 1'b0;
        wait_q <= 1'b1;
      end
      if (rsp_here) begin
        wait_q <= 1'b0;
      end

      case (state)
        H_IDLE: begin
          if (head_passed && floors_ok && !cr_frozen) begin
            state <= H_READ;
            req_q <= 1'b1;
          end
        end
        H_READ: begin
          if (rsp_here) begin
            if (reread_clean) begin
              state <= H_FENCE;
            end else begin
              state <= H_STUCK;
              req_q <= 1'b1;
            end
          end
        end
        H_FENCE: begin
          if (fence_done) begin
            fence_q <= 1'b0;
            erase_q <= !cr_frozen;
            state   <= H_ERASE;
          end else if (!fence_q && !cr_frozen) begin
            fence_q <= 1'b1;
          end
        end
        H_ERASE: begin
          if (erase_take) begin
            erase_q <= 1'b0;
            state   <= H_CPL;
          end else if (!erase_q && !cr_frozen) begin
            erase_q <= 1'b1;
          end
        end
        H_CPL: begin
          if (cpl_here) begin
            state <= erase_pass ? H_FREE : H_BAD;
            req_q <= 1'b1;
          end
        end
        H_FREE, H_BAD, H_STUCK: begin
          if (rsp_here) begin
            state <= H_IDLE;
          end
        end
        default: begin
          state <= H_IDLE;
        end
      endcase
    end
  end

  // Form the request
  reg [ST_W-1:0] req_state_w;
  reg [OP_W-1:0] req_op_w;

  always @(*) begin
    case (state)
      H_READ:  req_state_w = BZA_GC_ERASING;
      H_FREE:  req_state_w = BZA_GC_FREE;
      H_BAD:   req_state_w = BZA_GC_BAD;
      default: req_state_w = BZA_GC_STUCK;
    endcase
    case (state)
      H_READ:  req_op_w = BZA_GC_OP_READ;
      H_FREE:  req_op_w = BZA_GC_OP_WRITE;
      default: req_op_w = BZA_GC_OP_SET;
    endcase
  end

  assign req_valid = req_q;
  assign req_op = req_op_w;
  assign req_state = req_state_w;

  assign fence_req = fence_q;
  assign er_fl_valid = erase_q;
  assign er_fl_sb = head_sb;

  assign evt_erase = erase_take;
  assign evt_erase_fail = cpl_here && !erase_pass;
  assign evt_stuck = (state == H_STUCK) && rsp_here && rsp_ok;

endmodule
