// Sense buffer checker

module bza_rr_sense_chk (
    clk,
    rst_n,
    rd_valid,
    rd_ready,
    rd_tag,
    rd_data,
    rd_last,
    rd_status,
    sns_fl_seen,
    seq_issue_valid,
    seq_issue_tag,
    seq_issue_first,
    seq_issue_set_reads,
    sns_set_valid,
    sns_set_job,
    sns_set_fail,
    ld_row_valid,
    sns_row_ready,
    ld_row_job,
    ld_row_index,
    sns_row_data_valid,
    sns_row_data,
    sns_ev_stray_beat,
    sns_ev_reset_burst,
    sns_log_valid,
    sns_log_code,
    head_valid,
    head_pop,
    beat_count,
    head_write,
    head_rmw,
    head_bank,
    head_addr,
    head_data,
    intake_grant,
    loader_grant,
    bank_writeback,
    bank_writeback_addr,
    bank_slip,
    bank_rd_data,
    slot_q,
    fence_armed_q,
    fence_q,
    head_tag,
    answer_valid,
    answer_tag,
    drain_found,
    sns_draining
);

  `include "bza_rr_params.vh"
  `include "bza_rr_defs.vh"

  localparam integer TAGS = BZA_RR_JOBS << BZA_RR_READ_W;
  localparam integer BANKS = BZA_RR_SENSE_BANKS;
  localparam integer ADDR_W = BZA_RR_JOB_W + BZA_RR_BEAT_W - 2;
  localparam integer DEPTH = 1 << ADDR_W;
  localparam integer ROW = BZA_RR_ROW_BITS;
  localparam integer LOADER_WAIT_MAX = 9;
  localparam integer HEAD_WAIT = 4;

  input logic clk;
  input logic rst_n;
  input logic rd_valid;
  input logic rd_ready;
  input logic [BZA_RR_TAG_W-1:0] rd_tag;
  input logic [BZA_RR_DATA_W-1:0] rd_data;
  input logic rd_last;
  input logic rd_status;
  input logic sns_fl_seen;
  input logic seq_issue_valid;
  input logic [BZA_RR_TAG_W-1:0] seq_issue_tag;
  input logic seq_issue_first;
  input logic [BZA_RR_SOFT_W-1:0] seq_issue_set_reads;
  input logic sns_set_valid;
  input logic [BZA_RR_JOB_W-1:0] sns_set_job;
  input logic sns_set_fail;
  input logic ld_row_valid;
  input logic sns_row_ready;
  input logic [BZA_RR_JOB_W-1:0] ld_row_job;
  input logic [BZA_RR_BEAT_W-1:0] ld_row_index;
  input logic sns_row_data_valid;
  input logic [ROW-1:0] sns_row_data;
  input logic sns_ev_stray_beat;
  input logic sns_ev_reset_burst;
  input logic sns_log_valid;
  input logic [BZA_RR_ERR_W-1:0] sns_log_code;
  input logic head_valid;
  input logic head_pop;
  input logic [1:0] beat_count;
  input logic head_write;
  input logic head_rmw;
  input logic [1:0] head_bank;
  input logic [ADDR_W-1:0] head_addr;
  input logic [BZA_RR_DATA_W-1:0] head_data;
  input logic [BANKS-1:0] intake_grant;
  input logic [BANKS-1:0] loader_grant;
  input logic [BANKS-1:0] bank_writeback;
  input logic [BANKS*ADDR_W-1:0] bank_writeback_addr;
  input logic [BANKS-1:0] bank_slip;
  input logic [BANKS*ROW-1:0] bank_rd_data;
  input logic [2:0] slot_q;
  input logic fence_armed_q;
  input logic [1:0] fence_q;
  input logic [BZA_RR_TAG_W-1:0] head_tag;
  input logic answer_valid;
  input logic [BZA_RR_TAG_W-1:0] answer_tag;
  input logic drain_found;
  input logic sns_draining;

  // The checker samples rst_n on the clock to check reset behaviour
  /* verilator lint_off SYNCASYNCNET */

  wire [BZA_RR_JOB_W-1:0] issue_job = seq_issue_tag[BZA_RR_TAG_W-1-:BZA_RR_JOB_W];
  wire row_take = ld_row_valid && sns_row_ready;

  // Quiet in reset
  always @(posedge clk) begin
    if (!rst_n) begin
      quiet_in_reset :
      assert (!rd_ready && !sns_row_ready && !sns_set_valid && !sns_row_data_valid &&
          !sns_log_valid && !sns_ev_stray_beat && !sns_ev_reset_burst && !sns_fl_seen)
      else $error("sense buffer valid, ready or event high in reset");
    end
  end

  // Ready in the first cycle after reset
  logic rst_seen;

  always @(posedge clk) begin
    rst_seen <= rst_n;
    if (rst_n && !rst_seen) begin
      ready_after_reset :
      assert (rd_ready)
      else $error("rd_ready low in the first cycle after reset");
    end
  end

  // Handshakes hold until taken
  read_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid && !rd_ready |=> rd_valid && $stable(
      {rd_tag, rd_data, rd_last, rd_status}
  ))
  else $error("read data changed while waiting");

  row_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      ld_row_valid && !sns_row_ready |=> ld_row_valid && $stable(
      {ld_row_job, ld_row_index}
  ))
  else $error("row request changed while waiting");

  // Intake queue
  beat_queue_ready :
  assert property (@(posedge clk) disable iff (!rst_n) rd_ready == (beat_count != 2'd2))
  else $error("read data ready does not follow the intake queue");

  beat_queue_pop :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_pop |-> head_valid && beat_count != 2'd0)
  else $error("intake queue popped while empty");

  // Rows return in request order, two cycles after the request
  row_answer_timing :
  assert property (@(posedge clk) disable iff (!rst_n) row_take |=> ##1 sns_row_data_valid)
  else $error("row request not answered two cycles later");

  row_answer_expected :
  assert property (@(posedge clk) disable iff (!rst_n) sns_row_data_valid |-> $past(row_take, 2))
  else $error("row answer without a request");

  // fl_seen holds until reset
  fl_seen_holds :
  assert property (@(posedge clk) disable iff (!rst_n) sns_fl_seen |=> sns_fl_seen)
  else $error("fl_seen fell without a reset");

  // Dropped beats before fl_idle are never logged
  log_code_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      sns_log_valid |-> sns_log_code == BZA_RR_ERR_STRAY || sns_log_code == BZA_RR_ERR_LENGTH)
  else $error("sense buffer logged code %0d", sns_log_code);

  // Tags and sets
  // A tag is issued only while its job's set is open and the tag is not yet
  // in it, and a set closes with exactly one report once every read is in.
  logic tag_issued[TAGS];
  logic set_open[BZA_RR_JOBS];
  logic set_done[BZA_RR_JOBS];
  logic [BZA_RR_SOFT_W-1:0] set_size[BZA_RR_JOBS];
  logic [BZA_RR_SOFT_W-1:0] set_issued[BZA_RR_JOBS];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int tag = 0; tag < TAGS; tag++) begin
        tag_issued[tag] <= 1'b0;
      end
      for (int job = 0; job < BZA_RR_JOBS; job++) begin
        set_open[job]   <= 1'b0;
        set_done[job]   <= 1'b0;
        set_size[job]   <= '0;
        set_issued[job] <= '0;
      end
    end else begin
      if (sns_set_valid) begin
        set_open[sns_set_job] <= 1'b0;
        set_done[sns_set_job] <= !sns_set_fail;
        for (int read = 0; read < (1 << BZA_RR_READ_W); read++) begin
          tag_issued[{sns_set_job, read[BZA_RR_READ_W-1:0]}] <= 1'b0;
        end
      end
      if (seq_issue_valid) begin
        tag_issued[seq_issue_tag] <= 1'b1;
        if (seq_issue_first) begin
          set_open[issue_job]   <= 1'b1;
          set_done[issue_job]   <= 1'b0;
          set_size[issue_job]   <= seq_issue_set_reads;
          set_issued[issue_job] <= 3'd1;
        end else begin
          set_issued[issue_job] <= set_issued[issue_job] + 3'd1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && seq_issue_valid) begin
      tag_once :
      assert (!tag_issued[seq_issue_tag])
      else $error("tag %0d issued while outstanding", seq_issue_tag);
      if (seq_issue_first) begin
        set_start_closed :
        assert (!set_open[issue_job] && seq_issue_set_reads != '0)
        else $error("set of job %0d opened twice or empty", issue_job);
      end else begin
        set_read_in_set :
        assert (set_open[issue_job] && set_issued[issue_job] < set_size[issue_job])
        else $error("read of job %0d outside its set", issue_job);
      end
    end
    if (rst_n && sns_set_valid) begin
      set_once :
      assert (set_open[sns_set_job] && set_issued[sns_set_job] == set_size[sns_set_job] &&
          !(seq_issue_valid && issue_job == sns_set_job))
      else $error("set of job %0d reported while not open or not fully issued", sns_set_job);
    end
    if (rst_n && ld_row_valid) begin
      load_complete_set :
      assert (set_done[ld_row_job] && !set_open[ld_row_job])
      else $error("loader reads job %0d before its set is complete", ld_row_job);
    end
  end

  // Bank slots
  wire [BANKS-1:0] loader_want;
  wire [BANKS-1:0] intake_want;
  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      assign loader_want[bank] = ld_row_valid && ld_row_index[1:0] == bank;
      assign intake_want[bank] = head_valid && head_write && head_bank == bank;
      wire reserved = slot_q == 3'(2 * bank) || bank_slip[bank];
      wire [ADDR_W-1:0] writeback_addr = bank_writeback_addr[bank*ADDR_W+:ADDR_W];

      one_operation :
      assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
          {bank_writeback[bank], loader_grant[bank], intake_grant[bank]}
      ))
      else $error("bank %0d has two operations in one cycle", bank);

      grant_wanted :
      assert property (@(posedge clk) disable iff (!rst_n)
          (!loader_grant[bank] || loader_want[bank]) && (!intake_grant[bank] || intake_want[bank]))
      else $error("bank %0d granted to a port that did not ask", bank);

      loader_reserved_slot :
      assert property (@(posedge clk) disable iff (!rst_n)
          reserved && loader_want[bank] && !bank_writeback[bank] |-> loader_grant[bank])
      else $error("bank %0d kept its loader slot from the loader", bank);

      slip_after_writeback :
      assert property (@(posedge clk) disable iff (!rst_n) bank_slip[bank] |-> $past(
          bank_writeback[bank] && slot_q == 3'(2 * bank)
      ))
      else $error("bank %0d slipped its loader slot without a write-back", bank);

      // The write-back follows its read to the same row, and nothing reads
      // the bank between them, so no row is read while it is being written
      writeback_after_read :
      assert property (@(posedge clk) disable iff (!rst_n)
          intake_grant[bank] && head_rmw |=> bank_writeback[bank] && writeback_addr == $past(
          head_addr
      ))
      else $error("bank %0d read-modify-write did not write back next cycle", bank);

      writeback_expected :
      assert property (@(posedge clk) disable iff (!rst_n) bank_writeback[bank] |-> $past(
          intake_grant[bank] && head_rmw
      ))
      else $error("bank %0d wrote back without a read", bank);
    end
  endgenerate

  // Loader waits a bounded time
  int loader_wait;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loader_wait <= 0;
    end else if (ld_row_valid && !sns_row_ready) begin
      loader_wait <= loader_wait + 1;
    end else begin
      loader_wait <= 0;
    end
  end

  loader_not_starved :
  assert property (@(posedge clk) disable iff (!rst_n) loader_wait <= LOADER_WAIT_MAX)
  else $error("loader waited %0d cycles for a row", loader_wait);

  // Shadow rows
  // The checker keeps the last value written to every row, so it can tell
  // that a read-modify-write read the newest row and that the loader gets
  // what was written.
  logic [ROW-1:0] shadow[BANKS][DEPTH];
  logic shadow_known[BANKS][DEPTH];
  logic [BZA_RR_DATA_W-1:0] rmw_bits[BANKS];
  logic [1:0] row_bank_d1;
  logic [ADDR_W-1:0] row_addr_d1;
  logic [ROW-1:0] row_expect;
  logic row_known;
  logic row_take_d1;

  function automatic logic [ROW-1:0] add_bits(input logic [ROW-1:0] row,
                                              input logic [BZA_RR_DATA_W-1:0] bits);
    logic [ROW-1:0] result;
    for (int count = 0; count < BZA_RR_DATA_W; count++) begin
      result[count*3+:3] = row[count*3+:3] + 3'(bits[count]);
    end
    return result;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < BANKS; b++) begin
        for (int a = 0; a < DEPTH; a++) begin
          shadow_known[b][a] <= 1'b0;
        end
      end
      row_known   <= 1'b0;
      row_take_d1 <= 1'b0;
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        if (bank_writeback[b]) begin
          shadow[b][bank_writeback_addr[b*ADDR_W+:ADDR_W]] <=
              add_bits(shadow[b][bank_writeback_addr[b*ADDR_W+:ADDR_W]], rmw_bits[b]);
        end
        if (intake_grant[b] && head_rmw) begin
          rmw_bits[b] <= head_data;
        end
        if (intake_grant[b] && !head_rmw) begin
          for (int count = 0; count < BZA_RR_DATA_W; count++) begin
            shadow[b][head_addr][count*3+:3] <= 3'(head_data[count]);
          end
          shadow_known[b][head_addr] <= 1'b1;
        end
      end
      row_bank_d1 <= ld_row_index[1:0];
      row_addr_d1 <= {ld_row_job, ld_row_index[BZA_RR_BEAT_W-1:2]};
      row_take_d1 <= row_take;
      if (row_take_d1) begin
        row_expect <= shadow[row_bank_d1][row_addr_d1];
        row_known  <= shadow_known[row_bank_d1][row_addr_d1];
      end
    end
  end

  always @(posedge clk) begin
    for (int b = 0; b < BANKS; b++) begin
      if (rst_n && bank_writeback[b]) begin
        rmw_reads_newest :
        assert (shadow_known[b][bank_writeback_addr[b*ADDR_W+:ADDR_W]] &&
            bank_rd_data[b*ROW+:ROW] == shadow[b][bank_writeback_addr[b*ADDR_W+:ADDR_W]])
        else $error("bank %0d read-modify-write read a stale row", b);
      end
    end
    if (rst_n && sns_row_data_valid && row_known) begin
      row_data_matches :
      assert (sns_row_data == row_expect)
      else $error("loader row differs from the row written");
    end
  end

  // Reports wait for the set's writes
  always @(posedge clk) begin
    if (rst_n && sns_set_valid) begin
      for (int b = 0; b < BANKS; b++) begin
        set_after_writes :
        assert (!(bank_writeback[b] &&
            bank_writeback_addr[b*ADDR_W+BZA_RR_BEAT_W-2+:BZA_RR_JOB_W] == sns_set_job))
        else $error("set of job %0d reported with a write pending", sns_set_job);
      end
    end
  end

  // Reads answered once, writes only for open reads and sets
  // A read is answered once between its issue and the next issue of its
  // tag. A beat is written only for its own job while its read is open, and
  // a write-back only while its job's set is open.
  logic tag_answered[TAGS];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int tag = 0; tag < TAGS; tag++) begin
        tag_answered[tag] <= 1'b0;
      end
    end else begin
      if (answer_valid) begin
        tag_answered[answer_tag] <= 1'b1;
      end
      if (seq_issue_valid) begin
        tag_answered[seq_issue_tag] <= 1'b0;
      end
    end
  end

  answer_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      answer_valid |-> tag_issued[answer_tag] && !tag_answered[answer_tag])
  else $error("tag %0d answered while not outstanding", answer_tag);

  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank_owner
      wire [BZA_RR_JOB_W-1:0] writeback_job =
          bank_writeback_addr[bank*ADDR_W+ADDR_W-1-:BZA_RR_JOB_W];

      write_own_open_read :
      assert property (@(posedge clk) disable iff (!rst_n)
          intake_grant[bank] |-> tag_issued[head_tag] && !tag_answered[head_tag] &&
          head_addr[ADDR_W-1-:BZA_RR_JOB_W] == head_tag[BZA_RR_TAG_W-1-:BZA_RR_JOB_W] &&
          set_open[head_tag[BZA_RR_TAG_W-1-:BZA_RR_JOB_W]])
      else $error("bank %0d written for tag %0d, which has no open read", bank, head_tag);

      writeback_open_set :
      assert property (@(posedge clk) disable iff (!rst_n) bank_writeback[bank] |-> set_open[writeback_job])
      else $error("bank %0d written back for job %0d, whose set is closed", bank, writeback_job);
    end
  endgenerate

  // The head beat leaves the intake queue within HEAD_WAIT cycles
  int head_wait;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_wait <= 0;
    end else if (head_valid && !head_pop) begin
      head_wait <= head_wait + 1;
    end else begin
      head_wait <= 0;
    end
  end

  head_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) head_wait < HEAD_WAIT)
  else $error("intake head waited %0d cycles", head_wait);

  // Drained reads end
  // The fence set at fl_idle waits for at most two queued beats, so it lasts
  // under FENCE_WAIT cycles. A released read is answered within ANSWER_WAIT
  // cycles while the sequencer sends at most DRAIN_ISSUES commands during a
  // drain, the ones it had picked before. The count restarts when it sends
  // more.
  localparam integer FENCE_WAIT = 2 * HEAD_WAIT;
  localparam integer DRAIN_ISSUES = 3;
  localparam integer ANSWER_WAIT = TAGS + DRAIN_ISSUES;
  int fence_wait;
  int release_wait;
  int drain_issued;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fence_wait   <= 0;
      release_wait <= 0;
      drain_issued <= 0;
    end else begin
      fence_wait   <= fence_armed_q ? fence_wait + 1 : 0;
      drain_issued <= sns_draining ? drain_issued + int'(seq_issue_valid) : 0;
      if (!drain_found || (seq_issue_valid && sns_draining && drain_issued >= DRAIN_ISSUES)) begin
        release_wait <= 0;
      end else begin
        release_wait <= release_wait + 1;
      end
    end
  end

  fence_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fence_wait < FENCE_WAIT)
  else $error("fence held drained reads for %0d cycles", fence_wait);

  release_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) drain_found |-> release_wait < ANSWER_WAIT)
  else $error("released reads waited %0d cycles to be answered", release_wait);

  // Coverage
  c_writeback_slip :
  cover property (@(posedge clk) disable iff (!rst_n) |bank_slip);
  c_loader_in_reserved_slot :
  cover property (@(posedge clk) disable iff (!rst_n) loader_grant[0] && slot_q == 3'd0);
  c_fence_waits :
  cover property (@(posedge clk) disable iff (!rst_n) fence_armed_q && fence_q != 2'd0);
  c_rmw_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n)
      intake_grant[0] && head_rmw ##2 intake_grant[0] && head_rmw);

  // Row of the head beat two cycles back
  wire  [ADDR_W+1:0] head_row = {head_bank, head_addr};
  logic [ADDR_W+1:0] head_row_d1;
  logic [ADDR_W+1:0] head_row_d2;

  always @(posedge clk) begin
    head_row_d1 <= head_row;
    head_row_d2 <= head_row_d1;
  end

  c_row_rmw_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n)
      (|intake_grant) && head_rmw ##2 (|intake_grant) && head_rmw && head_row == head_row_d2);

  c_stray_before_fl_idle :
  cover property (@(posedge clk) disable iff (!rst_n) rd_valid && rd_ready && !sns_fl_seen);
  c_stray_after_fl_idle :
  cover property (@(posedge clk) disable iff (!rst_n) sns_ev_stray_beat);

  // The intake moves one beat a cycle, so at most two banks are busy in one
  // cycle. The point is a single loader wait over which all four were busy.
  wire loader_waits = ld_row_valid && !sns_row_ready;
  wire [BANKS-1:0] bank_busy = intake_grant | bank_writeback;
  logic [BANKS-1:0] busy_in_wait;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_in_wait <= '0;
    end else begin
      busy_in_wait <= loader_waits ? busy_in_wait | bank_busy : '0;
    end
  end

  c_banks_busy_loader_waits :
  cover property (@(posedge clk) disable iff (!rst_n) loader_waits && (busy_in_wait | bank_busy) == '1);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind bza_rr_sense bza_rr_sense_chk u_sense_chk (.*);
