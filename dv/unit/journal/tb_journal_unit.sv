// Journal unit testbench top

module tb_journal_unit (
    clk,
    rst_n,
    in_alloc_valid,
    in_alloc_slot,
    in_alloc_lpn,
    in_alloc_count,
    in_alloc_mask,
    in_alloc_tag,
    rl_ready_vec,
    cs_rl_seq_valid,
    cs_rl_seq_slot,
    pt_retire_cnt,
    pt_retire_ppas,
    pt_rollback_vec,
    cs_pt_retire_take_valid,
    cs_pt_retire_take_cnt,
    cs_pt_rollback_take_valid,
    cs_pt_rollback_take_slot,
    jw_pt_retire_pop_valid,
    jw_pt_retire_pop_cnt,
    cr_head_off,
    cr_head_seq,
    cr_init,
    cr_jnl_base,
    rp_init_valid,
    rp_stop_off,
    rp_stop_seq,
    ap_applied_valid,
    pw_freeze,
    cs_tail,
    cs_next_seq,
    cs_backlog,
    cs_cnt_ring_stall,
    cs_reserve_ok,
    gc_req_valid,
    gc_req_ready,
    gc_req_tag,
    gc_req_lpn,
    gc_req_src_ppa,
    gc_req_dst_ppa,
    cs_gc_err_valid,
    ap_cs_gc_err_ready,
    cs_gc_err_tag,
    rec_valid,
    rec_ready,
    rec_type,
    rec_flags,
    rec_seq,
    rec_off,
    rec_len,
    jw_sm_rows_rd_valid,
    jw_sm_rows_rd_slot,
    sm_jw_rows,
    jw_sm_new_rd_valid,
    sm_jw_new_rd_ready,
    jw_sm_new_rd_row,
    sm_jw_new_rd_data_valid,
    sm_jw_new_rd_data,
    sm_jw_new_rd_state,
    jw_aw_valid,
    ax_jw_aw_ready,
    jw_aw_addr,
    jw_aw_len,
    jw_w_valid,
    ax_jw_w_ready,
    jw_w_data,
    jw_w_last,
    ax_jw_b_valid,
    ax_jw_b_resp,
    jw_rl_durable_valid,
    jw_rl_durable_slot,
    jw_cpl_valid,
    ca_jw_cpl_ready,
    jw_cpl_tag,
    jw_cpl_status,
    jw_ap_valid,
    jw_ap_type,
    jw_ap_slot,
    jw_ap_lpn,
    jw_ap_count,
    jw_ap_mask,
    jw_ap_seq,
    jw_ap_end_off,
    jw_ap_gc_src,
    jw_ap_gc_dst,
    jw_ap_gc_tag,
    jw_rel_valid,
    ra_jw_rel_ready,
    ra_jw_rel_held,
    jw_rel_ppa,
    jw_rel_reason,
    jw_rel_seq,
    jw_slot_free_valid,
    jw_slot_free_slot,
    jw_row_free_valid,
    jw_row_free_row,
    jw_durable_seq,
    jw_durable_off,
    jw_fatal,
    jw_idle,
    jw_summary_done,
    jw_cnt_commit,
    jw_cnt_rolled_back,
    jw_cpl_pending,
    jw_rel_hold,
    jw_rel_hold_seq,
    jw_rel_hold_off,
    idle_outputs_low
);

  `include "bza_params.vh"
  `include "bza_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic in_alloc_valid;
  input logic [BZA_SLOT_W-1:0] in_alloc_slot;
  input logic [BZA_LPN_W-1:0] in_alloc_lpn;
  input logic [BZA_COUNT_W-1:0] in_alloc_count;
  input logic [BZA_CHUNK_MUS-1:0] in_alloc_mask;
  input logic [BZA_HTAG_W-1:0] in_alloc_tag;
  input logic [BZA_SLOTS-1:0] rl_ready_vec;
  output logic cs_rl_seq_valid;
  output logic [BZA_SLOT_W-1:0] cs_rl_seq_slot;
  input logic [3:0] pt_retire_cnt;
  input logic [255:0] pt_retire_ppas;
  input logic [BZA_SLOTS-1:0] pt_rollback_vec;
  output logic cs_pt_retire_take_valid;
  output logic [3:0] cs_pt_retire_take_cnt;
  output logic cs_pt_rollback_take_valid;
  output logic [BZA_SLOT_W-1:0] cs_pt_rollback_take_slot;
  output logic jw_pt_retire_pop_valid;
  output logic [3:0] jw_pt_retire_pop_cnt;
  input logic [BZA_RING_OFF_W-1:0] cr_head_off;
  input logic [BZA_SEQ_W-1:0] cr_head_seq;
  input logic cr_init;
  input logic [BZA_AXI_ADDR_W-1:0] cr_jnl_base;
  input logic rp_init_valid;
  input logic [BZA_RING_OFF_W-1:0] rp_stop_off;
  input logic [BZA_SEQ_W-1:0] rp_stop_seq;
  input logic ap_applied_valid;
  input logic pw_freeze;
  output logic [BZA_RING_OFF_W-1:0] cs_tail;
  output logic [BZA_SEQ_W-1:0] cs_next_seq;
  output logic [4:0] cs_backlog;
  output logic cs_cnt_ring_stall;
  output logic cs_reserve_ok;
  input logic gc_req_valid;
  output logic gc_req_ready;
  input logic [BZA_GC_TAG_W-1:0] gc_req_tag;
  input logic [BZA_LPN_W-1:0] gc_req_lpn;
  input logic [BZA_PPA_W-1:0] gc_req_src_ppa;
  input logic [BZA_PPA_W-1:0] gc_req_dst_ppa;
  output logic cs_gc_err_valid;
  input logic ap_cs_gc_err_ready;
  output logic [BZA_GC_TAG_W-1:0] cs_gc_err_tag;
  output logic rec_valid;
  output logic rec_ready;
  output logic [1:0] rec_type;
  output logic [1:0] rec_flags;
  output logic [BZA_SEQ_W-1:0] rec_seq;
  output logic [BZA_RING_OFF_W-1:0] rec_off;
  output logic [BZA_REC_LEN_W-1:0] rec_len;
  output logic jw_sm_rows_rd_valid;
  output logic [BZA_SLOT_W-1:0] jw_sm_rows_rd_slot;
  input logic [BZA_ROWLIST_W-1:0] sm_jw_rows;
  output logic jw_sm_new_rd_valid;
  input logic sm_jw_new_rd_ready;
  output logic [BZA_ROW_W-1:0] jw_sm_new_rd_row;
  input logic sm_jw_new_rd_data_valid;
  input logic [BZA_ROW_BITS-1:0] sm_jw_new_rd_data;
  input logic [2*BZA_LANES-1:0] sm_jw_new_rd_state;
  output logic jw_aw_valid;
  input logic ax_jw_aw_ready;
  output logic [BZA_AXI_ADDR_W-1:0] jw_aw_addr;
  output logic [BZA_AXI_LEN_W-1:0] jw_aw_len;
  output logic jw_w_valid;
  input logic ax_jw_w_ready;
  output logic [BZA_AXI_DATA_W-1:0] jw_w_data;
  output logic jw_w_last;
  input logic ax_jw_b_valid;
  input logic [1:0] ax_jw_b_resp;
  output logic jw_rl_durable_valid;
  output logic [BZA_SLOT_W-1:0] jw_rl_durable_slot;
  output logic jw_cpl_valid;
  input logic ca_jw_cpl_ready;
  output logic [BZA_HTAG_W-1:0] jw_cpl_tag;
  output logic [2:0] jw_cpl_status;
  output logic jw_ap_valid;
  output logic [1:0] jw_ap_type;
  output logic [BZA_SLOT_W-1:0] jw_ap_slot;
  output logic [BZA_LPN_W-1:0] jw_ap_lpn;
  output logic [BZA_COUNT_W-1:0] jw_ap_count;
  output logic [BZA_CHUNK_MUS-1:0] jw_ap_mask;
  output logic [BZA_SEQ_W-1:0] jw_ap_seq;
  output logic [BZA_RING_OFF_W-1:0] jw_ap_end_off;
  output logic [BZA_PPA_W-1:0] jw_ap_gc_src;
  output logic [BZA_PPA_W-1:0] jw_ap_gc_dst;
  output logic [BZA_GC_TAG_W-1:0] jw_ap_gc_tag;
  output logic jw_rel_valid;
  input logic ra_jw_rel_ready;
  input logic ra_jw_rel_held;
  output logic [BZA_PPA_W-1:0] jw_rel_ppa;
  output logic [2:0] jw_rel_reason;
  output logic [BZA_SEQ_W-1:0] jw_rel_seq;
  output logic jw_slot_free_valid;
  output logic [BZA_SLOT_W-1:0] jw_slot_free_slot;
  output logic jw_row_free_valid;
  output logic [BZA_ROW_W-1:0] jw_row_free_row;
  output logic [BZA_SEQ_W-1:0] jw_durable_seq;
  output logic [BZA_RING_OFF_W-1:0] jw_durable_off;
  output logic jw_fatal;
  output logic jw_idle;
  output logic jw_summary_done;
  output logic jw_cnt_commit;
  output logic jw_cnt_rolled_back;
  output logic [6:0] jw_cpl_pending;
  output logic jw_rel_hold;
  output logic [BZA_SEQ_W-1:0] jw_rel_hold_seq;
  output logic [BZA_RING_OFF_W-1:0] jw_rel_hold_off;
  output logic idle_outputs_low;

  // Record link
  logic cs_jw_valid;
  logic jw_cs_ready;
  logic [1:0] cs_jw_type;
  logic [1:0] cs_jw_flags;
  logic [BZA_SEQ_W-1:0] cs_jw_seq;
  logic [BZA_RING_OFF_W-1:0] cs_jw_off;
  logic [BZA_REC_LEN_W-1:0] cs_jw_len;
  logic [BZA_SLOT_W-1:0] cs_jw_slot;
  logic [BZA_LPN_W-1:0] cs_jw_aux;
  logic [BZA_COUNT_W-1:0] cs_jw_count;
  logic [BZA_CHUNK_MUS-1:0] cs_jw_mask;
  logic [BZA_HTAG_W-1:0] cs_jw_tag;
  logic [3:0] cs_jw_retire_cnt;
  logic [BZA_PPA_W-1:0] cs_jw_gc_src;
  logic [BZA_PPA_W-1:0] cs_jw_gc_dst;
  logic [BZA_GC_TAG_W-1:0] cs_jw_gc_tag;
  logic [BZA_SLOTS-1:0] cs_jw_sum_slots;
  logic [BZA_ROW_BITS-1:0] cs_jw_gc_drop;
  logic jw_cs_info_rd_valid;
  logic [BZA_SLOT_W-1:0] jw_cs_info_rd_slot;
  logic [BZA_CHUNK_MUS-1:0] cs_jw_info_mask;

  // The harness watches the record handshake to learn the type of each record
  assign rec_valid = cs_jw_valid;
  assign rec_ready = jw_cs_ready;
  assign rec_type = cs_jw_type;
  assign rec_flags = cs_jw_flags;
  assign rec_seq = cs_jw_seq;
  assign rec_off = cs_jw_off;
  assign rec_len = cs_jw_len;

  // Every valid and ready the harness cannot see, for the reset checks
  assign idle_outputs_low = !cs_jw_valid && !jw_cs_ready && !jw_cs_info_rd_valid;

  logic summary_skip;
  /* verilator lint_off UNUSEDSIGNAL */
  logic journal_open;
  /* verilator lint_on UNUSEDSIGNAL */

  bza_commit_seq u_commit_seq (
      .clk(clk),
      .rst_n(rst_n),
      .in_alloc_valid(in_alloc_valid),
      .in_alloc_slot(in_alloc_slot),
      .in_alloc_lpn(in_alloc_lpn),
      .in_alloc_count(in_alloc_count),
      .in_alloc_mask(in_alloc_mask),
      .in_alloc_tag(in_alloc_tag),
      .rl_ready_vec(rl_ready_vec),
      .cs_rl_seq_valid(cs_rl_seq_valid),
      .cs_rl_seq_slot(cs_rl_seq_slot),
      .pt_retire_cnt(pt_retire_cnt),
      .pt_rollback_vec(pt_rollback_vec),
      .rl_pf_vec({BZA_SLOTS{1'b1}}),
      .cs_pt_retire_take_valid(cs_pt_retire_take_valid),
      .cs_pt_retire_take_cnt(cs_pt_retire_take_cnt),
      .cs_pt_rollback_take_valid(cs_pt_rollback_take_valid),
      .cs_pt_rollback_take_slot(cs_pt_rollback_take_slot),
      .cs_jw_valid(cs_jw_valid),
      .jw_cs_ready(jw_cs_ready),
      .cs_jw_type(cs_jw_type),
      .cs_jw_flags(cs_jw_flags),
      .cs_jw_seq(cs_jw_seq),
      .cs_jw_off(cs_jw_off),
      .cs_jw_len(cs_jw_len),
      .cs_jw_slot(cs_jw_slot),
      .cs_jw_aux(cs_jw_aux),
      .cs_jw_count(cs_jw_count),
      .cs_jw_mask(cs_jw_mask),
      .cs_jw_tag(cs_jw_tag),
      .cs_jw_retire_cnt(cs_jw_retire_cnt),
      .cs_jw_gc_src(cs_jw_gc_src),
      .cs_jw_gc_dst(cs_jw_gc_dst),
      .cs_jw_gc_tag(cs_jw_gc_tag),
      .cs_jw_sum_slots(cs_jw_sum_slots),
      .cs_jw_gc_drop(cs_jw_gc_drop),
      .jw_cs_info_rd_valid(jw_cs_info_rd_valid),
      .jw_cs_info_rd_slot(jw_cs_info_rd_slot),
      .cs_jw_info_mask(cs_jw_info_mask),
      .cr_head_off(cr_head_off),
      .cr_head_seq(cr_head_seq),
      .cr_init(cr_init),
      .rp_init_valid(rp_init_valid),
      .rp_stop_off(rp_stop_off),
      .rp_stop_seq(rp_stop_seq),
      .rp_busy(1'b0),
      .cr_fatal(1'b0),
      .ap_applied_valid(ap_applied_valid),
      .pw_freeze(pw_freeze),
      .jw_idle(jw_idle),
      .jw_fatal(jw_fatal),
      .cs_tail(cs_tail),
      .cs_next_seq(cs_next_seq),
      .cs_backlog(cs_backlog),
      .cs_cnt_ring_stall(cs_cnt_ring_stall),
      .cs_reserve_ok(cs_reserve_ok),
      .cs_journal_open(journal_open),
      .cs_summary_skip(summary_skip),
      .gc_req_valid(gc_req_valid),
      .gc_req_ready(gc_req_ready),
      .gc_req_tag(gc_req_tag),
      .gc_req_lpn(gc_req_lpn),
      .gc_req_src_ppa(gc_req_src_ppa),
      .gc_req_dst_ppa(gc_req_dst_ppa),
      .cs_gc_err_valid(cs_gc_err_valid),
      .ap_cs_gc_err_ready(ap_cs_gc_err_ready),
      .cs_gc_err_tag(cs_gc_err_tag)
  );

  bza_journal_wr u_journal_wr (
      .clk(clk),
      .rst_n(rst_n),
      .cs_jw_valid(cs_jw_valid),
      .jw_cs_ready(jw_cs_ready),
      .cs_jw_type(cs_jw_type),
      .cs_jw_flags(cs_jw_flags),
      .cs_jw_seq(cs_jw_seq),
      .cs_jw_off(cs_jw_off),
      .cs_jw_len(cs_jw_len),
      .cs_jw_slot(cs_jw_slot),
      .cs_jw_aux(cs_jw_aux),
      .cs_jw_count(cs_jw_count),
      .cs_jw_mask(cs_jw_mask),
      .cs_jw_tag(cs_jw_tag),
      .cs_jw_retire_cnt(cs_jw_retire_cnt),
      .cs_jw_gc_src(cs_jw_gc_src),
      .cs_jw_gc_dst(cs_jw_gc_dst),
      .cs_jw_gc_tag(cs_jw_gc_tag),
      .cs_jw_sum_slots(cs_jw_sum_slots),
      .cs_jw_gc_drop(cs_jw_gc_drop),
      .jw_cs_info_rd_valid(jw_cs_info_rd_valid),
      .jw_cs_info_rd_slot(jw_cs_info_rd_slot),
      .cs_jw_info_mask(cs_jw_info_mask),
      .jw_sm_rows_rd_valid(jw_sm_rows_rd_valid),
      .jw_sm_rows_rd_slot(jw_sm_rows_rd_slot),
      .sm_jw_rows(sm_jw_rows),
      .jw_sm_new_rd_valid(jw_sm_new_rd_valid),
      .sm_jw_new_rd_ready(sm_jw_new_rd_ready),
      .jw_sm_new_rd_row(jw_sm_new_rd_row),
      .sm_jw_new_rd_data_valid(sm_jw_new_rd_data_valid),
      .sm_jw_new_rd_data(sm_jw_new_rd_data),
      .sm_jw_new_rd_state(sm_jw_new_rd_state),
      .pt_retire_cnt(pt_retire_cnt),
      .pt_retire_ppas(pt_retire_ppas),
      .jw_pt_retire_pop_valid(jw_pt_retire_pop_valid),
      .jw_pt_retire_pop_cnt(jw_pt_retire_pop_cnt),
      .jw_aw_valid(jw_aw_valid),
      .ax_jw_aw_ready(ax_jw_aw_ready),
      .jw_aw_addr(jw_aw_addr),
      .jw_aw_len(jw_aw_len),
      .jw_w_valid(jw_w_valid),
      .ax_jw_w_ready(ax_jw_w_ready),
      .jw_w_data(jw_w_data),
      .jw_w_last(jw_w_last),
      .ax_jw_b_valid(ax_jw_b_valid),
      .ax_jw_b_resp(ax_jw_b_resp),
      .cr_jnl_base(cr_jnl_base),
      .jw_rl_durable_valid(jw_rl_durable_valid),
      .jw_rl_durable_slot(jw_rl_durable_slot),
      .jw_cpl_valid(jw_cpl_valid),
      .ca_jw_cpl_ready(ca_jw_cpl_ready),
      .jw_cpl_tag(jw_cpl_tag),
      .jw_cpl_status(jw_cpl_status),
      .jw_ap_valid(jw_ap_valid),
      .jw_ap_type(jw_ap_type),
      .jw_ap_slot(jw_ap_slot),
      .jw_ap_lpn(jw_ap_lpn),
      .jw_ap_count(jw_ap_count),
      .jw_ap_mask(jw_ap_mask),
      .jw_ap_seq(jw_ap_seq),
      .jw_ap_end_off(jw_ap_end_off),
      .jw_ap_gc_src(jw_ap_gc_src),
      .jw_ap_gc_dst(jw_ap_gc_dst),
      .jw_ap_gc_tag(jw_ap_gc_tag),
      .jw_rel_valid(jw_rel_valid),
      .ra_jw_rel_ready(ra_jw_rel_ready),
      .ra_jw_rel_held(ra_jw_rel_held),
      .jw_rel_ppa(jw_rel_ppa),
      .jw_rel_reason(jw_rel_reason),
      .jw_rel_seq(jw_rel_seq),
      .jw_slot_free_valid(jw_slot_free_valid),
      .jw_slot_free_slot(jw_slot_free_slot),
      .jw_row_free_valid(jw_row_free_valid),
      .jw_row_free_row(jw_row_free_row),
      .cr_head_off(cr_head_off),
      .cr_head_seq(cr_head_seq),
      .cr_init(cr_init),
      .rp_init_valid(rp_init_valid),
      .rp_stop_off(rp_stop_off),
      .rp_stop_seq(rp_stop_seq),
      .pw_freeze(pw_freeze),
      .cr_fatal(1'b0),
      .jw_durable_seq(jw_durable_seq),
      .jw_durable_off(jw_durable_off),
      .jw_fatal(jw_fatal),
      .jw_stopped(),
      .jw_idle(jw_idle),
      .jw_summary_done(jw_summary_done),
      .cs_summary_skip(summary_skip),
      .jw_cnt_commit(jw_cnt_commit),
      .jw_cnt_rolled_back(jw_cnt_rolled_back),
      .jw_cpl_pending(jw_cpl_pending),
      .jw_rel_hold(jw_rel_hold),
      .jw_rel_hold_seq(jw_rel_hold_seq),
      .jw_rel_hold_off(jw_rel_hold_off)
  );

endmodule
