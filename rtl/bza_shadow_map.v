// Shadow map

module bza_shadow_map (
    clk,
    rst_n,
    sm_row_avail,
    sm_row_head,
    in_row_pop,
    ap_row_free_valid,
    ap_row_free_row,
    jw_row_free_valid,
    jw_row_free_row,
    sm_err_dfree,
    sm_err_dfree_row,
    sm_rows_free,
    in_alloc_valid,
    in_alloc_slot,
    in_alloc_rows,
    jw_sm_rows_rd_valid,
    jw_sm_rows_rd_slot,
    sm_jw_rows,
    ap_sm_rows_rd_valid,
    ap_sm_rows_rd_slot,
    sm_ap_rows,
    pt_sm_new_wr_valid,
    pt_sm_new_wr_row,
    pt_sm_new_wr_lane,
    pt_sm_new_wr_ppa,
    jw_sm_new_rd_valid,
    sm_jw_new_rd_ready,
    jw_sm_new_rd_row,
    sm_jw_new_rd_data_valid,
    sm_jw_new_rd_data,
    sm_jw_new_rd_state,
    ap_sm_new_rd_valid,
    sm_ap_new_rd_ready,
    ap_sm_new_rd_row,
    sm_ap_new_rd_data_valid,
    sm_ap_new_rd_data,
    rd_sm_old_wr_valid,
    rd_sm_old_wr_row,
    rd_sm_old_wr_data,
    ap_sm_old_rd_valid,
    ap_sm_old_rd_row,
    sm_ap_old_rd_data_valid,
    sm_ap_old_rd_data,
    pt_sm_lookup_valid,
    pt_sm_lookup_tag,
    sm_pt_lookup_state,
    pt_sm_cpl_valid,
    pt_sm_cpl_tag,
    pt_sm_cpl_pass
);

  `include "bza_params.vh"
  `include "bza_defs.vh"

  input wire clk;
  input wire rst_n;
  output wire sm_row_avail;
  output wire [BZA_ROW_W-1:0] sm_row_head;
  input wire in_row_pop;
  input wire ap_row_free_valid;
  input wire [BZA_ROW_W-1:0] ap_row_free_row;
  input wire jw_row_free_valid;
  input wire [BZA_ROW_W-1:0] jw_row_free_row;
  output wire sm_err_dfree;
  output wire [BZA_ROW_W-1:0] sm_err_dfree_row;
  output wire [BZA_ROWCNT_W-1:0] sm_rows_free;
  input wire in_alloc_valid;
  input wire [BZA_SLOT_W-1:0] in_alloc_slot;
  input wire [BZA_ROWLIST_W-1:0] in_alloc_rows;
  input wire jw_sm_rows_rd_valid;
  input wire [BZA_SLOT_W-1:0] jw_sm_rows_rd_slot;
  output wire [BZA_ROWLIST_W-1:0] sm_jw_rows;
  input wire ap_sm_rows_rd_valid;
  input wire [BZA_SLOT_W-1:0] ap_sm_rows_rd_slot;
  output wire [BZA_ROWLIST_W-1:0] sm_ap_rows;
  input wire pt_sm_new_wr_valid;
  input wire [BZA_ROW_W-1:0] pt_sm_new_wr_row;
  input wire [1:0] pt_sm_new_wr_lane;
  input wire [BZA_PPA_W-1:0] pt_sm_new_wr_ppa;
  input wire jw_sm_new_rd_valid;
  output wire sm_jw_new_rd_ready;
  input wire [BZA_ROW_W-1:0] jw_sm_new_rd_row;
  output wire sm_jw_new_rd_data_valid;
  output wire [BZA_ROW_BITS-1:0] sm_jw_new_rd_data;
  output wire [2*BZA_LANES-1:0] sm_jw_new_rd_state;
  input wire ap_sm_new_rd_valid;
  output wire sm_ap_new_rd_ready;
  input wire [BZA_ROW_W-1:0] ap_sm_new_rd_row;
  output wire sm_ap_new_rd_data_valid;
  output wire [BZA_ROW_BITS-1:0] sm_ap_new_rd_data;
  input wire rd_sm_old_wr_valid;
  input wire [BZA_ROW_W-1:0] rd_sm_old_wr_row;
  input wire [BZA_ROW_BITS-1:0] rd_sm_old_wr_data;
  input wire ap_sm_old_rd_valid;
  input wire [BZA_ROW_W-1:0] ap_sm_old_rd_row;
  output wire sm_ap_old_rd_data_valid;
  output wire [BZA_ROW_BITS-1:0] sm_ap_old_rd_data;
  input wire pt_sm_lookup_valid;
  input wire [BZA_PTAG_W-1:0] pt_sm_lookup_tag;
  output wire [1:0] sm_pt_lookup_state;
  input wire pt_sm_cpl_valid;
  input wire [BZA_PTAG_W-1:0] pt_sm_cpl_tag;
  input wire pt_sm_cpl_pass;

  parameter integer ROWS = BZA_ROWS;
  localparam integer ENTRIES = ROWS * BZA_LANES;
  localparam integer ROW_ADDR_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam [BZA_ROWCNT_W-1:0] ROWS_V = ROWS[BZA_ROWCNT_W-1:0];
  localparam [BZA_PTAG_W:0] ENTRIES_V = ENTRIES[BZA_PTAG_W:0];

  // Row free list
  wire clear_a_valid;
  wire clear_b_valid;
  wire [BZA_ROW_W-1:0] clear_a_row;
  wire [BZA_ROW_W-1:0] clear_b_row;

  bza_sm_free_list #(
      .ROWS(ROWS)
  ) u_free_list (
      .clk(clk),
      .rst_n(rst_n),
      .row_avail(sm_row_avail),
      .row_head(sm_row_head),
      .row_pop(in_row_pop),
      .free_a_valid(ap_row_free_valid),
      .free_a_row(ap_row_free_row),
      .free_b_valid(jw_row_free_valid),
      .free_b_row(jw_row_free_row),
      .clear_a_valid(clear_a_valid),
      .clear_a_row(clear_a_row),
      .clear_b_valid(clear_b_valid),
      .clear_b_row(clear_b_row),
      .err_dfree(sm_err_dfree),
      .err_dfree_row(sm_err_dfree_row),
      .rows_free(sm_rows_free)
  );

  // Entry states
  // A freed row returns all four entries to free. A completion can only meet
  // a programming entry and a new PPA a free or failed one, so the writers
  // never target one entry together. The priority below is only a tiebreak.
  reg [2*ENTRIES-1:0] state_q;
  reg clear_a_valid_q;
  reg clear_b_valid_q;
  reg [BZA_ROW_W-1:0] clear_a_row_q;
  reg [BZA_ROW_W-1:0] clear_b_row_q;
  reg cpl_valid_q;
  reg [BZA_PTAG_W-1:0] cpl_tag_q;
  reg [1:0] cpl_state_q;
  reg new_valid_q;
  reg [BZA_PTAG_W-1:0] new_tag_q;

  genvar entry;
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_entry
      localparam [BZA_PTAG_W-1:0] TAG = entry[BZA_PTAG_W-1:0];
      localparam [BZA_ROW_W-1:0] ROW = TAG[BZA_PTAG_W-1:2];
      wire clear_hit = (clear_a_valid_q && (clear_a_row_q == ROW)) ||
          (clear_b_valid_q && (clear_b_row_q == ROW));
      wire cpl_hit = cpl_valid_q && (cpl_tag_q == TAG);
      wire new_hit = new_valid_q && (new_tag_q == TAG);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          state_q[2*entry+:2] <= BZA_ENT_FREE;
        end else if (clear_hit) begin
          state_q[2*entry+:2] <= BZA_ENT_FREE;
        end else if (cpl_hit) begin
          state_q[2*entry+:2] <= cpl_state_q;
        end else if (new_hit) begin
          state_q[2*entry+:2] <= BZA_ENT_PROGRAMMING;
        end
      end
    end
  endgenerate

  // Register the state writes
  // The tracker's tags arrive late in the cycle, so every write is decoded
  // into the entries one cycle later. Reads apply the registered writes on
  // top of state_q, which keeps the port timing.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_a_valid_q <= 1'b0;
      clear_b_valid_q <= 1'b0;
      cpl_valid_q <= 1'b0;
      new_valid_q <= 1'b0;
    end else begin
      clear_a_valid_q <= clear_a_valid;
      clear_b_valid_q <= clear_b_valid;
      cpl_valid_q <= pt_sm_cpl_valid;
      new_valid_q <= pt_sm_new_wr_valid;
    end
  end

  always @(posedge clk) begin
    clear_a_row_q <= clear_a_row;
    clear_b_row_q <= clear_b_row;
    cpl_tag_q <= pt_sm_cpl_tag;
    cpl_state_q <= pt_sm_cpl_pass ? BZA_ENT_PROGRAMMED : BZA_ENT_FAILED;
    new_tag_q <= {pt_sm_new_wr_row, pt_sm_new_wr_lane};
  end

  // Check one entry against the registered writes
  // A read registers the held state and the write result apart and merges
  // them after the register, so the 512-way and 2,048-way selects gain no
  // logic.
  function write_hit;
    input [BZA_PTAG_W-1:0] tag;
    begin
      write_hit = (clear_a_valid_q && (clear_a_row_q == tag[BZA_PTAG_W-1:2])) ||
          (clear_b_valid_q && (clear_b_row_q == tag[BZA_PTAG_W-1:2])) ||
          (cpl_valid_q && (cpl_tag_q == tag)) || (new_valid_q && (new_tag_q == tag));
    end
  endfunction

  function [1:0] write_state;
    input [BZA_PTAG_W-1:0] tag;
    begin
      if ((clear_a_valid_q && (clear_a_row_q == tag[BZA_PTAG_W-1:2])) ||
          (clear_b_valid_q && (clear_b_row_q == tag[BZA_PTAG_W-1:2]))) begin
        write_state = BZA_ENT_FREE;
      end else if (cpl_valid_q && (cpl_tag_q == tag)) begin
        write_state = cpl_state_q;
      end else begin
        write_state = BZA_ENT_PROGRAMMING;
      end
    end
  endfunction

  // Look up one entry for the tracker
  reg [1:0] lookup_q;
  reg lookup_hit_q;
  reg [1:0] lookup_write_q;
  wire lookup_in_range = ({1'b0, pt_sm_lookup_tag} < ENTRIES_V);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_q <= BZA_ENT_FREE;
      lookup_hit_q <= 1'b0;
      lookup_write_q <= BZA_ENT_FREE;
    end else if (pt_sm_lookup_valid) begin
      lookup_q <= lookup_in_range ? state_q[2*pt_sm_lookup_tag+:2] : BZA_ENT_FREE;
      lookup_hit_q <= lookup_in_range && write_hit(pt_sm_lookup_tag);
      lookup_write_q <= write_state(pt_sm_lookup_tag);
    end
  end

  assign sm_pt_lookup_state = lookup_hit_q ? lookup_write_q : lookup_q;

  // Arbitrate the new-PPA read port
  reg prefer_ap;
  assign sm_jw_new_rd_ready = rst_n && (!ap_sm_new_rd_valid || !prefer_ap);
  assign sm_ap_new_rd_ready = rst_n && (!jw_sm_new_rd_valid || prefer_ap);
  wire jw_new_take = jw_sm_new_rd_valid && sm_jw_new_rd_ready;
  wire ap_new_take = ap_sm_new_rd_valid && sm_ap_new_rd_ready;
  wire [BZA_ROW_W-1:0] new_rd_row = jw_new_take ? jw_sm_new_rd_row : ap_sm_new_rd_row;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefer_ap <= 1'b0;
    end else if (jw_new_take || ap_new_take) begin
      prefer_ap <= jw_new_take;
    end
  end

  // Split the row select over two cycles
  // The requested row arrives late, so only its upper bits select a block of
  // rows before the register. The lower bits pick the row out of the block
  // after it, where the read data has time to spare.
  localparam integer SPLIT_W = (ROWS % 8 == 0) ? 3 : (ROWS % 4 == 0) ? 2 : (ROWS % 2 == 0) ? 1 : 0;
  localparam integer BLOCK_BITS = 2 * BZA_LANES * (1 << SPLIT_W);
  localparam [BZA_ROW_W-1:0] BLOCK_MASK = (1 << SPLIT_W) - 1;

  // Sample which lanes hold a live PPA
  // A lane reads as unmapped unless its entry is programming or programmed.
  // Unissued lanes keep whatever a former owner left, and a failed lane still
  // holds a PPA that is already in the retire queue.
  reg [BLOCK_BITS-1:0] new_block_q;
  reg [BZA_ROW_W-1:0] new_row_q;
  reg [BZA_LANES-1:0] new_hit_q;
  reg [2*BZA_LANES-1:0] new_write_q;
  reg [2*BZA_LANES-1:0] new_state_now;
  reg [BZA_LANES-1:0] new_live;
  reg jw_new_data_q;
  reg ap_new_data_q;
  wire new_rd_in_range = ({1'b0, new_rd_row} < ROWS_V);
  wire [BZA_ROW_W-1:0] new_rd_block = new_rd_row >> SPLIT_W;
  wire [BLOCK_BITS-1:0] new_rd_states = new_rd_in_range ?
      state_q[BLOCK_BITS*new_rd_block+:BLOCK_BITS] : {(BLOCK_BITS / 2) {BZA_ENT_FREE}};
  wire [BZA_ROW_W-1:0] new_row_in_block = new_row_q & BLOCK_MASK;
  wire [2*BZA_LANES-1:0] new_held = new_block_q[2*BZA_LANES*new_row_in_block+:2*BZA_LANES];

  integer lane;
  always @(posedge clk) begin
    if (jw_new_take || ap_new_take) begin
      new_block_q <= new_rd_states;
      new_row_q   <= new_rd_row;
      for (lane = 0; lane < BZA_LANES; lane = lane + 1) begin
        new_hit_q[lane] <= new_rd_in_range && write_hit({new_rd_row, lane[1:0]});
        new_write_q[2*lane+:2] <= write_state({new_rd_row, lane[1:0]});
      end
    end
  end

  always @(*) begin
    for (lane = 0; lane < BZA_LANES; lane = lane + 1) begin
      new_state_now[2*lane+:2] = new_hit_q[lane] ? new_write_q[2*lane+:2] : new_held[2*lane+:2];
      new_live[lane] = (new_state_now[2*lane+:2] == BZA_ENT_PROGRAMMING) ||
          (new_state_now[2*lane+:2] == BZA_ENT_PROGRAMMED);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jw_new_data_q <= 1'b0;
      ap_new_data_q <= 1'b0;
    end else begin
      jw_new_data_q <= jw_new_take;
      ap_new_data_q <= ap_new_take;
    end
  end

  // New-PPA array
  wire [BZA_ROW_BITS-1:0] new_rd_raw;
  reg  [BZA_ROW_BITS-1:0] new_rd_masked;

  bza_ram_1r1w #(
      .DEPTH(ROWS),
      .WIDTH(BZA_ROW_BITS),
      .LANES(BZA_LANES)
  ) u_new_ram (
      .clk(clk),
      .wr_en(pt_sm_new_wr_valid),
      .wr_addr(pt_sm_new_wr_row[ROW_ADDR_W-1:0]),
      .wr_lane_en(4'b0001 << pt_sm_new_wr_lane),
      .wr_data({BZA_LANES{pt_sm_new_wr_ppa}}),
      .rd_en(jw_new_take || ap_new_take),
      .rd_addr(new_rd_row[ROW_ADDR_W-1:0]),
      .rd_data(new_rd_raw)
  );

  always @(*) begin
    for (lane = 0; lane < BZA_LANES; lane = lane + 1) begin
      new_rd_masked[BZA_PPA_W*lane+:BZA_PPA_W] = new_live[lane] ?
          new_rd_raw[BZA_PPA_W*lane+:BZA_PPA_W] : BZA_PPA_NONE;
    end
  end

  assign sm_jw_new_rd_data_valid = jw_new_data_q;
  assign sm_ap_new_rd_data_valid = ap_new_data_q;
  assign sm_jw_new_rd_data = new_rd_masked;
  assign sm_jw_new_rd_state = new_state_now;
  assign sm_ap_new_rd_data = new_rd_masked;

  // Old-PPA array
  reg old_data_q;

  bza_ram_1r1w #(
      .DEPTH(ROWS),
      .WIDTH(BZA_ROW_BITS),
      .LANES(BZA_LANES)
  ) u_old_ram (
      .clk(clk),
      .wr_en(rd_sm_old_wr_valid),
      .wr_addr(rd_sm_old_wr_row[ROW_ADDR_W-1:0]),
      .wr_lane_en({BZA_LANES{1'b1}}),
      .wr_data(rd_sm_old_wr_data),
      .rd_en(ap_sm_old_rd_valid),
      .rd_addr(ap_sm_old_rd_row[ROW_ADDR_W-1:0]),
      .rd_data(sm_ap_old_rd_data)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      old_data_q <= 1'b0;
    end else begin
      old_data_q <= ap_sm_old_rd_valid;
    end
  end

  assign sm_ap_old_rd_data_valid = old_data_q;

  // Slot row table
  // Two copies are written together to give the journal writer and the apply
  // engine a read port each.
  bza_ram_1r1w #(
      .DEPTH(BZA_SLOTS),
      .WIDTH(BZA_ROWLIST_W),
      .LANES(1)
  ) u_rows_jw (
      .clk(clk),
      .wr_en(in_alloc_valid),
      .wr_addr(in_alloc_slot),
      .wr_lane_en(1'b1),
      .wr_data(in_alloc_rows),
      .rd_en(jw_sm_rows_rd_valid),
      .rd_addr(jw_sm_rows_rd_slot),
      .rd_data(sm_jw_rows)
  );

  bza_ram_1r1w #(
      .DEPTH(BZA_SLOTS),
      .WIDTH(BZA_ROWLIST_W),
      .LANES(1)
  ) u_rows_ap (
      .clk(clk),
      .wr_en(in_alloc_valid),
      .wr_addr(in_alloc_slot),
      .wr_lane_en(1'b1),
      .wr_data(in_alloc_rows),
      .rd_en(ap_sm_rows_rd_valid),
      .rd_addr(ap_sm_rows_rd_slot),
      .rd_data(sm_ap_rows)
  );

endmodule
