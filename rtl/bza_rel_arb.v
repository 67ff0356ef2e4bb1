// Release arbiter

module bza_rel_arb (
    clk,
    rst_n,
    ap_rel_valid,
    ra_ap_rel_ready,
    ap_rel_ppa,
    ap_rel_reason,
    ap_rel_seq,
    jw_rel_valid,
    ra_jw_rel_ready,
    jw_rel_ppa,
    jw_rel_reason,
    jw_rel_seq,
    rp_rel_valid,
    ra_rp_rel_ready,
    rp_rel_ppa,
    rp_rel_reason,
    rp_rel_seq,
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
  input wire jw_rel_valid;
  output wire ra_jw_rel_ready;
  input wire [BZA_PPA_W-1:0] jw_rel_ppa;
  input wire [2:0] jw_rel_reason;
  input wire [BZA_SEQ_W-1:0] jw_rel_seq;
  input wire rp_rel_valid;
  output wire ra_rp_rel_ready;
  input wire [BZA_PPA_W-1:0] rp_rel_ppa;
  input wire [2:0] rp_rel_reason;
  input wire [BZA_SEQ_W-1:0] rp_rel_seq;
  output wire rel_valid;
  input wire rel_ready;
  output wire [BZA_PPA_W-1:0] rel_ppa;
  output wire [2:0] rel_reason;
  output wire [BZA_SEQ_W-1:0] rel_seq;

  localparam integer REL_BITS = BZA_PPA_W + 3 + BZA_SEQ_W;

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

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_jw <= 1'b1;
    end else if (ap_fire || jw_fire) begin
      last_jw <= jw_fire;
    end
  end

  // Output stage
  wire [REL_BITS-1:0] main_rel;

  bza_reg_slice #(
      .WIDTH(REL_BITS)
  ) u_out_slice (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(fire),
      .in_ready(can),
      .in_data(rel_in),
      .out_valid(rel_valid),
      .out_ready(rel_ready),
      .out_data(main_rel)
  );

  assign rel_ppa = main_rel[REL_BITS-1-:BZA_PPA_W];
  assign rel_reason = main_rel[BZA_SEQ_W+:3];
  assign rel_seq = main_rel[BZA_SEQ_W-1:0];

endmodule
