// Replay ring read-ahead

module bza_rp_fetch (
    clk,
    rst_n,
    wk_fe_start,
    wk_fe_off,
    wk_fe_budget,
    fe_halt,
    cr_jnl_page,
    fe_ar_req,
    fe_ar_addr,
    fe_ar_len,
    fe_ar_slot,
    fe_ar_take,
    fe_r_valid,
    fe_r_slot,
    ax_rp_r_data,
    ax_rp_r_last,
    fe_s_valid,
    wk_s_ready,
    fe_s_data,
    fe_idle
);

  `include "bza_params.vh"
  `include "bza_defs.vh"

  localparam integer BUF_BEATS = 64;
  localparam integer BUF_W = 6;
  localparam integer HELD_W = BUF_W + 1;
  localparam integer SLOTS = 4;
  localparam integer SLOT_W = 2;
  localparam integer BEAT_W = 4;
  localparam integer BURST_W = BEAT_W + 1;
  localparam integer BUDGET_W = BZA_RING_OFF_W + 1;
  localparam [BURST_W-1:0] BURST_MAX = 5'd16;
  localparam [HELD_W-1:0] BUF_LIMIT = BUF_BEATS[HELD_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire wk_fe_start;
  input wire [BZA_RING_OFF_W-1:0] wk_fe_off;
  input wire [BUDGET_W-1:0] wk_fe_budget;
  input wire fe_halt;
  input wire [BZA_AXI_ADDR_W-13:0] cr_jnl_page;
  output wire fe_ar_req;
  output wire [BZA_AXI_ADDR_W-1:0] fe_ar_addr;
  output wire [BZA_AXI_LEN_W-1:0] fe_ar_len;
  output wire [SLOT_W-1:0] fe_ar_slot;
  input wire fe_ar_take;
  input wire fe_r_valid;
  input wire [SLOT_W-1:0] fe_r_slot;
  input wire [BZA_AXI_DATA_W-1:0] ax_rp_r_data;
  input wire ax_rp_r_last;
  output wire fe_s_valid;
  input wire wk_s_ready;
  output wire [BZA_AXI_DATA_W-1:0] fe_s_data;
  output wire fe_idle;

  integer i;

  // Issue state
  reg [BZA_RING_OFF_W-1:0] next_off;
  reg [BUDGET_W-1:0] budget;
  reg [BUF_W-1:0] alloc_ptr;
  reg [HELD_W-1:0] held;

  // Burst slots
  reg [SLOTS-1:0] slot_busy;
  reg [SLOTS-1:0] slot_stale;
  reg [BUF_W-1:0] slot_base[0:SLOTS-1];
  reg [BEAT_W-1:0] slot_count[0:SLOTS-1];

  // Buffer beat flags
  reg [BUF_BEATS-1:0] beat_valid;
  reg [BUF_W-1:0] rd_ptr;
  reg out_valid;

  // Pick a free slot
  reg [SLOT_W-1:0] free_slot;
  reg free_any;
  always @(*) begin
    free_slot = {SLOT_W{1'b0}};
    free_any  = 1'b0;
    for (i = SLOTS - 1; i >= 0; i = i - 1) begin
      if (!slot_busy[i]) begin
        free_slot = i[SLOT_W-1:0];
        free_any  = 1'b1;
      end
    end
  end

  // Size the next burst
  // The ring end is a 4 KiB boundary, so the boundary limit also wraps the ring.
  wire [BURST_W-1:0] to_boundary = (next_off[7:4] == 4'hF) ? (BURST_MAX - {1'b0, next_off[3:0]}) :
      BURST_MAX;
  wire budget_short = budget < {{(BUDGET_W - BURST_W) {1'b0}}, to_boundary};
  wire [BURST_W-1:0] burst_len = budget_short ? budget[BURST_W-1:0] : to_boundary;
  wire [HELD_W-1:0] held_after = held + {{(HELD_W - BURST_W) {1'b0}}, burst_len};
  wire fits = held_after <= BUF_LIMIT;

  assign fe_ar_req = !fe_halt && !wk_fe_start && (budget != {BUDGET_W{1'b0}}) && free_any && fits;
  assign fe_ar_addr = {
    cr_jnl_page + {{(BZA_AXI_ADDR_W - 18) {1'b0}}, next_off[13:8]}, next_off[7:0], 4'b0000
  };
  assign fe_ar_len = {{(BZA_AXI_LEN_W - BURST_W) {1'b0}}, burst_len - 1'b1};
  assign fe_ar_slot = free_slot;

  // Place an R beat
  wire r_keep = fe_r_valid && !slot_stale[fe_r_slot];
  wire [BUF_W-1:0] r_index = slot_base[fe_r_slot] + {{(BUF_W - BEAT_W) {1'b0}}, slot_count[fe_r_slot]};

  // Move the oldest beat to the output
  // The buffer read data register is the output stage, so a beat is read in
  // the cycle the previous one is taken.
  wire rd_issue = beat_valid[rd_ptr] && (!out_valid || wk_s_ready) && !wk_fe_start;

  bza_ram_1r1w #(
      .DEPTH(BUF_BEATS),
      .WIDTH(BZA_AXI_DATA_W),
      .LANES(1)
  ) u_buffer (
      .clk(clk),
      .wr_en(r_keep),
      .wr_addr(r_index),
      .wr_lane_en(1'b1),
      .wr_data(ax_rp_r_data),
      .rd_en(rd_issue),
      .rd_addr(rd_ptr),
      .rd_data(fe_s_data)
  );

  assign fe_s_valid = out_valid;
  assign fe_idle = (slot_busy == {SLOTS{1'b0}});

  // Issue bookkeeping
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_off  <= {BZA_RING_OFF_W{1'b0}};
      budget    <= {BUDGET_W{1'b0}};
      alloc_ptr <= {BUF_W{1'b0}};
      held      <= {HELD_W{1'b0}};
    end else if (wk_fe_start) begin
      next_off  <= wk_fe_off;
      budget    <= wk_fe_budget;
      alloc_ptr <= {BUF_W{1'b0}};
      held      <= {HELD_W{1'b0}};
    end else begin
      if (fe_ar_take) begin
        next_off  <= next_off + {{(BZA_RING_OFF_W - BURST_W) {1'b0}}, burst_len};
        budget    <= budget - {{(BUDGET_W - BURST_W) {1'b0}}, burst_len};
        alloc_ptr <= alloc_ptr + {{(BUF_W - BURST_W) {1'b0}}, burst_len};
      end
      case ({
        fe_ar_take, rd_issue
      })
        2'b10:   held <= held_after;
        2'b11:   held <= held_after - 1'b1;
        2'b01:   held <= held - 1'b1;
        default: held <= held;
      endcase
    end
  end

  // Slot bookkeeping
  // A restart marks every busy slot stale, so its late beats are dropped.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_busy  <= {SLOTS{1'b0}};
      slot_stale <= {SLOTS{1'b0}};
      for (i = 0; i < SLOTS; i = i + 1) begin
        slot_base[i]  <= {BUF_W{1'b0}};
        slot_count[i] <= {BEAT_W{1'b0}};
      end
    end else begin
      if (fe_r_valid) begin
        slot_count[fe_r_slot] <= slot_count[fe_r_slot] + 1'b1;
        if (ax_rp_r_last) begin
          slot_busy[fe_r_slot] <= 1'b0;
        end
      end
      if (fe_ar_take) begin
        slot_busy[free_slot]  <= 1'b1;
        slot_stale[free_slot] <= 1'b0;
        slot_base[free_slot]  <= alloc_ptr;
        slot_count[free_slot] <= {BEAT_W{1'b0}};
      end
      if (wk_fe_start) begin
        slot_stale <= slot_stale | slot_busy;
      end
    end
  end

  // Beat flags and output stage
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid <= {BUF_BEATS{1'b0}};
      rd_ptr     <= {BUF_W{1'b0}};
      out_valid  <= 1'b0;
    end else if (wk_fe_start) begin
      beat_valid <= {BUF_BEATS{1'b0}};
      rd_ptr     <= {BUF_W{1'b0}};
      out_valid  <= 1'b0;
    end else begin
      if (r_keep) begin
        beat_valid[r_index] <= 1'b1;
      end
      if (rd_issue) begin
        beat_valid[rd_ptr] <= 1'b0;
        rd_ptr <= rd_ptr + 1'b1;
        out_valid <= 1'b1;
      end else if (wk_s_ready) begin
        out_valid <= 1'b0;
      end
    end
  end

endmodule
