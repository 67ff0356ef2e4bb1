// Release arbiter

module bza_rel_arb (
    clk,
    rst_n,
    ap_rel_valid,
    ra_ap_rel_ready,
    ap_rel_ppa,
    ap_rel_reason,
    ap_rel_seq,
    ra_ap_rel_held,
    jw_rel_valid,
    ra_jw_rel_ready,
    jw_rel_ppa,
    jw_rel_reason,
    jw_rel_seq,
    ra_jw_rel_held,
    rp_rel_valid,
    ra_rp_rel_ready,
    rp_rel_ppa,
    rp_rel_reason,
    rp_rel_seq,
    ra_rp_rel_held,
    rel_valid,
    rel_ready,
    rel_ppa,
    rel_reason,
    rel_seq
);

  `include "bza_params.vh"
  `include "bza_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire ap_rel_valid;
  output wire ra_ap_rel_ready;
  input wire [BZA_PPA_W-1:0] ap_rel_ppa;
  input wire [2:0] ap_rel_reason;
  input wire [BZA_SEQ_W-1:0] ap_rel_seq;
  output wire ra_ap_rel_held;
  input wire jw_rel_valid;
  output wire ra_jw_rel_ready;
  input wire [BZA_PPA_W-1:0] jw_rel_ppa;
  input wire [2:0] jw_rel_reason;
  input wire [BZA_SEQ_W-1:0] jw_rel_seq;
  output wire ra_jw_rel_held;
  input wire rp_rel_valid;
  output wire ra_rp_rel_ready;
  input wire [BZA_PPA_W-1:0] rp_rel_ppa;
  input wire [2:0] rp_rel_reason;
  input wire [BZA_SEQ_W-1:0] rp_rel_seq;
  output wire ra_rp_rel_held;
  output wire rel_valid;
  input wire rel_ready;
  output wire [BZA_PPA_W-1:0] rel_ppa;
  output wire [2:0] rel_reason;
  output wire [BZA_SEQ_W-1:0] rel_seq;

  localparam integer REL_BITS = BZA_PPA_W + 3 + BZA_SEQ_W;
  localparam integer SOURCE_W = 2;
  localparam integer HELD_W = 2;

  // Sources
  localparam [SOURCE_W-1:0] SOURCE_AP = 2'd0;
  localparam [SOURCE_W-1:0] SOURCE_JW = 2'd1;
  localparam [SOURCE_W-1:0] SOURCE_RP = 2'd2;

  // Round robin
  // Replay releases only while the other sources are idle, so it takes the
  // lowest priority.
  reg  last_jw;
  wire can;
  assign ra_ap_rel_ready = can && (last_jw || !jw_rel_valid);
  assign ra_jw_rel_ready = can && (!last_jw || !ap_rel_valid);
  wire ap_fire = ap_rel_valid && ra_ap_rel_ready;
  wire jw_fire = jw_rel_valid && ra_jw_rel_ready;
  assign ra_rp_rel_ready = can && !ap_rel_valid && !jw_rel_valid;
  wire rp_fire = rp_rel_valid && ra_rp_rel_ready;
  wire fire = ap_fire || jw_fire || rp_fire;
  wire [REL_BITS-1:0] rel_in = jw_fire ? {jw_rel_ppa, jw_rel_reason, jw_rel_seq} :
      rp_fire ? {rp_rel_ppa, rp_rel_reason, rp_rel_seq} : {ap_rel_ppa, ap_rel_reason, ap_rel_seq};
  wire [SOURCE_W-1:0] source_in = jw_fire ? SOURCE_JW : rp_fire ? SOURCE_RP : SOURCE_AP;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_jw <= 1'b1;
    end else if (ap_fire || jw_fire) begin
      last_jw <= jw_fire;
    end
  end

  // Output stage
  // Each release carries its source through the slice, so the source's count
  // can drop when the release is taken at the port.
  wire [REL_BITS-1:0] main_rel;
  wire [SOURCE_W-1:0] main_source;

  bza_reg_slice #(
      .WIDTH(SOURCE_W + REL_BITS)
  ) u_out_slice (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(fire),
      .in_ready(can),
      .in_data({source_in, rel_in}),
      .out_valid(rel_valid),
      .out_ready(rel_ready),
      .out_data({main_source, main_rel})
  );

  // Count the releases of each source still in the slice
  // A source's record must not count as released while its releases wait
  // here, because a power cut would lose them.
  wire out_take = rel_valid && rel_ready;
  wire ap_out_take = out_take && (main_source == SOURCE_AP);
  wire jw_out_take = out_take && (main_source == SOURCE_JW);
  wire rp_out_take = out_take && (main_source == SOURCE_RP);
  reg [HELD_W-1:0] ap_held_count;
  reg [HELD_W-1:0] jw_held_count;
  reg [HELD_W-1:0] rp_held_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ap_held_count <= {HELD_W{1'b0}};
      jw_held_count <= {HELD_W{1'b0}};
      rp_held_count <= {HELD_W{1'b0}};
    end else begin
      ap_held_count <= ap_held_count + {{(HELD_W - 1) {1'b0}}, ap_fire}
          - {{(HELD_W - 1) {1'b0}}, ap_out_take};
      jw_held_count <= jw_held_count + {{(HELD_W - 1) {1'b0}}, jw_fire}
          - {{(HELD_W - 1) {1'b0}}, jw_out_take};
      rp_held_count <= rp_held_count + {{(HELD_W - 1) {1'b0}}, rp_fire}
          - {{(HELD_W - 1) {1'b0}}, rp_out_take};
    end
  end

  assign ra_ap_rel_held = (ap_held_count != {HELD_W{1'b0}});
  assign ra_jw_rel_held = (jw_held_count != {HELD_W{1'b0}});
  assign ra_rp_rel_held = (rp_held_count != {HELD_W{1'b0}});

  assign rel_ppa = main_rel[REL_BITS-1-:BZA_PPA_W];
  assign rel_reason = main_rel[BZA_SEQ_W+:3];
  assign rel_seq = main_rel[BZA_SEQ_W-1:0];

endmodule
