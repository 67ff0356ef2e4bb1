// Apply forwarding history

module bza_ap_history (
    clk,
    rst_n,
    hs_match_valid,
    hs_match_chunk,
    hs_hit,
    hs_alloc_valid,
    hs_alloc_chunk,
    hs_alloc_mask,
    hs_rd_valid,
    hs_rd_group,
    hs_rd_data,
    hs_wr_valid,
    hs_wr_group,
    hs_wr_lanes,
    hs_wr_data
);

  `include "bza_params.vh"
  `include "bza_defs.vh"

  localparam integer ADDR_W = BZA_HIST_W + BZA_GROUP_W;

  input wire clk;
  input wire rst_n;
  input wire hs_match_valid;
  input wire [BZA_CHUNK_W-1:0] hs_match_chunk;
  output wire [BZA_CHUNK_MUS-1:0] hs_hit;
  input wire hs_alloc_valid;
  input wire [BZA_CHUNK_W-1:0] hs_alloc_chunk;
  input wire [BZA_CHUNK_MUS-1:0] hs_alloc_mask;
  input wire hs_rd_valid;
  input wire [BZA_GROUP_W-1:0] hs_rd_group;
  output wire [BZA_ROW_BITS-1:0] hs_rd_data;
  input wire hs_wr_valid;
  input wire [BZA_GROUP_W-1:0] hs_wr_group;
  input wire [BZA_LANES-1:0] hs_wr_lanes;
  input wire [BZA_ROW_BITS-1:0] hs_wr_data;

  // Entry tags
  reg [BZA_HISTORY-1:0] entry_valid;
  reg [BZA_CHUNK_W-1:0] entry_chunk[0:BZA_HISTORY-1];
  reg [BZA_CHUNK_MUS-1:0] entry_mask[0:BZA_HISTORY-1];
  reg [BZA_HIST_W-1:0] oldest_entry;
  reg [BZA_HIST_W-1:0] write_entry;

  // Match stages
  reg match_s1;
  reg [BZA_HISTORY-1:0] chunk_hit_s1;
  reg [BZA_HIST_W-1:0] oldest_s1;
  reg [BZA_CHUNK_MUS-1:0] hit_s2;
  reg [BZA_CHUNK_MUS*BZA_HIST_W-1:0] select_s2;

  reg [BZA_CHUNK_MUS-1:0] hit_next;
  reg [BZA_CHUNK_MUS*BZA_HIST_W-1:0] select_next;
  reg [BZA_HISTORY-1:0] by_age;
  reg [BZA_HIST_W-1:0] youngest_age;
  reg [BZA_HIST_W-1:0] age_entry;

  integer entry;
  integer mu;
  integer age;

  // Allocate entries in apply order
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid  <= {BZA_HISTORY{1'b0}};
      oldest_entry <= {BZA_HIST_W{1'b0}};
      write_entry  <= {BZA_HIST_W{1'b0}};
    end else if (hs_alloc_valid) begin
      entry_valid[oldest_entry] <= 1'b1;
      write_entry <= oldest_entry;
      oldest_entry <= oldest_entry + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (hs_alloc_valid) begin
      entry_chunk[oldest_entry] <= hs_alloc_chunk;
      entry_mask[oldest_entry]  <= hs_alloc_mask;
    end
  end

  // Compare chunk numbers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chunk_hit_s1 <= {BZA_HISTORY{1'b0}};
      oldest_s1 <= {BZA_HIST_W{1'b0}};
    end else if (hs_match_valid) begin
      for (entry = 0; entry < BZA_HISTORY; entry = entry + 1) begin
        chunk_hit_s1[entry] <= entry_valid[entry] && (entry_chunk[entry] == hs_match_chunk);
      end
      oldest_s1 <= oldest_entry;
    end
  end

  // Pick the youngest writer of each MU
  always @* begin
    hit_next = {BZA_CHUNK_MUS{1'b0}};
    select_next = {BZA_CHUNK_MUS * BZA_HIST_W{1'b0}};
    by_age = {BZA_HISTORY{1'b0}};
    youngest_age = {BZA_HIST_W{1'b0}};
    age_entry = {BZA_HIST_W{1'b0}};
    for (mu = 0; mu < BZA_CHUNK_MUS; mu = mu + 1) begin
      for (age = 0; age < BZA_HISTORY; age = age + 1) begin
        age_entry   = oldest_s1 + age[BZA_HIST_W-1:0];
        by_age[age] = chunk_hit_s1[age_entry] && entry_mask[age_entry][mu];
      end
      youngest_age = {BZA_HIST_W{1'b0}};
      for (age = 0; age < BZA_HISTORY; age = age + 1) begin
        if (by_age[age]) begin
          youngest_age = age[BZA_HIST_W-1:0];
        end
      end
      hit_next[mu] = |by_age;
      select_next[mu*BZA_HIST_W+:BZA_HIST_W] = oldest_s1 + youngest_age;
    end
  end

  // The second stage follows the first by one cycle and holds its result
  // until the next match, so the group stream can read the selections.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      match_s1 <= 1'b0;
      hit_s2   <= {BZA_CHUNK_MUS{1'b0}};
    end else begin
      match_s1 <= hs_match_valid;
      if (match_s1) begin
        hit_s2 <= hit_next;
      end
    end
  end

  always @(posedge clk) begin
    if (match_s1) begin
      select_s2 <= select_next;
    end
  end

  assign hs_hit = hit_s2;

  // Lane RAMs addressed by entry and group
  genvar lane_index;
  generate
    for (lane_index = 0; lane_index < BZA_LANES; lane_index = lane_index + 1) begin : g_lane
      wire [BZA_HIST_W-1:0] read_entry;
      wire [ADDR_W-1:0] read_addr;
      wire [ADDR_W-1:0] write_addr;

      assign read_entry = select_s2[(hs_rd_group*BZA_LANES+lane_index)*BZA_HIST_W+:BZA_HIST_W];
      assign read_addr  = {read_entry, hs_rd_group};
      assign write_addr = {write_entry, hs_wr_group};

      bza_ram_1r1w #(
          .DEPTH(BZA_HISTORY * BZA_GROUPS),
          .WIDTH(BZA_PPA_W),
          .LANES(1)
      ) u_lane_ram (
          .clk(clk),
          .wr_en(hs_wr_valid && hs_wr_lanes[lane_index]),
          .wr_addr(write_addr),
          .wr_lane_en(1'b1),
          .wr_data(hs_wr_data[lane_index*BZA_PPA_W+:BZA_PPA_W]),
          .rd_en(hs_rd_valid),
          .rd_addr(read_addr),
          .rd_data(hs_rd_data[lane_index*BZA_PPA_W+:BZA_PPA_W])
      );
    end
  endgenerate

endmodule
