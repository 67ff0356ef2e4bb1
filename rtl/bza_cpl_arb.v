// cpl arb (interface stub)

module bza_cpl_arb (
    clk,
    rst_n,
    in_cpl_valid,
    ca_in_cpl_ready,
    in_cpl_tag,
    in_cpl_opcode,
    in_cpl_status,
    rd_cpl_valid,
    ca_rd_cpl_ready,
    rd_cpl_tag,
    rd_cpl_status,
    rd_cpl_ppas,
    rd_cpl_mask,
    rd_cpl_last,
    jw_cpl_valid,
    ca_jw_cpl_ready,
    jw_cpl_tag,
    jw_cpl_status,
    cpl_valid,
    cpl_ready,
    cpl_tag,
    cpl_opcode,
    cpl_status,
    cpl_ppas,
    cpl_mask,
    cpl_last
);

`include "bza_params.vh"
`include "bza_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire in_cpl_valid;
  output wire ca_in_cpl_ready;
  input wire [BZA_HTAG_W-1:0] in_cpl_tag;
  input wire in_cpl_opcode;
  input wire [2:0] in_cpl_status;
  input wire rd_cpl_valid;
  output wire ca_rd_cpl_ready;
  input wire [BZA_HTAG_W-1:0] rd_cpl_tag;
  input wire [2:0] rd_cpl_status;
  input wire [BZA_ROW_BITS-1:0] rd_cpl_ppas;
  input wire [BZA_LANES-1:0] rd_cpl_mask;
  input wire rd_cpl_last;
  input wire jw_cpl_valid;
  output wire ca_jw_cpl_ready;
  input wire [BZA_HTAG_W-1:0] jw_cpl_tag;
  input wire [2:0] jw_cpl_status;
  output wire cpl_valid;
  input wire cpl_ready;
  output wire [BZA_HTAG_W-1:0] cpl_tag;
  output wire cpl_opcode;
  output wire [2:0] cpl_status;
  output wire [BZA_ROW_BITS-1:0] cpl_ppas;
  output wire [BZA_LANES-1:0] cpl_mask;
  output wire cpl_last;

  assign ca_in_cpl_ready = 1'b0;
  assign ca_rd_cpl_ready = 1'b0;
  assign ca_jw_cpl_ready = 1'b0;
  assign cpl_valid = 1'b0;
  assign cpl_tag = {BZA_HTAG_W{1'b0}};
  assign cpl_opcode = 1'b0;
  assign cpl_status = {3{1'b0}};
  assign cpl_ppas = {BZA_ROW_BITS{1'b0}};
  assign cpl_mask = {BZA_LANES{1'b0}};
  assign cpl_last = 1'b0;

endmodule
