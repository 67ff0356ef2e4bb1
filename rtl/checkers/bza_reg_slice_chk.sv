// Register slice checker

module bza_reg_slice_chk (
    clk,
    rst_n,
    in_valid,
    in_ready,
    in_data,
    out_valid,
    out_ready,
    out_data,
    skid_valid
);

  parameter integer WIDTH = 8;

  input logic clk;
  input logic rst_n;
  input logic in_valid;
  input logic in_ready;
  input logic [WIDTH-1:0] in_data;
  input logic out_valid;
  input logic out_ready;
  input logic [WIDTH-1:0] out_data;
  input logic skid_valid;

  // The checker samples rst_n on the clock to check reset behaviour
  /* verilator lint_off SYNCASYNCNET */

  wire take = in_valid && in_ready;
  wire give = out_valid && out_ready;

  // Quiet in reset
  always @(posedge clk) begin
    if (!rst_n) begin
      quiet_in_reset :
      assert (!in_ready && !out_valid)
      else $error("register slice valid or ready high in reset");
    end
  end

  // Output holds until taken
  output_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ))
  else $error("register slice output changed while waiting");

  // Full throughput
  // A cycle with the output ready empties the skid entry, so the stage
  // takes a word in the next cycle and shows every word one cycle after it
  // was taken.
  ready_after_drain :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n && out_ready) |-> in_ready)
  else $error("register slice not ready after a cycle with the output ready");

  shown_next_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) take |=> out_valid)
  else $error("register slice took a word and did not show it");

  // Words in flight
  // The checker keeps its own copy of the words held, oldest first, and
  // compares each word given with the oldest one.
  logic [WIDTH-1:0] held[0:1];
  logic [1:0] fill;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill <= 2'd0;
    end else begin
      shown_when_held :
      assert (out_valid == (fill != 2'd0))
      else $error("register slice shows valid %0d with %0d words held", out_valid, fill);
      if (give) begin
        given_in_order :
        assert (fill != 2'd0 && out_data == held[0])
        else $error("register slice gave %h, expected %h", out_data, held[0]);
      end
      if (take) begin
        no_overflow :
        assert (fill != 2'd2 || give)
        else $error("register slice took a word with two held");
      end

      // Update the copy
      case ({
        take, give
      })
        2'b10: begin
          if (fill == 2'd0) begin
            held[0] <= in_data;
          end else begin
            held[1] <= in_data;
          end
          fill <= fill + 2'd1;
        end
        2'b01: begin
          held[0] <= held[1];
          fill <= fill - 2'd1;
        end
        2'b11: begin
          if (fill == 2'd1) begin
            held[0] <= in_data;
          end else begin
            held[0] <= held[1];
            held[1] <= in_data;
          end
        end
        default: ;
      endcase
    end
  end

  // Coverage
  c_skid_filled :
  cover property (@(posedge clk) disable iff (!rst_n) skid_valid);
  c_skid_drained_while_taken :
  cover property (@(posedge clk) disable iff (!rst_n) skid_valid && give ##1 take);
  c_take_and_give :
  cover property (@(posedge clk) disable iff (!rst_n) take && give);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind bza_reg_slice bza_reg_slice_chk #(.WIDTH(WIDTH)) u_reg_slice_chk (.*);
