// Collector flash port checker

module bza_gc_flash_chk (
    clk,
    rst_n,
    cr_frozen,
    sc_fl_valid,
    fl_sc_ready,
    fl_sc_cpl_valid,
    mv_fl_valid,
    fl_mv_ready,
    fl_mv_sent_valid,
    fl_mv_sent_tag,
    fl_mv_cpl_valid,
    mv_fl_cpl_ready,
    er_fl_valid,
    fl_er_ready,
    fl_er_cpl_valid,
    fcmd_ready,
    fcmd_valid,
    fcmd_op,
    fcmd_tag,
    fcmd_src,
    fcmd_dst,
    fcpl_valid,
    fcpl_tag,
    fcpl_ready,
    fl_err_valid,
    fl_err_info,
    load_busy,
    erase_busy,
    load_sent,
    erase_sent
);

  `include "bza_gc_params.vh"
  `include "bza_gc_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic cr_frozen;
  input logic sc_fl_valid;
  input logic fl_sc_ready;
  input logic fl_sc_cpl_valid;
  input logic mv_fl_valid;
  input logic fl_mv_ready;
  input logic fl_mv_sent_valid;
  input logic [BZA_GC_RTAG_W-1:0] fl_mv_sent_tag;
  input logic fl_mv_cpl_valid;
  input logic mv_fl_cpl_ready;
  input logic er_fl_valid;
  input logic fl_er_ready;
  input logic fl_er_cpl_valid;
  input logic fcmd_ready;
  input logic fcmd_valid;
  input logic [BZA_GC_FOP_W-1:0] fcmd_op;
  input logic [BZA_GC_FTAG_W-1:0] fcmd_tag;
  input logic [BZA_GC_PPA_W-1:0] fcmd_src;
  input logic [BZA_GC_PPA_W-1:0] fcmd_dst;
  input logic fcpl_valid;
  input logic [BZA_GC_FTAG_W-1:0] fcpl_tag;
  input logic fcpl_ready;
  input logic fl_err_valid;
  input logic [BZA_GC_INFO_W-1:0] fl_err_info;
  input logic load_busy;
  input logic erase_busy;
  input logic load_sent;
  input logic erase_sent;

  /* verilator lint_off SYNCASYNCNET */

  wire cmd_take = fcmd_valid && fcmd_ready;
  wire cpl_take = fcpl_valid && fcpl_ready;

  // Quiet in reset
  always @(posedge clk) begin
    if (!rst_n) begin
      quiet_in_reset :
      assert (!fcmd_valid && !fcpl_ready && !fl_sc_ready && !fl_mv_ready && !fl_er_ready)
      else $error("flash port valid or ready high in reset");
    end
  end

  // Command held until taken
  command_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      fcmd_valid && !fcmd_ready |=> fcmd_valid && $stable(
      {fcmd_op, fcmd_tag, fcmd_src, fcmd_dst}
  ))
  else $error("flash command changed while waiting");

  // No new command once frozen
  // The slice may still hold a command from before the freeze.
  no_command_after_freeze :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      cr_frozen
  ) && cr_frozen && !$past(
      fcmd_valid
  ) |-> !fcmd_valid)
  else $error("flash command started after the freeze");

  // Command fields by operation
  load_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      fcmd_valid && fcmd_op == BZA_GC_FOP_LOAD_P2L |->
      fcmd_tag == BZA_GC_FTAG_LOAD_P2L && fcmd_src[BZA_GC_OFF_W-1:0] == '0 && fcmd_dst == '0)
  else $error("LOAD_P2L command with a wrong tag or address");

  erase_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      fcmd_valid && fcmd_op == BZA_GC_FOP_ERASE |->
      fcmd_tag == BZA_GC_FTAG_ERASE && fcmd_src[BZA_GC_OFF_W-1:0] == '0 && fcmd_dst == '0)
  else $error("ERASE command with a wrong tag or address");

  copy_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      fcmd_valid && fcmd_op == BZA_GC_FOP_COPY |-> !fcmd_tag[BZA_GC_FTAG_W-1])
  else $error("COPY command with a tag outside the copy class");

  no_other_op :
  assert property (@(posedge clk) disable iff (!rst_n) fcmd_valid |-> fcmd_op != 2'd3)
  else $error("flash command with an unknown operation");

  // One grant at a time
  one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {fl_sc_ready, fl_mv_ready, fl_er_ready}
  ))
  else $error("flash port granted two issuers at once");

  // Unique copy tags among outstanding copies
  logic [255:0] copy_open;
  logic load_open;
  logic erase_open;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_open  <= '0;
      load_open  <= 1'b0;
      erase_open <= 1'b0;
    end else begin
      if (cmd_take && fcmd_op == BZA_GC_FOP_COPY) begin
        copy_open[fcmd_tag[7:0]] <= 1'b1;
      end
      if (cpl_take && !fcpl_tag[BZA_GC_FTAG_W-1]) begin
        copy_open[fcpl_tag[7:0]] <= 1'b0;
      end
      if (cmd_take && fcmd_op == BZA_GC_FOP_LOAD_P2L) begin
        load_open <= 1'b1;
      end else if (cpl_take && fcpl_tag == BZA_GC_FTAG_LOAD_P2L) begin
        load_open <= 1'b0;
      end
      if (cmd_take && fcmd_op == BZA_GC_FOP_ERASE) begin
        erase_open <= 1'b1;
      end else if (cpl_take && fcpl_tag == BZA_GC_FTAG_ERASE) begin
        erase_open <= 1'b0;
      end
    end
  end

  copy_tag_unique :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_take && fcmd_op == BZA_GC_FOP_COPY |-> !copy_open[fcmd_tag[7:0]])
  else $error("COPY tag reused while outstanding");

  load_single :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_take && fcmd_op == BZA_GC_FOP_LOAD_P2L |-> !load_open)
  else $error("second LOAD_P2L while one is outstanding");

  erase_single :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_take && fcmd_op == BZA_GC_FOP_ERASE |-> !erase_open)
  else $error("second ERASE while one is outstanding");

  // Busy covers the outstanding single commands
  load_busy_covers :
  assert property (@(posedge clk) disable iff (!rst_n) load_open |-> load_busy)
  else $error("LOAD_P2L outstanding but not marked busy");

  erase_busy_covers :
  assert property (@(posedge clk) disable iff (!rst_n) erase_open |-> erase_busy)
  else $error("ERASE outstanding but not marked busy");

  // Outstanding from the fcmd transfer
  // A command still in the slice has not reached the flash, so a completion
  // with its tag is a stray.
  copy_sent_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
      fl_mv_sent_valid == (cmd_take && fcmd_op == BZA_GC_FOP_COPY) &&
      (!fl_mv_sent_valid || {1'b0, fl_mv_sent_tag} == fcmd_tag))
  else $error("COPY transfer not reported to the mover as it passed fcmd");

  load_sent_as_open :
  assert property (@(posedge clk) disable iff (!rst_n) load_sent == load_open)
  else $error("LOAD_P2L taken as sent=%0d, outstanding=%0d", load_sent, load_open);

  erase_sent_as_open :
  assert property (@(posedge clk) disable iff (!rst_n) erase_sent == erase_open)
  else $error("ERASE taken as sent=%0d, outstanding=%0d", erase_sent, erase_open);

  load_cpl_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) fl_sc_cpl_valid |-> load_open)
  else $error("LOAD_P2L completion passed on before its command left");

  erase_cpl_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) fl_er_cpl_valid |-> erase_open)
  else $error("ERASE completion passed on before its command left");

  load_stray_logged :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_take && fcpl_tag == BZA_GC_FTAG_LOAD_P2L && !load_open |=>
      fl_err_valid && fl_err_info == BZA_GC_INFO_W'(BZA_GC_FTAG_LOAD_P2L))
  else $error("stray LOAD_P2L completion not logged");

  erase_stray_logged :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_take && fcpl_tag == BZA_GC_FTAG_ERASE && !erase_open |=>
      fl_err_valid && fl_err_info == BZA_GC_INFO_W'(BZA_GC_FTAG_ERASE))
  else $error("stray ERASE completion not logged");

  // Completions reach one reader at most
  completion_routed_once :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {fl_sc_cpl_valid, fl_mv_cpl_valid, fl_er_cpl_valid}
  ))
  else $error("flash completion routed to two readers");

  // Coverage
  c_three_requests :
  cover property (@(posedge clk) disable iff (!rst_n) sc_fl_valid && mv_fl_valid && er_fl_valid);
  c_copy_completion_held :
  cover property (@(posedge clk) disable iff (!rst_n) fl_mv_cpl_valid && !mv_fl_cpl_ready);
  c_unknown_tag :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_take && fcpl_tag[BZA_GC_FTAG_W-1] && !(fcpl_tag == BZA_GC_FTAG_LOAD_P2L && load_sent) &&
      !(fcpl_tag == BZA_GC_FTAG_ERASE && erase_sent));
  c_copy_completion_held_in_slice :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_take && !fcpl_tag[BZA_GC_FTAG_W-1] && fcmd_valid && fcmd_op == BZA_GC_FOP_COPY &&
      fcmd_tag == fcpl_tag);
  c_single_completion_held_in_slice :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_take && (fcpl_tag == BZA_GC_FTAG_LOAD_P2L && load_busy && !load_sent ||
                   fcpl_tag == BZA_GC_FTAG_ERASE && erase_busy && !erase_sent));

  // No command starts from the fourth cycle after the take
  // The freeze rises the cycle after the take, so a command that is not held
  // over from the cycle before must come while the freeze was low three
  // cycles earlier. A word behind a transfer counts as a new command.
  logic [2:0] frozen_history;
  logic cmd_held;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frozen_history <= 3'd0;
      cmd_held <= 1'b0;
    end else begin
      frozen_history <= {frozen_history[1:0], cr_frozen};
      cmd_held <= fcmd_valid && !fcmd_ready;
    end
  end

  command_start_before_freeze :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(fcmd_valid && !cmd_held && frozen_history[2]))
  else $error("flash command started after the freeze");

  // Drop ERASE completions after the freeze
  erase_cpl_dropped_frozen :
  assert property (@(posedge clk) disable iff (!rst_n) !(cr_frozen && fl_er_cpl_valid))
  else $error("ERASE completion passed on after the freeze");

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind bza_gc_flash bza_gc_flash_chk u_gc_flash_chk (.*);
