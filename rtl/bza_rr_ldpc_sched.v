// LDPC schedule and hazard control

module bza_rr_ldpc_sched (
    clk,
    rst_n,
    start_take,
    start_bank,
    start_job,
    start_offset,
    start_limit,
    run,
    run_bank,
    run_offset,
    dec_verdict_valid,
    dec_verdict_job,
    dec_verdict_bank,
    dec_verdict_success,
    dec_verdict_iter,
    dec_verdict_synd,
    post_rd_en,
    post_rd_col,
    post_wr_en,
    post_wr_col,
    sign_rd_en,
    sign_rd_addr,
    p1_shift,
    p2_slot,
    p2_pos,
    p2_zero,
    p4_valid,
    p4_first,
    p4_pos,
    p4_entry,
    tb_wr_addr,
    fq_push,
    fq_push_slot,
    p4_parity,
    st_rd_en,
    st_rd_addr,
    st_land_valid,
    st_land_slot,
    st_land_row,
    st_wr_en,
    st_wr_addr,
    wb_slot,
    wb_row,
    tb_rd_en,
    tb_rd_addr,
    q1_slot,
    q1_pos,
    q3_shift,
    q3_flip_any
);

  `include "bza_rr_params.vh"
  `include "bza_rr_code.vh"

  localparam integer LAYERS = BZA_RR_CODE_LAYERS;
  localparam integer COLS = BZA_RR_CODE_COLS;
  localparam integer Z = BZA_RR_CODE_Z;
  localparam integer ENTRY_W = BZA_RR_ENTRY_W;
  localparam integer LAYER_W = BZA_RR_ENTRY_LAYER_W;
  localparam integer COL_W = BZA_RR_ENTRY_COL_W;
  localparam integer SHIFT_W = BZA_RR_ENTRY_SHIFT_W;
  localparam integer ITER_W = BZA_RR_ITER_W;
  localparam integer SYND_W = BZA_RR_SYND_W;
  localparam integer POS_W = BZA_RR_POS_W;

  // Buffers between the phases
  localparam integer TB_W = BZA_RR_VALUE_ADDR_W;
  localparam [TB_W:0] TB_DEPTH = BZA_RR_VALUE_DEPTH[TB_W:0];
  localparam integer FQ_W = BZA_RR_STATE_SLOT_W;
  localparam integer OPEN_W = 2;
  localparam [OPEN_W-1:0] OPEN_MAX = 2'd3;
  localparam integer ROW_W = BZA_RR_STATE_ROW_W;
  localparam integer ST_ADDR_W = LAYER_W + ROW_W;

  // Syndrome count groups
  localparam integer GROUPS = (Z < 8) ? Z : 8;
  localparam integer GROUP_LANES = Z / GROUPS;
  localparam integer GROUP_W = $clog2(GROUP_LANES + 1);
  localparam integer LAYER_SUM_W = $clog2(Z + 1);

  localparam [ENTRY_W-1:0] LAST_ENTRY = BZA_RR_ENTRIES[ENTRY_W-1:0] - 1'b1;
  localparam [LAYER_W-1:0] LAST_LAYER = LAYERS[LAYER_W-1:0] - 1'b1;
  localparam [ROW_W-1:0] LAST_ROW = BZA_RR_STATE_ROWS[ROW_W-1:0] - 1'b1;

  input wire clk;
  input wire rst_n;
  input wire start_take;
  input wire start_bank;
  input wire [BZA_RR_JOB_W-1:0] start_job;
  input wire [BZA_RR_OFFSET_W-1:0] start_offset;
  input wire [ITER_W-1:0] start_limit;
  output reg run;
  output reg run_bank;
  output reg [BZA_RR_OFFSET_W-1:0] run_offset;
  output reg dec_verdict_valid;
  output reg [BZA_RR_JOB_W-1:0] dec_verdict_job;
  output reg dec_verdict_bank;
  output reg dec_verdict_success;
  output reg [ITER_W-1:0] dec_verdict_iter;
  output reg [SYND_W-1:0] dec_verdict_synd;
  output wire post_rd_en;
  output wire [COL_W-1:0] post_rd_col;
  output wire post_wr_en;
  output wire [COL_W-1:0] post_wr_col;
  output wire sign_rd_en;
  output wire [ENTRY_W-1:0] sign_rd_addr;
  output wire [SHIFT_W-1:0] p1_shift;
  output wire p2_slot;
  output wire [POS_W-1:0] p2_pos;
  output wire p2_zero;
  output wire p4_valid;
  output wire p4_first;
  output wire [POS_W-1:0] p4_pos;
  output wire [ENTRY_W-1:0] p4_entry;
  output wire [TB_W-1:0] tb_wr_addr;
  output wire fq_push;
  output wire [FQ_W-1:0] fq_push_slot;
  input wire [Z-1:0] p4_parity;
  output wire st_rd_en;
  output wire [ST_ADDR_W-1:0] st_rd_addr;
  output reg st_land_valid;
  output reg st_land_slot;
  output reg [ROW_W-1:0] st_land_row;
  output wire st_wr_en;
  output wire [ST_ADDR_W-1:0] st_wr_addr;
  output reg [FQ_W-1:0] wb_slot;
  output reg [ROW_W-1:0] wb_row;
  output wire tb_rd_en;
  output wire [TB_W-1:0] tb_rd_addr;
  output wire [FQ_W-1:0] q1_slot;
  output wire [POS_W-1:0] q1_pos;
  output wire [SHIFT_W-1:0] q3_shift;
  input wire q3_flip_any;

  integer sum_index;
  integer group;
  integer bit_index;

  // Decode context
  reg [BZA_RR_JOB_W-1:0] run_job;
  reg [ITER_W-1:0] run_limit;
  reg stopping;

  // Phase-1 candidate, one entry ahead of its issue
  reg [ENTRY_W-1:0] c1_index;
  reg [ENTRY_W-1:0] c1_next;
  reg [BZA_RR_ENTRY_BITS-1:0] c1_entry;
  reg [POS_W-1:0] c1_pos;
  reg [ITER_W:0] p1_iter;
  wire [BZA_RR_ENTRY_BITS-1:0] c1_rom = bza_rr_code_entry(c1_next);
  wire [LAYER_W-1:0] c1_layer = c1_entry[BZA_RR_ENTRY_LAYER_LSB+:LAYER_W];
  wire [COL_W-1:0] c1_col = c1_entry[BZA_RR_ENTRY_COL_LSB+:COL_W];
  wire [SHIFT_W-1:0] c1_shift = c1_entry[BZA_RR_ENTRY_SHIFT_LSB+:SHIFT_W];
  wire c1_first = c1_entry[BZA_RR_ENTRY_FIRST_BIT];
  wire c1_last = c1_entry[BZA_RR_ENTRY_LAST_BIT];
  wire c1_iter_end = c1_last && (c1_layer == LAST_LAYER);

  // Phase-2 candidate
  reg [ENTRY_W-1:0] c2_next;
  reg [BZA_RR_ENTRY_BITS-1:0] c2_entry;
  reg [POS_W-1:0] c2_pos;
  reg [ITER_W-1:0] p2_iter;
  wire [BZA_RR_ENTRY_BITS-1:0] c2_rom = bza_rr_code_entry(c2_next);
  wire [LAYER_W-1:0] c2_layer = c2_entry[BZA_RR_ENTRY_LAYER_LSB+:LAYER_W];
  wire [COL_W-1:0] c2_col = c2_entry[BZA_RR_ENTRY_COL_LSB+:COL_W];
  wire [SHIFT_W-1:0] c2_shift = c2_entry[BZA_RR_ENTRY_SHIFT_LSB+:SHIFT_W];
  wire c2_first = c2_entry[BZA_RR_ENTRY_FIRST_BIT];
  wire c2_last = c2_entry[BZA_RR_ENTRY_LAST_BIT];
  wire c2_iter_end = c2_last && (c2_layer == LAST_LAYER);

  // Hazard and buffer state
  reg [COLS-1:0] pending;
  reg [TB_W:0] tb_count;
  reg [TB_W-1:0] tb_wr_ptr;
  reg [TB_W-1:0] tb_rd_ptr;
  reg [FQ_W-1:0] fq_head;
  reg [FQ_W-1:0] fq_tail;
  reg [FQ_W:0] fq_count;
  reg [OPEN_W-1:0] open_count;
  reg [1:0] slot_ready;

  // Phase-1 stages
  reg p1_valid;
  reg p2_valid;
  reg p3_valid;
  reg p4_valid_q;
  reg [SHIFT_W-1:0] p1_shift_q;
  reg [POS_W-1:0] p1_pos;
  reg [POS_W-1:0] p2_pos_q;
  reg [POS_W-1:0] p3_pos;
  reg [POS_W-1:0] p4_pos_q;
  reg p1_slot;
  reg p2_slot_q;
  reg p1_zero;
  reg p2_zero_q;
  reg [ENTRY_W-1:0] p1_entry;
  reg [ENTRY_W-1:0] p2_entry;
  reg [ENTRY_W-1:0] p3_entry;
  reg [ENTRY_W-1:0] p4_entry_q;
  reg [LAYER_W-1:0] p1_layer;
  reg [LAYER_W-1:0] p2_layer;
  reg [LAYER_W-1:0] p3_layer;
  reg [LAYER_W-1:0] p4_layer;
  reg [3:0] p_first;
  reg [3:0] p_last;

  // Phase-2 stages
  reg [5:1] q_valid;
  reg [3:1] q_iter_end;
  reg [COL_W-1:0] q1_col;
  reg [COL_W-1:0] q2_col;
  reg [COL_W-1:0] q3_col;
  reg [COL_W-1:0] q4_col;
  reg [COL_W-1:0] q5_col;
  reg [SHIFT_W-1:0] q1_shift;
  reg [SHIFT_W-1:0] q2_shift;
  reg [SHIFT_W-1:0] q3_shift_q;
  reg [FQ_W-1:0] q1_slot_q;
  reg [POS_W-1:0] q1_pos_q;

  // Issue decisions
  // The pending marks are padded to the column index range, so that the
  // lookup never reads past their end.
  wire [(1<<COL_W)-1:0] pending_padded = {{((1 << COL_W) - COLS) {1'b0}}, pending};
  wire slot_ok = (p1_iter == 1) || slot_ready[c1_layer[0]];
  wire layer_ok = !c1_first || ((open_count < OPEN_MAX) && slot_ok);
  wire p0_issue = run && !stopping && (p1_iter <= {1'b0, run_limit}) && !pending_padded[c1_col] &&
      (tb_count < TB_DEPTH) && layer_ok;
  wire q0_issue = run && !stopping && (fq_count != 0);

  // Stop decision at Q3 of an iteration's last entry
  reg flip_acc;
  reg [SYND_W-1:0] synd_last;
  wire iter_done = q_valid[3] && q_iter_end[3];
  wire iter_success = (synd_last == {SYND_W{1'b0}}) && !flip_acc && !q3_flip_any;
  wire iter_stop = iter_done && (iter_success || (p2_iter == run_limit));
  reg [1:0] drain;

  // Step a wrapping entry index
  function automatic [ENTRY_W-1:0] step_entry;
    input [ENTRY_W-1:0] index;
    begin
      step_entry = (index == LAST_ENTRY) ? {ENTRY_W{1'b0}} : index + 1'b1;
    end
  endfunction

  // Decode control and verdict
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run <= 1'b0;
      run_bank <= 1'b0;
      run_offset <= {BZA_RR_OFFSET_W{1'b0}};
      run_job <= {BZA_RR_JOB_W{1'b0}};
      run_limit <= {ITER_W{1'b0}};
      stopping <= 1'b0;
      drain <= 2'b00;
      dec_verdict_valid <= 1'b0;
      dec_verdict_job <= {BZA_RR_JOB_W{1'b0}};
      dec_verdict_bank <= 1'b0;
      dec_verdict_success <= 1'b0;
      dec_verdict_iter <= {ITER_W{1'b0}};
      dec_verdict_synd <= {SYND_W{1'b0}};
    end else begin
      dec_verdict_valid <= 1'b0;
      drain <= {drain[0], 1'b0};
      if (start_take) begin
        run <= 1'b1;
        run_bank <= start_bank;
        run_job <= start_job;
        run_offset <= start_offset;
        run_limit <= start_limit;
        stopping <= 1'b0;
      end
      if (iter_stop) begin
        stopping <= 1'b1;
        drain[0] <= 1'b1;
        dec_verdict_success <= iter_success;
        dec_verdict_iter <= p2_iter;
        dec_verdict_synd <= synd_last;
      end

      // Hand over the bank once the last write has landed
      if (drain[1]) begin
        run <= 1'b0;
        stopping <= 1'b0;
        dec_verdict_valid <= 1'b1;
        dec_verdict_job <= run_job;
        dec_verdict_bank <= run_bank;
      end
    end
  end

  // Phase-1 issue
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c1_index <= {ENTRY_W{1'b0}};
      c1_next  <= {ENTRY_W{1'b0}};
      c1_entry <= {BZA_RR_ENTRY_BITS{1'b0}};
      c1_pos   <= {POS_W{1'b0}};
      p1_iter  <= {(ITER_W + 1) {1'b0}};
    end else if (start_take) begin
      c1_index <= {ENTRY_W{1'b0}};
      c1_next  <= step_entry({ENTRY_W{1'b0}});
      c1_entry <= bza_rr_code_entry({ENTRY_W{1'b0}});
      c1_pos   <= {POS_W{1'b0}};
      p1_iter  <= {{ITER_W{1'b0}}, 1'b1};
    end else if (p0_issue) begin
      c1_index <= c1_next;
      c1_next  <= step_entry(c1_next);
      c1_entry <= c1_rom;
      c1_pos   <= c1_last ? {POS_W{1'b0}} : c1_pos + 1'b1;
      if (c1_iter_end) begin
        p1_iter <= p1_iter + 1'b1;
      end
    end
  end

  assign post_rd_en   = p0_issue;
  assign post_rd_col  = c1_col;
  assign sign_rd_en   = p0_issue;
  assign sign_rd_addr = c1_index;

  // Phase-1 stage registers
  // A stop kills the phase-1 entries in flight, which belong to the next
  // iteration and must not reach the state queue.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid <= 1'b0;
      p2_valid <= 1'b0;
      p3_valid <= 1'b0;
      p4_valid_q <= 1'b0;
      p_first <= 4'b0000;
      p_last <= 4'b0000;
    end else begin
      p1_valid   <= p0_issue;
      p2_valid   <= p1_valid;
      p3_valid   <= p2_valid;
      p4_valid_q <= p3_valid;
      if (iter_stop || start_take) begin
        p1_valid   <= 1'b0;
        p2_valid   <= 1'b0;
        p3_valid   <= 1'b0;
        p4_valid_q <= 1'b0;
      end
      p_first <= {p_first[2:0], c1_first};
      p_last  <= {p_last[2:0], c1_last};
    end
  end

  always @(posedge clk) begin
    p1_shift_q <= c1_shift;
    p1_pos <= c1_pos;
    p2_pos_q <= p1_pos;
    p3_pos <= p2_pos_q;
    p4_pos_q <= p3_pos;
    p1_slot <= c1_layer[0];
    p2_slot_q <= p1_slot;
    p1_zero <= (p1_iter == 1);
    p2_zero_q <= p1_zero;
    p1_entry <= c1_index;
    p2_entry <= p1_entry;
    p3_entry <= p2_entry;
    p4_entry_q <= p3_entry;
    p1_layer <= c1_layer;
    p2_layer <= p1_layer;
    p3_layer <= p2_layer;
    p4_layer <= p3_layer;
  end

  assign p1_shift = p1_shift_q;
  assign p2_slot = p2_slot_q;
  assign p2_pos = p2_pos_q;
  assign p2_zero = p2_zero_q;
  assign p4_valid = p4_valid_q;
  assign p4_first = p_first[3];
  assign p4_pos = p4_pos_q;
  assign p4_entry = p4_entry_q;
  assign tb_wr_addr = tb_wr_ptr;
  assign fq_push = p4_valid_q && p_last[3];
  assign fq_push_slot = fq_tail;

  // Phase-2 issue
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c2_next  <= {ENTRY_W{1'b0}};
      c2_entry <= {BZA_RR_ENTRY_BITS{1'b0}};
      c2_pos   <= {POS_W{1'b0}};
      p2_iter  <= {ITER_W{1'b0}};
      flip_acc <= 1'b0;
    end else if (start_take) begin
      c2_next  <= step_entry({ENTRY_W{1'b0}});
      c2_entry <= bza_rr_code_entry({ENTRY_W{1'b0}});
      c2_pos   <= {POS_W{1'b0}};
      p2_iter  <= {{(ITER_W - 1) {1'b0}}, 1'b1};
      flip_acc <= 1'b0;
    end else begin
      if (q0_issue) begin
        c2_next  <= step_entry(c2_next);
        c2_entry <= c2_rom;
        c2_pos   <= c2_first ? {{(POS_W - 1) {1'b0}}, 1'b1} : c2_pos + 1'b1;
      end

      // Collect flips, and count the iteration after a decision to go on
      if (iter_done) begin
        flip_acc <= 1'b0;
        if (!iter_stop) begin
          p2_iter <= p2_iter + 1'b1;
        end
      end else if (q_valid[3] && q3_flip_any) begin
        flip_acc <= 1'b1;
      end
    end
  end

  assign tb_rd_en   = q0_issue;
  assign tb_rd_addr = tb_rd_ptr;

  // Phase-2 stage registers
  // Phase 2 of the next iteration does not wait for the stop decision. Its
  // entries are at most in Q2 when the decision is made, and a stop kills them
  // before they write.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_valid <= 5'b00000;
      q_iter_end <= 3'b000;
    end else begin
      q_valid <= {q_valid[4:1], q0_issue};
      q_iter_end <= {q_iter_end[2:1], c2_iter_end};
      if (iter_stop) begin
        q_valid[3:1] <= 3'b000;
      end
    end
  end

  always @(posedge clk) begin
    q1_col <= c2_col;
    q2_col <= q1_col;
    q3_col <= q2_col;
    q4_col <= q3_col;
    q5_col <= q4_col;
    q1_shift <= -c2_shift;
    q2_shift <= q1_shift;
    q3_shift_q <= q2_shift;
    q1_slot_q <= fq_head;
    q1_pos_q <= c2_first ? {POS_W{1'b0}} : c2_pos;
  end

  assign q1_slot = q1_slot_q;
  assign q1_pos = q1_pos_q;
  assign q3_shift = q3_shift_q;
  assign post_wr_en = q_valid[5];
  assign post_wr_col = q5_col;

  // Pending columns, set by a phase-1 read and cleared by the phase-2 write
  genvar col_index;
  generate
    for (col_index = 0; col_index < COLS; col_index = col_index + 1) begin : g_pending
      localparam [COL_W-1:0] COL_ID = col_index;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pending[col_index] <= 1'b0;
        end else if (start_take) begin
          pending[col_index] <= 1'b0;
        end else if (p0_issue && (c1_col == COL_ID)) begin
          pending[col_index] <= 1'b1;
        end else if (q_valid[5] && (q5_col == COL_ID)) begin
          pending[col_index] <= 1'b0;
        end
      end
    end
  endgenerate

  // Value buffer pointers, state queue and open layers
  wire open_up = p0_issue && c1_first;
  wire open_down = q0_issue && c2_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tb_count <= {(TB_W + 1) {1'b0}};
      tb_wr_ptr <= {TB_W{1'b0}};
      tb_rd_ptr <= {TB_W{1'b0}};
      fq_head <= {FQ_W{1'b0}};
      fq_tail <= {FQ_W{1'b0}};
      fq_count <= {(FQ_W + 1) {1'b0}};
      open_count <= {OPEN_W{1'b0}};
    end else if (start_take) begin
      tb_count <= {(TB_W + 1) {1'b0}};
      tb_wr_ptr <= {TB_W{1'b0}};
      tb_rd_ptr <= {TB_W{1'b0}};
      fq_head <= {FQ_W{1'b0}};
      fq_tail <= {FQ_W{1'b0}};
      fq_count <= {(FQ_W + 1) {1'b0}};
      open_count <= {OPEN_W{1'b0}};
    end else begin
      tb_count <= tb_count + {{TB_W{1'b0}}, p0_issue} - {{TB_W{1'b0}}, q0_issue};
      if (p4_valid_q) begin
        tb_wr_ptr <= tb_wr_ptr + 1'b1;
      end
      if (q0_issue) begin
        tb_rd_ptr <= tb_rd_ptr + 1'b1;
      end
      if (fq_push) begin
        fq_tail <= fq_tail + 1'b1;
      end
      if (open_down) begin
        fq_head <= fq_head + 1'b1;
      end
      fq_count   <= fq_count + {{FQ_W{1'b0}}, fq_push} - {{FQ_W{1'b0}}, open_down};
      open_count <= open_count + {1'b0, open_up} - {1'b0, open_down};
    end
  end

  // State prefetch
  // The first issue of layer l reads the old state of layer l + 1 into the
  // slot that layer l - 1 used. Every entry of layer l - 1 has passed its
  // message stage by the time the first row lands.
  reg pf_busy;
  reg pf_slot;
  reg [ROW_W-1:0] pf_row;
  reg [LAYER_W-1:0] pf_layer;
  wire [LAYER_W-1:0] c1_layer_next = (c1_layer == LAST_LAYER) ? {LAYER_W{1'b0}} : c1_layer + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pf_busy <= 1'b0;
      pf_slot <= 1'b0;
      pf_row <= {ROW_W{1'b0}};
      pf_layer <= {LAYER_W{1'b0}};
      slot_ready <= 2'b00;
      st_land_valid <= 1'b0;
      st_land_slot <= 1'b0;
      st_land_row <= {ROW_W{1'b0}};
    end else if (start_take) begin
      pf_busy <= 1'b0;
      pf_row <= {ROW_W{1'b0}};
      slot_ready <= 2'b00;
      st_land_valid <= 1'b0;
    end else begin
      st_land_valid <= pf_busy;
      st_land_slot  <= pf_slot;
      st_land_row   <= pf_row;
      if (pf_busy) begin
        pf_row <= pf_row + 1'b1;
        if (pf_row == LAST_ROW) begin
          pf_busy <= 1'b0;
        end
      end
      if (st_land_valid && (st_land_row == LAST_ROW)) begin
        slot_ready[st_land_slot] <= 1'b1;
      end
      if (p0_issue && c1_first) begin
        pf_busy <= 1'b1;
        pf_row <= {ROW_W{1'b0}};
        pf_slot <= c1_layer_next[0];
        pf_layer <= c1_layer_next;
        slot_ready[c1_layer_next[0]] <= 1'b0;
      end
    end
  end

  assign st_rd_en   = pf_busy;
  assign st_rd_addr = {pf_layer, pf_row};

  // State write-back from the queue slot just pushed
  reg wb_busy;
  reg [LAYER_W-1:0] wb_layer;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_busy  <= 1'b0;
      wb_slot  <= {FQ_W{1'b0}};
      wb_row   <= {ROW_W{1'b0}};
      wb_layer <= {LAYER_W{1'b0}};
    end else if (start_take) begin
      wb_busy <= 1'b0;
      wb_row  <= {ROW_W{1'b0}};
    end else begin
      if (wb_busy) begin
        wb_row <= wb_row + 1'b1;
        if (wb_row == LAST_ROW) begin
          wb_busy <= 1'b0;
        end
      end
      if (fq_push) begin
        wb_busy  <= 1'b1;
        wb_row   <= {ROW_W{1'b0}};
        wb_slot  <= fq_tail;
        wb_layer <= p4_layer;
      end
    end
  end

  assign st_wr_en   = wb_busy;
  assign st_wr_addr = {wb_layer, wb_row};

  // Syndrome weight, counted two stages after each layer's last entry
  reg s5_valid;
  reg s5_iter_end;
  reg [Z-1:0] s5_parity;
  reg s6_valid;
  reg s6_iter_end;
  reg [GROUPS*GROUP_W-1:0] s6_counts;
  reg [SYND_W-1:0] synd_acc;
  reg [GROUPS*GROUP_W-1:0] s5_counts;
  reg [LAYER_SUM_W-1:0] layer_sum;

  // Count each group of lanes, then add the groups
  always @(*) begin
    s5_counts = {(GROUPS * GROUP_W) {1'b0}};
    for (group = 0; group < GROUPS; group = group + 1) begin
      for (bit_index = 0; bit_index < GROUP_LANES; bit_index = bit_index + 1) begin
        s5_counts[group*GROUP_W+:GROUP_W] = s5_counts[group*GROUP_W+:GROUP_W] +
            {{(GROUP_W - 1) {1'b0}}, s5_parity[group*GROUP_LANES+bit_index]};
      end
    end
  end

  always @(*) begin
    layer_sum = {LAYER_SUM_W{1'b0}};
    for (sum_index = 0; sum_index < GROUPS; sum_index = sum_index + 1) begin
      layer_sum = layer_sum + {{(LAYER_SUM_W - GROUP_W) {1'b0}}, s6_counts[sum_index*GROUP_W+:GROUP_W]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s5_valid <= 1'b0;
      s5_iter_end <= 1'b0;
      s6_valid <= 1'b0;
      s6_iter_end <= 1'b0;
      synd_acc <= {SYND_W{1'b0}};
      synd_last <= {SYND_W{1'b0}};
    end else if (start_take) begin
      s5_valid <= 1'b0;
      s6_valid <= 1'b0;
      synd_acc <= {SYND_W{1'b0}};
    end else begin
      s5_valid <= fq_push && !iter_stop;
      s5_iter_end <= (p4_layer == LAST_LAYER);
      s6_valid <= s5_valid && !iter_stop;
      s6_iter_end <= s5_iter_end;
      if (s6_valid) begin
        if (s6_iter_end) begin
          synd_last <= synd_acc + {{(SYND_W - LAYER_SUM_W) {1'b0}}, layer_sum};
          synd_acc  <= {SYND_W{1'b0}};
        end else begin
          synd_acc <= synd_acc + {{(SYND_W - LAYER_SUM_W) {1'b0}}, layer_sum};
        end
      end
    end
  end

  always @(posedge clk) begin
    if (fq_push) begin
      s5_parity <= p4_parity;
    end
    s6_counts <= s5_counts;
  end

endmodule
