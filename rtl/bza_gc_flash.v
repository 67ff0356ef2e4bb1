// Collector flash port

module bza_gc_flash (
    clk,
    rst_n,
    cr_frozen,
    sc_fl_valid,
    sc_fl_sb,
    fl_sc_ready,
    fl_sc_cpl_valid,
    fl_sc_cpl_status,
    mv_fl_valid,
    mv_fl_tag,
    mv_fl_src,
    mv_fl_dst,
    fl_mv_ready,
    fl_mv_sent_valid,
    fl_mv_sent_tag,
    fl_mv_cpl_valid,
    fl_mv_cpl_tag,
    fl_mv_cpl_status,
    mv_fl_cpl_ready,
    er_fl_valid,
    er_fl_sb,
    fl_er_ready,
    fl_er_cpl_valid,
    fl_er_cpl_status,
    fcmd_ready,
    fcmd_valid,
    fcmd_op,
    fcmd_tag,
    fcmd_src,
    fcmd_dst,
    fcpl_valid,
    fcpl_tag,
    fcpl_status,
    fcpl_ready,
    fl_err_valid,
    fl_err_code,
    fl_err_info
);

  `include "bza_gc_params.vh"
  `include "bza_gc_defs.vh"

  localparam integer CMD_W = BZA_GC_FOP_W + BZA_GC_FTAG_W + 2 * BZA_GC_PPA_W;
  localparam integer ISSUERS = 3;
  localparam integer ISSUE_SCAN = 0;
  localparam integer ISSUE_MOVE = 1;
  localparam integer ISSUE_ERASE = 2;

  input wire clk;
  input wire rst_n;
  input wire cr_frozen;
  input wire sc_fl_valid;
  input wire [BZA_GC_SB_W-1:0] sc_fl_sb;
  output wire fl_sc_ready;
  output wire fl_sc_cpl_valid;
  output wire [BZA_GC_FSTAT_W-1:0] fl_sc_cpl_status;
  input wire mv_fl_valid;
  input wire [BZA_GC_RTAG_W-1:0] mv_fl_tag;
  input wire [BZA_GC_PPA_W-1:0] mv_fl_src;
  input wire [BZA_GC_PPA_W-1:0] mv_fl_dst;
  output wire fl_mv_ready;
  output wire fl_mv_sent_valid;
  output wire [BZA_GC_RTAG_W-1:0] fl_mv_sent_tag;
  output wire fl_mv_cpl_valid;
  output wire [BZA_GC_RTAG_W-1:0] fl_mv_cpl_tag;
  output wire [BZA_GC_FSTAT_W-1:0] fl_mv_cpl_status;
  input wire mv_fl_cpl_ready;
  input wire er_fl_valid;
  input wire [BZA_GC_SB_W-1:0] er_fl_sb;
  output wire fl_er_ready;
  output wire fl_er_cpl_valid;
  output wire [BZA_GC_FSTAT_W-1:0] fl_er_cpl_status;
  input wire fcmd_ready;
  output wire fcmd_valid;
  output wire [BZA_GC_FOP_W-1:0] fcmd_op;
  output wire [BZA_GC_FTAG_W-1:0] fcmd_tag;
  output wire [BZA_GC_PPA_W-1:0] fcmd_src;
  output wire [BZA_GC_PPA_W-1:0] fcmd_dst;
  input wire fcpl_valid;
  input wire [BZA_GC_FTAG_W-1:0] fcpl_tag;
  input wire [BZA_GC_FSTAT_W-1:0] fcpl_status;
  output wire fcpl_ready;
  output wire fl_err_valid;
  output wire [BZA_GC_ERR_W-1:0] fl_err_code;
  output wire [BZA_GC_INFO_W-1:0] fl_err_info;

  // Command slice
  wire slice_in_valid;
  wire slice_in_ready;
  wire [CMD_W-1:0] slice_in_data;
  wire [CMD_W-1:0] slice_out_data;
  wire slice_out_valid;
  wire slice_out_take;

  bza_reg_slice #(
      .WIDTH(CMD_W)
  ) u_cmd_slice (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(slice_in_valid),
      .in_ready(slice_in_ready),
      .in_data(slice_in_data),
      .out_valid(slice_out_valid),
      .out_ready(slice_out_take),
      .out_data(slice_out_data)
  );

  // Start no command after the freeze
  // The slice can hold a second command behind the one on the port.
  bza_gc_out_stage u_cmd_out (
      .clk(clk),
      .rst_n(rst_n),
      .cr_frozen(cr_frozen),
      .src_valid(slice_out_valid),
      .src_take(slice_out_take),
      .out_valid(fcmd_valid),
      .out_ready(fcmd_ready)
  );

  assign {fcmd_op, fcmd_tag, fcmd_src, fcmd_dst} = slice_out_data;

  // Tell the mover of each COPY transfer
  // A COPY is outstanding only from its fcmd transfer, and the mover judges
  // completions against that. The pulse follows fcmd_ready in the same
  // cycle, so a completion in the cycle after the transfer is already known.
  wire cmd_take = fcmd_valid && fcmd_ready;

  assign fl_mv_sent_valid = cmd_take && (fcmd_op == BZA_GC_FOP_COPY);
  assign fl_mv_sent_tag   = fcmd_tag[BZA_GC_RTAG_W-1:0];

  // Single commands in the slice and on the flash
  // The busy bit is set as the command enters the slice, so its issuer can
  // never send a second one before the first completes. The sent bit is set
  // at the fcmd transfer, and only it makes a completion the command's own.
  reg load_busy;
  reg erase_busy;
  reg load_sent;
  reg erase_sent;

  // Pick an issuer round robin
  wire [ISSUERS-1:0] request;
  reg [ISSUERS-1:0] last_grant;
  reg [ISSUERS-1:0] grant;

  assign request[ISSUE_SCAN]  = sc_fl_valid && !load_busy;
  assign request[ISSUE_MOVE]  = mv_fl_valid;
  assign request[ISSUE_ERASE] = er_fl_valid && !erase_busy;

  always @(*) begin
    grant = {ISSUERS{1'b0}};
    case (last_grant)
      3'b001: begin
        if (request[ISSUE_MOVE]) grant = 3'b010;
        else if (request[ISSUE_ERASE]) grant = 3'b100;
        else if (request[ISSUE_SCAN]) grant = 3'b001;
      end
      3'b010: begin
        if (request[ISSUE_ERASE]) grant = 3'b100;
        else if (request[ISSUE_SCAN]) grant = 3'b001;
        else if (request[ISSUE_MOVE]) grant = 3'b010;
      end
      default: begin
        if (request[ISSUE_SCAN]) grant = 3'b001;
        else if (request[ISSUE_MOVE]) grant = 3'b010;
        else if (request[ISSUE_ERASE]) grant = 3'b100;
      end
    endcase
  end

  // Stop new commands once frozen
  wire issue = slice_in_ready && !cr_frozen && (request != {ISSUERS{1'b0}});

  assign slice_in_valid = issue;
  assign fl_sc_ready = issue && grant[ISSUE_SCAN];
  assign fl_mv_ready = issue && grant[ISSUE_MOVE];
  assign fl_er_ready = issue && grant[ISSUE_ERASE];

  // Build the command
  wire [ BZA_GC_PPA_W-1:0] scan_src = {sc_fl_sb, {BZA_GC_OFF_W{1'b0}}};
  wire [ BZA_GC_PPA_W-1:0] erase_src = {er_fl_sb, {BZA_GC_OFF_W{1'b0}}};
  wire [BZA_GC_FTAG_W-1:0] copy_tag = {1'b0, mv_fl_tag};

  assign slice_in_data = grant[ISSUE_MOVE] ? {BZA_GC_FOP_COPY, copy_tag, mv_fl_src, mv_fl_dst} :
      grant[ISSUE_ERASE] ? {BZA_GC_FOP_ERASE, BZA_GC_FTAG_ERASE, erase_src, {BZA_GC_PPA_W{1'b0}}} :
      {BZA_GC_FOP_LOAD_P2L, BZA_GC_FTAG_LOAD_P2L, scan_src, {BZA_GC_PPA_W{1'b0}}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_grant <= 3'b100;
    end else if (issue) begin
      last_grant <= grant;
    end
  end

  // Classify completions
  wire cpl_copy = !fcpl_tag[BZA_GC_FTAG_W-1];
  wire cpl_load = (fcpl_tag == BZA_GC_FTAG_LOAD_P2L) && load_sent;
  wire cpl_erase = (fcpl_tag == BZA_GC_FTAG_ERASE) && erase_sent;
  wire cpl_unknown = !cpl_copy && !cpl_load && !cpl_erase;

  // Hold completions only while the mover is busy
  assign fcpl_ready = !rst_n ? 1'b0 : cpl_copy ? mv_fl_cpl_ready : 1'b1;
  wire cpl_take = fcpl_valid && fcpl_ready;

  assign fl_mv_cpl_valid = fcpl_valid && cpl_copy;
  assign fl_mv_cpl_tag = fcpl_tag[BZA_GC_RTAG_W-1:0];
  assign fl_mv_cpl_status = fcpl_status;

  // Drop single completions once frozen
  assign fl_sc_cpl_valid = cpl_take && cpl_load && !cr_frozen;
  assign fl_sc_cpl_status = fcpl_status;
  assign fl_er_cpl_valid = cpl_take && cpl_erase && !cr_frozen;
  assign fl_er_cpl_status = fcpl_status;

  // Track the single commands
  wire load_take = cmd_take && (fcmd_op == BZA_GC_FOP_LOAD_P2L);
  wire erase_take = cmd_take && (fcmd_op == BZA_GC_FOP_ERASE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_busy  <= 1'b0;
      erase_busy <= 1'b0;
      load_sent  <= 1'b0;
      erase_sent <= 1'b0;
    end else begin
      if (issue && grant[ISSUE_SCAN]) begin
        load_busy <= 1'b1;
      end else if (cpl_take && cpl_load) begin
        load_busy <= 1'b0;
      end
      if (issue && grant[ISSUE_ERASE]) begin
        erase_busy <= 1'b1;
      end else if (cpl_take && cpl_erase) begin
        erase_busy <= 1'b0;
      end
      if (load_take) begin
        load_sent <= 1'b1;
      end else if (cpl_take && cpl_load) begin
        load_sent <= 1'b0;
      end
      if (erase_take) begin
        erase_sent <= 1'b1;
      end else if (cpl_take && cpl_erase) begin
        erase_sent <= 1'b0;
      end
    end
  end

  // Log unknown tags
  reg err_valid;
  reg [BZA_GC_FTAG_W-1:0] err_tag;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid <= 1'b0;
      err_tag   <= {BZA_GC_FTAG_W{1'b0}};
    end else begin
      err_valid <= cpl_take && cpl_unknown;
      if (cpl_take && cpl_unknown) begin
        err_tag <= fcpl_tag;
      end
    end
  end

  assign fl_err_valid = err_valid;
  assign fl_err_code  = BZA_GC_E_UNKNOWN_FTAG;
  assign fl_err_info  = {{(BZA_GC_INFO_W - BZA_GC_FTAG_W) {1'b0}}, err_tag};

endmodule
