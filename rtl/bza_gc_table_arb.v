// Bzura-GC table source arbiter

module bza_gc_table_arb (
    clk,
    rst_n,
    req,
    grant
);

  parameter integer SOURCES = 9;

  input wire clk;
  input wire rst_n;
  input wire [SOURCES-1:0] req;
  output wire [SOURCES-1:0] grant;

  // Sources above the last grant go first
  reg  [SOURCES-1:0] above_last;

  wire [SOURCES-1:0] req_above = req & above_last;
  wire [SOURCES-1:0] first_above = req_above & (~req_above + 1'b1);
  wire [SOURCES-1:0] first_any = req & (~req + 1'b1);

  assign grant = (req_above != {SOURCES{1'b0}}) ? first_above : first_any;

  // Move the pointer past the grant
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      above_last <= {SOURCES{1'b1}};
    end else if (grant != {SOURCES{1'b0}}) begin
      above_last <= ~((grant - 1'b1) | grant);
    end
  end

endmodule
