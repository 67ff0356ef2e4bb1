// Range lock slot table

module bza_rl_slot_table (
    clk,
    rst_n,
    alloc_valid_s2,
    alloc_slot_s2,
    alloc_chunk_s2,
    alloc_mask_s2,
    alloc_deps_s2,
    applying_set_s2,
    applying_slot_s2,
    stale_mark_s2,
    stale_mask_s2,
    pfdone_set_s2,
    pfdone_slot_s2,
    pt_rl_done_valid,
    pt_rl_done_slot,
    pt_rl_abort_valid,
    pt_rl_abort_slot,
    cs_rl_seq_valid,
    cs_rl_seq_slot,
    jw_rl_durable_valid,
    jw_rl_durable_slot,
    ap_slot_free_valid,
    ap_slot_free_slot,
    jw_slot_free_valid,
    jw_slot_free_slot,
    slot_valid,
    slot_seqd,
    slot_durable,
    slot_applying,
    slot_pfdone,
    slot_chunk,
    slot_mask,
    slot_stale,
    durable_hit,
    free_hit,
    slot_ready
);

  // The shared include files hold constants for every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "bza_params.vh"
  `include "bza_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter integer SLOTS = BZA_SLOTS;

  input wire clk;
  input wire rst_n;
  input wire alloc_valid_s2;
  input wire [BZA_SLOT_W-1:0] alloc_slot_s2;
  input wire [BZA_CHUNK_W-1:0] alloc_chunk_s2;
  input wire [BZA_CHUNK_MUS-1:0] alloc_mask_s2;
  input wire [SLOTS-1:0] alloc_deps_s2;
  input wire applying_set_s2;
  input wire [BZA_SLOT_W-1:0] applying_slot_s2;
  input wire [SLOTS-1:0] stale_mark_s2;
  input wire [BZA_CHUNK_MUS-1:0] stale_mask_s2;
  input wire pfdone_set_s2;
  input wire [BZA_SLOT_W-1:0] pfdone_slot_s2;
  input wire pt_rl_done_valid;
  input wire [BZA_SLOT_W-1:0] pt_rl_done_slot;
  input wire pt_rl_abort_valid;
  input wire [BZA_SLOT_W-1:0] pt_rl_abort_slot;
  input wire cs_rl_seq_valid;
  input wire [BZA_SLOT_W-1:0] cs_rl_seq_slot;
  input wire jw_rl_durable_valid;
  input wire [BZA_SLOT_W-1:0] jw_rl_durable_slot;
  input wire ap_slot_free_valid;
  input wire [BZA_SLOT_W-1:0] ap_slot_free_slot;
  input wire jw_slot_free_valid;
  input wire [BZA_SLOT_W-1:0] jw_slot_free_slot;
  output reg [SLOTS-1:0] slot_valid;
  output reg [SLOTS-1:0] slot_seqd;
  output reg [SLOTS-1:0] slot_durable;
  output reg [SLOTS-1:0] slot_applying;
  output reg [SLOTS-1:0] slot_pfdone;
  output reg [SLOTS*BZA_CHUNK_W-1:0] slot_chunk;
  output reg [SLOTS*BZA_CHUNK_MUS-1:0] slot_mask;
  output reg [SLOTS*BZA_CHUNK_MUS-1:0] slot_stale;
  output wire [SLOTS-1:0] durable_hit;
  output wire [SLOTS-1:0] free_hit;
  output wire [SLOTS-1:0] slot_ready;

  reg [SLOTS-1:0] slot_aborting;
  reg [SLOTS-1:0] slot_progdone;
  reg [SLOTS*SLOTS-1:0] slot_deps;

  wire [SLOTS-1:0] alloc_hit;
  wire [SLOTS-1:0] applying_hit;
  wire [SLOTS-1:0] pfdone_hit;
  wire [SLOTS-1:0] done_hit;
  wire [SLOTS-1:0] abort_hit;
  wire [SLOTS-1:0] seq_hit;
  wire [SLOTS-1:0] column_clear;

  genvar i;

  generate
    for (i = 0; i < SLOTS; i = i + 1) begin : g_slot
      localparam [BZA_SLOT_W-1:0] INDEX = i;

      wire [SLOTS-1:0] deps_row = slot_deps[i*SLOTS+:SLOTS];
      wire [BZA_CHUNK_MUS-1:0] mask_row = slot_mask[i*BZA_CHUNK_MUS+:BZA_CHUNK_MUS];
      wire [BZA_CHUNK_MUS-1:0] stale_row = slot_stale[i*BZA_CHUNK_MUS+:BZA_CHUNK_MUS];

      // Decode pipeline writes and events
      assign alloc_hit[i] = alloc_valid_s2 && alloc_slot_s2 == INDEX;
      assign applying_hit[i] = applying_set_s2 && applying_slot_s2 == INDEX;
      assign pfdone_hit[i] = pfdone_set_s2 && pfdone_slot_s2 == INDEX;
      assign done_hit[i] = pt_rl_done_valid && pt_rl_done_slot == INDEX;
      assign abort_hit[i] = pt_rl_abort_valid && pt_rl_abort_slot == INDEX;
      assign seq_hit[i] = cs_rl_seq_valid && cs_rl_seq_slot == INDEX;
      assign durable_hit[i] = jw_rl_durable_valid && jw_rl_durable_slot == INDEX;
      assign free_hit[i] = (ap_slot_free_valid && ap_slot_free_slot == INDEX) ||
          (jw_slot_free_valid && jw_slot_free_slot == INDEX);

      assign slot_ready[i] = slot_valid[i] && !slot_seqd[i] && !slot_aborting[i] &&
          slot_progdone[i] && slot_pfdone[i] && deps_row == {SLOTS{1'b0}};

      // Update state flags
      // A same-cycle event is applied after the allocation so that it is never lost.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          slot_valid[i] <= 1'b0;
          slot_seqd[i] <= 1'b0;
          slot_durable[i] <= 1'b0;
          slot_applying[i] <= 1'b0;
          slot_aborting[i] <= 1'b0;
          slot_progdone[i] <= 1'b0;
          slot_pfdone[i] <= 1'b0;
        end else if (free_hit[i]) begin
          slot_valid[i] <= 1'b0;
          slot_seqd[i] <= 1'b0;
          slot_durable[i] <= 1'b0;
          slot_applying[i] <= 1'b0;
          slot_aborting[i] <= 1'b0;
          slot_progdone[i] <= 1'b0;
          slot_pfdone[i] <= 1'b0;
        end else begin
          slot_valid[i] <= slot_valid[i] || alloc_hit[i];
          slot_seqd[i] <= (slot_seqd[i] && !alloc_hit[i]) || seq_hit[i];
          slot_durable[i] <= (slot_durable[i] && !alloc_hit[i]) || durable_hit[i];
          slot_applying[i] <= (slot_applying[i] && !alloc_hit[i]) || applying_hit[i];
          slot_aborting[i] <= (slot_aborting[i] && !alloc_hit[i]) || abort_hit[i];
          slot_progdone[i] <= (slot_progdone[i] && !alloc_hit[i]) || done_hit[i];
          slot_pfdone[i] <= (slot_pfdone[i] && !alloc_hit[i]) || pfdone_hit[i];
        end
      end

      // Update dependency row and stale mask
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          slot_deps[i*SLOTS+:SLOTS] <= {SLOTS{1'b0}};
          slot_stale[i*BZA_CHUNK_MUS+:BZA_CHUNK_MUS] <= {BZA_CHUNK_MUS{1'b0}};
        end else if (free_hit[i]) begin
          slot_deps[i*SLOTS+:SLOTS] <= {SLOTS{1'b0}};
          slot_stale[i*BZA_CHUNK_MUS+:BZA_CHUNK_MUS] <= {BZA_CHUNK_MUS{1'b0}};
        end else if (alloc_hit[i]) begin
          // Drop columns sequenced or freed in this cycle from the new row too, or it waits forever.
          slot_deps[i*SLOTS+:SLOTS] <= alloc_deps_s2 & ~column_clear;
          slot_stale[i*BZA_CHUNK_MUS+:BZA_CHUNK_MUS] <= {BZA_CHUNK_MUS{1'b0}};
        end else begin
          slot_deps[i*SLOTS+:SLOTS] <= deps_row & ~column_clear;
          if (stale_mark_s2[i]) begin
            slot_stale[i*BZA_CHUNK_MUS+:BZA_CHUNK_MUS] <= stale_row | (mask_row & stale_mask_s2);
          end
        end
      end

      // Load range on allocation
      always @(posedge clk) begin
        if (alloc_hit[i]) begin
          slot_chunk[i*BZA_CHUNK_W+:BZA_CHUNK_W] <= alloc_chunk_s2;
          slot_mask[i*BZA_CHUNK_MUS+:BZA_CHUNK_MUS] <= alloc_mask_s2;
        end
      end
    end
  endgenerate

  assign column_clear = seq_hit | free_hit;

endmodule
