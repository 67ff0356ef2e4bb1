// Collector table access and recount

module bza_gc_csr_table (
    clk,
    rst_n,
    hold,
    tbl_start,
    tbl_op,
    tbl_sb,
    tbl_state,
    tbl_arg,
    tbl_busy,
    tbl_result,
    tbl_done,
    tbl_refused_valid,
    tbl_refused_sb,
    recount_start,
    recount_sb,
    recount_busy,
    recount_result,
    recount_done,
    cr_tb_valid,
    cr_tb_op,
    cr_tb_sb,
    cr_tb_state,
    cr_tb_expect,
    cr_tb_arg,
    tb_cr_ready,
    tb_cr_rsp_valid,
    tb_cr_rsp_ok,
    tb_cr_rsp_state,
    tb_cr_rsp_count,
    cr_recount_valid,
    cr_recount_sb,
    sc_recount_ready,
    sc_recount_done,
    sc_recount_ok,
    sc_recount_count
);

  `include "bza_gc_params.vh"
  `include "bza_gc_defs.vh"

  localparam integer CMD_OP_W = 2;
  localparam integer TBL_ARG_W = BZA_GC_CNT_W;

  // TBL_CMD operations
  localparam [CMD_OP_W-1:0] CMD_READ = 2'd0;
  localparam [CMD_OP_W-1:0] CMD_SET = 2'd1;
  localparam [CMD_OP_W-1:0] CMD_WRITE = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire hold;
  input wire tbl_start;
  input wire [CMD_OP_W-1:0] tbl_op;
  input wire [BZA_GC_SB_W-1:0] tbl_sb;
  input wire [BZA_GC_STATE_W-1:0] tbl_state;
  input wire [TBL_ARG_W-1:0] tbl_arg;
  output wire tbl_busy;
  output wire [31:0] tbl_result;
  output wire tbl_done;
  output wire tbl_refused_valid;
  output wire [BZA_GC_SB_W-1:0] tbl_refused_sb;
  input wire recount_start;
  input wire [BZA_GC_SB_W-1:0] recount_sb;
  output wire recount_busy;
  output wire [31:0] recount_result;
  output wire recount_done;
  output wire cr_tb_valid;
  output wire [BZA_GC_OP_W-1:0] cr_tb_op;
  output wire [BZA_GC_SB_W-1:0] cr_tb_sb;
  output wire [BZA_GC_STATE_W-1:0] cr_tb_state;
  output wire [7:0] cr_tb_expect;
  output wire [BZA_GC_ARG_W-1:0] cr_tb_arg;
  input wire tb_cr_ready;
  input wire tb_cr_rsp_valid;
  input wire tb_cr_rsp_ok;
  input wire [BZA_GC_STATE_W-1:0] tb_cr_rsp_state;
  input wire [BZA_GC_CNT_W-1:0] tb_cr_rsp_count;
  output wire cr_recount_valid;
  output wire [BZA_GC_SB_W-1:0] cr_recount_sb;
  input wire sc_recount_ready;
  input wire sc_recount_done;
  input wire sc_recount_ok;
  input wire [BZA_GC_PAGES_W-1:0] sc_recount_count;

  // Refuse an absolute write without HOLD
  // The refused write still goes to the table as a READ, so TBL_RESULT can
  // show the entry it left unchanged.
  wire write_refused = tbl_start && (tbl_op == CMD_WRITE) && !hold;
  reg [BZA_GC_OP_W-1:0] start_op;

  always @(*) begin
    case (tbl_op)
      CMD_READ:  start_op = BZA_GC_OP_READ;
      CMD_SET:   start_op = BZA_GC_OP_SET;
      CMD_WRITE: start_op = hold ? BZA_GC_OP_WRITE : BZA_GC_OP_READ;
      default:   start_op = BZA_GC_OP_ADD;
    endcase
  end

  assign tbl_refused_valid = write_refused;
  assign tbl_refused_sb = tbl_sb;

  // Table request and result
  reg req_valid;
  reg [BZA_GC_OP_W-1:0] req_op;
  reg [BZA_GC_SB_W-1:0] req_sb;
  reg [BZA_GC_STATE_W-1:0] req_state;
  reg [BZA_GC_ARG_W-1:0] req_arg;
  reg req_refused;
  reg busy;
  reg [31:0] result;

  wire rsp_take = busy && tb_cr_rsp_valid;
  wire new_state = tb_cr_rsp_ok && !req_refused && ((req_op == BZA_GC_OP_SET) || (req_op == BZA_GC_OP_WRITE));
  wire [BZA_GC_STATE_W-1:0] shown_state = new_state ? req_state : tb_cr_rsp_state;
  wire shown_refused = req_refused || !tb_cr_rsp_ok;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid <= 1'b0;
      req_op <= BZA_GC_OP_READ;
      req_sb <= {BZA_GC_SB_W{1'b0}};
      req_state <= {BZA_GC_STATE_W{1'b0}};
      req_arg <= {BZA_GC_ARG_W{1'b0}};
      req_refused <= 1'b0;
      busy <= 1'b0;
      result <= 32'd0;
    end else if (tbl_start) begin
      req_valid <= 1'b1;
      req_op <= start_op;
      req_sb <= tbl_sb;
      req_state <= tbl_state;
      req_arg <= {{(BZA_GC_ARG_W - TBL_ARG_W) {tbl_arg[TBL_ARG_W-1]}}, tbl_arg};
      req_refused <= write_refused;
      busy <= 1'b1;
      result <= {1'b1, 31'd0};
    end else if (rsp_take) begin
      req_valid <= 1'b0;
      busy <= 1'b0;
      result <= {1'b0, shown_refused, 5'd0, shown_state, tb_cr_rsp_count};
    end else if (tb_cr_ready) begin
      req_valid <= 1'b0;
    end
  end

  assign tbl_busy = busy;
  assign tbl_result = result;
  assign tbl_done = rsp_take;
  assign cr_tb_valid = req_valid;
  assign cr_tb_op = req_op;
  assign cr_tb_sb = req_sb;
  assign cr_tb_state = req_state;
  assign cr_tb_expect = BZA_GC_ANY_STATE;
  assign cr_tb_arg = req_arg;

  // Recount request and result
  reg rc_valid;
  reg [BZA_GC_SB_W-1:0] rc_sb;
  reg rc_busy;
  reg [31:0] rc_result;
  wire rc_take = rc_busy && sc_recount_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rc_valid <= 1'b0;
      rc_sb <= {BZA_GC_SB_W{1'b0}};
      rc_busy <= 1'b0;
      rc_result <= 32'd0;
    end else if (recount_start) begin
      rc_valid <= 1'b1;
      rc_sb <= recount_sb;
      rc_busy <= 1'b1;
      rc_result <= {1'b1, 31'd0};
    end else if (rc_take) begin
      rc_valid  <= 1'b0;
      rc_busy   <= 1'b0;
      rc_result <= {1'b0, !sc_recount_ok, {(30 - BZA_GC_PAGES_W) {1'b0}}, sc_recount_count};
    end else if (sc_recount_ready) begin
      rc_valid <= 1'b0;
    end
  end

  assign recount_busy = rc_busy;
  assign recount_result = rc_result;
  assign recount_done = rc_take;
  assign cr_recount_valid = rc_valid;
  assign cr_recount_sb = rc_sb;

endmodule
