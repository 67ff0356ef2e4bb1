// rel arb (interface stub)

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
  output wire rel_valid;
  input wire rel_ready;
  output wire [BZA_PPA_W-1:0] rel_ppa;
  output wire [2:0] rel_reason;
  output wire [BZA_SEQ_W-1:0] rel_seq;

  assign ra_ap_rel_ready = 1'b0;
  assign ra_jw_rel_ready = 1'b0;
  assign rel_valid = 1'b0;
  assign rel_ppa = {BZA_PPA_W{1'b0}};
  assign rel_reason = {3{1'b0}};
  assign rel_seq = {BZA_SEQ_W{1'b0}};

endmodule
