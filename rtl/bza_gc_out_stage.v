// Bzura-GC frozen output stage

module bza_gc_out_stage (
    clk,
    rst_n,
    cr_frozen,
    src_valid,
    src_take,
    out_valid,
    out_ready
);

  input wire clk;
  input wire rst_n;
  input wire cr_frozen;

  // Source behind the stage
  input wire src_valid;
  output wire src_take;

  // Port
  output wire out_valid;
  input wire out_ready;

  // Start no transfer after the freeze
  // A valid already shown stays until it is taken, and one not yet shown is
  // held back for good, because the freeze lasts until reset.
  reg shown;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shown <= 1'b0;
    end else begin
      shown <= out_valid && !out_ready;
    end
  end

  assign out_valid = src_valid && (!cr_frozen || shown);
  assign src_take  = out_valid && out_ready;

endmodule
