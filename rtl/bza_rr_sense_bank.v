// Bzura-RR sense buffer bank

module bza_rr_sense_bank (
    clk,
    rst_n,
    reserved,
    intake_want,
    intake_rmw,
    intake_addr,
    intake_wdata,
    intake_bits,
    intake_grant,
    loader_want,
    loader_addr,
    loader_free,
    loader_grant,
    writeback,
    writeback_addr,
    slip,
    rd_data
);

  `include "bza_rr_params.vh"

  parameter integer DEPTH = BZA_RR_JOBS * 32;
  localparam integer ADDR_W = $clog2(DEPTH);

  input wire clk;
  input wire rst_n;
  input wire reserved;

  // Intake port
  input wire intake_want;
  input wire intake_rmw;
  input wire [ADDR_W-1:0] intake_addr;
  input wire [BZA_RR_ROW_BITS-1:0] intake_wdata;
  input wire [BZA_RR_DATA_W-1:0] intake_bits;
  output wire intake_grant;

  // Loader port
  input wire loader_want;
  input wire [ADDR_W-1:0] loader_addr;
  output wire loader_free;
  output wire loader_grant;

  // Pipeline state for the checker
  output wire writeback;
  output wire [ADDR_W-1:0] writeback_addr;
  output wire slip;

  output wire [BZA_RR_ROW_BITS-1:0] rd_data;

  reg writeback_q;
  reg [ADDR_W-1:0] writeback_addr_q;
  reg [BZA_RR_DATA_W-1:0] writeback_bits_q;
  reg slip_q;

  // Arbitrate the port
  // A read-modify-write writes its row back in the cycle after its read, from
  // the RAM output, and nothing else may use the port in that cycle. The
  // loader owns the reserved cycle, or the cycle after it when a write-back
  // took the reserved cycle, so it gets one cycle in eight at worst.
  wire loader_slot = reserved || slip_q;

  assign loader_free  = rst_n && !writeback_q && (loader_slot || !intake_want);
  assign loader_grant = loader_want && loader_free;
  assign intake_grant = intake_want && !writeback_q && !(loader_slot && loader_want);

  // Add the new bits to the counts read
  // Counts never pass 7 because a soft set has at most 7 reads.
  wire [BZA_RR_ROW_BITS-1:0] sum;
  genvar count;
  generate
    for (count = 0; count < BZA_RR_DATA_W; count = count + 1) begin : g_sum
      assign sum[count*BZA_RR_COUNT_W+:BZA_RR_COUNT_W] =
          rd_data[count*BZA_RR_COUNT_W+:BZA_RR_COUNT_W] +
          {{(BZA_RR_COUNT_W - 1) {1'b0}}, writeback_bits_q[count]};
    end
  endgenerate

  // Drive the RAM
  wire ram_en = writeback_q || loader_grant || intake_grant;
  wire ram_wr_en = writeback_q || (intake_grant && !intake_rmw);
  wire [ADDR_W-1:0] ram_addr = writeback_q ? writeback_addr_q :
      loader_grant ? loader_addr : intake_addr;
  wire [BZA_RR_ROW_BITS-1:0] ram_wr_data = writeback_q ? sum : intake_wdata;

  bza_ram_1rw #(
      .DEPTH(DEPTH),
      .WIDTH(BZA_RR_ROW_BITS)
  ) u_ram (
      .clk(clk),
      .en(ram_en),
      .wr_en(ram_wr_en),
      .addr(ram_addr),
      .wr_data(ram_wr_data),
      .rd_data(rd_data)
  );

  // Track the write-back and the slipped slot
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writeback_q <= 1'b0;
      slip_q <= 1'b0;
    end else begin
      writeback_q <= intake_grant && intake_rmw;
      slip_q <= reserved && writeback_q;
    end
  end

  always @(posedge clk) begin
    if (intake_grant && intake_rmw) begin
      writeback_addr_q <= intake_addr;
      writeback_bits_q <= intake_bits;
    end
  end

  assign writeback = writeback_q;
  assign writeback_addr = writeback_addr_q;
  assign slip = slip_q;

endmodule
