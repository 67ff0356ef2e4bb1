// Completion arbiter checker

module bza_cpl_arb_chk (
    clk,
    rst_n,
    in_cpl_valid,
    ca_in_cpl_ready,
    rd_cpl_valid,
    ca_rd_cpl_ready,
    rd_cpl_last,
    jw_cpl_valid,
    ca_jw_cpl_ready,
    cpl_valid,
    cpl_ready,
    cpl_tag,
    cpl_opcode,
    cpl_status,
    cpl_ppas,
    cpl_mask,
    cpl_last
);

  `include "bza_params.vh"

  input logic clk;
  input logic rst_n;
  input logic in_cpl_valid;
  input logic ca_in_cpl_ready;
  input logic rd_cpl_valid;
  input logic ca_rd_cpl_ready;
  input logic rd_cpl_last;
  input logic jw_cpl_valid;
  input logic ca_jw_cpl_ready;
  input logic cpl_valid;
  input logic cpl_ready;
  input logic [BZA_HTAG_W-1:0] cpl_tag;
  input logic cpl_opcode;
  input logic [2:0] cpl_status;
  input logic [BZA_ROW_BITS-1:0] cpl_ppas;
  input logic [BZA_LANES-1:0] cpl_mask;
  input logic cpl_last;

  // The checker samples rst_n on the clock to check reset behaviour
  /* verilator lint_off SYNCASYNCNET */

  // Quiet in reset
  always @(posedge clk) begin
    if (!rst_n) begin
      quiet_in_reset :
      assert (!ca_in_cpl_ready && !ca_rd_cpl_ready && !ca_jw_cpl_ready && !cpl_valid)
      else $error("completion arbiter valid or ready high in reset");
    end
  end

  // Output holds until taken
  output_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_valid && !cpl_ready |=> cpl_valid && $stable(
      {cpl_tag, cpl_opcode, cpl_status, cpl_ppas, cpl_mask, cpl_last}
  ))
  else $error("completion changed while waiting");

  // One source at a time
  one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {
        in_cpl_valid && ca_in_cpl_ready,
        rd_cpl_valid && ca_rd_cpl_ready,
        jw_cpl_valid && ca_jw_cpl_ready
      }
  ))
  else $error("two completion sources granted at once");

  // Reader runs stay whole
  logic in_run;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_run <= 1'b0;
    end else begin
      if (in_run) begin
        run_kept :
        assert (!(in_cpl_valid && ca_in_cpl_ready) && !(jw_cpl_valid && ca_jw_cpl_ready))
        else $error("reader run interrupted");
      end
      if (rd_cpl_valid && ca_rd_cpl_ready) begin
        in_run <= !rd_cpl_last;
      end
    end
  end

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind bza_cpl_arb bza_cpl_arb_chk u_cpl_arb_chk (.*);
