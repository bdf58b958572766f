// =============================================================================
// pdc_maint.sv : init, refresh, ZQ, self-refresh and mode changes
// =============================================================================

module pdc_maint
  import pdc_pkg::*;
#(
    parameter int unsigned RANKS = 1
) (
    input  logic          clk_i,
    input  logic          rst_ni,
    input  cfg_t          cfg_i,
    input  ctrl_cmd_t     ctrl_i,
    output maint_status_t status_o,

    // PHY levels and init handshake
    output dfi_ctrl_t dfi_ctrl_o,
    input  logic      dfi_init_complete_i,

    // Admission and port enable
    output logic admit_en_o,
    output logic port_enable_o,

    // Scheduler
    output logic      [RanksMax-1:0] rank_block_o,
    output logic                     maint_cmd_valid_o,
    output dram_cmd_t                maint_cmd_o,
    input  logic                     maint_cmd_ready_i,
    input  logic      [RanksMax-1:0] rank_idle_i,
    input  logic                     queues_empty_i,
    input  logic                     rd_inflight_empty_i,
    input  legal_t                   legal_now_i
);

  `include "pdc_assert.svh"

  // ===========================================================================
  // Constants and types
  // ===========================================================================

  localparam int unsigned WaitWidth = 20;
  localparam int unsigned MrIdxWidth = 3;
  localparam int unsigned StepWidth = 3;
  localparam int unsigned LastStep = MrCount - 1;
  localparam int unsigned GuardWidth = 3;
  localparam logic [WaitWidth-1:0] WaitStep = WaitWidth'(2'd2);
  localparam logic [RanksMax-1:0] RankMask = RanksMax'((1 << RANKS) - 1);
  localparam logic [RankWidth-1:0] LastRank = RankWidth'(RANKS - 1);

  // Admission can still write the bursts of a line it has started, and the
  // queue flags are registered, so the drain checks them only after a guard.
  localparam logic [GuardWidth-1:0] DrainGuard = '1;

  typedef enum logic [4:0] {
    StIdle,
    StPhyInit,
    StResetHold,
    StCkeWait,
    StXprWait,
    StMrs,
    StMrsWait,
    StZqcl,
    StZqWait,
    StRun,
    StRefPrea,
    StRef,
    StZqcs,
    StDrain,
    StQuiescePrea,
    StSrRef,
    StSelfRefresh,
    StSrx
  } state_e;

  // Init writes the mode registers in the order MR3, MR6, MR5, MR4, MR2, MR1, MR0
  function automatic logic [MrIdxWidth-1:0] init_mr(input logic [StepWidth-1:0] step);
    case (step)
      3'd0:    return 3'd3;
      3'd1:    return 3'd6;
      3'd2:    return 3'd5;
      3'd3:    return 3'd4;
      3'd4:    return 3'd2;
      3'd5:    return 3'd1;
      default: return 3'd0;
    endcase
  endfunction

  function automatic dram_cmd_t make_cmd(input cmd_op_e op, input logic [RankWidth-1:0] rank,
                                         input logic [MrIdxWidth-1:0] mr,
                                         input logic [MrWidth-1:0] opcode);
    dram_cmd_t cmd;

    cmd       = '0;
    cmd.valid = 1'b1;
    cmd.op    = op;
    cmd.rank  = rank;
    if (op == CMD_MRS) begin
      cmd.bg   = BgWidth'(mr[2]);
      cmd.bank = mr[1:0];
      cmd.addr = DfiAddrWidth'(opcode);
    end
    return cmd;
  endfunction

  // ===========================================================================
  // State
  // ===========================================================================

  state_e                     state_q;
  state_e                     state_d;
  dram_cmd_t                  cmd_q;
  dram_cmd_t                  cmd_d;
  logic      [ RankWidth-1:0] rank_q;
  logic      [ RankWidth-1:0] rank_d;
  logic      [ RankWidth-1:0] ref_rank_q;
  logic      [ RankWidth-1:0] ref_rank_d;
  logic      [ StepWidth-1:0] step_q;
  logic      [ StepWidth-1:0] step_d;
  logic      [MrIdxWidth-1:0] mr_index_q;
  logic      [MrIdxWidth-1:0] mr_index_d;
  logic                       mrs_init_q;
  logic                       mrs_init_d;
  logic                       mrs_pending_q;
  logic                       mrs_pending_d;
  logic      [MrIdxWidth-1:0] mrs_req_index_q;
  logic      [MrIdxWidth-1:0] mrs_req_index_d;
  logic      [ WaitWidth-1:0] wait_q;
  logic      [ WaitWidth-1:0] wait_d;
  logic      [GuardWidth-1:0] guard_q;
  logic      [GuardWidth-1:0] guard_d;
  logic      [  RanksMax-1:0] block_q;
  logic      [  RanksMax-1:0] block_d;
  logic      [  RanksMax-1:0] cke_q;
  logic      [  RanksMax-1:0] cke_d;
  logic                       reset_n_q;
  logic                       reset_n_d;
  logic                       init_start_q;
  logic                       init_start_d;
  logic                       admit_q;
  logic                       admit_d;
  logic                       init_done_q;
  logic                       init_done_d;
  logic                       sr_active_q;
  logic                       sr_active_d;
  logic                       mrs_done_q;
  logic                       mrs_done_d;
  logic      [MrIdxWidth-1:0] mrs_done_index_q;
  logic      [MrIdxWidth-1:0] mrs_done_index_d;
  logic      [   MrWidth-1:0] mrs_value_q;
  logic                       zq_next_q;
  logic                       zq_next_d;

  logic                       sent_q;
  logic                       accepted;
  logic                       wait_done;
  logic                       last_rank;
  logic      [ WaitWidth-1:0] zq_wait;
  logic      [  RanksMax-1:0] refresh_run;
  logic                       tick_soon;
  logic      [  RanksMax-1:0] ref_force;
  logic      [  RanksMax-1:0] ref_want;
  logic      [  RanksMax-1:0] early_ready;
  logic      [  RanksMax-1:0] ref_owed;
  logic      [  RanksMax-1:0] zqcs_due;
  logic      [  RanksMax-1:0] ref_done;
  logic      [  RanksMax-1:0] zqcs_done;
  logic      [ RankWidth-1:0] force_rank;
  logic      [ RankWidth-1:0] want_rank;

  // The scheduler's ready arrives late in the clock, so it only clears the
  // command valid and is registered. The sequencer moves on in the next
  // clock, when the command is in the DFI command register.
  assign accepted = sent_q;
  assign wait_done = (wait_q == '0);
  assign last_rank = (rank_q == LastRank);
  assign zq_wait = (cfg_i.zqinit > cfg_i.dllk) ? WaitWidth'(cfg_i.zqinit) : WaitWidth'(cfg_i.dllk);

  // A pending command stops every row command of the scheduler, so an early
  // refresh starts only once its PREA is legal. Otherwise a chain of early
  // refreshes on an idle rank holds the busy rank for tRFC each.
  for (genvar r = 0; r < RanksMax; r++) begin : g_early
    assign early_ready[r] = ref_want[r] && (|legal_now_i.prea[r]);
  end

  // Lowest rank first
  assign force_rank = ref_force[0] ? '0 : RankWidth'(1);
  assign want_rank  = early_ready[0] ? '0 : RankWidth'(1);

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  always_comb begin
    state_d          = state_q;
    cmd_d            = cmd_q;
    rank_d           = rank_q;
    ref_rank_d       = ref_rank_q;
    step_d           = step_q;
    mr_index_d       = mr_index_q;
    mrs_init_d       = mrs_init_q;
    mrs_pending_d    = mrs_pending_q;
    mrs_req_index_d  = mrs_req_index_q;
    wait_d           = (wait_q > WaitStep) ? wait_q - WaitStep : '0;
    guard_d          = (guard_q != '0) ? guard_q - 1'b1 : '0;
    block_d          = block_q;
    cke_d            = cke_q;
    reset_n_d        = reset_n_q;
    init_start_d     = init_start_q;
    admit_d          = admit_q;
    init_done_d      = init_done_q;
    sr_active_d      = sr_active_q;
    mrs_done_d       = 1'b0;
    mrs_done_index_d = mrs_done_index_q;
    zq_next_d        = zq_next_q;
    ref_done         = '0;
    zqcs_done        = '0;

    // Run-time mode-register request
    if (ctrl_i.mrs_req && init_done_q && !mrs_pending_q) begin
      mrs_pending_d   = 1'b1;
      mrs_req_index_d = ctrl_i.mrs_index;
    end

    case (state_q)
      // Reset, CKE and DFI init
      StIdle: begin
        if (ctrl_i.start) begin
          init_start_d = 1'b1;
          state_d      = StPhyInit;
        end
      end

      StPhyInit: begin
        if (dfi_init_complete_i) begin
          init_start_d = 1'b0;
          wait_d       = cfg_i.init_reset;
          state_d      = StResetHold;
        end
      end

      StResetHold: begin
        if (wait_done) begin
          reset_n_d = 1'b1;
          wait_d    = cfg_i.init_cke;
          state_d   = StCkeWait;
        end
      end

      StCkeWait: begin
        if (wait_done) begin
          cke_d   = RankMask;
          wait_d  = WaitWidth'(cfg_i.xpr);
          state_d = StXprWait;
        end
      end

      StXprWait: begin
        if (wait_done) begin
          step_d     = '0;
          rank_d     = '0;
          mrs_init_d = 1'b1;
          mr_index_d = init_mr('0);
          cmd_d      = make_cmd(CMD_MRS, '0, init_mr('0), cfg_i.mr[init_mr('0)]);
          state_d    = StMrs;
        end
      end

      // Mode-register writes, at init and at run time
      StMrs: begin
        if (accepted) begin
          if (last_rank) begin
            wait_d  = WaitWidth'(cfg_i.mod);
            state_d = StMrsWait;
          end else begin
            rank_d = rank_q + 1'b1;
            cmd_d  = make_cmd(CMD_MRS, rank_q + 1'b1, mr_index_q, MrWidth'(cmd_q.addr));
          end
        end
      end

      StMrsWait: begin
        if (wait_done) begin
          mrs_done_d       = 1'b1;
          mrs_done_index_d = mr_index_q;
          rank_d           = '0;
          if (!mrs_init_q) begin
            mrs_pending_d = 1'b0;
            block_d       = '0;
            admit_d       = 1'b1;
            state_d       = StRun;
          end else if (step_q == StepWidth'(LastStep)) begin
            cmd_d   = make_cmd(CMD_ZQCL, '0, '0, '0);
            state_d = StZqcl;
          end else begin
            step_d = step_q + 1'b1;
            mr_index_d = init_mr(step_q + 1'b1);
            cmd_d = make_cmd(CMD_MRS, '0, init_mr(step_q + 1'b1), cfg_i.mr[init_mr(step_q+1'b1)]);
            state_d = StMrs;
          end
        end
      end

      StZqcl: begin
        if (accepted) begin
          if (last_rank) begin
            wait_d  = zq_wait;
            state_d = StZqWait;
          end else begin
            rank_d = rank_q + 1'b1;
            cmd_d  = make_cmd(CMD_ZQCL, rank_q + 1'b1, '0, '0);
          end
        end
      end

      StZqWait: begin
        if (wait_done) begin
          init_done_d = 1'b1;
          admit_d     = 1'b1;
          block_d     = '0;
          mrs_init_d  = 1'b0;
          state_d     = StRun;
        end
      end

      // Normal operation. A forced refresh goes ahead of a quiesce, and a
      // quiesce ahead of a refresh pulled in on an idle rank.
      StRun: begin
        if (|ref_force) begin
          block_d[force_rank] = 1'b1;
          ref_rank_d          = force_rank;
          cmd_d               = make_cmd(CMD_PREA, force_rank, '0, '0);
          state_d             = StRefPrea;
        end else if (mrs_pending_q || ctrl_i.sr_req) begin
          admit_d = 1'b0;
          guard_d = DrainGuard;
          state_d = StDrain;
        end else if (|early_ready) begin
          block_d[want_rank] = 1'b1;
          ref_rank_d         = want_rank;
          cmd_d              = make_cmd(CMD_PREA, want_rank, '0, '0);
          state_d            = StRefPrea;
        end
      end

      // Refresh of one rank
      StRefPrea: begin
        if (accepted) begin
          cmd_d   = make_cmd(CMD_REF, ref_rank_q, '0, '0);
          state_d = StRef;
        end
      end

      StRef: begin
        if (accepted) begin
          ref_done[ref_rank_q] = 1'b1;
          if (zqcs_due[ref_rank_q]) begin
            cmd_d   = make_cmd(CMD_ZQCS, ref_rank_q, '0, '0);
            state_d = StZqcs;
          end else begin
            block_d[ref_rank_q] = 1'b0;
            state_d             = admit_q ? StRun : StDrain;
          end
        end
      end

      StZqcs: begin
        if (accepted) begin
          zqcs_done[ref_rank_q] = 1'b1;
          block_d[ref_rank_q]   = 1'b0;
          state_d               = admit_q ? StRun : StDrain;
        end
      end

      // Quiesce for self-refresh or a mode-register write
      StDrain: begin
        if (|ref_force) begin
          block_d[force_rank] = 1'b1;
          ref_rank_d          = force_rank;
          cmd_d               = make_cmd(CMD_PREA, force_rank, '0, '0);
          state_d             = StRefPrea;
        end else if (!mrs_pending_q && !ctrl_i.sr_req) begin
          admit_d = 1'b1;
          state_d = StRun;
        end else if ((guard_q == '0) && queues_empty_i && rd_inflight_empty_i) begin
          block_d = RankMask;
          rank_d  = '0;
          state_d = StQuiescePrea;
        end
      end

      // Each PREA is chosen only once it is legal, so a request cleared while
      // the last WRITE's recovery runs still stops the quiesce
      StQuiescePrea: begin
        if (accepted) begin
          if (!last_rank) begin
            rank_d = rank_q + 1'b1;
          end else if (mrs_pending_q) begin
            rank_d     = '0;
            mrs_init_d = 1'b0;
            mr_index_d = mrs_req_index_q;
            cmd_d      = make_cmd(CMD_MRS, '0, mrs_req_index_q, cfg_i.mr[mrs_req_index_q]);
            state_d    = StMrs;
          end else begin
            rank_d  = '0;
            state_d = StSrRef;
          end
        end else if (!cmd_q.valid && !mrs_pending_q && !ctrl_i.sr_req) begin
          block_d = '0;
          admit_d = 1'b1;
          state_d = StRun;
        end else if (!cmd_q.valid && (|legal_now_i.prea[rank_q])) begin
          cmd_d = make_cmd(CMD_PREA, rank_q, '0, '0);
        end
      end

      // Self-refresh entry, one rank at a time. Each command is chosen only
      // in a clock in which it is legal, so the scheduler takes it in the
      // next clock and the request, the count and the ZQCS flag are looked
      // at again in every clock of waiting.
      StSrRef: begin
        if (accepted && (cmd_q.op == CMD_REF)) begin
          ref_done[rank_q] = 1'b1;
          zq_next_d        = zqcs_due[rank_q];
        end else if (accepted && (cmd_q.op == CMD_ZQCS)) begin
          zqcs_done[rank_q] = 1'b1;
          zq_next_d         = 1'b0;
        end else if (accepted) begin
          cke_d[rank_q] = 1'b0;
          if (last_rank) begin
            sr_active_d = 1'b1;
            state_d     = StSelfRefresh;
          end else begin
            rank_d = rank_q + 1'b1;
          end
        end else if (!cmd_q.valid) begin
          if (!ctrl_i.sr_req && cke_q[0]) begin
            zq_next_d = 1'b0;
            block_d   = '0;
            admit_d   = 1'b1;
            state_d   = StRun;
          end else if (zq_next_q) begin
            if (|legal_now_i.zq[rank_q]) begin
              cmd_d = make_cmd(CMD_ZQCS, rank_q, '0, '0);
            end
          end else if (ref_owed[rank_q]) begin
            if (|legal_now_i.ref_cmd[rank_q]) begin
              cmd_d = make_cmd(CMD_REF, rank_q, '0, '0);
            end
          end else if (!tick_soon && (|legal_now_i.sre[rank_q])) begin
            cmd_d = make_cmd(CMD_SRE, rank_q, '0, '0);
          end
        end
      end

      StSelfRefresh: begin
        if (!ctrl_i.sr_req) begin
          rank_d  = '0;
          cmd_d   = make_cmd(CMD_SRX, '0, '0, '0);
          state_d = StSrx;
        end
      end

      StSrx: begin
        if (accepted) begin
          cke_d[rank_q] = 1'b1;
          if (last_rank) begin
            sr_active_d = 1'b0;
            block_d     = '0;
            admit_d     = 1'b1;
            state_d     = StRun;
          end else begin
            rank_d = rank_q + 1'b1;
            cmd_d  = make_cmd(CMD_SRX, rank_q + 1'b1, '0, '0);
          end
        end
      end

      default: begin
        state_d = StIdle;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q          <= StIdle;
      cmd_q            <= '0;
      rank_q           <= '0;
      ref_rank_q       <= '0;
      step_q           <= '0;
      mr_index_q       <= '0;
      mrs_init_q       <= 1'b0;
      mrs_pending_q    <= 1'b0;
      mrs_req_index_q  <= '0;
      wait_q           <= '0;
      guard_q          <= '0;
      block_q          <= RankMask;
      cke_q            <= '0;
      reset_n_q        <= 1'b0;
      init_start_q     <= 1'b0;
      admit_q          <= 1'b0;
      init_done_q      <= 1'b0;
      sr_active_q      <= 1'b0;
      mrs_done_q       <= 1'b0;
      mrs_done_index_q <= '0;
      mrs_value_q      <= '0;
      zq_next_q        <= 1'b0;
      sent_q           <= 1'b0;
    end else begin
      state_q          <= state_d;
      cmd_q            <= cmd_d;
      sent_q           <= maint_cmd_ready_i;
      rank_q           <= rank_d;
      ref_rank_q       <= ref_rank_d;
      step_q           <= step_d;
      mr_index_q       <= mr_index_d;
      mrs_init_q       <= mrs_init_d;
      mrs_pending_q    <= mrs_pending_d;
      mrs_req_index_q  <= mrs_req_index_d;
      wait_q           <= wait_d;
      guard_q          <= guard_d;
      block_q          <= block_d;
      cke_q            <= cke_d;
      reset_n_q        <= reset_n_d;
      init_start_q     <= init_start_d;
      admit_q          <= admit_d;
      init_done_q      <= init_done_d;
      sr_active_q      <= sr_active_d;
      mrs_done_q       <= mrs_done_d;
      mrs_done_index_q <= mrs_done_index_d;
      zq_next_q        <= zq_next_d;
      if (accepted && cmd_q.op == CMD_MRS) begin
        mrs_value_q <= MrWidth'(cmd_q.addr);
      end

      // Ready clears the valid straight away
      if (maint_cmd_ready_i) begin
        cmd_q.valid <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Refresh bookkeeping
  // ===========================================================================

  // A rank counts tREFI ticks from INIT_DONE until its CKE falls at SRE, and
  // again from the clock after the last SRX.
  for (genvar r = 0; r < RanksMax; r++) begin : g_run
    assign refresh_run[r] = init_done_q && cke_q[r] && (state_q != StSrx);
  end

  pdc_maint_refresh #(
      .RANKS(RANKS)
  ) u_refresh (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .cfg_i      (cfg_i),
      .run_i      (refresh_run),
      .rank_idle_i(rank_idle_i),
      .ref_done_i (ref_done),
      .zqcs_done_i(zqcs_done),
      .tick_soon_o(tick_soon),
      .force_o    (ref_force),
      .want_o     (ref_want),
      .owed_o     (ref_owed),
      .zqcs_due_o (zqcs_due)
  );

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign status_o = '{
          init_done: init_done_q,
          sr_active: sr_active_q,
          mrs_busy: mrs_pending_q,
          mrs_done: mrs_done_q,
          mrs_done_index: mrs_done_index_q,
          mrs_done_value: mrs_value_q
      };

  assign dfi_ctrl_o = '{dram_reset_n: reset_n_q, cke: cke_q, init_start: init_start_q};

  assign admit_en_o = admit_q;
  assign port_enable_o = init_done_q;
  assign rank_block_o = block_q;
  assign maint_cmd_valid_o = cmd_q.valid;
  assign maint_cmd_o = cmd_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `PDC_ASSERT(ReadyOnlyWhenValid, !maint_cmd_ready_i || maint_cmd_valid_o)
  `PDC_ASSERT(CommandHeldUntilReady,
              (maint_cmd_valid_o && !maint_cmd_ready_i) |=> (maint_cmd_valid_o && $stable
              (maint_cmd_o)))
  `PDC_ASSERT(
      CommandIsMaintenance,
      !maint_cmd_valid_o || (maint_cmd_o.op inside {CMD_PREA, CMD_REF, CMD_MRS, CMD_ZQCL, CMD_ZQCS, CMD_SRE, CMD_SRX}))
  `PDC_ASSERT(AdmitOnlyAfterInit, !admit_en_o || init_done_q)
  `PDC_ASSERT(RefreshRankBlocked,
              !(maint_cmd_valid_o && (maint_cmd_o.op == CMD_REF)) || rank_block_o[maint_cmd_o.rank])
  `PDC_ASSERT(RanksInBuild, (rank_block_o & ~RankMask) == '0 && (cke_q & ~RankMask) == '0)
  // The tick guard of the entry counts on each command being taken at once
  `PDC_ASSERT(
      EntryCommandTakenAtOnce,
      !((state_q inside {StQuiescePrea, StSrRef}) && maint_cmd_valid_o) || maint_cmd_ready_i)
  `PDC_ASSERT(NothingOwedAtSre,
              !(maint_cmd_valid_o && (maint_cmd_o.op == CMD_SRE)) || !ref_owed[maint_cmd_o.rank])
  `PDC_ASSERT(NoEntryCommandAfterClear,
              !((state_q == StSrRef) && !cmd_q.valid && cmd_d.valid) || ctrl_i.sr_req || !cke_q[0])
  `PDC_ASSERT(
      NoQuiescePreaAfterClear,
      !((state_q == StQuiescePrea) && !cmd_q.valid && cmd_d.valid) || ctrl_i.sr_req || mrs_pending_q)
  `PDC_ASSERT_KNOWN(OutputsKnown, {status_o, dfi_ctrl_o, admit_en_o, port_enable_o, rank_block_o,
                                   maint_cmd_valid_o})

  `PDC_COVER(
      PulledInRefresh,
      (state_q == StRun) && !(|ref_force) && (|early_ready) && !mrs_pending_q && !ctrl_i.sr_req)
  `PDC_COVER(ForcedRefreshWhileDraining, (state_q == StDrain) && (|ref_force))
  `PDC_COVER(ZqcsAfterRefresh, (state_q == StZqcs) && accepted)
  `PDC_COVER(SelfRefreshEntered, sr_active_q)
  `PDC_COVER(
      SreWaitsForTick,
      (state_q == StSrRef) && !cmd_q.valid && !accepted && !zq_next_q && !ref_owed[rank_q] && tick_soon && ctrl_i.sr_req)
  `PDC_COVER(EntryAbandoned, (state_q == StSrRef) && (state_d == StRun))
  `PDC_COVER(RunTimeModeWrite, mrs_done_q && init_done_q)

endmodule
