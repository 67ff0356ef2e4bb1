// Power-loss controller

module bza_pwr_ctl (
    clk,
    rst_n,
    power_fail_n,
    cr_debounce,
    jw_summary_done,
    jw_idle,
    jw_stopped,
    ap_idle,
    ap_stopped,
    rd_stopped,
    rp_busy,
    rp_quiesced,
    ax_rd_outstanding,
    ax_wr_outstanding,
    pw_taken,
    pw_freeze,
    pw_cnt_glitch,
    quiesce_done
);

  `include "bza_params.vh"
  `include "bza_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire power_fail_n;
  input wire [BZA_DEBOUNCE_W-1:0] cr_debounce;
  input wire jw_summary_done;
  input wire jw_idle;
  input wire jw_stopped;
  input wire ap_idle;
  input wire ap_stopped;
  input wire rd_stopped;
  input wire rp_busy;
  input wire rp_quiesced;
  input wire [4:0] ax_rd_outstanding;
  input wire [4:0] ax_wr_outstanding;
  output wire pw_taken;
  output wire pw_freeze;
  output wire pw_cnt_glitch;
  output wire quiesce_done;

  // Synchronize power_fail_n
  wire power_good;

  bza_sync #(
      .RESET_VALUE(1'b1)
  ) u_power_sync (
      .clk(clk),
      .rst_n(rst_n),
      .d(power_fail_n),
      .q(power_good)
  );

  // Debounce
  // The low run is taken on its cr_debounce-th cycle. A run that ends earlier
  // is counted as a glitch.
  reg [BZA_DEBOUNCE_W-1:0] low_count;
  reg taken;
  reg glitch;
  wire [BZA_DEBOUNCE_W:0] low_next = {1'b0, low_count} + 1'b1;
  wire take = !taken && !power_good && (low_next >= {1'b0, cr_debounce});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_count <= {BZA_DEBOUNCE_W{1'b0}};
      taken <= 1'b0;
      glitch <= 1'b0;
    end else begin
      glitch <= 1'b0;
      if (!taken) begin
        if (!power_good) begin
          low_count <= low_next[BZA_DEBOUNCE_W-1:0];
          if (take) begin
            taken <= 1'b1;
          end
        end else begin
          low_count <= {BZA_DEBOUNCE_W{1'b0}};
          glitch <= (low_count != {BZA_DEBOUNCE_W{1'b0}});
        end
      end
    end
  end

  assign pw_taken = taken;
  assign pw_freeze = taken;
  assign pw_cnt_glitch = glitch;

  // Quiesce
  // A power fail taken while replay walks the ring waits for replay alone,
  // because the journal writer reports its summary as done when no journal
  // was opened. After a fatal error no record can become durable, so the
  // end comes once the three units that issue have stopped and the memory
  // port has drained.
  reg  replay_mode;
  reg  done;
  wire no_outstanding = (ax_rd_outstanding == 5'd0) && (ax_wr_outstanding == 5'd0);
  wire replay_quiet = replay_mode && rp_quiesced;
  wire journal_quiet = !replay_mode && !rp_busy && jw_summary_done && jw_idle && ap_idle;
  wire fatal_quiet = !replay_mode && jw_stopped && ap_stopped && rd_stopped && no_outstanding;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_mode <= 1'b0;
      done <= 1'b0;
    end else begin
      if (take) begin
        replay_mode <= rp_busy;
      end
      if (taken && (replay_quiet || journal_quiet || fatal_quiet)) begin
        done <= 1'b1;
      end
    end
  end

  assign quiesce_done = done;

endmodule
