// Register slice

module bza_reg_slice (
    clk,
    rst_n,
    in_valid,
    in_ready,
    in_data,
    out_valid,
    out_ready,
    out_data
);

  parameter integer WIDTH = 8;

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  output wire in_ready;
  input wire [WIDTH-1:0] in_data;
  output wire out_valid;
  input wire out_ready;
  output wire [WIDTH-1:0] out_data;

  reg ready_q;
  reg main_valid;
  reg skid_valid;
  reg [WIDTH-1:0] main_data;
  reg [WIDTH-1:0] skid_data;

  wire take = in_valid && ready_q;
  wire main_free = !main_valid || out_ready;
  wire skid_next = !main_free && (skid_valid || take);

  // Update the flags
  // The ready is reset low and rises at the first clock edge after reset,
  // so no word is taken while rst_n is being released.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
      main_valid <= 1'b0;
      skid_valid <= 1'b0;
    end else begin
      ready_q <= !skid_next;
      skid_valid <= skid_next;
      if (main_free) begin
        main_valid <= skid_valid || take;
      end
    end
  end

  // Load the words
  always @(posedge clk) begin
    if (main_free) begin
      if (skid_valid) begin
        main_data <= skid_data;
      end else if (take) begin
        main_data <= in_data;
      end
    end else if (take) begin
      skid_data <= in_data;
    end
  end

  assign in_ready  = ready_q;
  assign out_valid = main_valid;
  assign out_data  = main_data;

endmodule
