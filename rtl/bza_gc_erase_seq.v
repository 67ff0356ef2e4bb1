// Bzura-GC release sequence maxima

module bza_gc_erase_seq (
    clk,
    rst_n,
    cr_floor,
    cr_floor_write,
    rel_take,
    rel_ppa,
    rel_reason,
    rel_seq,
    rel_source_s1,
    rel_sb_s1,
    seq_max,
    floors_ok
);

  `include "bza_gc_params.vh"
  `include "bza_gc_defs.vh"

  localparam integer SH = BZA_GC_SHARDS;
  localparam integer SEQ_W = BZA_GC_SEQ_W;
  localparam integer SB_W = BZA_GC_SB_W;
  localparam integer PPA_W = BZA_GC_PPA_W;

  input wire clk;
  input wire rst_n;
  input wire [SH*SEQ_W-1:0] cr_floor;
  input wire [SH-1:0] cr_floor_write;
  input wire [SH-1:0] rel_take;
  input wire [SH*PPA_W-1:0] rel_ppa;
  input wire [SH*3-1:0] rel_reason;
  input wire [SH*SEQ_W-1:0] rel_seq;
  output wire [SH-1:0] rel_source_s1;
  output wire [SH*SB_W-1:0] rel_sb_s1;
  output wire [SH*SEQ_W-1:0] seq_max;
  output wire floors_ok;

  // Register the lanes
  reg [SH-1:0] take_s1;
  reg [SH-1:0] source_s1;
  reg [SH-1:0] floor_write_s1;
  reg [SH*SB_W-1:0] sb_s1;
  reg [SH*SEQ_W-1:0] seq_s1;
  reg [SH*SEQ_W-1:0] floor_s1;

  integer shard;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_s1 <= {SH{1'b0}};
      source_s1 <= {SH{1'b0}};
      floor_write_s1 <= {SH{1'b0}};
    end else begin
      take_s1 <= rel_take;
      floor_write_s1 <= cr_floor_write;
      for (shard = 0; shard < SH; shard = shard + 1) begin
        source_s1[shard] <= rel_take[shard] && (rel_reason[shard*3+:3] == BZA_GC_REL_GC_SOURCE);
      end
    end
  end

  always @(posedge clk) begin
    for (shard = 0; shard < SH; shard = shard + 1) begin
      if (rel_take[shard]) begin
        sb_s1[shard*SB_W+:SB_W] <= rel_ppa[shard*PPA_W+BZA_GC_OFF_W+:SB_W];
        seq_s1[shard*SEQ_W+:SEQ_W] <= rel_seq[shard*SEQ_W+:SEQ_W];
      end
      if (cr_floor_write[shard]) begin
        floor_s1[shard*SEQ_W+:SEQ_W] <= cr_floor[shard*SEQ_W+:SEQ_W];
      end
    end
  end

  assign rel_source_s1 = source_s1;
  assign rel_sb_s1 = sb_s1;

  // Raise the running maxima
  // The three compares run side by side and only the choice follows them,
  // because two 64-bit compares in a row do not fit the cycle.
  reg [SH*SEQ_W-1:0] max_q;
  reg [SH-1:0] floor_written;

  genvar lane;
  generate
    for (lane = 0; lane < SH; lane = lane + 1) begin : g_lane
      wire [SEQ_W-1:0] held = max_q[lane*SEQ_W+:SEQ_W];
      wire [SEQ_W-1:0] seen = seq_s1[lane*SEQ_W+:SEQ_W];
      wire [SEQ_W-1:0] floor = floor_s1[lane*SEQ_W+:SEQ_W];
      wire seen_above_held = take_s1[lane] && (seen > held);
      wire floor_above_held = floor > held;
      wire floor_above_seen = floor > seen;
      wire floor_wins = floor_write_s1[lane] &&
          (seen_above_held ? floor_above_seen : floor_above_held);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          max_q[lane*SEQ_W+:SEQ_W] <= {SEQ_W{1'b0}};
          floor_written[lane] <= 1'b0;
        end else begin
          if (floor_wins) begin
            max_q[lane*SEQ_W+:SEQ_W] <= floor;
          end else if (seen_above_held) begin
            max_q[lane*SEQ_W+:SEQ_W] <= seen;
          end
          if (floor_write_s1[lane]) begin
            floor_written[lane] <= 1'b1;
          end
        end
      end
    end
  endgenerate

  assign seq_max   = max_q;
  assign floors_ok = &floor_written;

endmodule
