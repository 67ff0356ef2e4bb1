// Bzura-GC free FIFO and free output

module bza_gc_erase_free (
    clk,
    rst_n,
    cr_frozen,
    tb_free_push_valid,
    tb_free_push_sb,
    req_valid,
    req_sb,
    req_grant,
    rsp_valid,
    rsp_ok,
    free_ready,
    free_valid,
    free_sb,
    full_drop,
    evt_free
);

  `include "bza_gc_params.vh"

  parameter integer SBS = BZA_GC_SBS;

  localparam integer SB_W = BZA_GC_SB_W;
  localparam integer FILL_W = $clog2(SBS + 1);

  // Offer states
  localparam [1:0] F_EMPTY = 2'd0;
  localparam [1:0] F_OPEN = 2'd1;
  localparam [1:0] F_OFFER = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire cr_frozen;
  input wire tb_free_push_valid;
  input wire [SB_W-1:0] tb_free_push_sb;

  // Table requests
  output wire req_valid;
  output wire [SB_W-1:0] req_sb;
  input wire req_grant;
  input wire rsp_valid;
  input wire rsp_ok;

  // Free output
  input wire free_ready;
  output wire free_valid;
  output wire [SB_W-1:0] free_sb;

  // Events
  output wire full_drop;
  output wire evt_free;

  // Queue every superblock made FREE
  wire push_ready;
  wire head_valid;
  wire head_pop;
  wire [SB_W-1:0] head_sb;

  /* verilator lint_off UNUSEDSIGNAL */
  // The fill level is not needed, because a full queue shows as push_ready low.
  wire [FILL_W-1:0] fill;
  /* verilator lint_on UNUSEDSIGNAL */

  bza_fifo #(
      .WIDTH(SB_W),
      .DEPTH(SBS)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(tb_free_push_valid),
      .in_ready(push_ready),
      .in_data(tb_free_push_sb),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data(head_sb),
      .count(fill)
  );

  assign full_drop = tb_free_push_valid && !push_ready;

  // Open the head, then offer it
  reg [1:0] state;
  reg req_q;
  reg wait_q;
  reg offer_q;
  reg [SB_W-1:0] sb_q;

  wire rsp_here = rsp_valid && wait_q;
  wire offer_take = offer_q && free_ready;

  assign head_pop = (state == F_EMPTY) && head_valid && !cr_frozen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state   <= F_EMPTY;
      req_q   <= 1'b0;
      wait_q  <= 1'b0;
      offer_q <= 1'b0;
    end else begin
      if (req_grant) begin
        req_q  <= 1'b0;
        wait_q <= 1'b1;
      end
      if (rsp_here) begin
        wait_q <= 1'b0;
      end

      case (state)
        F_EMPTY: begin
          if (head_pop) begin
            state <= F_OPEN;
            req_q <= 1'b1;
          end
        end
        F_OPEN: begin
          if (rsp_here) begin
            state <= rsp_ok ? F_OFFER : F_EMPTY;
          end
        end
        F_OFFER: begin
          if (offer_take) begin
            offer_q <= 1'b0;
            state   <= F_EMPTY;
          end else if (!offer_q && !cr_frozen) begin
            offer_q <= 1'b1;
          end
        end
        default: begin
          state <= F_EMPTY;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (head_pop) begin
      sb_q <= head_sb;
    end
  end

  assign req_valid = req_q;
  assign req_sb = sb_q;
  assign free_valid = offer_q;
  assign free_sb = sb_q;
  assign evt_free = offer_take;

endmodule
