// Range lock proof harness

module bza_range_lock_formal (
    clk,
    rst_n,
    in_rl_valid,
    in_rl_slot,
    in_rl_chunk,
    in_rl_mask,
    rd_rl_valid,
    rd_rl_unlock,
    rd_rl_class,
    rd_rl_slot,
    rd_rl_chunk,
    rd_rl_mask,
    rd_rl_lock,
    ap_rl_valid,
    ap_rl_unlock,
    ap_rl_gc,
    ap_rl_slot,
    ap_rl_chunk,
    ap_rl_mask,
    ap_rl_win,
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
    jw_slot_free_slot
);

  `include "bza_params.vh"
  `include "bza_defs.vh"

  localparam integer SLOTS = 4;
  localparam integer CW = BZA_CHUNK_W;

  input logic clk;
  input logic rst_n;
  input logic in_rl_valid;
  input logic [BZA_SLOT_W-1:0] in_rl_slot;
  input logic [BZA_CHUNK_W-1:0] in_rl_chunk;
  input logic [BZA_CHUNK_MUS-1:0] in_rl_mask;
  input logic rd_rl_valid;
  input logic rd_rl_unlock;
  input logic rd_rl_class;
  input logic [BZA_SLOT_W-1:0] rd_rl_slot;
  input logic [BZA_CHUNK_W-1:0] rd_rl_chunk;
  input logic [BZA_CHUNK_MUS-1:0] rd_rl_mask;
  input logic [BZA_RLOCK_W-1:0] rd_rl_lock;
  input logic ap_rl_valid;
  input logic ap_rl_unlock;
  input logic ap_rl_gc;
  input logic [BZA_SLOT_W-1:0] ap_rl_slot;
  input logic [BZA_CHUNK_W-1:0] ap_rl_chunk;
  input logic [BZA_CHUNK_MUS-1:0] ap_rl_mask;
  input logic [BZA_WIN_W-1:0] ap_rl_win;
  input logic pt_rl_done_valid;
  input logic [BZA_SLOT_W-1:0] pt_rl_done_slot;
  input logic pt_rl_abort_valid;
  input logic [BZA_SLOT_W-1:0] pt_rl_abort_slot;
  input logic cs_rl_seq_valid;
  input logic [BZA_SLOT_W-1:0] cs_rl_seq_slot;
  input logic jw_rl_durable_valid;
  input logic [BZA_SLOT_W-1:0] jw_rl_durable_slot;
  input logic ap_slot_free_valid;
  input logic [BZA_SLOT_W-1:0] ap_slot_free_slot;
  input logic jw_slot_free_valid;
  input logic [BZA_SLOT_W-1:0] jw_slot_free_slot;

  wire rl_in_ready;
  wire rl_rd_ready;
  wire rl_rd_rsp_valid;
  wire rl_rd_rsp_grant;
  wire [BZA_RLOCK_W-1:0] rl_rd_rsp_lock;
  wire rl_ap_ready;
  wire rl_ap_rsp_valid;
  wire rl_ap_rsp_grant;
  wire [BZA_WIN_W-1:0] rl_ap_rsp_win;
  wire [BZA_CHUNK_MUS-1:0] rl_ap_rsp_stale;
  wire [BZA_SLOTS-1:0] rl_ready_vec;
  wire [BZA_SLOTS-1:0] rl_pf_vec;

  bza_range_lock #(
      .SLOTS(SLOTS)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .in_rl_valid(in_rl_valid),
      .rl_in_ready(rl_in_ready),
      .in_rl_slot(in_rl_slot),
      .in_rl_chunk(in_rl_chunk),
      .in_rl_mask(in_rl_mask),
      .rd_rl_valid(rd_rl_valid),
      .rl_rd_ready(rl_rd_ready),
      .rd_rl_unlock(rd_rl_unlock),
      .rd_rl_class(rd_rl_class),
      .rd_rl_slot(rd_rl_slot),
      .rd_rl_chunk(rd_rl_chunk),
      .rd_rl_mask(rd_rl_mask),
      .rd_rl_lock(rd_rl_lock),
      .rl_rd_rsp_valid(rl_rd_rsp_valid),
      .rl_rd_rsp_grant(rl_rd_rsp_grant),
      .rl_rd_rsp_lock(rl_rd_rsp_lock),
      .ap_rl_valid(ap_rl_valid),
      .rl_ap_ready(rl_ap_ready),
      .ap_rl_unlock(ap_rl_unlock),
      .ap_rl_gc(ap_rl_gc),
      .ap_rl_slot(ap_rl_slot),
      .ap_rl_chunk(ap_rl_chunk),
      .ap_rl_mask(ap_rl_mask),
      .ap_rl_win(ap_rl_win),
      .rl_ap_rsp_valid(rl_ap_rsp_valid),
      .rl_ap_rsp_grant(rl_ap_rsp_grant),
      .rl_ap_rsp_win(rl_ap_rsp_win),
      .rl_ap_rsp_stale(rl_ap_rsp_stale),
      .pt_rl_done_valid(pt_rl_done_valid),
      .pt_rl_done_slot(pt_rl_done_slot),
      .pt_rl_abort_valid(pt_rl_abort_valid),
      .pt_rl_abort_slot(pt_rl_abort_slot),
      .cs_rl_seq_valid(cs_rl_seq_valid),
      .cs_rl_seq_slot(cs_rl_seq_slot),
      .jw_rl_durable_valid(jw_rl_durable_valid),
      .jw_rl_durable_slot(jw_rl_durable_slot),
      .ap_slot_free_valid(ap_slot_free_valid),
      .ap_slot_free_slot(ap_slot_free_slot),
      .jw_slot_free_valid(jw_slot_free_valid),
      .jw_slot_free_slot(jw_slot_free_slot),
      .rl_ready_vec(rl_ready_vec),
      .rl_pf_vec(rl_pf_vec)
  );

  // Keep chunk numbers to two values in cover runs
  // The proof itself leaves every chunk number free.
