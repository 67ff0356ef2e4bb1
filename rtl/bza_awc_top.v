// Bzura-AWC top level

module bza_awc_top (
    clk,
    rst_n,
    desc_valid,
    desc_opcode,
    desc_tag,
    desc_lpn,
    desc_count,
    desc_ready,
    cpl_ready,
    cpl_valid,
    cpl_tag,
    cpl_opcode,
    cpl_status,
    cpl_ppas,
    cpl_mask,
    cpl_last,
    grant_valid,
    grant_ppa,
    grant_ready,
    prog_req_ready,
    prog_req_valid,
    prog_req_ppa,
    prog_req_lpn,
    prog_req_htag,
    prog_req_offset,
    prog_req_tag,
    prog_cpl_valid,
    prog_cpl_tag,
    prog_cpl_ppa,
    prog_cpl_status,
    prog_cpl_ready,
    rel_ready,
    rel_valid,
    rel_ppa,
    rel_reason,
    rel_seq,
    gc_req_valid,
    gc_req_tag,
    gc_req_lpn,
    gc_req_src_ppa,
    gc_req_dst_ppa,
    gc_req_ready,
    gc_rsp_ready,
    gc_rsp_valid,
    gc_rsp_tag,
    gc_rsp_result,
    axi_awready,
    axi_awvalid,
    axi_awid,
    axi_awaddr,
    axi_awlen,
    axi_awsize,
    axi_awburst,
    axi_awlock,
    axi_awcache,
    axi_awprot,
    axi_wready,
    axi_wvalid,
    axi_wdata,
    axi_wstrb,
    axi_wlast,
    axi_bvalid,
    axi_bid,
    axi_bresp,
    axi_bready,
    axi_arready,
    axi_arvalid,
    axi_arid,
    axi_araddr,
    axi_arlen,
    axi_arsize,
    axi_arburst,
    axi_arlock,
    axi_arcache,
    axi_arprot,
    axi_rvalid,
    axi_rid,
    axi_rdata,
    axi_rresp,
    axi_rlast,
    axi_rready,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pprot,
    pready,
    prdata,
    pslverr,
    power_fail_n,
    quiesce_done,
    irq
);

  `include "bza_params.vh"
  `include "bza_defs.vh"

  input wire clk;
  input wire rst_n;


  // Descriptor input
  input wire desc_valid;
  input wire desc_opcode;
  input wire [BZA_HTAG_W-1:0] desc_tag;
  input wire [BZA_LPN_W-1:0] desc_lpn;
  input wire [BZA_COUNT_W-1:0] desc_count;
  output wire desc_ready;

  // Completion output
  input wire cpl_ready;
  output wire cpl_valid;
  output wire [BZA_HTAG_W-1:0] cpl_tag;
  output wire cpl_opcode;
  output wire [2:0] cpl_status;
  output wire [BZA_ROW_BITS-1:0] cpl_ppas;
  output wire [BZA_LANES-1:0] cpl_mask;
  output wire cpl_last;

  // PPA grant
  input wire grant_valid;
  input wire [BZA_PPA_W-1:0] grant_ppa;
  output wire grant_ready;

  // Program request
  input wire prog_req_ready;
  output wire prog_req_valid;
  output wire [BZA_PPA_W-1:0] prog_req_ppa;
  output wire [BZA_LPN_W-1:0] prog_req_lpn;
  output wire [BZA_HTAG_W-1:0] prog_req_htag;
  output wire [BZA_MU_OFF_W-1:0] prog_req_offset;
  output wire [BZA_PTAG_W-1:0] prog_req_tag;

  // Program completion
  input wire prog_cpl_valid;
  input wire [BZA_PTAG_W-1:0] prog_cpl_tag;
  input wire [BZA_PPA_W-1:0] prog_cpl_ppa;
  input wire prog_cpl_status;
  output wire prog_cpl_ready;

  // Release
  input wire rel_ready;
  output wire rel_valid;
  output wire [BZA_PPA_W-1:0] rel_ppa;
  output wire [2:0] rel_reason;
  output wire [BZA_SEQ_W-1:0] rel_seq;

  // GC request
  input wire gc_req_valid;
  input wire [BZA_GC_TAG_W-1:0] gc_req_tag;
  input wire [BZA_LPN_W-1:0] gc_req_lpn;
  input wire [BZA_PPA_W-1:0] gc_req_src_ppa;
  input wire [BZA_PPA_W-1:0] gc_req_dst_ppa;
  output wire gc_req_ready;

  // GC response
  input wire gc_rsp_ready;
  output wire gc_rsp_valid;
  output wire [BZA_GC_TAG_W-1:0] gc_rsp_tag;
  output wire [1:0] gc_rsp_result;

  // AXI4 write address
  input wire axi_awready;
  output wire axi_awvalid;
  output wire [BZA_AXI_ID_W-1:0] axi_awid;
  output wire [BZA_AXI_ADDR_W-1:0] axi_awaddr;
  output wire [BZA_AXI_LEN_W-1:0] axi_awlen;
  output wire [2:0] axi_awsize;
  output wire [1:0] axi_awburst;
  output wire axi_awlock;
  output wire [3:0] axi_awcache;
  output wire [2:0] axi_awprot;

  // AXI4 write data
  input wire axi_wready;
  output wire axi_wvalid;
  output wire [BZA_AXI_DATA_W-1:0] axi_wdata;
  output wire [BZA_AXI_STRB_W-1:0] axi_wstrb;
  output wire axi_wlast;

  // AXI4 write response
  input wire axi_bvalid;
  input wire [BZA_AXI_ID_W-1:0] axi_bid;
  input wire [1:0] axi_bresp;
  output wire axi_bready;

  // AXI4 read address
  input wire axi_arready;
  output wire axi_arvalid;
  output wire [BZA_AXI_ID_W-1:0] axi_arid;
  output wire [BZA_AXI_ADDR_W-1:0] axi_araddr;
  output wire [BZA_AXI_LEN_W-1:0] axi_arlen;
  output wire [2:0] axi_arsize;
  output wire [1:0] axi_arburst;
  output wire axi_arlock;
  output wire [3:0] axi_arcache;
  output wire [2:0] axi_arprot;

  // AXI4 read data
  input wire axi_rvalid;
  input wire [BZA_AXI_ID_W-1:0] axi_rid;
  input wire [BZA_AXI_DATA_W-1:0] axi_rdata;
  input wire [1:0] axi_rresp;
  input wire axi_rlast;
  output wire axi_rready;

  // APB4 slave
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [BZA_APB_ADDR_W-1:0] paddr;
  input wire [BZA_APB_DATA_W-1:0] pwdata;
  input wire [3:0] pstrb;
  input wire [2:0] pprot;
  output wire pready;
  output wire [BZA_APB_DATA_W-1:0] prdata;
  output wire pslverr;

  // Power fail
  input wire power_fail_n;
  output wire quiesce_done;
  output wire irq;

  // Unit interconnect
  wire [BZA_RING_OFF_W-1:0] ap_applied_off;
  wire [BZA_SEQ_W-1:0] ap_applied_seq;
  wire ap_applied_valid;
  wire [BZA_AXI_ADDR_W-1:0] ap_ar_addr;
  wire [BZA_AXI_LEN_W-1:0] ap_ar_len;
  wire [BZA_RTAG_W-1:0] ap_ar_rtag;
  wire ap_ar_valid;
  wire [BZA_AXI_ADDR_W-1:0] ap_aw_addr;
  wire [BZA_AXI_LEN_W-1:0] ap_aw_len;
  wire ap_aw_valid;
  wire ap_cnt_fwd;
  wire ap_cnt_gc_dropped;
  wire ap_cnt_gc_landed;
  wire ap_cnt_reread;
  wire ap_cs_gc_err_ready;
  wire ap_err_axi;
  wire ap_err_gc;
  wire [BZA_GC_TAG_W-1:0] ap_err_gc_tag;
  wire ap_fatal;
  wire ap_stopped;
  wire [1:0] ap_gc_rsp_result;
  wire [BZA_GC_TAG_W-1:0] ap_gc_rsp_tag;
  wire ap_gc_rsp_valid;
  wire ap_idle;
  wire ap_paused;
  wire [BZA_PPA_W-1:0] ap_rel_ppa;
  wire [2:0] ap_rel_reason;
  wire [BZA_SEQ_W-1:0] ap_rel_seq;
  wire ap_rel_valid;
  wire [BZA_CHUNK_W-1:0] ap_rl_chunk;
  wire ap_rl_gc;
  wire [BZA_CHUNK_MUS-1:0] ap_rl_mask;
  wire [BZA_SLOT_W-1:0] ap_rl_slot;
  wire ap_rl_unlock;
  wire ap_rl_valid;
  wire [BZA_WIN_W-1:0] ap_rl_win;
  wire [BZA_ROW_W-1:0] ap_row_free_row;
  wire ap_row_free_valid;
  wire [BZA_SLOT_W-1:0] ap_slot_free_slot;
  wire ap_slot_free_valid;
  wire [BZA_ROW_W-1:0] ap_sm_new_rd_row;
  wire ap_sm_new_rd_valid;
  wire [BZA_ROW_W-1:0] ap_sm_old_rd_row;
  wire ap_sm_old_rd_valid;
  wire [BZA_SLOT_W-1:0] ap_sm_rows_rd_slot;
  wire ap_sm_rows_rd_valid;
  wire [BZA_AXI_DATA_W-1:0] ap_w_data;
  wire ap_w_last;
  wire [BZA_AXI_STRB_W-1:0] ap_w_strb;
  wire ap_w_valid;
  wire ax_ap_ar_ready;
  wire ax_ap_aw_ready;
  wire [1:0] ax_ap_b_resp;
  wire ax_ap_b_valid;
  wire [BZA_AXI_DATA_W-1:0] ax_ap_r_data;
  wire ax_ap_r_last;
  wire [1:0] ax_ap_r_resp;
  wire [BZA_RTAG_W-1:0] ax_ap_r_rtag;
  wire ax_ap_r_valid;
  wire ax_ap_w_ready;
  wire ax_jw_aw_ready;
  wire [1:0] ax_jw_b_resp;
  wire ax_jw_b_valid;
  wire ax_jw_w_ready;
  wire ax_rd_ar_ready;
  wire [4:0] ax_rd_outstanding;
  wire [BZA_AXI_DATA_W-1:0] ax_rd_r_data;
  wire ax_rd_r_last;
  wire [1:0] ax_rd_r_resp;
  wire [BZA_RTAG_W-1:0] ax_rd_r_rtag;
  wire ax_rd_ar_sent;
  wire [BZA_RTAG_W-1:0] ax_rd_ar_sent_rtag;
  wire ax_rd_r_valid;
  wire ax_rp_ar_ready;
  wire ax_rp_aw_ready;
  wire [1:0] ax_rp_b_resp;
  wire ax_rp_b_valid;
  wire [BZA_AXI_DATA_W-1:0] ax_rp_r_data;
  wire ax_rp_r_last;
  wire [1:0] ax_rp_r_resp;
  wire [BZA_RTAG_W-1:0] ax_rp_r_rtag;
  wire ax_rp_r_valid;
  wire ax_rp_w_ready;
  wire ax_wr_err;
  wire [BZA_AXI_ID_W-1:0] ax_wr_err_id;
  wire [4:0] ax_wr_outstanding;
  wire ca_in_cpl_ready;
  wire ca_jw_cpl_ready;
  wire ca_rd_cpl_ready;
  wire cr_apply_pause;
  wire [BZA_DEBOUNCE_W-1:0] cr_debounce;
  wire cr_fatal;
  wire cr_gc_logged;
  wire [BZA_RING_OFF_W-1:0] cr_head_off;
  wire [BZA_SEQ_W-1:0] cr_head_seq;
  wire cr_init;
  wire cr_intake_en;
  wire [BZA_AXI_ADDR_W-1:0] cr_jnl_base;
  wire [BZA_AXI_ADDR_W-1:0] cr_l2p_base;
  wire cr_replay_start;
  wire [BZA_RETRY_W-1:0] cr_retry_limit;
  wire [4:0] cs_backlog;
  wire cs_cnt_ring_stall;
  wire [BZA_GC_TAG_W-1:0] cs_gc_err_tag;
  wire cs_gc_err_valid;
  wire [BZA_LPN_W-1:0] cs_jw_aux;
  wire [BZA_COUNT_W-1:0] cs_jw_count;
  wire [1:0] cs_jw_flags;
  wire [BZA_ROW_BITS-1:0] cs_jw_gc_drop;
  wire [BZA_PPA_W-1:0] cs_jw_gc_dst;
  wire [BZA_PPA_W-1:0] cs_jw_gc_src;
  wire [BZA_GC_TAG_W-1:0] cs_jw_gc_tag;
  wire [BZA_CHUNK_MUS-1:0] cs_jw_info_mask;
  wire [BZA_REC_LEN_W-1:0] cs_jw_len;
  wire [BZA_CHUNK_MUS-1:0] cs_jw_mask;
  wire [BZA_RING_OFF_W-1:0] cs_jw_off;
  wire [3:0] cs_jw_retire_cnt;
  wire [BZA_SEQ_W-1:0] cs_jw_seq;
  wire [BZA_SLOT_W-1:0] cs_jw_slot;
  wire [BZA_SLOTS-1:0] cs_jw_sum_slots;
  wire [BZA_HTAG_W-1:0] cs_jw_tag;
  wire [1:0] cs_jw_type;
  wire cs_jw_valid;
  wire [BZA_SEQ_W-1:0] cs_next_seq;
  wire [3:0] cs_pt_retire_take_cnt;
  wire cs_pt_retire_take_valid;
  wire [BZA_SLOT_W-1:0] cs_pt_rollback_take_slot;
  wire cs_pt_rollback_take_valid;
  wire cs_reserve_ok;
  wire cs_journal_open;
  wire cs_summary_skip;
  wire [BZA_SLOT_W-1:0] cs_rl_seq_slot;
  wire cs_rl_seq_valid;
  wire [BZA_RING_OFF_W-1:0] cs_tail;
  wire [BZA_COUNT_W-1:0] in_alloc_count;
  wire [BZA_LPN_W-1:0] in_alloc_lpn;
  wire [BZA_CHUNK_MUS-1:0] in_alloc_mask;
  wire [BZA_ROWLIST_W-1:0] in_alloc_rows;
  wire [BZA_SLOT_W-1:0] in_alloc_slot;
  wire [BZA_HTAG_W-1:0] in_alloc_tag;
  wire in_alloc_valid;
  wire in_cnt_read;
  wire in_cnt_write;
  wire in_cpl_opcode;
  wire [2:0] in_cpl_status;
  wire [BZA_HTAG_W-1:0] in_cpl_tag;
  wire in_cpl_valid;
  wire in_err_invalid;
  wire [BZA_HTAG_W-1:0] in_err_tag;
  wire [BZA_COUNT_W-1:0] in_rd_count;
  wire [BZA_LPN_W-1:0] in_rd_lpn;
  wire [BZA_HTAG_W-1:0] in_rd_tag;
  wire in_rd_valid;
  wire [BZA_CHUNK_W-1:0] in_rl_chunk;
  wire [BZA_CHUNK_MUS-1:0] in_rl_mask;
  wire [BZA_SLOT_W-1:0] in_rl_slot;
  wire in_rl_valid;
  wire in_row_pop;
  wire [6:0] in_slots_used;
  wire [BZA_COUNT_W-1:0] jw_ap_count;
  wire [BZA_RING_OFF_W-1:0] jw_ap_end_off;
  wire [BZA_PPA_W-1:0] jw_ap_gc_dst;
  wire [BZA_PPA_W-1:0] jw_ap_gc_src;
  wire [BZA_GC_TAG_W-1:0] jw_ap_gc_tag;
  wire [BZA_LPN_W-1:0] jw_ap_lpn;
  wire [BZA_CHUNK_MUS-1:0] jw_ap_mask;
  wire [BZA_SEQ_W-1:0] jw_ap_seq;
  wire [BZA_SLOT_W-1:0] jw_ap_slot;
  wire [1:0] jw_ap_type;
  wire jw_ap_valid;
  wire [BZA_AXI_ADDR_W-1:0] jw_aw_addr;
  wire [BZA_AXI_LEN_W-1:0] jw_aw_len;
  wire jw_aw_valid;
  wire jw_cnt_commit;
  wire jw_cnt_rolled_back;
  wire [6:0] jw_cpl_pending;
  wire [2:0] jw_cpl_status;
  wire [BZA_HTAG_W-1:0] jw_cpl_tag;
  wire jw_cpl_valid;
  wire [BZA_SLOT_W-1:0] jw_cs_info_rd_slot;
  wire jw_cs_info_rd_valid;
  wire jw_cs_ready;
  wire [BZA_RING_OFF_W-1:0] jw_durable_off;
  wire [BZA_SEQ_W-1:0] jw_durable_seq;
  wire jw_fatal;
  wire jw_stopped;
  wire jw_idle;
  wire [3:0] jw_pt_retire_pop_cnt;
  wire jw_pt_retire_pop_valid;
  wire jw_rel_hold;
  wire [BZA_RING_OFF_W-1:0] jw_rel_hold_off;
  wire [BZA_SEQ_W-1:0] jw_rel_hold_seq;
  wire [BZA_PPA_W-1:0] jw_rel_ppa;
  wire [2:0] jw_rel_reason;
  wire [BZA_SEQ_W-1:0] jw_rel_seq;
  wire jw_rel_valid;
  wire [BZA_SLOT_W-1:0] jw_rl_durable_slot;
  wire jw_rl_durable_valid;
  wire [BZA_ROW_W-1:0] jw_row_free_row;
  wire jw_row_free_valid;
  wire [BZA_SLOT_W-1:0] jw_slot_free_slot;
  wire jw_slot_free_valid;
  wire [BZA_ROW_W-1:0] jw_sm_new_rd_row;
  wire jw_sm_new_rd_valid;
  wire [BZA_SLOT_W-1:0] jw_sm_rows_rd_slot;
  wire jw_sm_rows_rd_valid;
  wire jw_summary_done;
  wire [BZA_AXI_DATA_W-1:0] jw_w_data;
  wire jw_w_last;
  wire jw_w_valid;
  wire pt_cnt_abort;
  wire pt_cnt_prog_fail;
  wire pt_cnt_retire;
  wire pt_err_tag;
  wire [BZA_PTAG_W-1:0] pt_err_tag_value;
  wire pt_job_ready;
  wire [3:0] pt_retire_cnt;
  wire [255:0] pt_retire_ppas;
  wire [BZA_SLOT_W-1:0] pt_rl_abort_slot;
  wire pt_rl_abort_valid;
  wire [BZA_SLOT_W-1:0] pt_rl_done_slot;
  wire pt_rl_done_valid;
  wire [BZA_SLOTS-1:0] pt_rollback_vec;
  wire pt_sm_cpl_pass;
  wire [BZA_PTAG_W-1:0] pt_sm_cpl_tag;
  wire pt_sm_cpl_valid;
  wire [BZA_PTAG_W-1:0] pt_sm_lookup_tag;
  wire pt_sm_lookup_valid;
  wire [1:0] pt_sm_new_wr_lane;
  wire [BZA_PPA_W-1:0] pt_sm_new_wr_ppa;
  wire [BZA_ROW_W-1:0] pt_sm_new_wr_row;
  wire pt_sm_new_wr_valid;
  wire pw_cnt_glitch;
  wire pw_freeze;
  wire pw_taken;
  wire ra_ap_rel_held;
  wire ra_ap_rel_ready;
  wire ra_jw_rel_held;
  wire ra_jw_rel_ready;
  wire ra_rp_rel_held;
  wire ra_rp_rel_ready;
  wire [BZA_AXI_ADDR_W-1:0] rd_ar_addr;
  wire [BZA_AXI_LEN_W-1:0] rd_ar_len;
  wire [BZA_RTAG_W-1:0] rd_ar_rtag;
  wire rd_ar_valid;
  wire rd_cpl_last;
  wire [BZA_LANES-1:0] rd_cpl_mask;
  wire [BZA_ROW_BITS-1:0] rd_cpl_ppas;
  wire [2:0] rd_cpl_status;
  wire [BZA_HTAG_W-1:0] rd_cpl_tag;
  wire rd_cpl_valid;
  wire rd_err_axi;
  wire [BZA_HTAG_W-1:0] rd_err_tag;
  wire rd_fatal;
  wire rd_stopped;
  wire rd_in_ready;
  wire rd_pf_ready;
  wire [BZA_CHUNK_W-1:0] rd_rl_chunk;
  wire rd_rl_class;
  wire [BZA_RLOCK_W-1:0] rd_rl_lock;
  wire [BZA_CHUNK_MUS-1:0] rd_rl_mask;
  wire [BZA_SLOT_W-1:0] rd_rl_slot;
  wire rd_rl_unlock;
  wire rd_rl_valid;
  wire [BZA_ROW_BITS-1:0] rd_sm_old_wr_data;
  wire [BZA_ROW_W-1:0] rd_sm_old_wr_row;
  wire rd_sm_old_wr_valid;
  wire rl_ap_ready;
  wire rl_ap_rsp_grant;
  wire [BZA_CHUNK_MUS-1:0] rl_ap_rsp_stale;
  wire rl_ap_rsp_valid;
  wire [BZA_WIN_W-1:0] rl_ap_rsp_win;
  wire rl_in_ready;
  wire [BZA_SLOTS-1:0] rl_pf_vec;
  wire rl_rd_ready;
  wire rl_rd_rsp_grant;
  wire [BZA_RLOCK_W-1:0] rl_rd_rsp_lock;
  wire rl_rd_rsp_valid;
  wire [BZA_SLOTS-1:0] rl_ready_vec;
  wire [BZA_AXI_ADDR_W-1:0] rp_ar_addr;
  wire [BZA_AXI_LEN_W-1:0] rp_ar_len;
  wire [BZA_RTAG_W-1:0] rp_ar_rtag;
  wire rp_ar_valid;
  wire [BZA_AXI_ADDR_W-1:0] rp_aw_addr;
  wire [BZA_AXI_LEN_W-1:0] rp_aw_len;
  wire rp_aw_valid;
  wire rp_busy;
  wire rp_cnt_replayed;
  wire rp_done;
  wire rp_err_axi;
  wire rp_fatal;
  wire rp_init_valid;
  wire rp_quiesced;
  wire [BZA_PPA_W-1:0] rp_rel_ppa;
  wire [2:0] rp_rel_reason;
  wire [BZA_SEQ_W-1:0] rp_rel_seq;
  wire rp_rel_valid;
  wire [BZA_RING_OFF_W-1:0] rp_stop_off;
  wire [3:0] rp_stop_reason;
  wire [BZA_SEQ_W-1:0] rp_stop_seq;
  wire rp_stop_valid;
  wire [BZA_AXI_DATA_W-1:0] rp_w_data;
  wire rp_w_last;
  wire [BZA_AXI_STRB_W-1:0] rp_w_strb;
  wire rp_w_valid;
  wire [BZA_ROW_BITS-1:0] sm_ap_new_rd_data;
  wire sm_ap_new_rd_data_valid;
  wire sm_ap_new_rd_ready;
  wire [BZA_ROW_BITS-1:0] sm_ap_old_rd_data;
  wire sm_ap_old_rd_data_valid;
  wire [BZA_ROWLIST_W-1:0] sm_ap_rows;
  wire sm_err_dfree;
  wire [BZA_ROW_W-1:0] sm_err_dfree_row;
  wire [BZA_ROW_BITS-1:0] sm_jw_new_rd_data;
  wire sm_jw_new_rd_data_valid;
  wire sm_jw_new_rd_ready;
  wire [2*BZA_LANES-1:0] sm_jw_new_rd_state;
  wire [BZA_ROWLIST_W-1:0] sm_jw_rows;
  wire [1:0] sm_pt_lookup_state;
  wire sm_row_avail;
  wire [BZA_ROW_W-1:0] sm_row_head;
  wire [BZA_ROWCNT_W-1:0] sm_rows_free;

  // GC response
  assign gc_rsp_valid = ap_gc_rsp_valid;
  assign gc_rsp_tag = ap_gc_rsp_tag;
  assign gc_rsp_result = ap_gc_rsp_result;

  // Intake
  bza_intake u_intake (
      .clk(clk),
      .rst_n(rst_n),
      .desc_valid(desc_valid),
      .desc_ready(desc_ready),
      .desc_opcode(desc_opcode),
      .desc_tag(desc_tag),
      .desc_lpn(desc_lpn),
      .desc_count(desc_count),
      .cr_intake_en(cr_intake_en),
      .cr_fatal(cr_fatal),
      .pw_freeze(pw_freeze),
      .cs_reserve_ok(cs_reserve_ok),
      .cs_journal_open(cs_journal_open),
      .jw_cpl_pending(jw_cpl_pending),
      .in_cpl_valid(in_cpl_valid),
      .ca_in_cpl_ready(ca_in_cpl_ready),
      .in_cpl_tag(in_cpl_tag),
      .in_cpl_opcode(in_cpl_opcode),
      .in_cpl_status(in_cpl_status),
      .ap_slot_free_valid(ap_slot_free_valid),
      .ap_slot_free_slot(ap_slot_free_slot),
      .jw_slot_free_valid(jw_slot_free_valid),
      .jw_slot_free_slot(jw_slot_free_slot),
      .sm_row_avail(sm_row_avail),
      .sm_row_head(sm_row_head),
      .sm_rows_free(sm_rows_free),
      .in_row_pop(in_row_pop),
      .in_rl_valid(in_rl_valid),
      .rl_in_ready(rl_in_ready),
      .in_rl_slot(in_rl_slot),
      .in_rl_chunk(in_rl_chunk),
      .in_rl_mask(in_rl_mask),
      .pt_job_ready(pt_job_ready),
      .rd_pf_ready(rd_pf_ready),
      .in_alloc_valid(in_alloc_valid),
      .in_alloc_slot(in_alloc_slot),
      .in_alloc_lpn(in_alloc_lpn),
      .in_alloc_count(in_alloc_count),
      .in_alloc_mask(in_alloc_mask),
      .in_alloc_tag(in_alloc_tag),
      .in_alloc_rows(in_alloc_rows),
      .in_rd_valid(in_rd_valid),
      .rd_in_ready(rd_in_ready),
      .in_rd_tag(in_rd_tag),
      .in_rd_lpn(in_rd_lpn),
      .in_rd_count(in_rd_count),
      .in_slots_used(in_slots_used),
      .in_cnt_write(in_cnt_write),
      .in_cnt_read(in_cnt_read),
      .in_err_invalid(in_err_invalid),
      .in_err_tag(in_err_tag)
  );

  // Range lock
  bza_range_lock u_range_lock (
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

  // Shadow map
  bza_shadow_map u_shadow_map (
      .clk(clk),
      .rst_n(rst_n),
      .sm_row_avail(sm_row_avail),
      .sm_row_head(sm_row_head),
      .in_row_pop(in_row_pop),
      .ap_row_free_valid(ap_row_free_valid),
      .ap_row_free_row(ap_row_free_row),
      .jw_row_free_valid(jw_row_free_valid),
      .jw_row_free_row(jw_row_free_row),
      .sm_err_dfree(sm_err_dfree),
      .sm_err_dfree_row(sm_err_dfree_row),
      .sm_rows_free(sm_rows_free),
      .in_alloc_valid(in_alloc_valid),
      .in_alloc_slot(in_alloc_slot),
      .in_alloc_rows(in_alloc_rows),
      .jw_sm_rows_rd_valid(jw_sm_rows_rd_valid),
      .jw_sm_rows_rd_slot(jw_sm_rows_rd_slot),
      .sm_jw_rows(sm_jw_rows),
      .ap_sm_rows_rd_valid(ap_sm_rows_rd_valid),
      .ap_sm_rows_rd_slot(ap_sm_rows_rd_slot),
      .sm_ap_rows(sm_ap_rows),
      .pt_sm_new_wr_valid(pt_sm_new_wr_valid),
      .pt_sm_new_wr_row(pt_sm_new_wr_row),
      .pt_sm_new_wr_lane(pt_sm_new_wr_lane),
      .pt_sm_new_wr_ppa(pt_sm_new_wr_ppa),
      .jw_sm_new_rd_valid(jw_sm_new_rd_valid),
      .sm_jw_new_rd_ready(sm_jw_new_rd_ready),
      .jw_sm_new_rd_row(jw_sm_new_rd_row),
      .sm_jw_new_rd_data_valid(sm_jw_new_rd_data_valid),
      .sm_jw_new_rd_data(sm_jw_new_rd_data),
      .sm_jw_new_rd_state(sm_jw_new_rd_state),
      .ap_sm_new_rd_valid(ap_sm_new_rd_valid),
      .sm_ap_new_rd_ready(sm_ap_new_rd_ready),
      .ap_sm_new_rd_row(ap_sm_new_rd_row),
      .sm_ap_new_rd_data_valid(sm_ap_new_rd_data_valid),
      .sm_ap_new_rd_data(sm_ap_new_rd_data),
      .rd_sm_old_wr_valid(rd_sm_old_wr_valid),
      .rd_sm_old_wr_row(rd_sm_old_wr_row),
      .rd_sm_old_wr_data(rd_sm_old_wr_data),
      .ap_sm_old_rd_valid(ap_sm_old_rd_valid),
      .ap_sm_old_rd_row(ap_sm_old_rd_row),
      .sm_ap_old_rd_data_valid(sm_ap_old_rd_data_valid),
      .sm_ap_old_rd_data(sm_ap_old_rd_data),
      .pt_sm_lookup_valid(pt_sm_lookup_valid),
      .pt_sm_lookup_tag(pt_sm_lookup_tag),
      .sm_pt_lookup_state(sm_pt_lookup_state),
      .pt_sm_cpl_valid(pt_sm_cpl_valid),
      .pt_sm_cpl_tag(pt_sm_cpl_tag),
      .pt_sm_cpl_pass(pt_sm_cpl_pass)
  );

  // Prog tracker
  bza_prog_tracker u_prog_tracker (
      .clk(clk),
      .rst_n(rst_n),
      .in_alloc_valid(in_alloc_valid),
      .in_alloc_slot(in_alloc_slot),
      .in_alloc_lpn(in_alloc_lpn),
      .in_alloc_count(in_alloc_count),
      .in_alloc_tag(in_alloc_tag),
      .in_alloc_rows(in_alloc_rows),
      .pt_job_ready(pt_job_ready),
      .grant_valid(grant_valid),
      .grant_ready(grant_ready),
      .grant_ppa(grant_ppa),
      .prog_req_valid(prog_req_valid),
      .prog_req_ready(prog_req_ready),
      .prog_req_ppa(prog_req_ppa),
      .prog_req_lpn(prog_req_lpn),
      .prog_req_htag(prog_req_htag),
      .prog_req_offset(prog_req_offset),
      .prog_req_tag(prog_req_tag),
      .prog_cpl_valid(prog_cpl_valid),
      .prog_cpl_ready(prog_cpl_ready),
      .prog_cpl_tag(prog_cpl_tag),
      .prog_cpl_ppa(prog_cpl_ppa),
      .prog_cpl_status(prog_cpl_status),
      .pt_sm_new_wr_valid(pt_sm_new_wr_valid),
      .pt_sm_new_wr_row(pt_sm_new_wr_row),
      .pt_sm_new_wr_lane(pt_sm_new_wr_lane),
      .pt_sm_new_wr_ppa(pt_sm_new_wr_ppa),
      .pt_sm_lookup_valid(pt_sm_lookup_valid),
      .pt_sm_lookup_tag(pt_sm_lookup_tag),
      .sm_pt_lookup_state(sm_pt_lookup_state),
      .pt_sm_cpl_valid(pt_sm_cpl_valid),
      .pt_sm_cpl_tag(pt_sm_cpl_tag),
      .pt_sm_cpl_pass(pt_sm_cpl_pass),
      .pt_rl_done_valid(pt_rl_done_valid),
      .pt_rl_done_slot(pt_rl_done_slot),
      .pt_rl_abort_valid(pt_rl_abort_valid),
      .pt_rl_abort_slot(pt_rl_abort_slot),
      .pw_freeze(pw_freeze),
      .cr_retry_limit(cr_retry_limit),
      .pt_retire_cnt(pt_retire_cnt),
      .pt_retire_ppas(pt_retire_ppas),
      .cs_pt_retire_take_valid(cs_pt_retire_take_valid),
      .cs_pt_retire_take_cnt(cs_pt_retire_take_cnt),
      .jw_pt_retire_pop_valid(jw_pt_retire_pop_valid),
      .jw_pt_retire_pop_cnt(jw_pt_retire_pop_cnt),
      .pt_rollback_vec(pt_rollback_vec),
      .cs_pt_rollback_take_valid(cs_pt_rollback_take_valid),
      .cs_pt_rollback_take_slot(cs_pt_rollback_take_slot),
      .pt_err_tag(pt_err_tag),
      .pt_err_tag_value(pt_err_tag_value),
      .pt_cnt_prog_fail(pt_cnt_prog_fail),
      .pt_cnt_retire(pt_cnt_retire),
      .pt_cnt_abort(pt_cnt_abort)
  );

  // Commit seq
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
      .rl_pf_vec(rl_pf_vec),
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
      .rp_busy(rp_busy),
      .cr_fatal(cr_fatal),
      .ap_applied_valid(ap_applied_valid),
      .pw_freeze(pw_freeze),
      .jw_idle(jw_idle),
      .jw_fatal(jw_fatal),
      .cs_tail(cs_tail),
      .cs_next_seq(cs_next_seq),
      .cs_backlog(cs_backlog),
      .cs_cnt_ring_stall(cs_cnt_ring_stall),
      .cs_reserve_ok(cs_reserve_ok),
      .cs_journal_open(cs_journal_open),
      .cs_summary_skip(cs_summary_skip),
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

  // Journal wr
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
      .cr_fatal(cr_fatal),
      .jw_durable_seq(jw_durable_seq),
      .jw_durable_off(jw_durable_off),
      .jw_fatal(jw_fatal),
      .jw_stopped(jw_stopped),
      .jw_idle(jw_idle),
      .jw_summary_done(jw_summary_done),
      .cs_summary_skip(cs_summary_skip),
      .jw_cnt_commit(jw_cnt_commit),
      .jw_cnt_rolled_back(jw_cnt_rolled_back),
      .jw_cpl_pending(jw_cpl_pending),
      .jw_rel_hold(jw_rel_hold),
      .jw_rel_hold_seq(jw_rel_hold_seq),
      .jw_rel_hold_off(jw_rel_hold_off)
  );

  // Apply
  bza_apply u_apply (
      .clk(clk),
      .rst_n(rst_n),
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
      .ap_sm_rows_rd_valid(ap_sm_rows_rd_valid),
      .ap_sm_rows_rd_slot(ap_sm_rows_rd_slot),
      .sm_ap_rows(sm_ap_rows),
      .ap_sm_new_rd_valid(ap_sm_new_rd_valid),
      .sm_ap_new_rd_ready(sm_ap_new_rd_ready),
      .ap_sm_new_rd_row(ap_sm_new_rd_row),
      .sm_ap_new_rd_data(sm_ap_new_rd_data),
      .ap_sm_old_rd_valid(ap_sm_old_rd_valid),
      .ap_sm_old_rd_row(ap_sm_old_rd_row),
      .sm_ap_old_rd_data(sm_ap_old_rd_data),
      .ap_row_free_valid(ap_row_free_valid),
      .ap_row_free_row(ap_row_free_row),
      .ap_aw_valid(ap_aw_valid),
      .ax_ap_aw_ready(ax_ap_aw_ready),
      .ap_aw_addr(ap_aw_addr),
      .ap_aw_len(ap_aw_len),
      .ap_w_valid(ap_w_valid),
      .ax_ap_w_ready(ax_ap_w_ready),
      .ap_w_data(ap_w_data),
      .ap_w_strb(ap_w_strb),
      .ap_w_last(ap_w_last),
      .ax_ap_b_valid(ax_ap_b_valid),
      .ax_ap_b_resp(ax_ap_b_resp),
      .ap_ar_valid(ap_ar_valid),
      .ax_ap_ar_ready(ax_ap_ar_ready),
      .ap_ar_addr(ap_ar_addr),
      .ap_ar_len(ap_ar_len),
      .ap_ar_rtag(ap_ar_rtag),
      .ax_ap_r_valid(ax_ap_r_valid),
      .ax_ap_r_data(ax_ap_r_data),
      .ax_ap_r_resp(ax_ap_r_resp),
      .ax_ap_r_last(ax_ap_r_last),
      .ap_rel_valid(ap_rel_valid),
      .ra_ap_rel_ready(ra_ap_rel_ready),
      .ra_ap_rel_held(ra_ap_rel_held),
      .ap_rel_ppa(ap_rel_ppa),
      .ap_rel_reason(ap_rel_reason),
      .ap_rel_seq(ap_rel_seq),
      .ap_gc_rsp_valid(ap_gc_rsp_valid),
      .gc_rsp_ready(gc_rsp_ready),
      .ap_gc_rsp_tag(ap_gc_rsp_tag),
      .ap_gc_rsp_result(ap_gc_rsp_result),
      .cs_gc_err_valid(cs_gc_err_valid),
      .ap_cs_gc_err_ready(ap_cs_gc_err_ready),
      .cs_gc_err_tag(cs_gc_err_tag),
      .ap_err_gc(ap_err_gc),
      .ap_err_gc_tag(ap_err_gc_tag),
      .cr_gc_logged(cr_gc_logged),
      .ap_slot_free_valid(ap_slot_free_valid),
      .ap_slot_free_slot(ap_slot_free_slot),
      .ap_applied_valid(ap_applied_valid),
      .ap_applied_seq(ap_applied_seq),
      .ap_applied_off(ap_applied_off),
      .cr_l2p_base(cr_l2p_base),
      .cr_apply_pause(cr_apply_pause),
      .pw_freeze(pw_freeze),
      .cr_fatal(cr_fatal),
      .ap_paused(ap_paused),
      .ap_idle(ap_idle),
      .ap_fatal(ap_fatal),
      .ap_stopped(ap_stopped),
      .ap_err_axi(ap_err_axi),
      .ap_cnt_fwd(ap_cnt_fwd),
      .ap_cnt_reread(ap_cnt_reread),
      .ap_cnt_gc_landed(ap_cnt_gc_landed),
      .ap_cnt_gc_dropped(ap_cnt_gc_dropped),
      .sm_ap_new_rd_data_valid(sm_ap_new_rd_data_valid),
      .sm_ap_old_rd_data_valid(sm_ap_old_rd_data_valid),
      .ax_ap_r_rtag(ax_ap_r_rtag)
  );

  // L2p read
  bza_l2p_read u_l2p_read (
      .clk(clk),
      .rst_n(rst_n),
      .in_rd_valid(in_rd_valid),
      .rd_in_ready(rd_in_ready),
      .in_rd_tag(in_rd_tag),
      .in_rd_lpn(in_rd_lpn),
      .in_rd_count(in_rd_count),
      .in_alloc_valid(in_alloc_valid),
      .in_alloc_slot(in_alloc_slot),
      .in_alloc_lpn(in_alloc_lpn),
      .in_alloc_count(in_alloc_count),
      .in_alloc_rows(in_alloc_rows),
      .rd_pf_ready(rd_pf_ready),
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
      .rd_ar_valid(rd_ar_valid),
      .ax_rd_ar_ready(ax_rd_ar_ready),
      .rd_ar_addr(rd_ar_addr),
      .rd_ar_len(rd_ar_len),
      .rd_ar_rtag(rd_ar_rtag),
      .ax_rd_r_valid(ax_rd_r_valid),
      .ax_rd_r_data(ax_rd_r_data),
      .ax_rd_r_resp(ax_rd_r_resp),
      .ax_rd_r_last(ax_rd_r_last),
      .ax_rd_r_rtag(ax_rd_r_rtag),
      .ax_rd_ar_sent(ax_rd_ar_sent),
      .ax_rd_ar_sent_rtag(ax_rd_ar_sent_rtag),
      .rd_sm_old_wr_valid(rd_sm_old_wr_valid),
      .rd_sm_old_wr_row(rd_sm_old_wr_row),
      .rd_sm_old_wr_data(rd_sm_old_wr_data),
      .rd_cpl_valid(rd_cpl_valid),
      .ca_rd_cpl_ready(ca_rd_cpl_ready),
      .rd_cpl_tag(rd_cpl_tag),
      .rd_cpl_status(rd_cpl_status),
      .rd_cpl_ppas(rd_cpl_ppas),
      .rd_cpl_mask(rd_cpl_mask),
      .rd_cpl_last(rd_cpl_last),
      .cr_l2p_base(cr_l2p_base),
      .pw_freeze(pw_freeze),
      .cr_fatal(cr_fatal),
      .rd_err_axi(rd_err_axi),
      .rd_fatal(rd_fatal),
      .rd_stopped(rd_stopped),
      .rd_err_tag(rd_err_tag)
  );

  // Axi port
  bza_axi_port u_axi_port (
      .clk(clk),
      .rst_n(rst_n),
      .rd_ar_valid(rd_ar_valid),
      .ax_rd_ar_ready(ax_rd_ar_ready),
      .rd_ar_addr(rd_ar_addr),
      .rd_ar_len(rd_ar_len),
      .rd_ar_rtag(rd_ar_rtag),
      .ax_rd_r_valid(ax_rd_r_valid),
      .ax_rd_r_data(ax_rd_r_data),
      .ax_rd_r_resp(ax_rd_r_resp),
      .ax_rd_r_last(ax_rd_r_last),
      .ax_rd_r_rtag(ax_rd_r_rtag),
      .ax_rd_ar_sent(ax_rd_ar_sent),
      .ax_rd_ar_sent_rtag(ax_rd_ar_sent_rtag),
      .ap_ar_valid(ap_ar_valid),
      .ax_ap_ar_ready(ax_ap_ar_ready),
      .ap_ar_addr(ap_ar_addr),
      .ap_ar_len(ap_ar_len),
      .ap_ar_rtag(ap_ar_rtag),
      .ax_ap_r_valid(ax_ap_r_valid),
      .ax_ap_r_data(ax_ap_r_data),
      .ax_ap_r_resp(ax_ap_r_resp),
      .ax_ap_r_last(ax_ap_r_last),
      .ax_ap_r_rtag(ax_ap_r_rtag),
      .rp_ar_valid(rp_ar_valid),
      .ax_rp_ar_ready(ax_rp_ar_ready),
      .rp_ar_addr(rp_ar_addr),
      .rp_ar_len(rp_ar_len),
      .rp_ar_rtag(rp_ar_rtag),
      .ax_rp_r_valid(ax_rp_r_valid),
      .ax_rp_r_data(ax_rp_r_data),
      .ax_rp_r_resp(ax_rp_r_resp),
      .ax_rp_r_last(ax_rp_r_last),
      .ax_rp_r_rtag(ax_rp_r_rtag),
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
      .ap_aw_valid(ap_aw_valid),
      .ax_ap_aw_ready(ax_ap_aw_ready),
      .ap_aw_addr(ap_aw_addr),
      .ap_aw_len(ap_aw_len),
      .ap_w_valid(ap_w_valid),
      .ax_ap_w_ready(ax_ap_w_ready),
      .ap_w_data(ap_w_data),
      .ap_w_strb(ap_w_strb),
      .ap_w_last(ap_w_last),
      .ax_ap_b_valid(ax_ap_b_valid),
      .ax_ap_b_resp(ax_ap_b_resp),
      .rp_aw_valid(rp_aw_valid),
      .ax_rp_aw_ready(ax_rp_aw_ready),
      .rp_aw_addr(rp_aw_addr),
      .rp_aw_len(rp_aw_len),
      .rp_w_valid(rp_w_valid),
      .ax_rp_w_ready(ax_rp_w_ready),
      .rp_w_data(rp_w_data),
      .rp_w_strb(rp_w_strb),
      .rp_w_last(rp_w_last),
      .ax_rp_b_valid(ax_rp_b_valid),
      .ax_rp_b_resp(ax_rp_b_resp),
      .axi_awvalid(axi_awvalid),
      .axi_awready(axi_awready),
      .axi_awid(axi_awid),
      .axi_awaddr(axi_awaddr),
      .axi_awlen(axi_awlen),
      .axi_awsize(axi_awsize),
      .axi_awburst(axi_awburst),
      .axi_awlock(axi_awlock),
      .axi_awcache(axi_awcache),
      .axi_awprot(axi_awprot),
      .axi_wvalid(axi_wvalid),
      .axi_wready(axi_wready),
      .axi_wdata(axi_wdata),
      .axi_wstrb(axi_wstrb),
      .axi_wlast(axi_wlast),
      .axi_bvalid(axi_bvalid),
      .axi_bready(axi_bready),
      .axi_bid(axi_bid),
      .axi_bresp(axi_bresp),
      .axi_arvalid(axi_arvalid),
      .axi_arready(axi_arready),
      .axi_arid(axi_arid),
      .axi_araddr(axi_araddr),
      .axi_arlen(axi_arlen),
      .axi_arsize(axi_arsize),
      .axi_arburst(axi_arburst),
      .axi_arlock(axi_arlock),
      .axi_arcache(axi_arcache),
      .axi_arprot(axi_arprot),
      .axi_rvalid(axi_rvalid),
      .axi_rready(axi_rready),
      .axi_rid(axi_rid),
      .axi_rdata(axi_rdata),
      .axi_rresp(axi_rresp),
      .axi_rlast(axi_rlast),
      .ax_wr_err(ax_wr_err),
      .ax_wr_err_id(ax_wr_err_id),
      .ax_rd_outstanding(ax_rd_outstanding),
      .ax_wr_outstanding(ax_wr_outstanding)
  );

  // Cpl arb
  bza_cpl_arb u_cpl_arb (
      .clk(clk),
      .rst_n(rst_n),
      .in_cpl_valid(in_cpl_valid),
      .ca_in_cpl_ready(ca_in_cpl_ready),
      .in_cpl_tag(in_cpl_tag),
      .in_cpl_opcode(in_cpl_opcode),
      .in_cpl_status(in_cpl_status),
      .rd_cpl_valid(rd_cpl_valid),
      .ca_rd_cpl_ready(ca_rd_cpl_ready),
      .rd_cpl_tag(rd_cpl_tag),
      .rd_cpl_status(rd_cpl_status),
      .rd_cpl_ppas(rd_cpl_ppas),
      .rd_cpl_mask(rd_cpl_mask),
      .rd_cpl_last(rd_cpl_last),
      .jw_cpl_valid(jw_cpl_valid),
      .ca_jw_cpl_ready(ca_jw_cpl_ready),
      .jw_cpl_tag(jw_cpl_tag),
      .jw_cpl_status(jw_cpl_status),
      .cpl_valid(cpl_valid),
      .cpl_ready(cpl_ready),
      .cpl_tag(cpl_tag),
      .cpl_opcode(cpl_opcode),
      .cpl_status(cpl_status),
      .cpl_ppas(cpl_ppas),
      .cpl_mask(cpl_mask),
      .cpl_last(cpl_last)
  );

  // Rel arb
  bza_rel_arb u_rel_arb (
      .clk(clk),
      .rst_n(rst_n),
      .ap_rel_valid(ap_rel_valid),
      .ra_ap_rel_ready(ra_ap_rel_ready),
      .ap_rel_ppa(ap_rel_ppa),
      .ap_rel_reason(ap_rel_reason),
      .ap_rel_seq(ap_rel_seq),
      .ra_ap_rel_held(ra_ap_rel_held),
      .jw_rel_valid(jw_rel_valid),
      .ra_jw_rel_ready(ra_jw_rel_ready),
      .jw_rel_ppa(jw_rel_ppa),
      .jw_rel_reason(jw_rel_reason),
      .jw_rel_seq(jw_rel_seq),
      .ra_jw_rel_held(ra_jw_rel_held),
      .rp_rel_valid(rp_rel_valid),
      .ra_rp_rel_ready(ra_rp_rel_ready),
      .rp_rel_ppa(rp_rel_ppa),
      .rp_rel_reason(rp_rel_reason),
      .rp_rel_seq(rp_rel_seq),
      .ra_rp_rel_held(ra_rp_rel_held),
      .rel_valid(rel_valid),
      .rel_ready(rel_ready),
      .rel_ppa(rel_ppa),
      .rel_reason(rel_reason),
      .rel_seq(rel_seq)
  );

  // Pwr ctl
  bza_pwr_ctl u_pwr_ctl (
      .clk(clk),
      .rst_n(rst_n),
      .power_fail_n(power_fail_n),
      .cr_debounce(cr_debounce),
      .jw_summary_done(jw_summary_done),
      .jw_idle(jw_idle),
      .jw_stopped(jw_stopped),
      .ap_idle(ap_idle),
      .ap_stopped(ap_stopped),
      .rd_stopped(rd_stopped),
      .rp_busy(rp_busy),
      .rp_quiesced(rp_quiesced),
      .ax_rd_outstanding(ax_rd_outstanding),
      .ax_wr_outstanding(ax_wr_outstanding),
      .pw_taken(pw_taken),
      .pw_freeze(pw_freeze),
      .pw_cnt_glitch(pw_cnt_glitch),
      .quiesce_done(quiesce_done)
  );

  // Csr
  bza_csr u_csr (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .pready(pready),
      .prdata(prdata),
      .pslverr(pslverr),
      .irq(irq),
      .cr_intake_en(cr_intake_en),
      .cr_apply_pause(cr_apply_pause),
      .cr_init(cr_init),
      .cr_replay_start(cr_replay_start),
      .cr_fatal(cr_fatal),
      .cr_l2p_base(cr_l2p_base),
      .cr_jnl_base(cr_jnl_base),
      .cr_head_off(cr_head_off),
      .cr_head_seq(cr_head_seq),
      .cr_retry_limit(cr_retry_limit),
      .cr_debounce(cr_debounce),
      .cr_gc_logged(cr_gc_logged),
      .cs_tail(cs_tail),
      .cs_next_seq(cs_next_seq),
      .cs_backlog(cs_backlog),
      .jw_durable_seq(jw_durable_seq),
      .jw_durable_off(jw_durable_off),
      .ap_applied_valid(ap_applied_valid),
      .ap_applied_seq(ap_applied_seq),
      .ap_applied_off(ap_applied_off),
      .jw_rel_hold(jw_rel_hold),
      .jw_rel_hold_seq(jw_rel_hold_seq),
      .jw_rel_hold_off(jw_rel_hold_off),
      .ap_idle(ap_idle),
      .jw_idle(jw_idle),
      .cs_reserve_ok(cs_reserve_ok),
      .cs_journal_open(cs_journal_open),
      .ap_paused(ap_paused),
      .in_slots_used(in_slots_used),
      .sm_rows_free(sm_rows_free),
      .pw_taken(pw_taken),
      .quiesce_done(quiesce_done),
      .ax_rd_outstanding(ax_rd_outstanding),
      .ax_wr_outstanding(ax_wr_outstanding),
      .ax_wr_err(ax_wr_err),
      .ax_wr_err_id(ax_wr_err_id),
      .jw_fatal(jw_fatal),
      .in_cnt_write(in_cnt_write),
      .in_cnt_read(in_cnt_read),
      .in_err_invalid(in_err_invalid),
      .in_err_tag(in_err_tag),
      .jw_cnt_commit(jw_cnt_commit),
      .pt_cnt_prog_fail(pt_cnt_prog_fail),
      .pt_cnt_retire(pt_cnt_retire),
      .pt_cnt_abort(pt_cnt_abort),
      .pt_err_tag(pt_err_tag),
      .pt_err_tag_value(pt_err_tag_value),
      .sm_err_dfree(sm_err_dfree),
      .sm_err_dfree_row(sm_err_dfree_row),
      .rd_err_axi(rd_err_axi),
      .rd_err_tag(rd_err_tag),
      .ap_cnt_fwd(ap_cnt_fwd),
      .ap_cnt_reread(ap_cnt_reread),
      .cs_cnt_ring_stall(cs_cnt_ring_stall),
      .pw_cnt_glitch(pw_cnt_glitch),
      .ap_cnt_gc_landed(ap_cnt_gc_landed),
      .ap_cnt_gc_dropped(ap_cnt_gc_dropped),
      .jw_cnt_rolled_back(jw_cnt_rolled_back),
      .ap_err_gc(ap_err_gc),
      .ap_err_gc_tag(ap_err_gc_tag),
      .ap_fatal(ap_fatal),
      .ap_err_axi(ap_err_axi),
      .rd_fatal(rd_fatal),
      .rp_busy(rp_busy),
      .rp_done(rp_done),
      .rp_fatal(rp_fatal),
      .rp_err_axi(rp_err_axi),
      .rp_stop_valid(rp_stop_valid),
      .rp_stop_reason(rp_stop_reason),
      .rp_stop_off(rp_stop_off),
      .rp_stop_seq(rp_stop_seq),
      .rp_init_valid(rp_init_valid),
      .rp_cnt_replayed(rp_cnt_replayed)
  );

  // Replay
  bza_replay u_replay (
      .clk(clk),
      .rst_n(rst_n),
      .cr_replay_start(cr_replay_start),
      .cr_jnl_base(cr_jnl_base),
      .cr_l2p_base(cr_l2p_base),
      .cr_head_off(cr_head_off),
      .cr_head_seq(cr_head_seq),
      .pw_taken(pw_taken),
      .rp_ar_valid(rp_ar_valid),
      .ax_rp_ar_ready(ax_rp_ar_ready),
      .rp_ar_addr(rp_ar_addr),
      .rp_ar_len(rp_ar_len),
      .rp_ar_rtag(rp_ar_rtag),
      .ax_rp_r_valid(ax_rp_r_valid),
      .ax_rp_r_data(ax_rp_r_data),
      .ax_rp_r_resp(ax_rp_r_resp),
      .ax_rp_r_last(ax_rp_r_last),
      .ax_rp_r_rtag(ax_rp_r_rtag),
      .rp_aw_valid(rp_aw_valid),
      .ax_rp_aw_ready(ax_rp_aw_ready),
      .rp_aw_addr(rp_aw_addr),
      .rp_aw_len(rp_aw_len),
      .rp_w_valid(rp_w_valid),
      .ax_rp_w_ready(ax_rp_w_ready),
      .rp_w_data(rp_w_data),
      .rp_w_strb(rp_w_strb),
      .rp_w_last(rp_w_last),
      .ax_rp_b_valid(ax_rp_b_valid),
      .ax_rp_b_resp(ax_rp_b_resp),
      .rp_rel_valid(rp_rel_valid),
      .ra_rp_rel_ready(ra_rp_rel_ready),
      .ra_rp_rel_held(ra_rp_rel_held),
      .rp_rel_ppa(rp_rel_ppa),
      .rp_rel_reason(rp_rel_reason),
      .rp_rel_seq(rp_rel_seq),
      .rp_busy(rp_busy),
      .rp_done(rp_done),
      .rp_quiesced(rp_quiesced),
      .rp_stop_reason(rp_stop_reason),
      .rp_stop_off(rp_stop_off),
      .rp_stop_seq(rp_stop_seq),
      .rp_init_valid(rp_init_valid),
      .rp_cnt_replayed(rp_cnt_replayed),
      .rp_stop_valid(rp_stop_valid),
      .rp_fatal(rp_fatal),
      .rp_err_axi(rp_err_axi)
  );

endmodule
