// Retire queue

module bza_pt_retire (
    clk,
    rst_n,
    push_valid,
    push_ppa,
    used,
    retire_cnt,
    retire_ppas,
    take_valid,
    take_cnt,
    pop_valid,
    pop_cnt
);

  `include "bza_params.vh"
  `include "bza_defs.vh"

  localparam integer IDX_W = 3;
  localparam integer PTR_W = IDX_W + 1;

  input wire clk;
  input wire rst_n;
  input wire push_valid;
  input wire [BZA_PPA_W-1:0] push_ppa;
  output wire [PTR_W-1:0] used;
  output wire [PTR_W-1:0] retire_cnt;
  output reg [BZA_RETIRE_DEPTH*BZA_PPA_W-1:0] retire_ppas;
  input wire take_valid;
  input wire [PTR_W-1:0] take_cnt;
  input wire pop_valid;
  input wire [PTR_W-1:0] pop_cnt;

  // Pointers
  // The journal pointer sits between head and tail. Entries from head to it
  // belong to a sequenced RELEASE record and wait for its durability.
  reg [PTR_W-1:0] head;
  reg [PTR_W-1:0] journal;
  reg [PTR_W-1:0] tail;
  reg [BZA_PPA_W-1:0] entries[0:BZA_RETIRE_DEPTH-1];

  assign used = tail - head;
  assign retire_cnt = tail - journal;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head <= {PTR_W{1'b0}};
      journal <= {PTR_W{1'b0}};
      tail <= {PTR_W{1'b0}};
    end else begin
      if (push_valid) begin
        tail <= tail + 1'b1;
      end
      if (take_valid) begin
        journal <= journal + take_cnt;
      end
      if (pop_valid) begin
        head <= head + pop_cnt;
      end
    end
  end

  // Store the bad PPA
  always @(posedge clk) begin
    if (push_valid) begin
      entries[tail[IDX_W-1:0]] <= push_ppa;
    end
  end

  // Show unjournaled entries oldest first
  integer lane;
  reg [IDX_W-1:0] index;
  always @(*) begin
    for (lane = 0; lane < BZA_RETIRE_DEPTH; lane = lane + 1) begin
      index = journal[IDX_W-1:0] + lane[IDX_W-1:0];
      retire_ppas[BZA_PPA_W*lane+:BZA_PPA_W] = (lane[PTR_W-1:0] < retire_cnt) ?
          entries[index] : BZA_PPA_NONE;
    end
  end

endmodule
