// LDPC decoder

module bza_rr_ldpc (
    clk,
    rst_n,
    dec_bank_free,
    ld_claim_valid,
    ld_claim_bank,
    ld_wr_valid,
    ld_wr_bank,
    ld_wr_beat,
    ld_wr_llr,
    ld_wr_hard,
    ld_start_valid,
    dec_start_ready,
    ld_start_bank,
    ld_start_job,
    ld_start_soft,
    ld_start_offset,
    ld_start_iter_limit,
    dec_verdict_valid,
    dec_verdict_job,
    dec_verdict_bank,
    dec_verdict_success,
    dec_verdict_iter,
    dec_verdict_synd,
    out_rd_valid,
    out_rd_bank,
    out_rd_beat,
    dec_rd_valid,
    dec_rd_hard,
    dec_rd_chan,
    out_release_valid,
    out_release_bank
);

  `include "bza_rr_params.vh"
  `include "bza_rr_defs.vh"
  `include "bza_rr_code.vh"

  localparam integer BANKS = BZA_RR_BANKS;
  localparam integer SETS = 2 * BANKS;
  localparam integer Z = BZA_RR_CODE_Z;
  localparam integer APP_W = BZA_RR_APP_W;
  localparam integer COL_BITS = Z * APP_W;
  localparam integer HARD_BITS = 2 * Z;
  localparam integer POST_ADDR_W = BZA_RR_POST_ADDR_W;
  localparam integer HARD_ADDR_W = BZA_RR_USER_BEAT_W;
  localparam integer DATA_W = BZA_RR_DATA_W;
  localparam integer COL_W = BZA_RR_ENTRY_COL_W;
  localparam integer ENTRY_W = BZA_RR_ENTRY_W;
  localparam integer SHIFT_W = BZA_RR_ENTRY_SHIFT_W;
  localparam integer POS_W = BZA_RR_POS_W;
  localparam integer ROW_W = BZA_RR_STATE_ROW_W;
  localparam integer ST_ADDR_W = BZA_RR_ENTRY_LAYER_W + ROW_W;
  localparam integer FQ_W = BZA_RR_STATE_SLOT_W;
  localparam integer TB_W = BZA_RR_VALUE_ADDR_W;

  input wire clk;
  input wire rst_n;
  output wire [BANKS-1:0] dec_bank_free;
  input wire ld_claim_valid;
  input wire ld_claim_bank;
  input wire ld_wr_valid;
  input wire ld_wr_bank;
  input wire [BZA_RR_BEAT_W-1:0] ld_wr_beat;
  input wire [BZA_RR_BEAT_LLR_BITS-1:0] ld_wr_llr;
  input wire [DATA_W-1:0] ld_wr_hard;
  input wire ld_start_valid;
  output wire dec_start_ready;
  input wire ld_start_bank;
  input wire [BZA_RR_JOB_W-1:0] ld_start_job;
  input wire ld_start_soft;
  input wire [BZA_RR_OFFSET_W-1:0] ld_start_offset;
  input wire [BZA_RR_ITER_W-1:0] ld_start_iter_limit;
  output wire dec_verdict_valid;
  output wire [BZA_RR_JOB_W-1:0] dec_verdict_job;
  output wire dec_verdict_bank;
  output wire dec_verdict_success;
  output wire [BZA_RR_ITER_W-1:0] dec_verdict_iter;
  output wire [BZA_RR_SYND_W-1:0] dec_verdict_synd;
  input wire out_rd_valid;
  input wire out_rd_bank;
  input wire [BZA_RR_USER_BEAT_W-1:0] out_rd_beat;
  output reg dec_rd_valid;
  output reg [DATA_W-1:0] dec_rd_hard;
  output reg [DATA_W-1:0] dec_rd_chan;
  input wire out_release_valid;
  input wire out_release_bank;


  // Schedule outputs
  wire run;
  wire run_bank;
  wire [BZA_RR_OFFSET_W-1:0] run_offset;
  wire post_rd_en;
  wire [COL_W-1:0] post_rd_col;
  wire post_wr_en;
  wire [COL_W-1:0] post_wr_col;
  wire sign_rd_en;
  wire [ENTRY_W-1:0] sign_rd_addr;
  wire [SHIFT_W-1:0] p1_shift;
  wire p2_slot;
  wire [POS_W-1:0] p2_pos;
  wire p2_zero;
  wire p4_valid;
  wire p4_first;
  wire [POS_W-1:0] p4_pos;
  wire [ENTRY_W-1:0] p4_entry;
  wire [TB_W-1:0] tb_wr_addr;
  wire fq_push;
  wire [FQ_W-1:0] fq_push_slot;
  wire [Z-1:0] p4_parity;
  wire st_rd_en;
  wire [ST_ADDR_W-1:0] st_rd_addr;
  wire st_land_valid;
  wire st_land_slot;
  wire [ROW_W-1:0] st_land_row;
  wire st_wr_en;
  wire [ST_ADDR_W-1:0] st_wr_addr;
  wire [FQ_W-1:0] wb_slot;
  wire [ROW_W-1:0] wb_row;
  wire tb_rd_en;
  wire [TB_W-1:0] tb_rd_addr;
  wire [FQ_W-1:0] q1_slot;
  wire [POS_W-1:0] q1_pos;
  wire [SHIFT_W-1:0] q3_shift;
  wire q3_flip_any;
  wire [COL_BITS-1:0] q5_data;

  // Bank owners
  reg [1:0] owner[0:BANKS-1];
  wire start_take = ld_start_valid && dec_start_ready;

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_owner
      localparam [0:0] BANK_ID = bank;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          owner[bank] <= BZA_RR_OWN_FREE;
        end else begin
          case (owner[bank])
            BZA_RR_OWN_FREE: begin
              if (ld_claim_valid && (ld_claim_bank == BANK_ID)) begin
                owner[bank] <= BZA_RR_OWN_LOAD;
              end
            end
            BZA_RR_OWN_LOAD: begin
              if (start_take && (ld_start_bank == BANK_ID)) begin
                owner[bank] <= BZA_RR_OWN_DEC;
              end
            end
            BZA_RR_OWN_DEC: begin
              if (dec_verdict_valid && (dec_verdict_bank == BANK_ID)) begin
                owner[bank] <= dec_verdict_success ? BZA_RR_OWN_OUT : BZA_RR_OWN_FREE;
              end
            end
            default: begin
              if (out_release_valid && (out_release_bank == BANK_ID)) begin
                owner[bank] <= BZA_RR_OWN_FREE;
              end
            end
          endcase
        end
      end
    end
  endgenerate

  // Take one decode at a time, none in the first cycle after reset
  reg out_of_reset;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset <= 1'b0;
    end else begin
      out_of_reset <= 1'b1;
    end
  end

  assign dec_start_ready = out_of_reset && !run;

  // Memory ports by owner
  reg [SETS-1:0] bank_wr_en;
  reg [SETS*POST_ADDR_W-1:0] bank_wr_addr;
  reg [SETS*COL_BITS-1:0] bank_wr_data;
  reg [SETS-1:0] bank_rd_en;
  reg [SETS*POST_ADDR_W-1:0] bank_rd_addr;
  wire [SETS*COL_BITS-1:0] bank_rd_data;
  reg [BANKS-1:0] hard_wr_en;
  reg [BANKS*HARD_ADDR_W-1:0] hard_wr_addr;
  reg [BANKS*DATA_W-1:0] hard_wr_data;
  reg [BANKS-1:0] hard_rd_en;
  reg [BANKS*HARD_ADDR_W-1:0] hard_rd_addr;
  wire [BANKS*DATA_W-1:0] hard_rd_data;
  reg [SETS-1:0] load_wr;
  reg [SETS-1:0] dec_wr;
  reg [SETS-1:0] dec_rd;
  reg [SETS-1:0] out_rd;

  wire [POST_ADDR_W-1:0] post_rd_word;
  wire [POST_ADDR_W-1:0] post_wr_word;
  wire [POST_ADDR_W-1:0] out_rd_word = {1'b0, out_rd_beat};
  wire [POST_ADDR_W-1:0] load_word = ld_wr_beat;

  genvar set;
  generate
    // Widen the column halves of a small code to the word address
    if (COL_W - 1 < POST_ADDR_W) begin : g_pad_word
      assign post_rd_word = {{(POST_ADDR_W - COL_W + 1) {1'b0}}, post_rd_col[COL_W-1:1]};
      assign post_wr_word = {{(POST_ADDR_W - COL_W + 1) {1'b0}}, post_wr_col[COL_W-1:1]};
    end else begin : g_word
      assign post_rd_word = post_rd_col[POST_ADDR_W:1];
      assign post_wr_word = post_wr_col[POST_ADDR_W:1];
    end

    for (set = 0; set < SETS; set = set + 1) begin : g_port
      localparam integer BANK_INDEX = set / 2;
      localparam [0:0] SET_BANK = BANK_INDEX[0:0];
      localparam [0:0] SET_PARITY = set[0:0];

      always @(*) begin
        load_wr[set] = ld_wr_valid && (ld_wr_bank == SET_BANK) && (owner[set/2] == BZA_RR_OWN_LOAD);
        dec_wr[set] = post_wr_en && (run_bank == SET_BANK) && (post_wr_col[0] == SET_PARITY) &&
            (owner[set/2] == BZA_RR_OWN_DEC);
        dec_rd[set] = post_rd_en && (run_bank == SET_BANK) && (post_rd_col[0] == SET_PARITY) &&
            (owner[set/2] == BZA_RR_OWN_DEC);
        out_rd[set] = out_rd_valid && (out_rd_bank == SET_BANK) && (owner[set/2] == BZA_RR_OWN_OUT);
        bank_wr_en[set] = load_wr[set] || dec_wr[set];
        bank_wr_addr[set*POST_ADDR_W+:POST_ADDR_W] = load_wr[set] ? load_word : post_wr_word;
        bank_wr_data[set*COL_BITS+:COL_BITS] = load_wr[set] ?
            ld_wr_llr[SET_PARITY*COL_BITS+:COL_BITS] : q5_data;
        bank_rd_en[set] = dec_rd[set] || out_rd[set];
        bank_rd_addr[set*POST_ADDR_W+:POST_ADDR_W] = out_rd[set] ? out_rd_word : post_rd_word;
      end
    end

    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_hard_port
      always @(*) begin
        hard_wr_en[bank] = load_wr[2*bank] && !ld_wr_beat[BZA_RR_BEAT_W-1];
        hard_wr_addr[bank*HARD_ADDR_W+:HARD_ADDR_W] = ld_wr_beat[HARD_ADDR_W-1:0];
        hard_wr_data[bank*DATA_W+:DATA_W] = ld_wr_hard;
        hard_rd_en[bank] = out_rd[2*bank];
        hard_rd_addr[bank*HARD_ADDR_W+:HARD_ADDR_W] = out_rd_beat;
      end
    end
  endgenerate

  bza_rr_ldpc_mem #(
      .COL_BITS(COL_BITS)
  ) u_mem (
      .clk(clk),
      .post_wr_en(bank_wr_en),
      .post_wr_addr(bank_wr_addr),
      .post_wr_data(bank_wr_data),
      .post_rd_en(bank_rd_en),
      .post_rd_addr(bank_rd_addr),
      .post_rd_data(bank_rd_data),
      .hard_wr_en(hard_wr_en),
      .hard_wr_addr(hard_wr_addr),
      .hard_wr_data(hard_wr_data),
      .hard_rd_en(hard_rd_en),
      .hard_rd_addr(hard_rd_addr),
      .hard_rd_data(hard_rd_data)
  );

  // Decoder read data of the set read last
  reg [1:0] dec_rd_set;

  always @(posedge clk) begin
    if (post_rd_en) begin
      dec_rd_set <= {run_bank, post_rd_col[0]};
    end
  end

  wire [COL_BITS-1:0] post_rd_data = bank_rd_data[dec_rd_set*COL_BITS+:COL_BITS];

  // Output reads: hard decisions two cycles after the request
  reg out_rd_valid_q;
  reg out_rd_bank_q;
  reg [2*COL_BITS-1:0] out_cols;

  always @(*) begin
    out_cols = bank_rd_data[out_rd_bank_q*2*COL_BITS+:2*COL_BITS];
  end

  // Take the sign of every value of the beat
  wire [DATA_W-1:0] out_hard;
  genvar hard_bit;
  generate
    for (hard_bit = 0; hard_bit < DATA_W; hard_bit = hard_bit + 1) begin : g_out_hard
      if (hard_bit < HARD_BITS) begin : g_value
        assign out_hard[hard_bit] = out_cols[hard_bit*APP_W+APP_W-1];
      end else begin : g_none
        assign out_hard[hard_bit] = 1'b0;
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_rd_valid_q <= 1'b0;
      dec_rd_valid   <= 1'b0;
    end else begin
      out_rd_valid_q <= out_rd_valid;
      dec_rd_valid   <= out_rd_valid_q;
    end
  end

  always @(posedge clk) begin
    if (out_rd_valid) begin
      out_rd_bank_q <= out_rd_bank;
    end
    if (out_rd_valid_q) begin
      dec_rd_hard <= out_hard;
      dec_rd_chan <= hard_rd_data[out_rd_bank_q*DATA_W+:DATA_W];
    end
  end

  wire [2*BANKS-1:0] bank_owner = {owner[1], owner[0]};
  assign dec_bank_free[0] = (bank_owner[1:0] == BZA_RR_OWN_FREE);
  assign dec_bank_free[1] = (bank_owner[3:2] == BZA_RR_OWN_FREE);

  // Schedule and hazard control
  bza_rr_ldpc_sched u_sched (
      .clk(clk),
      .rst_n(rst_n),
      .start_take(start_take),
      .start_bank(ld_start_bank),
      .start_job(ld_start_job),
      .start_offset(ld_start_offset),
      .start_limit(ld_start_iter_limit),
      .run(run),
      .run_bank(run_bank),
      .run_offset(run_offset),
      .dec_verdict_valid(dec_verdict_valid),
      .dec_verdict_job(dec_verdict_job),
      .dec_verdict_bank(dec_verdict_bank),
      .dec_verdict_success(dec_verdict_success),
      .dec_verdict_iter(dec_verdict_iter),
      .dec_verdict_synd(dec_verdict_synd),
      .post_rd_en(post_rd_en),
      .post_rd_col(post_rd_col),
      .post_wr_en(post_wr_en),
      .post_wr_col(post_wr_col),
      .sign_rd_en(sign_rd_en),
      .sign_rd_addr(sign_rd_addr),
      .p1_shift(p1_shift),
      .p2_slot(p2_slot),
      .p2_pos(p2_pos),
      .p2_zero(p2_zero),
      .p4_valid(p4_valid),
      .p4_first(p4_first),
      .p4_pos(p4_pos),
      .p4_entry(p4_entry),
      .tb_wr_addr(tb_wr_addr),
      .fq_push(fq_push),
      .fq_push_slot(fq_push_slot),
      .p4_parity(p4_parity),
      .st_rd_en(st_rd_en),
      .st_rd_addr(st_rd_addr),
      .st_land_valid(st_land_valid),
      .st_land_slot(st_land_slot),
      .st_land_row(st_land_row),
      .st_wr_en(st_wr_en),
      .st_wr_addr(st_wr_addr),
      .wb_slot(wb_slot),
      .wb_row(wb_row),
      .tb_rd_en(tb_rd_en),
      .tb_rd_addr(tb_rd_addr),
      .q1_slot(q1_slot),
      .q1_pos(q1_pos),
      .q3_shift(q3_shift),
      .q3_flip_any(q3_flip_any)
  );

  // Check-node datapath
  bza_rr_ldpc_core u_core (
      .clk(clk),
      .run_offset(run_offset),
      .post_rd_data(post_rd_data),
      .sign_rd_en(sign_rd_en),
      .sign_rd_addr(sign_rd_addr),
      .p1_shift(p1_shift),
      .p2_slot(p2_slot),
      .p2_pos(p2_pos),
      .p2_zero(p2_zero),
      .p4_valid(p4_valid),
      .p4_first(p4_first),
      .p4_pos(p4_pos),
      .p4_entry(p4_entry),
      .tb_wr_addr(tb_wr_addr),
      .fq_push(fq_push),
      .fq_push_slot(fq_push_slot),
      .p4_parity(p4_parity),
      .st_rd_en(st_rd_en),
      .st_rd_addr(st_rd_addr),
      .st_land_valid(st_land_valid),
      .st_land_slot(st_land_slot),
      .st_land_row(st_land_row),
      .st_wr_en(st_wr_en),
      .st_wr_addr(st_wr_addr),
      .wb_slot(wb_slot),
      .wb_row(wb_row),
      .tb_rd_en(tb_rd_en),
      .tb_rd_addr(tb_rd_addr),
      .q1_slot(q1_slot),
      .q1_pos(q1_pos),
      .q3_shift(q3_shift),
      .q3_flip_any(q3_flip_any),
      .q5_data(q5_data)
  );

endmodule
