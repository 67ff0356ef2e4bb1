// Descriptor intake

module bza_intake (
    clk,
    rst_n,
    desc_valid,
    desc_ready,
    desc_opcode,
    desc_tag,
    desc_lpn,
    desc_count,
    cr_intake_en,
    cr_fatal,
    pw_freeze,
    cs_reserve_ok,
    cs_journal_open,
    jw_cpl_pending,
    in_cpl_valid,
    ca_in_cpl_ready,
    in_cpl_tag,
    in_cpl_opcode,
    in_cpl_status,
    ap_slot_free_valid,
    ap_slot_free_slot,
    jw_slot_free_valid,
    jw_slot_free_slot,
    sm_row_avail,
    sm_row_head,
    sm_rows_free,
    in_row_pop,
    in_rl_valid,
    rl_in_ready,
    in_rl_slot,
    in_rl_chunk,
    in_rl_mask,
    pt_job_ready,
    rd_pf_ready,
    in_alloc_valid,
    in_alloc_slot,
    in_alloc_lpn,
    in_alloc_count,
    in_alloc_mask,
    in_alloc_tag,
    in_alloc_rows,
    in_rd_valid,
    rd_in_ready,
    in_rd_tag,
    in_rd_lpn,
    in_rd_count,
    in_slots_used,
    in_cnt_write,
    in_cnt_read,
    in_err_invalid,
    in_err_tag
);

  `include "bza_params.vh"
  `include "bza_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire desc_valid;
  output wire desc_ready;
  input wire desc_opcode;
  input wire [BZA_HTAG_W-1:0] desc_tag;
  input wire [BZA_LPN_W-1:0] desc_lpn;
  input wire [BZA_COUNT_W-1:0] desc_count;
  input wire cr_intake_en;
  input wire cr_fatal;
  input wire pw_freeze;
  input wire cs_reserve_ok;
  input wire cs_journal_open;
  input wire [6:0] jw_cpl_pending;
  output wire in_cpl_valid;
  input wire ca_in_cpl_ready;
  output wire [BZA_HTAG_W-1:0] in_cpl_tag;
  output wire in_cpl_opcode;
  output wire [2:0] in_cpl_status;
  input wire ap_slot_free_valid;
  input wire [BZA_SLOT_W-1:0] ap_slot_free_slot;
  input wire jw_slot_free_valid;
  input wire [BZA_SLOT_W-1:0] jw_slot_free_slot;
  input wire sm_row_avail;
  input wire [BZA_ROW_W-1:0] sm_row_head;
  input wire [BZA_ROWCNT_W-1:0] sm_rows_free;
  output wire in_row_pop;
  output wire in_rl_valid;
  input wire rl_in_ready;
  output wire [BZA_SLOT_W-1:0] in_rl_slot;
  output wire [BZA_CHUNK_W-1:0] in_rl_chunk;
  output wire [BZA_CHUNK_MUS-1:0] in_rl_mask;
  input wire pt_job_ready;
  input wire rd_pf_ready;
  output wire in_alloc_valid;
  output wire [BZA_SLOT_W-1:0] in_alloc_slot;
  output wire [BZA_LPN_W-1:0] in_alloc_lpn;
  output wire [BZA_COUNT_W-1:0] in_alloc_count;
  output wire [BZA_CHUNK_MUS-1:0] in_alloc_mask;
  output wire [BZA_HTAG_W-1:0] in_alloc_tag;
  output wire [BZA_ROWLIST_W-1:0] in_alloc_rows;
  output wire in_rd_valid;
  input wire rd_in_ready;
  output wire [BZA_HTAG_W-1:0] in_rd_tag;
  output wire [BZA_LPN_W-1:0] in_rd_lpn;
  output wire [BZA_COUNT_W-1:0] in_rd_count;
  output wire [6:0] in_slots_used;
  output wire in_cnt_write;
  output wire in_cnt_read;
  output wire in_err_invalid;
  output wire [BZA_HTAG_W-1:0] in_err_tag;

  localparam [1:0] KIND_INVALID = 2'd0;
  localparam [1:0] KIND_READ = 2'd1;
  localparam [1:0] KIND_WRITE = 2'd2;
  localparam integer DESC_W = 2 + BZA_HTAG_W + BZA_LPN_W + BZA_COUNT_W;
  localparam integer QUEUE_DEPTH = 2;
  localparam integer CLAIM_W = $clog2(BZA_SLOTS + 1);
  localparam integer OWED_W = $clog2((QUEUE_DEPTH + 1) * BZA_GROUPS + 1);
  localparam [6:0] CHUNK_END = BZA_CHUNK_MUS[6:0];
  localparam [CLAIM_W-1:0] CLAIM_LIMIT = BZA_SLOTS[CLAIM_W-1:0];
  localparam [BZA_ROWCNT_W:0] ROWS_PER_WRITE = BZA_GROUPS[BZA_ROWCNT_W:0];
  localparam [OWED_W-1:0] OWED_ONE = {{(OWED_W - 1) {1'b0}}, 1'b1};

  // Check the offered descriptor
  wire [6:0] desc_end = {2'b00, desc_lpn[BZA_MU_OFF_W-1:0]} + {1'b0, desc_count};
  wire [BZA_GROUP_W-1:0] desc_last_group = desc_end[BZA_MU_OFF_W-1:2] -
      {{(BZA_GROUP_W - 1) {1'b0}}, desc_end[1:0] == 2'b00};
  wire desc_invalid = (desc_count == {BZA_COUNT_W{1'b0}}) || (desc_end > CHUNK_END);
  wire [BZA_GROUP_W:0] desc_groups = {1'b0, desc_last_group} -
      {1'b0, desc_lpn[BZA_MU_OFF_W-1:2]} + 1'b1;

  // Claim slots and rows at the port
  // A valid write counts against the slots and rows from its handshake, not
  // from its allocation. A valid write is taken only while one more write of
  // a whole chunk would still fit, so nothing taken waits behind a write that
  // has no slot or rows. Reads and refused descriptors need neither and are
  // still taken while the table is full.
  reg [CLAIM_W-1:0] write_claims;
  reg [OWED_W-1:0] rows_owed;
  wire slot_room = (write_claims < CLAIM_LIMIT);
  wire row_room = ({1'b0, sm_rows_free} >=
      {{(BZA_ROWCNT_W + 1 - OWED_W) {1'b0}}, rows_owed} + ROWS_PER_WRITE);

  // Descriptor queue
  // Open only while the journal runs and keeps the summary reserve
  // A write taken before CTRL.INIT or a finished replay would be sequenced
  // from the reset values. After a power failure the summary may have used
  // the reserve, and intake stays closed until firmware moves the head, so
  // the next summary always fits.
  wire accept_en = cr_intake_en && !cr_fatal && !pw_freeze && cs_reserve_ok && cs_journal_open;
  wire desc_claims = (desc_opcode == BZA_OP_WRITE) && !desc_invalid;
  wire intake_open = accept_en && (!desc_claims || (slot_room && row_room));
  wire queue_ready;
  wire head_valid;
  wire head_take;
  wire [DESC_W-1:0] head_data;

  /* verilator lint_off UNUSEDSIGNAL */
  // The two-entry queue only decouples desc_ready from the stage behind it.
  wire [1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  bza_fifo #(
      .WIDTH(DESC_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_desc_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(desc_valid && intake_open),
      .in_ready(queue_ready),
      .in_data({desc_invalid, desc_opcode, desc_tag, desc_lpn, desc_count}),
      .out_valid(head_valid),
      .out_ready(head_take),
      .out_data(head_data),
      .count(queue_count)
  );

  assign desc_ready = queue_ready && intake_open;

  // Count claims
  wire desc_fire = desc_valid && desc_ready;
  wire write_take = desc_fire && desc_claims;
  wire [CLAIM_W-1:0] claims_gain = {{(CLAIM_W - 1) {1'b0}}, write_take};
  wire [CLAIM_W-1:0] claims_loss = {{(CLAIM_W - 1) {1'b0}}, ap_slot_free_valid} +
      {{(CLAIM_W - 1) {1'b0}}, jw_slot_free_valid};
  wire [OWED_W-1:0] rows_gain = write_take ?
      {{(OWED_W - BZA_GROUP_W - 1) {1'b0}}, desc_groups} : {OWED_W{1'b0}};
  wire [OWED_W-1:0] rows_loss = in_row_pop ? OWED_ONE : {OWED_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_claims <= {CLAIM_W{1'b0}};
      rows_owed <= {OWED_W{1'b0}};
    end else begin
      write_claims <= write_claims + claims_gain - claims_loss;
      rows_owed <= rows_owed + rows_gain - rows_loss;
    end
  end

  // Check the head descriptor
  wire head_invalid = head_data[DESC_W-1];
  wire head_opcode = head_data[DESC_W-2];
  wire [BZA_HTAG_W-1:0] head_tag = head_data[BZA_LPN_W+BZA_COUNT_W+:BZA_HTAG_W];
  wire [BZA_LPN_W-1:0] head_lpn = head_data[BZA_COUNT_W+:BZA_LPN_W];
  wire [BZA_COUNT_W-1:0] head_count = head_data[BZA_COUNT_W-1:0];
  wire [6:0] head_end = {2'b00, head_lpn[BZA_MU_OFF_W-1:0]} + {1'b0, head_count};
  wire [BZA_GROUP_W-1:0] head_last_group = head_end[BZA_MU_OFF_W-1:2] -
      {{(BZA_GROUP_W - 1) {1'b0}}, head_end[1:0] == 2'b00};
  reg [BZA_CHUNK_MUS-1:0] head_mask;

  integer unit;
  always @(*) begin
    for (unit = 0; unit < BZA_CHUNK_MUS; unit = unit + 1) begin
      head_mask[unit] = ({2'b00, head_lpn[BZA_MU_OFF_W-1:0]} <= unit[6:0]) &&
          (head_end > unit[6:0]);
    end
  end

  // Command stage
  reg cmd_valid;
  reg [1:0] cmd_kind;
  reg cmd_opcode;
  reg [BZA_HTAG_W-1:0] cmd_tag;
  reg [BZA_LPN_W-1:0] cmd_lpn;
  reg [BZA_COUNT_W-1:0] cmd_count;
  reg [BZA_CHUNK_MUS-1:0] cmd_mask;
  reg [BZA_GROUP_W-1:0] cmd_group;
  reg [BZA_GROUP_W-1:0] cmd_last_group;
  reg cmd_rows_done;
  reg [BZA_ROW_W-1:0] cmd_rows[0:BZA_GROUPS-1];

  wire cpl_fire = in_cpl_valid && ca_in_cpl_ready;
  wire rd_fire = in_rd_valid && rd_in_ready;
  wire alloc_fire = in_rl_valid && rl_in_ready;
  wire cmd_finish = cpl_fire || rd_fire || alloc_fire;
  assign head_take = head_valid && (!cmd_valid || cmd_finish);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_valid <= 1'b0;
      cmd_kind  <= KIND_INVALID;
    end else if (head_take) begin
      cmd_valid <= 1'b1;
      cmd_kind  <= head_invalid ? KIND_INVALID : (head_opcode == BZA_OP_READ) ? KIND_READ : KIND_WRITE;
    end else if (cmd_finish) begin
      cmd_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (head_take) begin
      cmd_opcode <= head_opcode;
      cmd_tag <= head_tag;
      cmd_lpn <= head_lpn;
      cmd_count <= head_count;
      cmd_mask <= head_mask;
      cmd_last_group <= head_last_group;
    end
  end

  // Pop one row per touched group
  wire cmd_write = cmd_valid && (cmd_kind == KIND_WRITE);
  // Keep room for every completion
  // Each slot posts one completion, and the journal writer's completion queue
  // holds 64. A write starts only while the slots in use plus the queued
  // completions are below 64, so the queue cannot overflow when the host
  // stops taking completions and slots are reused.
  wire [7:0] cpl_claims = {1'b0, in_slots_used} + {1'b0, jw_cpl_pending};
  wire cpl_room = (cpl_claims < BZA_SLOTS[7:0]);

  assign in_row_pop = cmd_write && !cmd_rows_done && sm_row_avail && cpl_room && !pw_freeze;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_rows_done <= 1'b0;
      cmd_group <= {BZA_GROUP_W{1'b0}};
    end else if (head_take) begin
      cmd_rows_done <= 1'b0;
      cmd_group <= head_lpn[BZA_MU_OFF_W-1:2];
    end else if (in_row_pop) begin
      cmd_rows_done <= (cmd_group == cmd_last_group);
      cmd_group <= cmd_group + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (in_row_pop) begin
      cmd_rows[cmd_group] <= sm_row_head;
    end
  end

  // Slot busy vector
  reg [BZA_SLOTS-1:0] slot_busy;
  reg [BZA_SLOTS-1:0] slot_busy_next;
  reg slot_avail;
  reg [BZA_SLOT_W-1:0] slot_free;
  reg [BZA_SLOT_W-1:0] first_free;
  reg first_found;

  integer slot;
  always @(*) begin
    slot_busy_next = slot_busy;
    if (ap_slot_free_valid) begin
      slot_busy_next[ap_slot_free_slot] = 1'b0;
    end
    if (jw_slot_free_valid) begin
      slot_busy_next[jw_slot_free_slot] = 1'b0;
    end
    if (alloc_fire) begin
      slot_busy_next[slot_free] = 1'b1;
    end
  end

  // Find the first free slot
  // The choice is held while a lock request waits, so the request stays
  // stable when another slot frees up.
  always @(*) begin
    first_free  = {BZA_SLOT_W{1'b0}};
    first_found = 1'b0;
    for (slot = BZA_SLOTS - 1; slot >= 0; slot = slot - 1) begin
      if (!slot_busy_next[slot]) begin
        first_free  = slot[BZA_SLOT_W-1:0];
        first_found = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_busy  <= {BZA_SLOTS{1'b0}};
      slot_avail <= 1'b0;
      slot_free  <= {BZA_SLOT_W{1'b0}};
    end else begin
      slot_busy <= slot_busy_next;
      if (!in_rl_valid || alloc_fire) begin
        slot_avail <= first_found;
        slot_free  <= first_free;
      end
    end
  end

  // Count slots in use
  reg  [6:0] slots_used;
  wire [6:0] slots_gain = {6'd0, alloc_fire};
  wire [6:0] slots_loss = {6'd0, ap_slot_free_valid} + {6'd0, jw_slot_free_valid};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slots_used <= 7'd0;
    end else begin
      slots_used <= slots_used + slots_gain - slots_loss;
    end
  end

  assign in_slots_used = slots_used;

  // Request the range lock
  assign in_rl_valid = cmd_write && cmd_rows_done && slot_avail && pt_job_ready &&
      rd_pf_ready && !pw_freeze;
  assign in_rl_slot = slot_free;
  assign in_rl_chunk = cmd_lpn[BZA_LPN_W-1:BZA_MU_OFF_W];
  assign in_rl_mask = cmd_mask;

  // Broadcast the allocation
  genvar group;
  generate
    for (group = 0; group < BZA_GROUPS; group = group + 1) begin : g_rows
      assign in_alloc_rows[BZA_ROW_W*group+:BZA_ROW_W] = cmd_rows[group];
    end
  endgenerate

  assign in_alloc_valid = alloc_fire;
  assign in_alloc_slot = slot_free;
  assign in_alloc_lpn = cmd_lpn;
  assign in_alloc_count = cmd_count;
  assign in_alloc_mask = cmd_mask;
  assign in_alloc_tag = cmd_tag;

  // Hand reads on
  assign in_rd_valid = cmd_valid && (cmd_kind == KIND_READ) && !pw_freeze;
  assign in_rd_tag = cmd_tag;
  assign in_rd_lpn = cmd_lpn;
  assign in_rd_count = cmd_count;

  // Refuse invalid descriptors
  assign in_cpl_valid = cmd_valid && (cmd_kind == KIND_INVALID) && !pw_freeze;
  assign in_cpl_tag = cmd_tag;
  assign in_cpl_opcode = cmd_opcode;
  assign in_cpl_status = BZA_CPL_INVALID;

  // Event pulses
  reg cnt_write_q;
  reg cnt_read_q;
  reg err_invalid_q;
  reg [BZA_HTAG_W-1:0] err_tag_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_write_q <= 1'b0;
      cnt_read_q <= 1'b0;
      err_invalid_q <= 1'b0;
      err_tag_q <= {BZA_HTAG_W{1'b0}};
    end else begin
      cnt_write_q <= alloc_fire;
      cnt_read_q <= rd_fire;
      err_invalid_q <= head_take && head_invalid;
      if (head_take && head_invalid) begin
        err_tag_q <= head_tag;
      end
    end
  end

  assign in_cnt_write = cnt_write_q;
  assign in_cnt_read = cnt_read_q;
  assign in_err_invalid = err_invalid_q;
  assign in_err_tag = err_tag_q;

endmodule
