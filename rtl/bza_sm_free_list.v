// Shadow row free list

module bza_sm_free_list (
    clk,
    rst_n,
    row_avail,
    row_head,
    row_pop,
    free_a_valid,
    free_a_row,
    free_b_valid,
    free_b_row,
    clear_a_valid,
    clear_a_row,
    clear_b_valid,
    clear_b_row,
    err_dfree,
    err_dfree_row,
    rows_free
);

  `include "bza_params.vh"

  parameter integer ROWS = BZA_ROWS;
  localparam [BZA_ROWCNT_W-1:0] ROWS_V = ROWS[BZA_ROWCNT_W-1:0];
  localparam integer BANK_CNT_W = $clog2(ROWS + 1);

  input wire clk;
  input wire rst_n;
  output wire row_avail;
  output wire [BZA_ROW_W-1:0] row_head;
  input wire row_pop;
  input wire free_a_valid;
  input wire [BZA_ROW_W-1:0] free_a_row;
  input wire free_b_valid;
  input wire [BZA_ROW_W-1:0] free_b_row;
  output wire clear_a_valid;
  output wire [BZA_ROW_W-1:0] clear_a_row;
  output wire clear_b_valid;
  output wire [BZA_ROW_W-1:0] clear_b_row;
  output reg err_dfree;
  output reg [BZA_ROW_W-1:0] err_dfree_row;
  output reg [BZA_ROWCNT_W-1:0] rows_free;

  // Register the free requests
  // The allocated-bit check sits a cycle behind the ports to keep the 512-way
  // bit select off the paths of the freeing units.
  reg req_a_valid;
  reg req_b_valid;
  reg [BZA_ROW_W-1:0] req_a_row;
  reg [BZA_ROW_W-1:0] req_b_row;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_a_valid <= 1'b0;
      req_b_valid <= 1'b0;
    end else begin
      req_a_valid <= free_a_valid;
      req_b_valid <= free_b_valid;
    end
  end

  always @(posedge clk) begin
    req_a_row <= free_a_row;
    req_b_row <= free_b_row;
  end

  // Check against the allocated bits
  reg [ROWS-1:0] allocated;
  wire a_in_range = ({1'b0, req_a_row} < ROWS_V);
  wire b_in_range = ({1'b0, req_b_row} < ROWS_V);
  wire a_ok = req_a_valid && a_in_range && allocated[req_a_row];
  wire b_same = a_ok && (req_b_row == req_a_row);
  wire b_ok = req_b_valid && b_in_range && allocated[req_b_row] && !b_same;
  wire a_err = req_a_valid && !a_ok;
  wire b_err = req_b_valid && !b_ok;

  assign clear_a_valid = a_ok;
  assign clear_a_row   = req_a_row;
  assign clear_b_valid = b_ok;
  assign clear_b_row   = req_b_row;

  // Report a double free
  // Two double frees in one cycle log only the first row. The error bit
  // behind this pulse is sticky, so nothing else is lost.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_dfree <= 1'b0;
      err_dfree_row <= {BZA_ROW_W{1'b0}};
    end else begin
      err_dfree <= a_err || b_err;
      if (a_err) begin
        err_dfree_row <= req_a_row;
      end else if (b_err) begin
        err_dfree_row <= req_b_row;
      end
    end
  end

  // Lazy fill counter
  reg [BZA_ROWCNT_W-1:0] fill_count;
  wire fill_done = (fill_count == ROWS_V);

  // Free row banks
  // Each freeing unit has its own bank, so two frees in one cycle never
  // collide. Each bank can hold every row.
  wire bank_a_valid;
  wire bank_b_valid;
  wire [BZA_ROW_W-1:0] bank_a_row;
  wire [BZA_ROW_W-1:0] bank_b_row;
  wire pop_fire = row_pop && row_avail;
  wire pop_fill = pop_fire && !fill_done;
  wire pop_a = pop_fire && fill_done && bank_a_valid;
  wire pop_b = pop_fire && fill_done && !bank_a_valid;

  /* verilator lint_off UNUSEDSIGNAL */
  // Bank room and fill are implied by the allocated bits and checked by the
  // bound checker.
  wire bank_a_ready;
  wire bank_b_ready;
  wire [BANK_CNT_W-1:0] bank_a_count;
  wire [BANK_CNT_W-1:0] bank_b_count;
  /* verilator lint_on UNUSEDSIGNAL */

  bza_fifo #(
      .WIDTH(BZA_ROW_W),
      .DEPTH(ROWS)
  ) u_bank_a (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(a_ok),
      .in_ready(bank_a_ready),
      .in_data(req_a_row),
      .out_valid(bank_a_valid),
      .out_ready(pop_a),
      .out_data(bank_a_row),
      .count(bank_a_count)
  );

  bza_fifo #(
      .WIDTH(BZA_ROW_W),
      .DEPTH(ROWS)
  ) u_bank_b (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(b_ok),
      .in_ready(bank_b_ready),
      .in_data(req_b_row),
      .out_valid(bank_b_valid),
      .out_ready(pop_b),
      .out_data(bank_b_row),
      .count(bank_b_count)
  );

  // Select the head
  assign row_avail = !fill_done || bank_a_valid || bank_b_valid;
  assign row_head = !fill_done ? fill_count[BZA_ROW_W-1:0] : bank_a_valid ? bank_a_row : bank_b_row;

  // Advance the fill counter
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_count <= {BZA_ROWCNT_W{1'b0}};
    end else if (pop_fill) begin
      fill_count <= fill_count + 1'b1;
    end
  end

  // Track allocated rows
  integer row;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allocated <= {ROWS{1'b0}};
    end else begin
      for (row = 0; row < ROWS; row = row + 1) begin
        if (pop_fire && (row_head == row[BZA_ROW_W-1:0])) begin
          allocated[row] <= 1'b1;
        end else if ((a_ok && (req_a_row == row[BZA_ROW_W-1:0])) ||
                     (b_ok && (req_b_row == row[BZA_ROW_W-1:0]))) begin
          allocated[row] <= 1'b0;
        end
      end
    end
  end

  // Count free rows
  wire [BZA_ROWCNT_W-1:0] free_gain = {{(BZA_ROWCNT_W - 1) {1'b0}}, a_ok} +
      {{(BZA_ROWCNT_W - 1) {1'b0}}, b_ok};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rows_free <= ROWS_V;
    end else begin
      rows_free <= rows_free + free_gain - {{(BZA_ROWCNT_W - 1) {1'b0}}, pop_fire};
    end
  end

endmodule