`ifdef TWO_CHUNKS
  always @(*) begin
    assume (in_rl_chunk <= BZA_CHUNK_W'(1));
    assume (rd_rl_chunk <= BZA_CHUNK_W'(1));
    assume (ap_rl_chunk <= BZA_CHUNK_W'(1));
  end
`endif

  // Carry the neighbour rules into stage 2
  // An induction step may start from any state. These relations, which follow
  // from the rules one cycle earlier, let it start three cycles back instead
  // of five.
  always @(*) begin
    if (rst_n) begin
      assert (u_dut.u_range_lock_chk.alloc_ahead_valid == u_dut.alloc_s2);
      assert (!u_dut.alloc_s2 || u_dut.u_range_lock_chk.alloc_ahead_slot == u_dut.slot_s2);
      for (int s = 0; s < SLOTS; s++) begin
        if (u_dut.slot_select_s2[s] && u_dut.slot_valid[s]) begin
          assert (!u_dut.alloc_s2);
          if (u_dut.window_s2 && !u_dut.gc_s2) begin
            assert (u_dut.slot_chunk[s*CW+:CW] == u_dut.chunk_s2);
            assert (u_dut.slot_mask[s*BZA_CHUNK_MUS+:BZA_CHUNK_MUS] == u_dut.mask_s2);
          end
        end
      end
    end
  end

  // Show that sharing a chunk does not block
  wire windows_share_chunk = u_dut.window_valid[0] && u_dut.window_valid[1] &&
      u_dut.window_chunk[0+:CW] == u_dut.window_chunk[CW+:CW];
  wire lock_beside_window = u_dut.window_valid[0] && u_dut.lock_valid[0] &&
      u_dut.window_chunk[0+:CW] == u_dut.lock_chunk[0+:CW] && u_dut.lock_class[0] == BZA_RL_HOST;

  always @(*) begin
    if (rst_n) begin
      cover (windows_share_chunk);
      cover (lock_beside_window);
      cover (rl_rd_rsp_valid && rl_rd_rsp_grant && u_dut.window_valid != '0);
    end
  end

endmodule
