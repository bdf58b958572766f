// =============================================================================
// pdc_maint_refresh.sv : refresh debt and ZQCS interval per rank
// =============================================================================

module pdc_maint_refresh
  import pdc_pkg::*;
#(
    parameter int unsigned RANKS = 1
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  cfg_t                cfg_i,
    input  logic [RanksMax-1:0] run_i,
    input  logic [RanksMax-1:0] rank_idle_i,
    input  logic [RanksMax-1:0] ref_done_i,
    input  logic [RanksMax-1:0] zqcs_done_i,
    output logic                tick_soon_o,
    output logic [RanksMax-1:0] force_o,
    output logic [RanksMax-1:0] want_o,
    output logic [RanksMax-1:0] owed_o,
    output logic [RanksMax-1:0] zqcs_due_o
);

  `include "pdc_assert.svh"

  // DDR4 lets at most eight refreshes be postponed or pulled in
  localparam int unsigned MaxOwed = 8;
  localparam int unsigned DebtWidth = 5;
  localparam int unsigned TimerWidth = $bits(cfg_i.refi) + 1;
  localparam int unsigned LimitWidth = $bits(cfg_i.ref_postpone);
  localparam int unsigned ZqCountWidth = $bits(cfg_i.zqcs_interval);
  localparam logic [TimerWidth-1:0] TimerStep = TimerWidth'(2'd2);

  // ===========================================================================
  // Limits
  // ===========================================================================

  // With refresh disabled only the DDR4 limit forces a refresh. A postpone
  // limit of zero still lets one refresh fall due before it is forced.
  logic [LimitWidth-1:0] force_limit_q;
  logic [LimitWidth-1:0] pullin_limit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      force_limit_q  <= LimitWidth'(MaxOwed);
      pullin_limit_q <= '0;
    end else begin
      if (!cfg_i.refresh_en || (cfg_i.ref_postpone > LimitWidth'(MaxOwed))) begin
        force_limit_q <= LimitWidth'(MaxOwed);
      end else if (cfg_i.ref_postpone == '0) begin
        force_limit_q <= LimitWidth'(1);
      end else begin
        force_limit_q <= cfg_i.ref_postpone;
      end
      pullin_limit_q <= (cfg_i.ref_pullin > LimitWidth'(MaxOwed)) ? LimitWidth'(MaxOwed) :
          cfg_i.ref_pullin;
    end
  end

  // ===========================================================================
  // tREFI timer
  // ===========================================================================

  // The timer counts memory clocks, two per clock, and carries the remainder
  // into the next interval so the average period is exactly tREFI. A tick
  // leaves 0, 1 or 2 in the timer, so the three reload values are kept
  // ready and no adder sits in front of the timer.
  logic [TimerWidth-1:0]                 timer_q;
  logic [           2:0][TimerWidth-1:0] reload_q;
  logic                                  timer_run;
  logic                                  tick;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reload_q <= '0;
    end else begin
      for (int unsigned j = 0; j < 3; j++) begin
        reload_q[j] <= (32'(cfg_i.refi) + j > 2) ? TimerWidth'(32'(cfg_i.refi) + j - 2) : '0;
      end
    end
  end

  // The timer runs while any rank counts
  assign timer_run = |run_i;
  assign tick      = timer_run && (timer_q <= TimerStep);

  // A tick in this clock or one of the next two. An SRE chosen now lowers
  // the rank's CKE register three clocks later, so a tick in that span would
  // be owed at the SRE or counted after it.
  localparam logic [TimerWidth-1:0] SoonSpan = 3 * TimerStep;

  assign tick_soon_o = (timer_q <= SoonSpan);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timer_q <= '0;
    end else if (!timer_run) begin
      timer_q <= TimerWidth'(cfg_i.refi);
    end else if (tick) begin
      timer_q <= reload_q[timer_q[1:0]];
    end else begin
      timer_q <= timer_q - TimerStep;
    end
  end

  // ===========================================================================
  // Debt and ZQCS count per rank
  // ===========================================================================

  for (genvar r = 0; r < RanksMax; r++) begin : g_rank
    if (r < RANKS) begin : g_used
      logic signed [   DebtWidth-1:0] debt_q;
      logic        [ZqCountWidth-1:0] zq_count_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          debt_q <= '0;
        end else begin
          debt_q <= debt_q + $signed(DebtWidth'(tick && run_i[r])) -
              $signed(DebtWidth'(ref_done_i[r]));
        end
      end

      // The due flag is registered. It is compared ahead for each next count
      // and the refresh and ZQCS strobes only select, so the sequencer sees
      // no adder or compare.
      logic zqcs_due_q;
      logic due_after_zqcs;
      logic due_after_ref;
      logic due_unchanged;

      assign due_after_zqcs = cfg_i.zqcs_en && (cfg_i.zqcs_interval <= 8'd1);
      assign due_after_ref = cfg_i.zqcs_en && ((zq_count_q == '1)
          ? ({1'b0, zq_count_q} + 1'b1 >= {1'b0, cfg_i.zqcs_interval})
          : ({1'b0, zq_count_q} + 9'd2 >= {1'b0, cfg_i.zqcs_interval}));
      assign due_unchanged = cfg_i.zqcs_en
          && ({1'b0, zq_count_q} + 1'b1 >= {1'b0, cfg_i.zqcs_interval});

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          zq_count_q <= '0;
          zqcs_due_q <= 1'b0;
        end else if (zqcs_done_i[r]) begin
          zq_count_q <= '0;
          zqcs_due_q <= due_after_zqcs;
        end else if (ref_done_i[r]) begin
          if (zq_count_q != '1) begin
            zq_count_q <= zq_count_q + 1'b1;
          end
          zqcs_due_q <= due_after_ref;
        end else begin
          zqcs_due_q <= due_unchanged;
        end
      end

      assign force_o[r] = (debt_q >= $signed({1'b0, force_limit_q}));
      assign want_o[r] = cfg_i.refresh_en && rank_idle_i[r] && (debt_q + $signed(
          {1'b0, pullin_limit_q}
      ) > 0);
      assign owed_o[r] = (debt_q > 0);
      assign zqcs_due_o[r] = zqcs_due_q;

      `PDC_ASSERT(AtMostEightOwed, debt_q <= $signed(DebtWidth'(MaxOwed)))
      `PDC_ASSERT(AtMostEightAhead, debt_q >= -$signed(DebtWidth'(MaxOwed)))
      `PDC_ASSERT(StoppedOwesNothing, run_i[r] || (debt_q <= 0))
    end else begin : g_unused
      assign force_o[r]    = 1'b0;
      assign want_o[r]     = 1'b0;
      assign owed_o[r]     = 1'b0;
      assign zqcs_due_o[r] = 1'b0;
    end
  end

  `PDC_COVER(RefreshForced, |force_o)

endmodule
