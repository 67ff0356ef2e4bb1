// Bzura-GC top level

module bza_gc_top (
    clk,
    rst_n,
    rel_valid,
    rel_ppa,
    rel_reason,
    rel_seq,
    rel_ready,
    seal_valid,
    seal_sb,
    seal_count,
    seal_ready,
    free_ready,
    free_valid,
    free_sb,
    grant_valid,
    grant_ppa,
    grant_ready,
    bad_ready,
    bad_valid,
    bad_ppa,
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
    remap_req_ready,
    remap_req_valid,
    remap_req_tag,
    remap_req_lpn,
    remap_req_src_ppa,
    remap_req_dst_ppa,
    remap_rsp_valid,
    remap_rsp_tag,
    remap_rsp_result,
    remap_rsp_ready,
    fence_ack,
    fence_req,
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
    irq
);

  `include "bza_gc_params.vh"
  `include "bza_gc_defs.vh"

  // Reduced sizes for the proofs and the layout
  parameter integer SBS = BZA_GC_SBS;
  parameter integer INFLIGHT = BZA_GC_INFLIGHT;

  localparam integer SH = BZA_GC_SHARDS;

  input wire clk;
  input wire rst_n;

  // Release inputs, one per shard
  input wire [SH-1:0] rel_valid;
  input wire [SH*BZA_GC_PPA_W-1:0] rel_ppa;
  input wire [SH*3-1:0] rel_reason;
  input wire [SH*BZA_GC_SEQ_W-1:0] rel_seq;
  output wire [SH-1:0] rel_ready;

  // Seal input
  input wire seal_valid;
  input wire [BZA_GC_SB_W-1:0] seal_sb;
  input wire [BZA_GC_PAGES_W-1:0] seal_count;
  output wire seal_ready;

  // Free output
  input wire free_ready;
  output wire free_valid;
  output wire [BZA_GC_SB_W-1:0] free_sb;

  // GC PPA grant
  input wire grant_valid;
  input wire [BZA_GC_PPA_W-1:0] grant_ppa;
  output wire grant_ready;

  // Bad-page output
  input wire bad_ready;
  output wire bad_valid;
  output wire [BZA_GC_PPA_W-1:0] bad_ppa;

  // Flash command
  input wire fcmd_ready;
  output wire fcmd_valid;
  output wire [BZA_GC_FOP_W-1:0] fcmd_op;
  output wire [BZA_GC_FTAG_W-1:0] fcmd_tag;
  output wire [BZA_GC_PPA_W-1:0] fcmd_src;
  output wire [BZA_GC_PPA_W-1:0] fcmd_dst;

  // Flash completion
  input wire fcpl_valid;
  input wire [BZA_GC_FTAG_W-1:0] fcpl_tag;
  input wire [BZA_GC_FSTAT_W-1:0] fcpl_status;
  output wire fcpl_ready;

  // Remap ports, one per shard
  input wire [SH-1:0] remap_req_ready;
  output wire [SH-1:0] remap_req_valid;
  output wire [SH*BZA_GC_RTAG_W-1:0] remap_req_tag;
  output wire [SH*BZA_GC_LPN_W-1:0] remap_req_lpn;
  output wire [SH*BZA_GC_PPA_W-1:0] remap_req_src_ppa;
  output wire [SH*BZA_GC_PPA_W-1:0] remap_req_dst_ppa;
  input wire [SH-1:0] remap_rsp_valid;
  input wire [SH*BZA_GC_RTAG_W-1:0] remap_rsp_tag;
  input wire [SH*2-1:0] remap_rsp_result;
  output wire [SH-1:0] remap_rsp_ready;

  // Read fence
  input wire fence_ack;
  output wire fence_req;

  // AXI4 read master
  input wire axi_arready;
  output wire axi_arvalid;
  output wire [BZA_GC_AXI_ID_W-1:0] axi_arid;
  output wire [BZA_GC_AXI_ADDR_W-1:0] axi_araddr;
  output wire [BZA_GC_AXI_LEN_W-1:0] axi_arlen;
  output wire [2:0] axi_arsize;
  output wire [1:0] axi_arburst;
  output wire axi_arlock;
  output wire [3:0] axi_arcache;
  output wire [2:0] axi_arprot;
  input wire axi_rvalid;
  input wire [BZA_GC_AXI_ID_W-1:0] axi_rid;
  input wire [BZA_GC_AXI_DATA_W-1:0] axi_rdata;
  input wire [1:0] axi_rresp;
  input wire axi_rlast;
  output wire axi_rready;

  // APB4 slave
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [BZA_GC_APB_ADDR_W-1:0] paddr;
  input wire [BZA_GC_APB_DATA_W-1:0] pwdata;
  input wire [3:0] pstrb;
  input wire [2:0] pprot;
  output wire pready;
  output wire [BZA_GC_APB_DATA_W-1:0] prdata;
  output wire pslverr;

  // Power and interrupt
  input wire power_fail_n;
  output wire irq;

  // Configuration from the CSR block
  wire cr_frozen;
  wire cr_enable;
  wire cr_force;
  wire cr_hold;
  wire [BZA_GC_FREE_CNT_W-1:0] cr_gc_low;
  wire [BZA_GC_FREE_CNT_W-1:0] cr_gc_high;
  wire [BZA_GC_PAGES_W-1:0] cr_victim_max;
  wire [BZA_GC_PAGES_W-1:0] cr_sb_pages;
  wire [BZA_GC_INFLIGHT_W-1:0] cr_max_inflight;
  wire [BZA_GC_RETRY_W-1:0] cr_copy_retry;
  wire [BZA_GC_RESCAN_W-1:0] cr_rescan_limit;
  wire [BZA_GC_SETTLE_W-1:0] cr_settle;
  wire [BZA_GC_AXI_ADDR_W-1:0] cr_p2l_buf;
  wire [SH*BZA_GC_AXI_ADDR_W-1:0] cr_l2p_base;
  wire [SH*BZA_GC_SEQ_W-1:0] cr_head_seq;
  wire [SH*BZA_GC_SEQ_W-1:0] cr_floor;
  wire [SH-1:0] cr_floor_write;

  // Table requests, one port per client
  wire se_tb_valid;
  wire tb_se_ready;
  wire [BZA_GC_OP_W-1:0] se_tb_op;
  wire [BZA_GC_SB_W-1:0] se_tb_sb;
  wire [BZA_GC_STATE_W-1:0] se_tb_state;
  wire [7:0] se_tb_expect;
  wire [BZA_GC_ARG_W-1:0] se_tb_arg;
  wire tb_se_rsp_valid;
  wire tb_se_rsp_ok;
  wire [BZA_GC_STATE_W-1:0] tb_se_rsp_state;
  wire [BZA_GC_CNT_W-1:0] tb_se_rsp_count;

  wire mv_tb_valid;
  wire tb_mv_ready;
  wire [BZA_GC_OP_W-1:0] mv_tb_op;
  wire [BZA_GC_SB_W-1:0] mv_tb_sb;
  wire [BZA_GC_STATE_W-1:0] mv_tb_state;
  wire [7:0] mv_tb_expect;
  wire [BZA_GC_ARG_W-1:0] mv_tb_arg;
  wire tb_mv_rsp_valid;
  wire tb_mv_rsp_ok;
  wire [BZA_GC_STATE_W-1:0] tb_mv_rsp_state;
  wire [BZA_GC_CNT_W-1:0] tb_mv_rsp_count;

  wire er_tb_valid;
  wire tb_er_ready;
  wire [BZA_GC_OP_W-1:0] er_tb_op;
  wire [BZA_GC_SB_W-1:0] er_tb_sb;
  wire [BZA_GC_STATE_W-1:0] er_tb_state;
  wire [7:0] er_tb_expect;
  wire [BZA_GC_ARG_W-1:0] er_tb_arg;
  wire tb_er_rsp_valid;
  wire tb_er_rsp_ok;
  wire [BZA_GC_STATE_W-1:0] tb_er_rsp_state;
  wire [BZA_GC_CNT_W-1:0] tb_er_rsp_count;

  wire cr_tb_valid;
  wire tb_cr_ready;
  wire [BZA_GC_OP_W-1:0] cr_tb_op;
  wire [BZA_GC_SB_W-1:0] cr_tb_sb;
  wire [BZA_GC_STATE_W-1:0] cr_tb_state;
  wire [7:0] cr_tb_expect;
  wire [BZA_GC_ARG_W-1:0] cr_tb_arg;
  wire tb_cr_rsp_valid;
  wire tb_cr_rsp_ok;
  wire [BZA_GC_STATE_W-1:0] tb_cr_rsp_state;
  wire [BZA_GC_CNT_W-1:0] tb_cr_rsp_count;

  // Table status and selection reads
  wire tb_init_done;
  wire [BZA_GC_FREE_CNT_W-1:0] tb_free_count;
  wire tb_free_push_valid;
  wire [BZA_GC_SB_W-1:0] tb_free_push_sb;
  wire se_rd_valid;
  wire [BZA_GC_SB_W-3:0] se_rd_row;
  wire tb_se_rd_ready;
  wire tb_se_rd_data_valid;
  wire [BZA_GC_ROW_BITS-1:0] tb_se_rd_data;

  // Victim handoff and selector status
  wire se_victim_valid;
  wire er_victim_ready;
  wire [BZA_GC_SB_W-1:0] se_victim_sb;
  wire se_collecting;
  wire se_busy;

  // Scanner control
  wire er_sc_valid;
  wire sc_er_ready;
  wire [BZA_GC_SB_W-1:0] er_sc_sb;
  wire er_sc_slot;
  wire sc_done_valid;
  wire sc_done_slot;
  wire sc_done_ok;
  wire er_idle;
  wire cr_recount_valid;
  wire sc_recount_ready;
  wire [BZA_GC_SB_W-1:0] cr_recount_sb;
  wire sc_recount_done;
  wire sc_recount_ok;
  wire [BZA_GC_PAGES_W-1:0] sc_recount_count;
  wire sc_busy;

  // Valid MUs to the mover
  wire sc_mv_valid;
  wire mv_sc_ready;
  wire [BZA_GC_PPA_W-1:0] sc_mv_src;
  wire [BZA_GC_LPN_W-1:0] sc_mv_lpn;
  wire [BZA_GC_SHARD_W-1:0] sc_mv_shard;
  wire sc_mv_slot;

  // Mover events per victim slot
  wire mv_alloc_valid;
  wire mv_alloc_slot;
  wire mv_free_valid;
  wire mv_free_slot;
  wire mv_landed_valid;
  wire mv_landed_slot;
  wire [BZA_GC_INFLIGHT_W-1:0] mv_in_use;

  // Summary and filter reads
  wire sc_sum_valid;
  wire ax_sum_ready;
  wire [BZA_GC_AXI_ADDR_W-1:0] sc_sum_addr;
  wire [BZA_GC_SUM_SLOT_W-1:0] sc_sum_slot;
  wire ax_sum_rvalid;
  wire [BZA_GC_SUM_SLOT_W-1:0] ax_sum_rslot;
  wire [BZA_GC_AXI_DATA_W-1:0] ax_sum_rdata;
  wire ax_sum_rerr;
  wire ax_sum_rlast;
  wire sc_flt_valid;
  wire ax_flt_ready;
  wire [BZA_GC_AXI_ADDR_W-1:0] sc_flt_addr;
  wire [BZA_GC_FLT_SLOT_W-1:0] sc_flt_slot;
  wire ax_flt_rvalid;
  wire [BZA_GC_FLT_SLOT_W-1:0] ax_flt_rslot;
  wire [BZA_GC_AXI_DATA_W-1:0] ax_flt_rdata;
  wire ax_flt_rerr;
  wire [4:0] ax_outstanding;

  // Flash issuers and completions
  wire sc_fl_valid;
  wire fl_sc_ready;
  wire [BZA_GC_SB_W-1:0] sc_fl_sb;
  wire fl_sc_cpl_valid;
  wire [BZA_GC_FSTAT_W-1:0] fl_sc_cpl_status;
  wire mv_fl_valid;
  wire fl_mv_ready;
  wire fl_mv_sent_valid;
  wire [BZA_GC_RTAG_W-1:0] fl_mv_sent_tag;
  wire [BZA_GC_RTAG_W-1:0] mv_fl_tag;
  wire [BZA_GC_PPA_W-1:0] mv_fl_src;
  wire [BZA_GC_PPA_W-1:0] mv_fl_dst;
  wire fl_mv_cpl_valid;
  wire mv_fl_cpl_ready;
  wire [BZA_GC_RTAG_W-1:0] fl_mv_cpl_tag;
  wire [BZA_GC_FSTAT_W-1:0] fl_mv_cpl_status;
  wire er_fl_valid;
  wire fl_er_ready;
  wire [BZA_GC_SB_W-1:0] er_fl_sb;
  wire fl_er_cpl_valid;
  wire [BZA_GC_FSTAT_W-1:0] fl_er_cpl_status;

  // Erase control status
  wire er_floors_ok;
  wire [SH*BZA_GC_SEQ_W-1:0] er_rel_seq_max;
  wire [2:0] er_wait_count;

  // Errors to the log
  wire tb_err_valid;
  wire [BZA_GC_ERR_W-1:0] tb_err_code;
  wire [BZA_GC_INFO_W-1:0] tb_err_info;
  wire sc_err_valid;
  wire [BZA_GC_ERR_W-1:0] sc_err_code;
  wire [BZA_GC_INFO_W-1:0] sc_err_info;
  wire mv_err_valid;
  wire [BZA_GC_ERR_W-1:0] mv_err_code;
  wire [BZA_GC_INFO_W-1:0] mv_err_info;
  wire er_err_valid;
  wire [BZA_GC_ERR_W-1:0] er_err_code;
  wire [BZA_GC_INFO_W-1:0] er_err_info;
  wire fl_err_valid;
  wire [BZA_GC_ERR_W-1:0] fl_err_code;
  wire [BZA_GC_INFO_W-1:0] fl_err_info;

  // Counter events
  wire [SH-1:0] tb_evt_release;
  wire tb_evt_seal;
  wire se_evt_pass;
  wire se_evt_claim;
  wire sc_evt_valid_mu;
  wire mv_evt_copy;
  wire mv_evt_landed;
  wire mv_evt_dropped;
  wire mv_evt_remap_error;
  wire mv_evt_program_fail;
  wire mv_evt_read_fail;
  wire er_evt_rescan;
  wire er_evt_stuck;
  wire er_evt_erase;
  wire er_evt_erase_fail;
  wire er_evt_free;

  // Releases taken at the inputs
  wire [SH-1:0] rel_take = rel_valid & rel_ready;

  // Valid-count table
  bza_gc_table #(
      .SBS(SBS)
  ) u_table (
      .clk(clk),
      .rst_n(rst_n),
      .cr_hold(cr_hold),
      .rel_valid(rel_valid),
      .rel_ppa(rel_ppa),
      .rel_reason(rel_reason),
      .rel_ready(rel_ready),
      .seal_valid(seal_valid),
      .seal_sb(seal_sb),
      .seal_count(seal_count),
      .seal_ready(seal_ready),
      .bad_ready(bad_ready),
      .bad_valid(bad_valid),
      .bad_ppa(bad_ppa),
      .se_tb_valid(se_tb_valid),
      .se_tb_op(se_tb_op),
      .se_tb_sb(se_tb_sb),
      .se_tb_state(se_tb_state),
      .se_tb_expect(se_tb_expect),
      .se_tb_arg(se_tb_arg),
      .tb_se_ready(tb_se_ready),
      .tb_se_rsp_valid(tb_se_rsp_valid),
      .tb_se_rsp_ok(tb_se_rsp_ok),
      .tb_se_rsp_state(tb_se_rsp_state),
      .tb_se_rsp_count(tb_se_rsp_count),
      .mv_tb_valid(mv_tb_valid),
      .mv_tb_op(mv_tb_op),
      .mv_tb_sb(mv_tb_sb),
      .mv_tb_state(mv_tb_state),
      .mv_tb_expect(mv_tb_expect),
      .mv_tb_arg(mv_tb_arg),
      .tb_mv_ready(tb_mv_ready),
      .tb_mv_rsp_valid(tb_mv_rsp_valid),
      .tb_mv_rsp_ok(tb_mv_rsp_ok),
      .tb_mv_rsp_state(tb_mv_rsp_state),
      .tb_mv_rsp_count(tb_mv_rsp_count),
      .er_tb_valid(er_tb_valid),
      .er_tb_op(er_tb_op),
      .er_tb_sb(er_tb_sb),
      .er_tb_state(er_tb_state),
      .er_tb_expect(er_tb_expect),
      .er_tb_arg(er_tb_arg),
      .tb_er_ready(tb_er_ready),
      .tb_er_rsp_valid(tb_er_rsp_valid),
      .tb_er_rsp_ok(tb_er_rsp_ok),
      .tb_er_rsp_state(tb_er_rsp_state),
      .tb_er_rsp_count(tb_er_rsp_count),
      .cr_tb_valid(cr_tb_valid),
      .cr_tb_op(cr_tb_op),
      .cr_tb_sb(cr_tb_sb),
      .cr_tb_state(cr_tb_state),
      .cr_tb_expect(cr_tb_expect),
      .cr_tb_arg(cr_tb_arg),
      .tb_cr_ready(tb_cr_ready),
      .tb_cr_rsp_valid(tb_cr_rsp_valid),
      .tb_cr_rsp_ok(tb_cr_rsp_ok),
      .tb_cr_rsp_state(tb_cr_rsp_state),
      .tb_cr_rsp_count(tb_cr_rsp_count),
      .se_rd_valid(se_rd_valid),
      .se_rd_row(se_rd_row),
      .tb_se_rd_ready(tb_se_rd_ready),
      .tb_se_rd_data_valid(tb_se_rd_data_valid),
      .tb_se_rd_data(tb_se_rd_data),
      .tb_init_done(tb_init_done),
      .tb_free_count(tb_free_count),
      .tb_free_push_valid(tb_free_push_valid),
      .tb_free_push_sb(tb_free_push_sb),
      .tb_err_valid(tb_err_valid),
      .tb_err_code(tb_err_code),
      .tb_err_info(tb_err_info),
      .tb_evt_release(tb_evt_release),
      .tb_evt_seal(tb_evt_seal)
  );

  // Victim selector
  bza_gc_select #(
      .SBS(SBS)
  ) u_select (
      .clk(clk),
      .rst_n(rst_n),
      .cr_frozen(cr_frozen),
      .cr_enable(cr_enable),
      .cr_force(cr_force),
      .cr_gc_low(cr_gc_low),
      .cr_gc_high(cr_gc_high),
      .cr_victim_max(cr_victim_max),
      .tb_init_done(tb_init_done),
      .tb_free_count(tb_free_count),
      .se_rd_valid(se_rd_valid),
      .se_rd_row(se_rd_row),
      .tb_se_rd_ready(tb_se_rd_ready),
      .tb_se_rd_data_valid(tb_se_rd_data_valid),
      .tb_se_rd_data(tb_se_rd_data),
      .se_tb_valid(se_tb_valid),
      .se_tb_op(se_tb_op),
      .se_tb_sb(se_tb_sb),
      .se_tb_state(se_tb_state),
      .se_tb_expect(se_tb_expect),
      .se_tb_arg(se_tb_arg),
      .tb_se_ready(tb_se_ready),
      .tb_se_rsp_valid(tb_se_rsp_valid),
      .tb_se_rsp_ok(tb_se_rsp_ok),
      .tb_se_rsp_state(tb_se_rsp_state),
      .tb_se_rsp_count(tb_se_rsp_count),
      .se_victim_valid(se_victim_valid),
      .se_victim_sb(se_victim_sb),
      .er_victim_ready(er_victim_ready),
      .se_collecting(se_collecting),
      .se_busy(se_busy),
      .se_evt_pass(se_evt_pass),
      .se_evt_claim(se_evt_claim)
  );

  // Summary scanner
  bza_gc_scan u_scan (
      .clk(clk),
      .rst_n(rst_n),
      .cr_frozen(cr_frozen),
      .cr_sb_pages(cr_sb_pages),
      .cr_p2l_buf(cr_p2l_buf),
      .cr_l2p_base(cr_l2p_base),
      .er_sc_valid(er_sc_valid),
      .er_sc_sb(er_sc_sb),
      .er_sc_slot(er_sc_slot),
      .sc_er_ready(sc_er_ready),
      .sc_done_valid(sc_done_valid),
      .sc_done_slot(sc_done_slot),
      .sc_done_ok(sc_done_ok),
      .er_idle(er_idle),
      .cr_recount_valid(cr_recount_valid),
      .cr_recount_sb(cr_recount_sb),
      .sc_recount_ready(sc_recount_ready),
      .sc_recount_done(sc_recount_done),
      .sc_recount_ok(sc_recount_ok),
      .sc_recount_count(sc_recount_count),
      .sc_busy(sc_busy),
      .sc_fl_valid(sc_fl_valid),
      .sc_fl_sb(sc_fl_sb),
      .fl_sc_ready(fl_sc_ready),
      .fl_sc_cpl_valid(fl_sc_cpl_valid),
      .fl_sc_cpl_status(fl_sc_cpl_status),
      .sc_sum_valid(sc_sum_valid),
      .sc_sum_addr(sc_sum_addr),
      .sc_sum_slot(sc_sum_slot),
      .ax_sum_ready(ax_sum_ready),
      .ax_sum_rvalid(ax_sum_rvalid),
      .ax_sum_rslot(ax_sum_rslot),
      .ax_sum_rdata(ax_sum_rdata),
      .ax_sum_rerr(ax_sum_rerr),
      .ax_sum_rlast(ax_sum_rlast),
      .sc_flt_valid(sc_flt_valid),
      .sc_flt_addr(sc_flt_addr),
      .sc_flt_slot(sc_flt_slot),
      .ax_flt_ready(ax_flt_ready),
      .ax_flt_rvalid(ax_flt_rvalid),
      .ax_flt_rslot(ax_flt_rslot),
      .ax_flt_rdata(ax_flt_rdata),
      .ax_flt_rerr(ax_flt_rerr),
      .sc_mv_valid(sc_mv_valid),
      .sc_mv_src(sc_mv_src),
      .sc_mv_lpn(sc_mv_lpn),
      .sc_mv_shard(sc_mv_shard),
      .sc_mv_slot(sc_mv_slot),
      .mv_sc_ready(mv_sc_ready),
      .sc_err_valid(sc_err_valid),
      .sc_err_code(sc_err_code),
      .sc_err_info(sc_err_info),
      .sc_evt_valid_mu(sc_evt_valid_mu)
  );

  // Mover
  bza_gc_move #(
      .INFLIGHT(INFLIGHT)
  ) u_move (
      .clk(clk),
      .rst_n(rst_n),
      .cr_frozen(cr_frozen),
      .cr_max_inflight(cr_max_inflight),
      .cr_copy_retry(cr_copy_retry),
      .sc_mv_valid(sc_mv_valid),
      .sc_mv_src(sc_mv_src),
      .sc_mv_lpn(sc_mv_lpn),
      .sc_mv_shard(sc_mv_shard),
      .sc_mv_slot(sc_mv_slot),
      .mv_sc_ready(mv_sc_ready),
      .grant_valid(grant_valid),
      .grant_ppa(grant_ppa),
      .grant_ready(grant_ready),
      .mv_fl_valid(mv_fl_valid),
      .mv_fl_tag(mv_fl_tag),
      .mv_fl_src(mv_fl_src),
      .mv_fl_dst(mv_fl_dst),
      .fl_mv_ready(fl_mv_ready),
      .fl_mv_sent_valid(fl_mv_sent_valid),
      .fl_mv_sent_tag(fl_mv_sent_tag),
      .fl_mv_cpl_valid(fl_mv_cpl_valid),
      .fl_mv_cpl_tag(fl_mv_cpl_tag),
      .fl_mv_cpl_status(fl_mv_cpl_status),
      .mv_fl_cpl_ready(mv_fl_cpl_ready),
      .remap_req_ready(remap_req_ready),
      .remap_req_valid(remap_req_valid),
      .remap_req_tag(remap_req_tag),
      .remap_req_lpn(remap_req_lpn),
      .remap_req_src_ppa(remap_req_src_ppa),
      .remap_req_dst_ppa(remap_req_dst_ppa),
      .remap_rsp_valid(remap_rsp_valid),
      .remap_rsp_tag(remap_rsp_tag),
      .remap_rsp_result(remap_rsp_result),
      .remap_rsp_ready(remap_rsp_ready),
      .mv_tb_valid(mv_tb_valid),
      .mv_tb_op(mv_tb_op),
      .mv_tb_sb(mv_tb_sb),
      .mv_tb_state(mv_tb_state),
      .mv_tb_expect(mv_tb_expect),
      .mv_tb_arg(mv_tb_arg),
      .tb_mv_ready(tb_mv_ready),
      .tb_mv_rsp_valid(tb_mv_rsp_valid),
      .tb_mv_rsp_ok(tb_mv_rsp_ok),
      .tb_mv_rsp_state(tb_mv_rsp_state),
      .tb_mv_rsp_count(tb_mv_rsp_count),
      .mv_alloc_valid(mv_alloc_valid),
      .mv_alloc_slot(mv_alloc_slot),
      .mv_free_valid(mv_free_valid),
      .mv_free_slot(mv_free_slot),
      .mv_landed_valid(mv_landed_valid),
      .mv_landed_slot(mv_landed_slot),
      .mv_in_use(mv_in_use),
      .mv_err_valid(mv_err_valid),
      .mv_err_code(mv_err_code),
      .mv_err_info(mv_err_info),
      .mv_evt_copy(mv_evt_copy),
      .mv_evt_landed(mv_evt_landed),
      .mv_evt_dropped(mv_evt_dropped),
      .mv_evt_remap_error(mv_evt_remap_error),
      .mv_evt_program_fail(mv_evt_program_fail),
      .mv_evt_read_fail(mv_evt_read_fail)
  );

  // Victim and erase control
  bza_gc_erase #(
      .SBS(SBS)
  ) u_erase (
      .clk(clk),
      .rst_n(rst_n),
      .cr_frozen(cr_frozen),
      .cr_settle(cr_settle),
      .cr_rescan_limit(cr_rescan_limit),
      .cr_head_seq(cr_head_seq),
      .cr_floor(cr_floor),
      .cr_floor_write(cr_floor_write),
      .rel_take(rel_take),
      .rel_ppa(rel_ppa),
      .rel_reason(rel_reason),
      .rel_seq(rel_seq),
      .se_victim_valid(se_victim_valid),
      .se_victim_sb(se_victim_sb),
      .er_victim_ready(er_victim_ready),
      .er_sc_valid(er_sc_valid),
      .er_sc_sb(er_sc_sb),
      .er_sc_slot(er_sc_slot),
      .sc_er_ready(sc_er_ready),
      .sc_done_valid(sc_done_valid),
      .sc_done_slot(sc_done_slot),
      .sc_done_ok(sc_done_ok),
      .mv_alloc_valid(mv_alloc_valid),
      .mv_alloc_slot(mv_alloc_slot),
      .mv_free_valid(mv_free_valid),
      .mv_free_slot(mv_free_slot),
      .mv_landed_valid(mv_landed_valid),
      .mv_landed_slot(mv_landed_slot),
      .er_tb_valid(er_tb_valid),
      .er_tb_op(er_tb_op),
      .er_tb_sb(er_tb_sb),
      .er_tb_state(er_tb_state),
      .er_tb_expect(er_tb_expect),
      .er_tb_arg(er_tb_arg),
      .tb_er_ready(tb_er_ready),
      .tb_er_rsp_valid(tb_er_rsp_valid),
      .tb_er_rsp_ok(tb_er_rsp_ok),
      .tb_er_rsp_state(tb_er_rsp_state),
      .tb_er_rsp_count(tb_er_rsp_count),
      .tb_free_push_valid(tb_free_push_valid),
      .tb_free_push_sb(tb_free_push_sb),
      .er_fl_valid(er_fl_valid),
      .er_fl_sb(er_fl_sb),
      .fl_er_ready(fl_er_ready),
      .fl_er_cpl_valid(fl_er_cpl_valid),
      .fl_er_cpl_status(fl_er_cpl_status),
      .fence_ack(fence_ack),
      .fence_req(fence_req),
      .free_ready(free_ready),
      .free_valid(free_valid),
      .free_sb(free_sb),
      .er_idle(er_idle),
      .er_floors_ok(er_floors_ok),
      .er_rel_seq_max(er_rel_seq_max),
      .er_wait_count(er_wait_count),
      .er_err_valid(er_err_valid),
      .er_err_code(er_err_code),
      .er_err_info(er_err_info),
      .er_evt_rescan(er_evt_rescan),
      .er_evt_stuck(er_evt_stuck),
      .er_evt_erase(er_evt_erase),
      .er_evt_erase_fail(er_evt_erase_fail),
      .er_evt_free(er_evt_free)
  );

  // Memory port
  bza_gc_axi_rd u_axi_rd (
      .clk(clk),
      .rst_n(rst_n),
      .cr_frozen(cr_frozen),
      .sc_sum_valid(sc_sum_valid),
      .sc_sum_addr(sc_sum_addr),
      .sc_sum_slot(sc_sum_slot),
      .ax_sum_ready(ax_sum_ready),
      .ax_sum_rvalid(ax_sum_rvalid),
      .ax_sum_rslot(ax_sum_rslot),
      .ax_sum_rdata(ax_sum_rdata),
      .ax_sum_rerr(ax_sum_rerr),
      .ax_sum_rlast(ax_sum_rlast),
      .sc_flt_valid(sc_flt_valid),
      .sc_flt_addr(sc_flt_addr),
      .sc_flt_slot(sc_flt_slot),
      .ax_flt_ready(ax_flt_ready),
      .ax_flt_rvalid(ax_flt_rvalid),
      .ax_flt_rslot(ax_flt_rslot),
      .ax_flt_rdata(ax_flt_rdata),
      .ax_flt_rerr(ax_flt_rerr),
      .ax_outstanding(ax_outstanding),
      .axi_arready(axi_arready),
      .axi_arvalid(axi_arvalid),
      .axi_arid(axi_arid),
      .axi_araddr(axi_araddr),
      .axi_arlen(axi_arlen),
      .axi_arsize(axi_arsize),
      .axi_arburst(axi_arburst),
      .axi_arlock(axi_arlock),
      .axi_arcache(axi_arcache),
      .axi_arprot(axi_arprot),
      .axi_rvalid(axi_rvalid),
      .axi_rid(axi_rid),
      .axi_rdata(axi_rdata),
      .axi_rresp(axi_rresp),
      .axi_rlast(axi_rlast),
      .axi_rready(axi_rready)
  );

  // Flash port
  bza_gc_flash u_flash (
      .clk(clk),
      .rst_n(rst_n),
      .cr_frozen(cr_frozen),
      .sc_fl_valid(sc_fl_valid),
      .sc_fl_sb(sc_fl_sb),
      .fl_sc_ready(fl_sc_ready),
      .fl_sc_cpl_valid(fl_sc_cpl_valid),
      .fl_sc_cpl_status(fl_sc_cpl_status),
      .mv_fl_valid(mv_fl_valid),
      .mv_fl_tag(mv_fl_tag),
      .mv_fl_src(mv_fl_src),
      .mv_fl_dst(mv_fl_dst),
      .fl_mv_ready(fl_mv_ready),
      .fl_mv_sent_valid(fl_mv_sent_valid),
      .fl_mv_sent_tag(fl_mv_sent_tag),
      .fl_mv_cpl_valid(fl_mv_cpl_valid),
      .fl_mv_cpl_tag(fl_mv_cpl_tag),
      .fl_mv_cpl_status(fl_mv_cpl_status),
      .mv_fl_cpl_ready(mv_fl_cpl_ready),
      .er_fl_valid(er_fl_valid),
      .er_fl_sb(er_fl_sb),
      .fl_er_ready(fl_er_ready),
      .fl_er_cpl_valid(fl_er_cpl_valid),
      .fl_er_cpl_status(fl_er_cpl_status),
      .fcmd_ready(fcmd_ready),
      .fcmd_valid(fcmd_valid),
      .fcmd_op(fcmd_op),
      .fcmd_tag(fcmd_tag),
      .fcmd_src(fcmd_src),
      .fcmd_dst(fcmd_dst),
      .fcpl_valid(fcpl_valid),
      .fcpl_tag(fcpl_tag),
      .fcpl_status(fcpl_status),
      .fcpl_ready(fcpl_ready),
      .fl_err_valid(fl_err_valid),
      .fl_err_code(fl_err_code),
      .fl_err_info(fl_err_info)
  );

  // Registers, error log and power fail
  bza_gc_csr u_csr (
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
      .power_fail_n(power_fail_n),
      .irq(irq),
      .cr_frozen(cr_frozen),
      .cr_enable(cr_enable),
      .cr_force(cr_force),
      .cr_hold(cr_hold),
      .cr_gc_low(cr_gc_low),
      .cr_gc_high(cr_gc_high),
      .cr_victim_max(cr_victim_max),
      .cr_sb_pages(cr_sb_pages),
      .cr_max_inflight(cr_max_inflight),
      .cr_copy_retry(cr_copy_retry),
      .cr_rescan_limit(cr_rescan_limit),
      .cr_settle(cr_settle),
      .cr_p2l_buf(cr_p2l_buf),
      .cr_l2p_base(cr_l2p_base),
      .cr_head_seq(cr_head_seq),
      .cr_floor(cr_floor),
      .cr_floor_write(cr_floor_write),
      .cr_tb_valid(cr_tb_valid),
      .cr_tb_op(cr_tb_op),
      .cr_tb_sb(cr_tb_sb),
      .cr_tb_state(cr_tb_state),
      .cr_tb_expect(cr_tb_expect),
      .cr_tb_arg(cr_tb_arg),
      .tb_cr_ready(tb_cr_ready),
      .tb_cr_rsp_valid(tb_cr_rsp_valid),
      .tb_cr_rsp_ok(tb_cr_rsp_ok),
      .tb_cr_rsp_state(tb_cr_rsp_state),
      .tb_cr_rsp_count(tb_cr_rsp_count),
      .cr_recount_valid(cr_recount_valid),
      .cr_recount_sb(cr_recount_sb),
      .sc_recount_ready(sc_recount_ready),
      .sc_recount_done(sc_recount_done),
      .sc_recount_ok(sc_recount_ok),
      .sc_recount_count(sc_recount_count),
      .tb_init_done(tb_init_done),
      .tb_free_count(tb_free_count),
      .se_collecting(se_collecting),
      .se_busy(se_busy),
      .sc_busy(sc_busy),
      .er_idle(er_idle),
      .er_floors_ok(er_floors_ok),
      .er_rel_seq_max(er_rel_seq_max),
      .er_wait_count(er_wait_count),
      .mv_in_use(mv_in_use),
      .ax_outstanding(ax_outstanding),
      .tb_err_valid(tb_err_valid),
      .tb_err_code(tb_err_code),
      .tb_err_info(tb_err_info),
      .sc_err_valid(sc_err_valid),
      .sc_err_code(sc_err_code),
      .sc_err_info(sc_err_info),
      .mv_err_valid(mv_err_valid),
      .mv_err_code(mv_err_code),
      .mv_err_info(mv_err_info),
      .er_err_valid(er_err_valid),
      .er_err_code(er_err_code),
      .er_err_info(er_err_info),
      .fl_err_valid(fl_err_valid),
      .fl_err_code(fl_err_code),
      .fl_err_info(fl_err_info),
      .tb_evt_release(tb_evt_release),
      .tb_evt_seal(tb_evt_seal),
      .se_evt_pass(se_evt_pass),
      .se_evt_claim(se_evt_claim),
      .sc_evt_valid_mu(sc_evt_valid_mu),
      .mv_evt_copy(mv_evt_copy),
      .mv_evt_landed(mv_evt_landed),
      .mv_evt_dropped(mv_evt_dropped),
      .mv_evt_remap_error(mv_evt_remap_error),
      .mv_evt_program_fail(mv_evt_program_fail),
      .mv_evt_read_fail(mv_evt_read_fail),
      .er_evt_rescan(er_evt_rescan),
      .er_evt_stuck(er_evt_stuck),
      .er_evt_erase(er_evt_erase),
      .er_evt_erase_fail(er_evt_erase_fail),
      .er_evt_free(er_evt_free)
  );

endmodule
