// Shadow-map free list proof harness

module bza_sm_free_formal (
    clk,
    rst_n,
    in_row_pop,
    ap_row_free_valid,
    ap_row_free_row,
    jw_row_free_valid,
    jw_row_free_row,
    in_alloc_valid,
    in_alloc_slot,
    in_alloc_rows,
    jw_sm_rows_rd_valid,
    jw_sm_rows_rd_slot,
    ap_sm_rows_rd_valid,
    ap_sm_rows_rd_slot,
    pt_sm_new_wr_valid,
    pt_sm_new_wr_row,
    pt_sm_new_wr_lane,
    pt_sm_new_wr_ppa,
    jw_sm_new_rd_valid,
    jw_sm_new_rd_row,
    ap_sm_new_rd_valid,
    ap_sm_new_rd_row,
    rd_sm_old_wr_valid,
    rd_sm_old_wr_row,
    rd_sm_old_wr_data,
    ap_sm_old_rd_valid,
    ap_sm_old_rd_row,
    pt_sm_lookup_valid,
    pt_sm_lookup_tag,
    pt_sm_cpl_valid,
    pt_sm_cpl_tag,
    pt_sm_cpl_pass
);

  `include "bza_params.vh"

  localparam integer ROWS = 2;

  input logic clk;
  input logic rst_n;
  input logic in_row_pop;
  input logic ap_row_free_valid;
  input logic [BZA_ROW_W-1:0] ap_row_free_row;
  input logic jw_row_free_valid;
  input logic [BZA_ROW_W-1:0] jw_row_free_row;
  input logic in_alloc_valid;
  input logic [BZA_SLOT_W-1:0] in_alloc_slot;
  input logic [BZA_ROWLIST_W-1:0] in_alloc_rows;
  input logic jw_sm_rows_rd_valid;
  input logic [BZA_SLOT_W-1:0] jw_sm_rows_rd_slot;
  input logic ap_sm_rows_rd_valid;
  input logic [BZA_SLOT_W-1:0] ap_sm_rows_rd_slot;
  input logic pt_sm_new_wr_valid;
  input logic [BZA_ROW_W-1:0] pt_sm_new_wr_row;
  input logic [1:0] pt_sm_new_wr_lane;
  input logic [BZA_PPA_W-1:0] pt_sm_new_wr_ppa;
  input logic jw_sm_new_rd_valid;
  input logic [BZA_ROW_W-1:0] jw_sm_new_rd_row;
  input logic ap_sm_new_rd_valid;
  input logic [BZA_ROW_W-1:0] ap_sm_new_rd_row;
  input logic rd_sm_old_wr_valid;
  input logic [BZA_ROW_W-1:0] rd_sm_old_wr_row;
  input logic [BZA_ROW_BITS-1:0] rd_sm_old_wr_data;
  input logic ap_sm_old_rd_valid;
  input logic [BZA_ROW_W-1:0] ap_sm_old_rd_row;
  input logic pt_sm_lookup_valid;
  input logic [BZA_PTAG_W-1:0] pt_sm_lookup_tag;
  input logic pt_sm_cpl_valid;
  input logic [BZA_PTAG_W-1:0] pt_sm_cpl_tag;
  input logic pt_sm_cpl_pass;

  wire sm_row_avail;
  wire [BZA_ROW_W-1:0] sm_row_head;
  wire sm_err_dfree;
  wire [BZA_ROW_W-1:0] sm_err_dfree_row;
  wire [BZA_ROWCNT_W-1:0] sm_rows_free;
  wire [BZA_ROWLIST_W-1:0] sm_jw_rows;
  wire [BZA_ROWLIST_W-1:0] sm_ap_rows;
  wire sm_jw_new_rd_ready;
  wire sm_jw_new_rd_data_valid;
  wire [BZA_ROW_BITS-1:0] sm_jw_new_rd_data;
  wire [2*BZA_LANES-1:0] sm_jw_new_rd_state;
  wire sm_ap_new_rd_ready;
  wire sm_ap_new_rd_data_valid;
  wire [BZA_ROW_BITS-1:0] sm_ap_new_rd_data;
  wire sm_ap_old_rd_data_valid;
  wire [BZA_ROW_BITS-1:0] sm_ap_old_rd_data;
  wire [1:0] sm_pt_lookup_state;

  bza_shadow_map #(
      .ROWS(ROWS)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .sm_row_avail(sm_row_avail),
      .sm_row_head(sm_row_head),
      .in_row_pop(in_row_pop),
      .ap_row_free_valid(ap_row_free_valid),
      .ap_row_free_row(ap_row_free_row),
      .jw_row_free_valid(jw_row_free_valid),
      .jw_row_free_row(jw_row_free_row),
      .sm_err_dfree(sm_err_dfree),
      .sm_err_dfree_row(sm_err_dfree_row),
      .sm_rows_free(sm_rows_free),
      .in_alloc_valid(in_alloc_valid),
      .in_alloc_slot(in_alloc_slot),
      .in_alloc_rows(in_alloc_rows),
      .jw_sm_rows_rd_valid(jw_sm_rows_rd_valid),
      .jw_sm_rows_rd_slot(jw_sm_rows_rd_slot),
      .sm_jw_rows(sm_jw_rows),
      .ap_sm_rows_rd_valid(ap_sm_rows_rd_valid),
      .ap_sm_rows_rd_slot(ap_sm_rows_rd_slot),
      .sm_ap_rows(sm_ap_rows),
      .pt_sm_new_wr_valid(pt_sm_new_wr_valid),
      .pt_sm_new_wr_row(pt_sm_new_wr_row),
      .pt_sm_new_wr_lane(pt_sm_new_wr_lane),
      .pt_sm_new_wr_ppa(pt_sm_new_wr_ppa),
      .jw_sm_new_rd_valid(jw_sm_new_rd_valid),
      .sm_jw_new_rd_ready(sm_jw_new_rd_ready),
      .jw_sm_new_rd_row(jw_sm_new_rd_row),
      .sm_jw_new_rd_data_valid(sm_jw_new_rd_data_valid),
      .sm_jw_new_rd_data(sm_jw_new_rd_data),
      .sm_jw_new_rd_state(sm_jw_new_rd_state),
      .ap_sm_new_rd_valid(ap_sm_new_rd_valid),
      .sm_ap_new_rd_ready(sm_ap_new_rd_ready),
      .ap_sm_new_rd_row(ap_sm_new_rd_row),
      .sm_ap_new_rd_data_valid(sm_ap_new_rd_data_valid),
      .sm_ap_new_rd_data(sm_ap_new_rd_data),
      .rd_sm_old_wr_valid(rd_sm_old_wr_valid),
      .rd_sm_old_wr_row(rd_sm_old_wr_row),
      .rd_sm_old_wr_data(rd_sm_old_wr_data),
      .ap_sm_old_rd_valid(ap_sm_old_rd_valid),
      .ap_sm_old_rd_row(ap_sm_old_rd_row),
      .sm_ap_old_rd_data_valid(sm_ap_old_rd_data_valid),
      .sm_ap_old_rd_data(sm_ap_old_rd_data),
      .pt_sm_lookup_valid(pt_sm_lookup_valid),
      .pt_sm_lookup_tag(pt_sm_lookup_tag),
      .sm_pt_lookup_state(sm_pt_lookup_state),
      .pt_sm_cpl_valid(pt_sm_cpl_valid),
      .pt_sm_cpl_tag(pt_sm_cpl_tag),
      .pt_sm_cpl_pass(pt_sm_cpl_pass)
  );

  // Start in reset
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // Rows handed out and not yet freed
  logic [ROWS-1:0] held;

  wire ap_in_range = ap_row_free_row < BZA_ROW_W'(ROWS);
  wire jw_in_range = jw_row_free_row < BZA_ROW_W'(ROWS);
  wire ap_held = ap_in_range && held[ap_row_free_row[0]];
  wire jw_held = jw_in_range && held[jw_row_free_row[0]];
  wire pop = in_row_pop && sm_row_avail;

  // Pop only an available row
  // A free may name any row, held or not, but never the row popped in the same
  // cycle, because no unit knows that row before the pop.
  always @(*) begin
    if (in_row_pop) assume (sm_row_avail);
    if (ap_row_free_valid && pop) assume (ap_row_free_row != sm_row_head);
    if (jw_row_free_valid && pop) assume (jw_row_free_row != sm_row_head);
  end

  // Predict which frees are refused
  // The second port loses when both name one held row.
  wire ap_legal = ap_row_free_valid && ap_held;
  wire jw_legal = jw_row_free_valid && jw_held && !(ap_legal && ap_row_free_row == jw_row_free_row);
  wire refused = (ap_row_free_valid && !ap_legal) || (jw_row_free_valid && !jw_legal);
  logic refused_d1;
  logic refused_d2;

  always @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
      refused_d1 <= 1'b0;
      refused_d2 <= 1'b0;
    end else begin
      for (int row = 0; row < ROWS; row++) begin
        if ((ap_legal && ap_row_free_row == BZA_ROW_W'(row)) ||
            (jw_legal && jw_row_free_row == BZA_ROW_W'(row))) begin
          held[row] <= 1'b0;
        end
      end
      if (pop) begin
        held[sm_row_head[0]] <= 1'b1;
      end
      refused_d1 <= refused;
      refused_d2 <= refused_d1;
    end
  end

  // Never hand out a held row
  always @(*) begin
    if (rst_n && started && sm_row_avail) begin
      assert (sm_row_head < BZA_ROW_W'(ROWS));
      assert (!held[sm_row_head[0]]);
    end
  end

  // Same rule on the free list's own bits, as the bound checker states it
  always @(*) begin
    if (rst_n && started) assert (!(pop && u_dut.u_free_list.allocated[sm_row_head[0]]));
  end

  // Flag every refused free, and only those
  always @(*) begin
    if (rst_n && started) assert (sm_err_dfree == refused_d2);
  end

  // Take a refused new-PPA read in the next cycle
  logic jw_new_refused;
  logic ap_new_refused;

  always @(posedge clk) begin
    if (!rst_n) begin
      jw_new_refused <= 1'b0;
      ap_new_refused <= 1'b0;
    end else begin
      jw_new_refused <= jw_sm_new_rd_valid && !sm_jw_new_rd_ready;
      ap_new_refused <= ap_sm_new_rd_valid && !sm_ap_new_rd_ready;
    end
  end

  always @(*) begin
    if (rst_n && started) begin
      assert (!(jw_new_refused && jw_sm_new_rd_valid && !sm_jw_new_rd_ready));
      assert (!(ap_new_refused && ap_sm_new_rd_valid && !sm_ap_new_rd_ready));
    end
  end

  // Reuse a freed row and refuse a double free
  logic reused;

  always @(posedge clk) begin
    if (!rst_n) reused <= 1'b0;
    else if (pop && u_dut.u_free_list.fill_count == BZA_ROWCNT_W'(ROWS)) reused <= 1'b1;
  end

  always @(*) begin
    if (rst_n && started) begin
      cover (reused);
      cover (reused && sm_err_dfree);
      cover (u_dut.u_free_list.bank_a_valid && u_dut.u_free_list.bank_b_valid);
      cover (jw_new_refused && jw_sm_new_rd_valid && sm_jw_new_rd_ready);
    end
  end

endmodule
