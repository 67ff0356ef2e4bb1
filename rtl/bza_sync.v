// Two-flop synchronizer

module bza_sync (
    clk,
    rst_n,
    d,
    q
);

  parameter [0:0] RESET_VALUE = 1'b0;

  input wire clk;
  input wire rst_n;
  input wire d;
  output wire q;

  // Synchronizer flops
  // The platform view keeps these two flops adjacent and excludes the first
  // from timing, because d is asynchronous to clk.
  reg meta_s1;
  reg sync_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_s1 <= RESET_VALUE;
      sync_s2 <= RESET_VALUE;
    end else begin
      meta_s1 <= d;
      sync_s2 <= meta_s1;
    end
  end

  assign q = sync_s2;

endmodule
