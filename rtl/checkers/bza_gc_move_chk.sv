// Collector mover checker

module bza_gc_move_chk (
    clk,
    rst_n,
    cr_frozen,
    cr_max_inflight,
    cr_copy_retry,
    sc_mv_valid,
    sc_mv_src,
    sc_mv_lpn,
    sc_mv_shard,
    sc_mv_slot,
    mv_sc_ready,
    grant_valid,
    grant_ppa,
    grant_ready,
    mv_fl_valid,
    mv_fl_tag,
    mv_fl_src,
    mv_fl_dst,
    fl_mv_ready,
    fl_mv_sent_valid,
    fl_mv_sent_tag,
    fl_mv_cpl_valid,
    fl_mv_cpl_tag,
    mv_fl_cpl_ready,
    remap_req_ready,
    remap_req_valid,
    remap_req_tag,
    remap_req_lpn,
    remap_req_src_ppa,
    remap_req_dst_ppa,
    remap_rsp_valid,
    remap_rsp_tag,
    remap_rsp_ready,
    mv_tb_valid,
    mv_tb_op,
    mv_tb_sb,
    mv_tb_arg,
    tb_mv_ready,
    tb_mv_rsp_valid,
    mv_alloc_valid,
    mv_alloc_slot,
    mv_free_valid,
    mv_free_slot,
    mv_landed_valid,
    mv_landed_slot,
    mv_in_use,
    mv_err_valid,
    mv_err_code,
    mv_err_info,
    mv_evt_copy,
    mv_evt_landed,
    mv_evt_dropped,
    mv_evt_remap_error,
    mv_evt_program_fail,
    mv_evt_read_fail,
    free_head,
    cp_index,
    event_take,
    pick,
    pick_tag,
    cpl_in_known,
    e1_valid,
    e1_known,
    e1_is_cpl,
    e1_tag,
    e1_lane,
    e1_status,
    e1_result,
    e1_retry,
    e1_free,
    free_in_valid,
    free_in_ready,
    dest_in_valid,
    dest_in_ready,
    req_in_valid,
    req_in_ready,
    tbq_push,
    tbq_in_ready
);

  `include "bza_gc_params.vh"
  `include "bza_gc_defs.vh"

  parameter integer INFLIGHT = BZA_GC_INFLIGHT;

  localparam integer SH = BZA_GC_SHARDS;
  localparam integer IDX_W = (INFLIGHT > 1) ? $clog2(INFLIGHT) : 1;
  localparam integer PPA_W = BZA_GC_PPA_W;
  localparam integer TAG_W = BZA_GC_RTAG_W;
  localparam integer SOURCES = 1 + SH;
  localparam integer TBQ_MODEL = 8;

  // Shadow entry states
  localparam [1:0] SH_FREE = 2'd0;
  localparam [1:0] SH_WAIT = 2'd1;
  localparam [1:0] SH_COPYING = 2'd2;
  localparam [1:0] SH_REMAPPING = 2'd3;

  input logic clk;
  input logic rst_n;
  input logic cr_frozen;
  input logic [BZA_GC_INFLIGHT_W-1:0] cr_max_inflight;
  input logic [BZA_GC_RETRY_W-1:0] cr_copy_retry;
  input logic sc_mv_valid;
  input logic [PPA_W-1:0] sc_mv_src;
  input logic [BZA_GC_LPN_W-1:0] sc_mv_lpn;
  input logic [BZA_GC_SHARD_W-1:0] sc_mv_shard;
  input logic sc_mv_slot;
  input logic mv_sc_ready;
  input logic grant_valid;
  input logic [PPA_W-1:0] grant_ppa;
  input logic grant_ready;
  input logic mv_fl_valid;
  input logic [TAG_W-1:0] mv_fl_tag;
  input logic [PPA_W-1:0] mv_fl_src;
  input logic [PPA_W-1:0] mv_fl_dst;
  input logic fl_mv_ready;
  input logic fl_mv_sent_valid;
  input logic [TAG_W-1:0] fl_mv_sent_tag;
  input logic fl_mv_cpl_valid;
  input logic [TAG_W-1:0] fl_mv_cpl_tag;
  input logic mv_fl_cpl_ready;
  input logic [SH-1:0] remap_req_ready;
  input logic [SH-1:0] remap_req_valid;
  input logic [SH*TAG_W-1:0] remap_req_tag;
  input logic [SH*BZA_GC_LPN_W-1:0] remap_req_lpn;
  input logic [SH*PPA_W-1:0] remap_req_src_ppa;
  input logic [SH*PPA_W-1:0] remap_req_dst_ppa;
  input logic [SH-1:0] remap_rsp_valid;
  input logic [SH*TAG_W-1:0] remap_rsp_tag;
  input logic [SH-1:0] remap_rsp_ready;
  input logic mv_tb_valid;
  input logic [BZA_GC_OP_W-1:0] mv_tb_op;
  input logic [BZA_GC_SB_W-1:0] mv_tb_sb;
  input logic [BZA_GC_ARG_W-1:0] mv_tb_arg;
  input logic tb_mv_ready;
  input logic tb_mv_rsp_valid;
  input logic mv_alloc_valid;
  input logic mv_alloc_slot;
  input logic mv_free_valid;
  input logic mv_free_slot;
  input logic mv_landed_valid;
  input logic mv_landed_slot;
  input logic [BZA_GC_INFLIGHT_W-1:0] mv_in_use;
  input logic mv_err_valid;
  input logic [BZA_GC_ERR_W-1:0] mv_err_code;
  input logic [BZA_GC_INFO_W-1:0] mv_err_info;
  input logic mv_evt_copy;
  input logic mv_evt_landed;
  input logic mv_evt_dropped;
  input logic mv_evt_remap_error;
  input logic mv_evt_program_fail;
  input logic mv_evt_read_fail;
  input logic [IDX_W-1:0] free_head;
  input logic [IDX_W-1:0] cp_index;
  input logic event_take;
  input logic [SOURCES-1:0] pick;
  input logic [TAG_W-1:0] pick_tag;
  input logic cpl_in_known;
  input logic e1_valid;
  input logic e1_known;
  input logic e1_is_cpl;
  input logic [TAG_W-1:0] e1_tag;
  input logic [BZA_GC_SHARD_W-1:0] e1_lane;
  input logic [BZA_GC_FSTAT_W-1:0] e1_status;
  input logic [1:0] e1_result;
  input logic e1_retry;
  input logic e1_free;
  input logic free_in_valid;
  input logic free_in_ready;
  input logic dest_in_valid;
  input logic dest_in_ready;
  input logic [SH-1:0] req_in_valid;
  input logic [SH-1:0] req_in_ready;
  input logic tbq_push;
  input logic tbq_in_ready;

  // The checker samples rst_n on the clock to check reset behaviour
  /* verilator lint_off SYNCASYNCNET */

  wire mu_take = sc_mv_valid && mv_sc_ready;
  wire grant_take = grant_valid && grant_ready;
  wire copy_take = mv_fl_valid && fl_mv_ready;
  wire tb_take = mv_tb_valid && tb_mv_ready;
  wire [SH-1:0] req_take = remap_req_valid & remap_req_ready;
  wire [2:0] event_outputs = {mv_alloc_valid, mv_free_valid, mv_landed_valid};

  // Quiet in reset
  always @(posedge clk) begin
    if (!rst_n) begin
      quiet_in_reset :
      assert (!mv_sc_ready && !grant_ready && !mv_fl_valid && !mv_fl_cpl_ready &&
          remap_req_valid == '0 && remap_rsp_ready == '0 && !mv_tb_valid && event_outputs == '0 &&
          !mv_err_valid && !mv_evt_copy && mv_in_use == '0)
      else $error("mover valid, ready or event high in reset");
    end
  end

  // Count the free list fill after reset
  int cycles_out_of_reset;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycles_out_of_reset <= 0;
    end else if (cycles_out_of_reset < INFLIGHT) begin
      cycles_out_of_reset <= cycles_out_of_reset + 1;
    end
  end

  no_mu_before_fill :
  assert property (@(posedge clk) disable iff (!rst_n) mv_sc_ready |-> cycles_out_of_reset >= INFLIGHT)
  else $error("MU ready before the free list was filled");

  mu_within_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      mv_sc_ready |-> {1'b0, mv_in_use} < {1'b0, cr_max_inflight})
  else $error("MU ready with %0d entries in use, limit %0d", mv_in_use, cr_max_inflight);

  // Outputs hold until taken
  fl_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      mv_fl_valid && !fl_mv_ready |=> mv_fl_valid && $stable(
      {mv_fl_tag, mv_fl_src, mv_fl_dst}
  ))
  else $error("COPY changed while waiting");

  tb_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      mv_tb_valid && !tb_mv_ready |=> mv_tb_valid && $stable(
      {mv_tb_op, mv_tb_sb, mv_tb_arg}
  ))
  else $error("table request changed while waiting");

  genvar lane;
  generate
    for (lane = 0; lane < SH; lane = lane + 1) begin : g_lane
      wire [TAG_W+3*PPA_W-1:0] request = {
        remap_req_tag[lane*TAG_W+:TAG_W],
        remap_req_lpn[lane*PPA_W+:PPA_W],
        remap_req_src_ppa[lane*PPA_W+:PPA_W],
        remap_req_dst_ppa[lane*PPA_W+:PPA_W]
      };

      // Compare with a registered copy, because the request is wider than
      // the simulator samples reliably through $stable in a generate block
      logic [TAG_W+3*PPA_W-1:0] request_held;
      logic waiting;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          waiting <= 1'b0;
        end else begin
          if (waiting) begin
            remap_stable :
            assert (remap_req_valid[lane] && request == request_held)
            else $error("remap request on lane %0d changed while waiting", lane);
          end
          waiting <= remap_req_valid[lane] && !remap_req_ready[lane];
          request_held <= request;
        end
      end
    end
  endgenerate

  // Nothing new starts while frozen
  logic fl_held;
  logic [SH-1:0] req_held;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fl_held  <= 1'b0;
      req_held <= '0;
    end else begin
      fl_held  <= mv_fl_valid && !fl_mv_ready;
      req_held <= remap_req_valid & ~remap_req_ready;
    end
  end

  no_take_frozen :
  assert property (@(posedge clk) disable iff (!rst_n) cr_frozen |-> !mv_sc_ready && !grant_ready)
  else $error("MU or grant ready while frozen");

  no_copy_frozen :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && mv_fl_valid && !fl_held |-> !$past(
      cr_frozen
  ))
  else $error("COPY raised after the freeze");

  no_remap_frozen :
  assert property (@(posedge clk) disable iff (!rst_n)
      (remap_req_valid & ~req_held) != '0 |-> !cr_frozen)
  else $error("remap request raised while frozen");

  no_action_frozen :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && e1_valid |-> !$past(
      cr_frozen
  ))
  else $error("event acted on after the freeze");

  // One table request at a time
  logic tb_outstanding;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tb_outstanding <= 1'b0;
    end else if (tb_take) begin
      tb_outstanding <= 1'b1;
    end else if (tb_mv_rsp_valid) begin
      tb_outstanding <= 1'b0;
    end
  end

  one_table_request :
  assert property (@(posedge clk) disable iff (!rst_n) mv_tb_valid |-> !tb_outstanding)
  else $error("table request raised with one outstanding");

  table_answer_expected :
  assert property (@(posedge clk) disable iff (!rst_n) tb_mv_rsp_valid |-> tb_outstanding && !tb_take)
  else $error("table answer with no request outstanding");

  // Queue pushes fit
  free_list_room :
  assert property (@(posedge clk) disable iff (!rst_n) free_in_valid |-> free_in_ready)
  else $error("free list push while full");

  dest_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) dest_in_valid |-> dest_in_ready)
  else $error("destination queue push while full");

  remap_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) (req_in_valid & ~req_in_ready) == '0)
  else $error("remap request queue push while full");

  table_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) tbq_push |-> tbq_in_ready)
  else $error("table request queue push while full");

  // Shadow of every entry
  // The checker follows each entry from the ports and the decisions of the
  // event stages, and keeps its own copy of the destination that the entry
  // holds until that destination leaves.
  logic [1:0] sh_state[INFLIGHT];
  logic [BZA_GC_SHARD_W-1:0] sh_shard[INFLIGHT];
  logic sh_slot[INFLIGHT];
  logic [BZA_GC_RETRY_W-1:0] sh_fails[INFLIGHT];
  logic [PPA_W-1:0] sh_src[INFLIGHT];
  logic [PPA_W-1:0] sh_lpn[INFLIGHT];
  logic [PPA_W-1:0] sh_dst[INFLIGHT];
  logic sh_holds_dst[INFLIGHT];
  logic sh_sent[INFLIGHT];

  // Expected COPY, table requests and error
  logic copy_due;
  logic [IDX_W-1:0] copy_index;
  logic [PPA_W-1:0] copy_src;
  logic [PPA_W-1:0] copy_dst;
  logic [BZA_GC_OP_W+BZA_GC_SB_W+BZA_GC_ARG_W-1:0] tbq_model[TBQ_MODEL];
  int tbq_fill;
  logic err_due;
  logic [BZA_GC_ERR_W-1:0] err_code_due;
  logic [BZA_GC_INFO_W-1:0] err_info_due;

  // Judge each completion and answer as it arrives
  // A completion is the entry's own only if its COPY passed fcmd before,
  // and an answer only if the entry's shard took its request before. The
  // verdicts wait in order, as the events do in their queues.
  logic sh_copy_in_port[INFLIGHT];
  logic sh_copy_out[INFLIGHT];
  logic sh_request_out[INFLIGHT];
  logic [1:0] cpl_verdicts;
  int cpl_waiting;
  logic [1:0] ans_verdicts[SH];
  int ans_waiting[SH];

  wire cpl_arrive = fl_mv_cpl_valid && mv_fl_cpl_ready;
  wire [IDX_W-1:0] cpl_arrive_index = fl_mv_cpl_tag[IDX_W-1:0];
  wire cpl_arrive_own = int'(fl_mv_cpl_tag) < INFLIGHT && sh_copy_out[cpl_arrive_index];
  wire [SH-1:0] ans_arrive = remap_rsp_valid & remap_rsp_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int entry = 0; entry < INFLIGHT; entry++) begin
        sh_copy_in_port[entry] <= 1'b0;
        sh_copy_out[entry] <= 1'b0;
        sh_request_out[entry] <= 1'b0;
      end
      cpl_verdicts <= '0;
      cpl_waiting  <= 0;
      for (int shard = 0; shard < SH; shard++) begin
        ans_verdicts[shard] <= '0;
        ans_waiting[shard]  <= 0;
      end
    end else begin
      int waiting;
      logic [1:0] verdicts;

      // Completions
      waiting  = cpl_waiting;
      verdicts = cpl_verdicts;
      if (pick[0]) begin
        verdicts = {1'b0, verdicts[1]};
        waiting  = waiting - 1;
      end
      if (cpl_arrive) begin
        verdicts[waiting] = cpl_arrive_own;
        waiting = waiting + 1;
        if (cpl_arrive_own) sh_copy_out[cpl_arrive_index] <= 1'b0;
      end
      if (copy_take) sh_copy_in_port[mv_fl_tag[IDX_W-1:0]] <= 1'b1;
      if (fl_mv_sent_valid) begin
        sh_copy_in_port[fl_mv_sent_tag[IDX_W-1:0]] <= 1'b0;
        sh_copy_out[fl_mv_sent_tag[IDX_W-1:0]] <= 1'b1;
      end
      cpl_verdicts <= verdicts;
      cpl_waiting  <= waiting;

      // Answers
      for (int shard = 0; shard < SH; shard++) begin
        automatic int tag = int'(remap_rsp_tag[shard*TAG_W+:TAG_W]);
        automatic logic [IDX_W-1:0] index = IDX_W'(tag);
        automatic logic own;
        own = tag < INFLIGHT && sh_request_out[index] && int'(sh_shard[index]) == shard;
        waiting = ans_waiting[shard];
        verdicts = ans_verdicts[shard];
        if (pick[1+shard]) begin
          verdicts = {1'b0, verdicts[1]};
          waiting  = waiting - 1;
        end
        if (ans_arrive[shard]) begin
          verdicts[waiting] = own;
          waiting = waiting + 1;
          if (own) sh_request_out[index] <= 1'b0;
        end
        if (req_take[shard]) sh_request_out[remap_req_tag[shard*TAG_W+:IDX_W]] <= 1'b1;
        ans_verdicts[shard] <= verdicts;
        ans_waiting[shard]  <= waiting;
      end
    end
  end

  // COPYs leave the flash port once each, after the mover handed them over
  sent_from_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      fl_mv_sent_valid |-> int'(fl_mv_sent_tag) < INFLIGHT && sh_copy_in_port[fl_mv_sent_tag[IDX_W-1:0]])
  else $error("COPY tag %0d reported sent but not held in the flash port", fl_mv_sent_tag);

  // A completion for a COPY still in the flash port is a stray
  held_copy_completion_stray :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_arrive && int'(fl_mv_cpl_tag) < INFLIGHT && sh_copy_in_port[cpl_arrive_index] |->
      !cpl_in_known)
  else
    $error(
        "completion tag %0d taken as known while its COPY waits in the flash port", fl_mv_cpl_tag
    );

  copy_arrival_as_shadow :
  assert property (@(posedge clk) disable iff (!rst_n)
      fl_mv_cpl_valid |-> cpl_in_known == cpl_arrive_own)
  else
    $error(
        "completion tag %0d judged known=%0d on arrival, expected %0d",
        fl_mv_cpl_tag,
        cpl_in_known,
        cpl_arrive_own
    );

  // Classify the picked event as the design must
  logic pick_known_due;
  logic pick_retry_due;
  wire [IDX_W-1:0] pick_index = pick_tag[IDX_W-1:0];
  wire pick_in_range = int'(pick_tag) < INFLIGHT;
  logic pick_verdict;

  always_comb begin
    pick_verdict = cpl_verdicts[0];
    for (int shard = 0; shard < SH; shard++) begin
      if (pick[1+shard]) pick_verdict = ans_verdicts[shard][0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_known_due <= 1'b0;
      pick_retry_due <= 1'b0;
    end else begin
      pick_known_due <= pick_verdict;
      pick_retry_due <= pick_in_range && sh_fails[pick_index] < cr_copy_retry;
    end
  end

  wire [IDX_W-1:0] e1_index = e1_tag[IDX_W-1:0];
  wire e1_in_range = int'(e1_tag) < INFLIGHT;
  wire e1_act = e1_valid && e1_known;

  one_pick :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pick) && event_take == (pick != '0))
  else $error("event pick %b not one-hot", pick);
  wire e1_pass = e1_is_cpl && e1_status == BZA_GC_FST_PASS;
  wire e1_read_fail = e1_is_cpl && e1_status == BZA_GC_FST_READ_FAIL;
  wire e1_prog_fail = e1_is_cpl && !e1_pass && !e1_read_fail;
  wire e1_landed = !e1_is_cpl && e1_result == BZA_GC_LANDED;
  wire e1_dropped = !e1_is_cpl && e1_result == BZA_GC_DROPPED;
  wire e1_error = !e1_is_cpl && !e1_landed && !e1_dropped;
  wire e1_free_due = e1_act && (e1_read_fail || (e1_prog_fail && !pick_retry_due) || !e1_is_cpl);
  wire [PPA_W-1:0] e1_dst = sh_dst[e1_index];
  wire [BZA_GC_SB_W-1:0] e1_dst_sb = e1_dst[PPA_W-1-:BZA_GC_SB_W];

  // Strays are dropped, whatever their entry did while they waited
  known_as_shadow :
  assert property (@(posedge clk) disable iff (!rst_n) e1_valid |-> e1_known == pick_known_due)
  else
    $error("tag %0d classified known=%0d, judged %0d on arrival", e1_tag, e1_known, pick_known_due);

  always @(posedge clk) begin
    if (rst_n) begin
      free_as_shadow :
      assert (e1_free == e1_free_due)
      else $error("entry %0d free=%0d, expected %0d", e1_index, e1_free, e1_free_due);
      retry_as_shadow :
      assert (!e1_act || !e1_prog_fail || e1_retry == pick_retry_due)
      else $error("entry %0d retry=%0d, expected %0d", e1_index, e1_retry, pick_retry_due);
      landed_event :
      assert (mv_landed_valid == (e1_act && e1_landed) &&
          (!mv_landed_valid || mv_landed_slot == sh_slot[e1_index]))
      else $error("LANDED event wrong for entry %0d", e1_index);
      free_slot :
      assert (!mv_free_valid || mv_free_slot == sh_slot[e1_index])
      else $error("free event of entry %0d with the wrong slot", e1_index);
      alloc_event :
      assert (mv_alloc_valid == mu_take && (!mu_take || mv_alloc_slot == sc_mv_slot))
      else $error("allocation event wrong");
      counter_events :
      assert (mv_evt_copy == fl_mv_sent_valid && mv_evt_landed == (e1_act && e1_landed) &&
          mv_evt_dropped == (e1_act && e1_dropped) && mv_evt_remap_error == (e1_act && e1_error) &&
          mv_evt_program_fail == (e1_act && e1_prog_fail) &&
          mv_evt_read_fail == (e1_act && e1_read_fail))
      else $error("counter event wrong");
      error_as_due :
      assert (mv_err_valid == err_due &&
          (!err_due || (mv_err_code == err_code_due && mv_err_info == err_info_due)))
      else
        $error(
            "error code %0d info %h, expected %0d code %0d info %h",
            mv_err_code,
            mv_err_info,
            err_due,
            err_code_due,
            err_info_due
        );
    end
  end

  // Walk the shadow
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int entry = 0; entry < INFLIGHT; entry++) begin
        sh_state[entry] <= SH_FREE;
        sh_holds_dst[entry] <= 1'b0;
        sh_sent[entry] <= 1'b0;
        sh_fails[entry] <= '0;
      end
      copy_due <= 1'b0;
      tbq_fill <= 0;
      err_due  <= 1'b0;
    end else begin
      int fill;
      fill = tbq_fill;
      err_due <= 1'b0;

      // Table requests leave in order
      if (tb_take) begin
        table_request_due :
        assert (fill > 0 && {mv_tb_op, mv_tb_sb, mv_tb_arg} == tbq_model[0])
        else
          $error("table request op %0d sb %0d arg %h not expected", mv_tb_op, mv_tb_sb, mv_tb_arg);
        for (int slot = 0; slot < TBQ_MODEL - 1; slot++) begin
          tbq_model[slot] <= tbq_model[slot+1];
        end
        fill = fill - 1;
      end

      // A COPY carries the entry, its source and the grant taken for it
      if (copy_take) begin
        copy_as_granted :
        assert (copy_due && int'(mv_fl_tag) == int'(copy_index) && mv_fl_src == copy_src && mv_fl_dst == copy_dst)
        else
          $error("COPY tag %0d src %h dst %h not the one granted", mv_fl_tag, mv_fl_src, mv_fl_dst);
        copy_due <= 1'b0;
      end

      // Allocation
      if (mu_take) begin
        alloc_of_free_entry :
        assert (sh_state[free_head] == SH_FREE)
        else $error("entry %0d allocated while in use", free_head);
        sh_state[free_head] <= SH_WAIT;
        sh_shard[free_head] <= sc_mv_shard;
        sh_slot[free_head]  <= sc_mv_slot;
        sh_src[free_head]   <= sc_mv_src;
        sh_lpn[free_head]   <= sc_mv_lpn;
        sh_fails[free_head] <= '0;
      end

      // Grant
      if (grant_take) begin
        grant_for_waiting_entry :
        assert (sh_state[cp_index] == SH_WAIT && !sh_holds_dst[cp_index])
        else $error("grant for entry %0d that is not waiting", cp_index);
        grant_copy_free :
        assert (!copy_due || copy_take)
        else $error("grant taken while a COPY waits");
        sh_state[cp_index] <= SH_COPYING;
        sh_holds_dst[cp_index] <= 1'b1;
        sh_dst[cp_index] <= grant_ppa;
        copy_due <= 1'b1;
        copy_index <= cp_index;
        copy_src <= sh_src[cp_index];
        copy_dst <= grant_ppa;
      end

      // Remap requests
      for (int shard = 0; shard < SH; shard++) begin
        if (req_take[shard]) begin
          automatic int tag = int'(remap_req_tag[shard*TAG_W+:TAG_W]);
          automatic logic [IDX_W-1:0] index = IDX_W'(tag);
          request_of_remapping_entry :
          assert (tag < INFLIGHT && sh_state[index] == SH_REMAPPING && !sh_sent[index] &&
              int'(sh_shard[index]) == shard)
          else $error("remap request for tag %0d on lane %0d not due", tag, shard);
          request_fields :
          assert (remap_req_lpn[shard*PPA_W+:PPA_W] == sh_lpn[index] &&
              remap_req_src_ppa[shard*PPA_W+:PPA_W] == sh_src[index] &&
              remap_req_dst_ppa[shard*PPA_W+:PPA_W] == sh_dst[index])
          else $error("remap request for tag %0d with wrong fields", tag);
          sh_sent[index] <= 1'b1;
        end
      end

      // Events
      if (e1_valid && !e1_known) begin
        err_due <= 1'b1;
        if (e1_is_cpl) begin
          err_code_due <= BZA_GC_E_UNKNOWN_FTAG;
          err_info_due <= BZA_GC_INFO_W'(e1_tag);
        end else begin
          err_code_due <= BZA_GC_E_UNKNOWN_RTAG;
          err_info_due <= BZA_GC_INFO_W'({e1_lane, e1_tag});
        end
      end
      if (e1_act) begin
        if (e1_is_cpl) begin
          completion_of_copying_entry :
          assert (sh_state[e1_index] == SH_COPYING && sh_holds_dst[e1_index])
          else $error("completion acted on for entry %0d not copying", e1_index);
        end else begin
          answer_of_remapping_entry :
          assert (sh_state[e1_index] == SH_REMAPPING && sh_shard[e1_index] == e1_lane &&
              sh_sent[e1_index] && sh_holds_dst[e1_index])
          else $error("answer acted on for entry %0d not waiting on lane %0d", e1_index, e1_lane);
        end
        if (e1_pass) begin
          sh_state[e1_index] <= SH_REMAPPING;
          sh_sent[e1_index]  <= 1'b0;
        end else begin
          // Every other outcome lets the destination go
          sh_holds_dst[e1_index] <= 1'b0;
        end
        if (e1_read_fail || e1_error) begin
          tbq_model[fill] <= {BZA_GC_OP_ADD, e1_dst_sb, {BZA_GC_ARG_W{1'b1}}};
          fill = fill + 1;
        end
        if (e1_prog_fail) begin
          tbq_model[fill] <= {BZA_GC_OP_RETIRE, e1_dst_sb, e1_dst};
          fill = fill + 1;
          sh_fails[e1_index] <= sh_fails[e1_index] + 1'b1;
          if (pick_retry_due) begin
            sh_state[e1_index] <= SH_WAIT;
          end
        end
        if (e1_read_fail) begin
          err_due <= 1'b1;
          err_code_due <= BZA_GC_E_COPY_READ_FAIL;
          err_info_due <= sh_src[e1_index];
        end
        if (e1_prog_fail && !pick_retry_due) begin
          err_due <= 1'b1;
          err_code_due <= BZA_GC_E_COPY_RETRY;
          err_info_due <= sh_src[e1_index];
        end
        if (e1_error) begin
          err_due <= 1'b1;
          err_code_due <= BZA_GC_E_REMAP_ERROR;
          err_info_due <= sh_src[e1_index];
        end
        if (e1_free_due) begin
          sh_state[e1_index] <= SH_FREE;
        end
      end
      table_model_room :
      assert (fill <= TBQ_MODEL)
      else $error("more table requests waiting than the checker holds");
      tbq_fill <= fill;
    end
  end

  // Entries in use
  int shadow_in_use;

  always_comb begin
    shadow_in_use = 0;
    for (int entry = 0; entry < INFLIGHT; entry++) begin
      if (sh_state[entry] != SH_FREE) shadow_in_use++;
    end
  end

  in_use_as_shadow :
  assert property (@(posedge clk) disable iff (!rst_n) int'(mv_in_use) == shadow_in_use)
  else $error("%0d entries in use, shadow holds %0d", mv_in_use, shadow_in_use);

  // Entries are issued once, freed once and named by every COPY
  entry_issued_free :
  assert property (@(posedge clk) disable iff (!rst_n) !mu_take || sh_state[free_head] == SH_FREE)
  else $error("entry %0d issued while in use", free_head);

  entry_freed_in_use :
  assert property (@(posedge clk) disable iff (!rst_n) !e1_free || sh_state[e1_index] != SH_FREE)
  else $error("entry %0d freed while not in use", e1_index);

  copy_tag_in_use :
  assert property (@(posedge clk) disable iff (!rst_n)
      !mv_fl_valid || (int'(mv_fl_tag) < INFLIGHT && sh_state[mv_fl_tag[IDX_W-1:0]] == SH_COPYING))
  else $error("COPY tag %0d names no entry that is copying", mv_fl_tag);

  // Coverage
  c_table_full :
  cover property (@(posedge clk) disable iff (!rst_n) int'(mv_in_use) == INFLIGHT);
  c_limit_reached :
  cover property (@(posedge clk) disable iff (!rst_n)
      sc_mv_valid && mv_in_use == cr_max_inflight && int'(cr_max_inflight) < INFLIGHT);
  c_retry :
  cover property (@(posedge clk) disable iff (!rst_n) e1_act && e1_retry);
  c_retry_exhausted :
  cover property (@(posedge clk) disable iff (!rst_n) mv_err_valid && mv_err_code == BZA_GC_E_COPY_RETRY);
  c_unknown_ftag :
  cover property (@(posedge clk) disable iff (!rst_n) mv_err_valid && mv_err_code == BZA_GC_E_UNKNOWN_FTAG);
  c_unknown_rtag :
  cover property (@(posedge clk) disable iff (!rst_n) mv_err_valid && mv_err_code == BZA_GC_E_UNKNOWN_RTAG);
  c_error_answer :
  cover property (@(posedge clk) disable iff (!rst_n) mv_evt_remap_error);
  c_four_lanes_busy :
  cover property (@(posedge clk) disable iff (!rst_n) remap_req_valid == '1);
  c_copy_held :
  cover property (@(posedge clk) disable iff (!rst_n) mv_fl_valid && !fl_mv_ready && grant_valid);
  c_frozen_request_held :
  cover property (@(posedge clk) disable iff (!rst_n) cr_frozen && (remap_req_valid & req_held) != '0);
  c_cpl_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) fl_mv_cpl_valid && !mv_fl_cpl_ready);
  c_stray_completion_of_copying_entry :
  cover property (@(posedge clk) disable iff (!rst_n)
      e1_valid && e1_is_cpl && !e1_known && e1_in_range && sh_state[e1_index] == SH_COPYING);
  c_stray_completion_of_held_copy :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_arrive && int'(fl_mv_cpl_tag) < INFLIGHT && sh_copy_in_port[cpl_arrive_index]);
  c_stray_answer_of_remapping_entry :
  cover property (@(posedge clk) disable iff (!rst_n)
      e1_valid && !e1_is_cpl && !e1_known && e1_in_range &&
      sh_state[e1_index] == SH_REMAPPING && sh_shard[e1_index] == e1_lane);
  c_answers_held :
  cover property (@(posedge clk) disable iff (!rst_n) (remap_rsp_valid & ~remap_rsp_ready) != '0);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind bza_gc_move bza_gc_move_chk #(.INFLIGHT(INFLIGHT)) u_move_chk (.*);
