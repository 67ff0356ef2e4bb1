// Completion arbiter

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

  localparam [1:0] SRC_IN = 2'd0;
  localparam [1:0] SRC_RD = 2'd1;
  localparam [1:0] SRC_JW = 2'd2;
  localparam integer CPL_BITS = BZA_HTAG_W + 1 + 3 + BZA_ROW_BITS + BZA_LANES + 1;

  // Round robin between runs
  // A reader run keeps the grant from its first beat to its last.
  wire [2:0] req = {jw_cpl_valid, rd_cpl_valid, in_cpl_valid};
  reg [1:0] last_src;
  reg rd_run;
  wire can;
  reg [2:0] ready;

  always @(*) begin
    if (rd_run) begin
      ready = {1'b0, can, 1'b0};
    end else begin
      case (last_src)
        SRC_IN: begin
          ready[SRC_RD] = can;
          ready[SRC_JW] = can && !req[SRC_RD];
          ready[SRC_IN] = can && !req[SRC_RD] && !req[SRC_JW];
        end
        SRC_RD: begin
          ready[SRC_JW] = can;
          ready[SRC_IN] = can && !req[SRC_JW];
          ready[SRC_RD] = can && !req[SRC_JW] && !req[SRC_IN];
        end
        default: begin
          ready[SRC_IN] = can;
          ready[SRC_RD] = can && !req[SRC_IN];
          ready[SRC_JW] = can && !req[SRC_IN] && !req[SRC_RD];
        end
      endcase
    end
  end

  assign ca_in_cpl_ready = ready[SRC_IN];
  assign ca_rd_cpl_ready = ready[SRC_RD];
  assign ca_jw_cpl_ready = ready[SRC_JW];

  wire [2:0] grant = ready & req;
  wire fire = |grant;

  // Select beat
  reg [CPL_BITS-1:0] beat_in;
  always @(*) begin
    if (grant[SRC_RD]) begin
      beat_in = {rd_cpl_tag, BZA_OP_READ, rd_cpl_status, rd_cpl_ppas, rd_cpl_mask, rd_cpl_last};
    end else if (grant[SRC_JW]) begin
      beat_in = {
        jw_cpl_tag, BZA_OP_WRITE, jw_cpl_status, {BZA_ROW_BITS{1'b0}}, {BZA_LANES{1'b0}}, 1'b1
      };
    end else begin
      beat_in = {
        in_cpl_tag, in_cpl_opcode, in_cpl_status, {BZA_ROW_BITS{1'b0}}, {BZA_LANES{1'b0}}, 1'b1
      };
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_src <= SRC_JW;
      rd_run   <= 1'b0;
    end else if (fire) begin
      if (grant[SRC_RD]) begin
        last_src <= SRC_RD;
        rd_run   <= !rd_cpl_last;
      end else if (grant[SRC_JW]) begin
        last_src <= SRC_JW;
      end else begin
        last_src <= SRC_IN;
      end
    end
  end

  // Output stage
  wire [CPL_BITS-1:0] main_beat;

  bza_reg_slice #(
      .WIDTH(CPL_BITS)
  ) u_out_slice (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(fire),
      .in_ready(can),
      .in_data(beat_in),
      .out_valid(cpl_valid),
      .out_ready(cpl_ready),
      .out_data(main_beat)
  );

  assign cpl_tag = main_beat[CPL_BITS-1-:BZA_HTAG_W];
  assign cpl_opcode = main_beat[CPL_BITS-BZA_HTAG_W-1];
  assign cpl_status = main_beat[CPL_BITS-BZA_HTAG_W-2-:3];
  assign cpl_ppas = main_beat[BZA_LANES+1+:BZA_ROW_BITS];
  assign cpl_mask = main_beat[1+:BZA_LANES];
  assign cpl_last = main_beat[0];

endmodule
