// Bzura-RR retry, delta and LLR tables

module bza_rr_csr_tables (
    clk,
    rst_n,
    word,
    write,
    wdata,
    wmask,
    hit,
    value,
    refused,
    soft_reads,
    soft_reads_next,
    soft_reads_fits,
    seq_tbl_page,
    seq_tbl_step,
    csr_tbl_offsets,
    csr_deltas,
    csr_llr
);

  `include "bza_rr_params.vh"

  localparam integer WORD_W = 10;
  localparam integer PAGES = BZA_RR_PAGES;
  localparam integer STEPS = BZA_RR_STEPS;
  localparam integer ENTRIES = PAGES * STEPS;
  localparam integer ENTRY_W = $clog2(ENTRIES);
  localparam integer LLR_COUNTS = 8;
  localparam integer HALF_COUNTS = 4;

  // Table words
  // DELTA[p] is word 0x20 + p, LLR_LO[p] and LLR_HI[p] are words 0x28 + 2p
  // and 0x29 + 2p, and RETRY[p][s] is word 0x100 + 16p + s.
  localparam [WORD_W-3:0] G_DELTA = 8'h08;
  localparam [WORD_W-4:0] G_LLR = 7'h05;
  localparam [WORD_W-7:0] G_RETRY = 4'h4;

  // Reset values
  localparam [BZA_RR_DELTA_W-1:0] DELTA1_RESET = 7'd4;
  localparam [BZA_RR_DELTA_W-1:0] DELTA2_RESET = 7'd8;
  localparam [BZA_RR_DELTA_W-1:0] DELTA3_RESET = 7'd12;
  localparam [BZA_RR_LLR_ROW_W-1:0] LLR_ROW_RESET = {
    5'h14, 5'h19, 5'h1C, 5'h1F, 5'h01, 5'h04, 5'h07, 5'h0C
  };
  localparam [BZA_RR_LLR_W-1:0] LLR_REFUSED = 5'h10;

  input wire clk;
  input wire rst_n;

  // Register port
  input wire [WORD_W-1:0] word;
  input wire write;
  input wire [31:0] wdata;
  input wire [31:0] wmask;
  output reg hit;
  output reg [31:0] value;
  output reg refused;

  // LLR rule against SOFT_READS, now and after a write of it
  input wire [BZA_RR_SOFT_W-1:0] soft_reads;
  input wire [BZA_RR_SOFT_W-1:0] soft_reads_next;
  output reg soft_reads_fits;

  // Sequencer read
  input wire [BZA_RR_PAGE_W-1:0] seq_tbl_page;
  input wire [BZA_RR_STEP_W-1:0] seq_tbl_step;
  output wire [BZA_RR_OFFSETS_W-1:0] csr_tbl_offsets;

  // Parameters copied by the job table
  output wire [PAGES*BZA_RR_DELTAS_W-1:0] csr_deltas;
  output wire [PAGES*BZA_RR_LLR_ROW_W-1:0] csr_llr;

  integer p;
  integer n;
  integer e;

  // Default offset of a retry step
  // The steps walk -4, +4, -8, +8 and so on to -32 at step 15.
  function [BZA_RR_OFS_W-1:0] step_offset;
    input [BZA_RR_STEP_W-1:0] step;
    reg [BZA_RR_OFS_W-1:0] magnitude;
    begin
      if (step[0]) begin
        magnitude   = {2'b00, {1'b0, step} + 5'd1, 1'b0};
        step_offset = ~magnitude + 1'b1;
      end else begin
        step_offset = {3'b000, step, 1'b0};
      end
    end
  endfunction

  // Decode the word
  wire is_delta = (word[WORD_W-1:2] == G_DELTA);
  wire is_llr = (word[WORD_W-1:3] == G_LLR);
  wire is_retry = (word[WORD_W-1:6] == G_RETRY);
  wire [BZA_RR_PAGE_W-1:0] delta_page = word[1:0];
  wire [BZA_RR_PAGE_W-1:0] llr_page = word[2:1];
  wire llr_upper = word[0];
  wire [ENTRY_W-1:0] retry_entry = word[ENTRY_W-1:0];

  // Storage
  reg [PAGES*BZA_RR_DELTAS_W-1:0] deltas;
  reg [PAGES*BZA_RR_LLR_ROW_W-1:0] llr;
  reg [ENTRIES*BZA_RR_OFFSETS_W-1:0] retry;

  // Register views of the addressed word
  wire [BZA_RR_DELTAS_W-1:0] delta_row = deltas[delta_page*BZA_RR_DELTAS_W+:BZA_RR_DELTAS_W];
  wire [BZA_RR_LLR_ROW_W-1:0] llr_row = llr[llr_page*BZA_RR_LLR_ROW_W+:BZA_RR_LLR_ROW_W];
  wire [31:0] delta_view = {
    9'd0,
    delta_row[2*BZA_RR_DELTA_W+:BZA_RR_DELTA_W],
    1'b0,
    delta_row[BZA_RR_DELTA_W+:BZA_RR_DELTA_W],
    1'b0,
    delta_row[0+:BZA_RR_DELTA_W]
  };
  reg [31:0] llr_view;

  always @(*) begin
    llr_view = 32'd0;
    for (n = 0; n < HALF_COUNTS; n = n + 1) begin
      llr_view[8*n+:BZA_RR_LLR_W] = llr_row[(4*llr_upper+n)*BZA_RR_LLR_W+:BZA_RR_LLR_W];
    end
  end

  wire [31:0] retry_view = retry[retry_entry*BZA_RR_OFFSETS_W+:BZA_RR_OFFSETS_W];

  // Merge the written bytes
  wire [BZA_RR_DELTAS_W-1:0] delta_mask = {
    wmask[16+:BZA_RR_DELTA_W], wmask[8+:BZA_RR_DELTA_W], wmask[0+:BZA_RR_DELTA_W]
  };
  wire [BZA_RR_DELTAS_W-1:0] delta_data = {
    wdata[16+:BZA_RR_DELTA_W], wdata[8+:BZA_RR_DELTA_W], wdata[0+:BZA_RR_DELTA_W]
  };
  wire [31:0] llr_new = (llr_view & ~wmask) | (wdata & wmask);

  // Check the LLR rule of one row
  // While SOFT_READS is not 0, the LLR of count 0 must be positive and the
  // LLR of count SOFT_READS negative, so that no row gives every count one
  // sign.
  function rule_ok;
    input [BZA_RR_LLR_ROW_W-1:0] row;
    input [BZA_RR_SOFT_W-1:0] reads;
    reg [BZA_RR_LLR_W-1:0] first;
    reg [BZA_RR_LLR_W-1:0] last;
    begin
      first = row[0+:BZA_RR_LLR_W];
      last = row[reads*BZA_RR_LLR_W+:BZA_RR_LLR_W];
      rule_ok = (reads == {BZA_RR_SOFT_W{1'b0}}) ||
          (!first[BZA_RR_LLR_W-1] && (first != {BZA_RR_LLR_W{1'b0}}) && last[BZA_RR_LLR_W-1]);
    end
  endfunction

  // Refuse an LLR of -16 in any count, or a row that breaks the rule
  reg llr_bad;
  reg [BZA_RR_LLR_ROW_W-1:0] llr_row_new;

  always @(*) begin
    llr_bad = 1'b0;
    llr_row_new = llr_row;
    for (n = 0; n < HALF_COUNTS; n = n + 1) begin
      if (llr_new[8*n+:BZA_RR_LLR_W] == LLR_REFUSED) begin
        llr_bad = 1'b1;
      end
      llr_row_new[(4*llr_upper+n)*BZA_RR_LLR_W+:BZA_RR_LLR_W] = llr_new[8*n+:BZA_RR_LLR_W];
    end
    if (!rule_ok(llr_row_new, soft_reads)) begin
      llr_bad = 1'b1;
    end
  end

  // Check every row against a new SOFT_READS
  always @(*) begin
    soft_reads_fits = 1'b1;
    for (p = 0; p < PAGES; p = p + 1) begin
      if (!rule_ok(llr[p*BZA_RR_LLR_ROW_W+:BZA_RR_LLR_ROW_W], soft_reads_next)) begin
        soft_reads_fits = 1'b0;
      end
    end
  end

  // Read and refusal
  always @(*) begin
    hit = 1'b1;
    value = 32'd0;
    refused = 1'b0;
    if (is_delta) begin
      value = delta_view;
    end else if (is_llr) begin
      value   = llr_view;
      refused = llr_bad;
    end else if (is_retry) begin
      value = retry_view;
    end else begin
      hit = 1'b0;
    end
  end

  // Deltas and LLR rows
  // Every row merges the bytes into its own value, so the write does not
  // wait for the read multiplexer.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (p = 0; p < PAGES; p = p + 1) begin
        deltas[p*BZA_RR_DELTAS_W+:BZA_RR_DELTAS_W] <= {DELTA3_RESET, DELTA2_RESET, DELTA1_RESET};
        llr[p*BZA_RR_LLR_ROW_W+:BZA_RR_LLR_ROW_W]  <= LLR_ROW_RESET;
      end
    end else if (write) begin
      for (p = 0; p < PAGES; p = p + 1) begin
        if (is_delta && (delta_page == p[BZA_RR_PAGE_W-1:0])) begin
          deltas[p*BZA_RR_DELTAS_W+:BZA_RR_DELTAS_W] <=
              (deltas[p*BZA_RR_DELTAS_W+:BZA_RR_DELTAS_W] & ~delta_mask) | (delta_data & delta_mask);
        end
        for (n = 0; n < LLR_COUNTS; n = n + 1) begin
          if (is_llr && (llr_page == p[BZA_RR_PAGE_W-1:0]) && (llr_upper == (n >= HALF_COUNTS))) begin
            llr[(p*LLR_COUNTS+n)*BZA_RR_LLR_W+:BZA_RR_LLR_W] <=
                (llr[(p*LLR_COUNTS+n)*BZA_RR_LLR_W+:BZA_RR_LLR_W] & ~wmask[8*(n%HALF_COUNTS)+:BZA_RR_LLR_W]) |
                (wdata[8*(n%HALF_COUNTS)+:BZA_RR_LLR_W] & wmask[8*(n%HALF_COUNTS)+:BZA_RR_LLR_W]);
          end
        end
      end
    end
  end

  // Retry table
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (e = 0; e < ENTRIES; e = e + 1) begin
        retry[e*BZA_RR_OFFSETS_W+:BZA_RR_OFFSETS_W] <= {4{step_offset(e[BZA_RR_STEP_W-1:0])}};
      end
    end else if (write && is_retry) begin
      for (e = 0; e < ENTRIES; e = e + 1) begin
        if (retry_entry == e[ENTRY_W-1:0]) begin
          retry[e*BZA_RR_OFFSETS_W+:BZA_RR_OFFSETS_W] <=
              (retry[e*BZA_RR_OFFSETS_W+:BZA_RR_OFFSETS_W] & ~wmask) | (wdata & wmask);
        end
      end
    end
  end

  // Sequencer read
  wire [ENTRY_W-1:0] seq_entry = {seq_tbl_page, seq_tbl_step};
  assign csr_tbl_offsets = retry[seq_entry*BZA_RR_OFFSETS_W+:BZA_RR_OFFSETS_W];

  assign csr_deltas = deltas;
  assign csr_llr = llr;

endmodule
