// =============================================================================
// pdc_timing_props.sv : shadow timing model and legality properties
// =============================================================================

module pdc_timing_props
  import pdc_pkg::*;
#(
    parameter int unsigned RANKS      = 1,
    parameter int unsigned BankGroups = 2,
    parameter int unsigned AgeWidth   = 12
) (
    input logic      clk_i,
    input logic      rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t      cfg_i,
    input dram_cmd_t row_cmd_i,
    input dram_cmd_t cas_cmd_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input legal_t    legal_now_i,
    input legal_t    legal_next_i
);

  `include "pdc_assert.svh"

  // ===========================================================================
  // Ages
  // ===========================================================================

  // Memory clocks from each last command to phase 0 of this clock. A command
  // on phase p is then age + p after it. Ages saturate, and reset means never.
  typedef logic [AgeWidth-1:0] age_t;

  localparam age_t Never = '1;

  function automatic age_t grow(input age_t age);
    return (age > Never - age_t'(2)) ? Never : age + age_t'(2);
  endfunction

  function automatic age_t fresh(input logic phase);
    return phase ? age_t'(1) : age_t'(2);
  endfunction

  // Sums are kept two bits wider than an age, which holds every distance as
  // long as the ages saturate above the largest one.
  typedef logic [AgeWidth+1:0] span_t;

  // Distance of the command at phase p from an event, compared with T
  function automatic logic apart(input age_t age, input logic phase, input int distance);
    return (distance <= 0) || (span_t'(age) + span_t'(phase) >= span_t'(distance));
  endfunction

  // The same, for a command on phase p of this clock (view 0) or the next
  function automatic logic clear(input age_t age, input int view, input int phase,
                                 input int distance);
    return (distance <= 0) || (span_t'(age) + span_t'(2 * view + phase) >= span_t'(distance));
  endfunction

  age_t bank_act_q    [RanksMax] [BankGroupsMax] [BanksPerGroup];
  age_t bank_pre_q    [RanksMax] [BankGroupsMax] [BanksPerGroup];
  age_t bank_rd_q     [RanksMax] [BankGroupsMax] [BanksPerGroup];
  age_t bank_wr_q     [RanksMax] [BankGroupsMax] [BanksPerGroup];
  age_t group_act_q   [RanksMax] [BankGroupsMax];
  age_t group_cas_q   [RanksMax] [BankGroupsMax];
  age_t group_wr_q    [RanksMax] [BankGroupsMax];
  age_t rank_act_q    [RanksMax] [            4];
  age_t rank_cas_q    [RanksMax];
  age_t rank_rd_q     [RanksMax];
  age_t rank_wr_q     [RanksMax];
  age_t rank_pre_q    [RanksMax];
  age_t rank_ref_q    [RanksMax];
  age_t rank_mrs_q    [RanksMax];
  age_t rank_dll_q    [RanksMax];
  age_t rank_zqcs_q   [RanksMax];
  age_t rank_zqcl_q   [RanksMax];
  age_t rank_sre_q    [RanksMax];
  age_t rank_srx_q    [RanksMax];
  logic self_refresh_q[RanksMax];
  age_t any_rd_q;

  logic row_valid;
  logic cas_valid;
  logic row_phase;
  logic cas_phase;
  int   row_rank;
  int   row_group;
  int   row_bank;
  int   cas_rank;
  int   cas_group;
  int   cas_bank;
  logic row_dll_reset;

  assign row_valid = row_cmd_i.valid;
  assign cas_valid = cas_cmd_i.valid;
  assign row_phase = row_cmd_i.phase;
  assign cas_phase = cas_cmd_i.phase;
  assign row_rank = int'(row_cmd_i.rank);
  assign row_group = int'(row_cmd_i.bg);
  assign row_bank = int'(row_cmd_i.bank);
  assign cas_rank = int'(cas_cmd_i.rank);
  assign cas_group = int'(cas_cmd_i.bg);
  assign cas_bank = int'(cas_cmd_i.bank);
  assign row_dll_reset = (row_cmd_i.op == CMD_MRS) && !row_cmd_i.bg[0] && (row_cmd_i.bank == '0)
                      && row_cmd_i.addr[8];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int r = 0; r < RanksMax; r++) begin
        for (int g = 0; g < BankGroupsMax; g++) begin
          for (int b = 0; b < BanksPerGroup; b++) begin
            bank_act_q[r][g][b] <= Never;
            bank_pre_q[r][g][b] <= Never;
            bank_rd_q[r][g][b]  <= Never;
            bank_wr_q[r][g][b]  <= Never;
          end
          group_act_q[r][g] <= Never;
          group_cas_q[r][g] <= Never;
          group_wr_q[r][g]  <= Never;
        end
        for (int i = 0; i < 4; i++) begin
          rank_act_q[r][i] <= Never;
        end
        rank_cas_q[r]     <= Never;
        rank_rd_q[r]      <= Never;
        rank_wr_q[r]      <= Never;
        rank_pre_q[r]     <= Never;
        rank_ref_q[r]     <= Never;
        rank_mrs_q[r]     <= Never;
        rank_dll_q[r]     <= Never;
        rank_zqcs_q[r]    <= Never;
        rank_zqcl_q[r]    <= Never;
        rank_sre_q[r]     <= Never;
        rank_srx_q[r]     <= Never;
        self_refresh_q[r] <= 1'b0;
      end
      any_rd_q <= Never;
    end else begin
      // Time passes
      for (int r = 0; r < RanksMax; r++) begin
        for (int g = 0; g < BankGroupsMax; g++) begin
          for (int b = 0; b < BanksPerGroup; b++) begin
            bank_act_q[r][g][b] <= grow(bank_act_q[r][g][b]);
            bank_pre_q[r][g][b] <= grow(bank_pre_q[r][g][b]);
            bank_rd_q[r][g][b]  <= grow(bank_rd_q[r][g][b]);
            bank_wr_q[r][g][b]  <= grow(bank_wr_q[r][g][b]);
          end
          group_act_q[r][g] <= grow(group_act_q[r][g]);
          group_cas_q[r][g] <= grow(group_cas_q[r][g]);
          group_wr_q[r][g]  <= grow(group_wr_q[r][g]);
        end
        for (int i = 0; i < 4; i++) begin
          rank_act_q[r][i] <= grow(rank_act_q[r][i]);
        end
        rank_cas_q[r]  <= grow(rank_cas_q[r]);
        rank_rd_q[r]   <= grow(rank_rd_q[r]);
        rank_wr_q[r]   <= grow(rank_wr_q[r]);
        rank_pre_q[r]  <= grow(rank_pre_q[r]);
        rank_ref_q[r]  <= grow(rank_ref_q[r]);
        rank_mrs_q[r]  <= grow(rank_mrs_q[r]);
        rank_dll_q[r]  <= grow(rank_dll_q[r]);
        rank_zqcs_q[r] <= grow(rank_zqcs_q[r]);
        rank_zqcl_q[r] <= grow(rank_zqcl_q[r]);
        rank_sre_q[r]  <= grow(rank_sre_q[r]);
        rank_srx_q[r]  <= grow(rank_srx_q[r]);
      end
      any_rd_q <= grow(any_rd_q);

      // Row command
      if (row_valid) begin
        unique case (row_cmd_i.op)
          CMD_ACT: begin
            bank_act_q[row_rank][row_group][row_bank] <= fresh(row_phase);
            group_act_q[row_rank][row_group]          <= fresh(row_phase);
            for (int i = 1; i < 4; i++) begin
              rank_act_q[row_rank][i] <= grow(rank_act_q[row_rank][i-1]);
            end
            rank_act_q[row_rank][0] <= fresh(row_phase);
          end
          CMD_PRE: begin
            bank_pre_q[row_rank][row_group][row_bank] <= fresh(row_phase);
            rank_pre_q[row_rank]                      <= fresh(row_phase);
          end
          CMD_PREA: begin
            for (int g = 0; g < BankGroupsMax; g++) begin
              for (int b = 0; b < BanksPerGroup; b++) begin
                bank_pre_q[row_rank][g][b] <= fresh(row_phase);
              end
            end
            rank_pre_q[row_rank] <= fresh(row_phase);
          end
          CMD_REF:  rank_ref_q[row_rank] <= fresh(row_phase);
          CMD_ZQCS: rank_zqcs_q[row_rank] <= fresh(row_phase);
          CMD_ZQCL: rank_zqcl_q[row_rank] <= fresh(row_phase);
          CMD_MRS: begin
            rank_mrs_q[row_rank] <= fresh(row_phase);
            if (row_dll_reset) rank_dll_q[row_rank] <= fresh(row_phase);
          end
          CMD_SRE: begin
            rank_sre_q[row_rank]     <= fresh(row_phase);
            self_refresh_q[row_rank] <= 1'b1;
          end
          CMD_SRX: begin
            rank_srx_q[row_rank]     <= fresh(row_phase);
            self_refresh_q[row_rank] <= 1'b0;
          end
          default:  ;
        endcase
      end

      // CAS
      if (cas_valid) begin
        group_cas_q[cas_rank][cas_group] <= fresh(cas_phase);
        rank_cas_q[cas_rank]             <= fresh(cas_phase);
        if (cas_cmd_i.op == CMD_RD) begin
          bank_rd_q[cas_rank][cas_group][cas_bank] <= fresh(cas_phase);
          rank_rd_q[cas_rank]                      <= fresh(cas_phase);
          any_rd_q                                 <= fresh(cas_phase);
        end else begin
          bank_wr_q[cas_rank][cas_group][cas_bank] <= fresh(cas_phase);
          group_wr_q[cas_rank][cas_group]          <= fresh(cas_phase);
          rank_wr_q[cas_rank]                      <= fresh(cas_phase);
        end
      end
    end
  end

  // ===========================================================================
  // Distances
  // ===========================================================================

  int rl;
  int cwl;
  int rtrs;

  assign rl   = int'(cfg_i.cl) + (cfg_i.rd_dbi_en ? 2 : 0);
  assign cwl  = int'(cfg_i.cwl);
  assign rtrs = int'(cfg_i.rtrs);

  // ===========================================================================
  // Row command properties
  // ===========================================================================

  logic row_act;
  logic row_pre;
  logic row_prea;
  logic row_mrs;
  logic row_srx;
  logic row_needs_idle;
  logic row_free;
  logic row_mrs_free;

  assign row_act = row_valid && (row_cmd_i.op == CMD_ACT);
  assign row_pre = row_valid && (row_cmd_i.op == CMD_PRE);
  assign row_prea = row_valid && (row_cmd_i.op == CMD_PREA);
  assign row_mrs = row_valid && (row_cmd_i.op == CMD_MRS);
  assign row_srx = row_valid && (row_cmd_i.op == CMD_SRX);
  assign row_needs_idle = row_valid && (row_cmd_i.op inside {CMD_REF, CMD_ZQCS, CMD_ZQCL,
                                                             CMD_SRE, CMD_MRS});

  // tRFC, tZQCS, tZQinit, tMOD and tXS before any command but MRS and SRX
  always_comb begin
    row_free = apart(rank_ref_q[row_rank], row_phase, int'(cfg_i.rfc));
    row_free &= apart(rank_zqcs_q[row_rank], row_phase, int'(cfg_i.zqcs));
    row_free &= apart(rank_zqcl_q[row_rank], row_phase, int'(cfg_i.zqinit));
    row_free &= apart(rank_mrs_q[row_rank], row_phase, int'(cfg_i.mod));
    row_free &= apart(rank_srx_q[row_rank], row_phase, int'(cfg_i.xs));
  end

  always_comb begin
    row_mrs_free = apart(rank_ref_q[row_rank], row_phase, int'(cfg_i.rfc));
    row_mrs_free &= apart(rank_zqcs_q[row_rank], row_phase, int'(cfg_i.zqcs));
    row_mrs_free &= apart(rank_zqcl_q[row_rank], row_phase, int'(cfg_i.zqinit));
    row_mrs_free &= apart(rank_mrs_q[row_rank], row_phase, int'(cfg_i.mrd));
    row_mrs_free &= apart(rank_srx_q[row_rank], row_phase, int'(cfg_i.xs));
  end

  // Bank
  `PDC_ASSERT(ActAfterAct, !row_act || apart(bank_act_q[row_rank][row_group][row_bank], row_phase,
                                             int'(cfg_i.rc)))
  `PDC_ASSERT(ActAfterPre, !row_act || apart(bank_pre_q[row_rank][row_group][row_bank], row_phase,
                                             int'(cfg_i.rp)))
  `PDC_ASSERT(PreAfterAct, !row_pre || apart(bank_act_q[row_rank][row_group][row_bank], row_phase,
                                             int'(cfg_i.ras)))
  `PDC_ASSERT(PreAfterRead, !row_pre || apart(bank_rd_q[row_rank][row_group][row_bank], row_phase,
                                              int'(cfg_i.rtp)))
  `PDC_ASSERT(PreAfterWrite, !row_pre || apart(bank_wr_q[row_rank][row_group][row_bank], row_phase,
                                               cwl + 4 + int'(cfg_i.wr)))

  // Bank group and rank
  `PDC_ASSERT(ActGroupSpacing, !row_act || apart(group_act_q[row_rank][row_group], row_phase,
                                                 int'(cfg_i.rrd_l)))
  `PDC_ASSERT(ActRankSpacing, !row_act || apart(rank_act_q[row_rank][0], row_phase,
                                                int'(cfg_i.rrd_s)))
  `PDC_ASSERT(ActFourWindow, !row_act || apart(rank_act_q[row_rank][3], row_phase, int'(cfg_i.faw)))
  `PDC_ASSERT(RowRankFree, !row_valid || row_mrs || row_srx || row_free)
  `PDC_ASSERT(MrsRankFree, !row_mrs || row_mrs_free)
  `PDC_ASSERT(RowRankIdle, !row_needs_idle || apart(rank_pre_q[row_rank], row_phase, int'(cfg_i.rp)
              ))

  // Self-refresh
  `PDC_ASSERT(RowInSelfRefresh, !row_valid || (row_srx == self_refresh_q[row_rank]))
  `PDC_ASSERT(SrxAfterSre, !row_srx || apart(rank_sre_q[row_rank], row_phase, int'(cfg_i.ckesr)))

  // PREA covers every bank of its rank
  for (genvar g = 0; g < BankGroups; g++) begin : g_group
    for (genvar b = 0; b < BanksPerGroup; b++) begin : g_bank
      `PDC_ASSERT(PreaAfterAct, !row_prea || apart(
                  bank_act_q[row_rank][g][b], row_phase, int'(cfg_i.ras)))
      `PDC_ASSERT(PreaAfterRead, !row_prea || apart(
                  bank_rd_q[row_rank][g][b], row_phase, int'(cfg_i.rtp)))
      `PDC_ASSERT(PreaAfterWrite, !row_prea || apart(
                  bank_wr_q[row_rank][g][b], row_phase, cwl + 4 + int'(cfg_i.wr)))
    end
  end

  // ===========================================================================
  // CAS properties
  // ===========================================================================

  logic cas_rd;
  logic cas_wr;
  logic cas_free;

  assign cas_rd = cas_valid && (cas_cmd_i.op == CMD_RD);
  assign cas_wr = cas_valid && (cas_cmd_i.op == CMD_WR);

  always_comb begin
    cas_free = apart(rank_ref_q[cas_rank], cas_phase, int'(cfg_i.rfc));
    cas_free &= apart(rank_zqcs_q[cas_rank], cas_phase, int'(cfg_i.zqcs));
    cas_free &= apart(rank_zqcl_q[cas_rank], cas_phase, int'(cfg_i.zqinit));
    cas_free &= apart(rank_mrs_q[cas_rank], cas_phase, int'(cfg_i.mod));
    cas_free &= apart(rank_srx_q[cas_rank], cas_phase, int'(cfg_i.xs));
  end

  `PDC_ASSERT(CasAfterAct, !cas_valid || apart(bank_act_q[cas_rank][cas_group][cas_bank],
                                               cas_phase, int'(cfg_i.rcd)))
  `PDC_ASSERT(CasGroupSpacing, !cas_valid || apart(group_cas_q[cas_rank][cas_group], cas_phase,
                                                   int'(cfg_i.ccd_l)))
  `PDC_ASSERT(CasRankSpacing, !cas_valid || apart(
              rank_cas_q[cas_rank], cas_phase, int'(cfg_i.ccd_s)))
  `PDC_ASSERT(CasRankFree, !cas_valid || cas_free)
  `PDC_ASSERT(CasOutOfSelfRefresh, !cas_valid || !self_refresh_q[cas_rank])

  // Write to read, counted from the end of the write data
  `PDC_ASSERT(ReadAfterWriteGroup, !cas_rd || apart(group_wr_q[cas_rank][cas_group], cas_phase,
                                                    cwl + 4 + int'(cfg_i.wtr_l)))
  `PDC_ASSERT(ReadAfterWriteRank, !cas_rd || apart(rank_wr_q[cas_rank], cas_phase,
                                                   cwl + 4 + int'(cfg_i.wtr_s)))
  `PDC_ASSERT(ReadAfterDllReset, !cas_rd || apart(rank_dll_q[cas_rank], cas_phase, int'(cfg_i.dllk)
              ))
  `PDC_ASSERT(ReadAfterSrx, !cas_rd || apart(rank_srx_q[cas_rank], cas_phase, int'(cfg_i.xsdll)))

  // Data bus
  `PDC_ASSERT(WriteAfterRead, !cas_wr || apart(any_rd_q, cas_phase, rl + 4 + 2 - cwl))

  for (genvar r = 0; r < RANKS; r++) begin : g_rank
    logic other_rd;
    logic other_wr;

    assign other_rd = cas_rd && (cas_rank != r);
    assign other_wr = cas_wr && (cas_rank != r);

    // Data windows of different ranks are tRTRS apart
    `PDC_ASSERT(SwitchReadRead, !other_rd || apart(rank_rd_q[r], cas_phase, 4 + rtrs))
    `PDC_ASSERT(SwitchWriteRead, !other_rd || apart(rank_wr_q[r], cas_phase, cwl + 4 + rtrs - rl))
    `PDC_ASSERT(SwitchReadWrite, !other_wr || apart(rank_rd_q[r], cas_phase, rl + 4 + rtrs - cwl))
    `PDC_ASSERT(SwitchWriteWrite, !other_wr || apart(rank_wr_q[r], cas_phase, 4 + rtrs))
  end

  // ===========================================================================
  // Exactness
  // ===========================================================================

  // Every answer of the tracker, for this clock and the next, equals the
  // shadow model's, so the tracker allows exactly the legal commands.
  for (genvar r = 0; r < RANKS; r++) begin : g_exact
    logic [1:0][Phases-1:0] any_ok;
    logic [1:0][Phases-1:0] idle_ok;
    logic [1:0][Phases-1:0] prea_ok;
    logic [1:0][Phases-1:0] ref_ok;
    logic [1:0][Phases-1:0] mrs_ok;
    logic [1:0][Phases-1:0] srx_ok;
    logic [1:0][Phases-1:0] ref_answer;
    logic [1:0][Phases-1:0] mrs_answer;
    logic [1:0][Phases-1:0] zq_answer;
    logic [1:0][Phases-1:0] sre_answer;
    logic [1:0][Phases-1:0] srx_answer;
    logic [1:0][Phases-1:0] prea_answer;

    always_comb begin
      for (int v = 0; v < 2; v++) begin
        for (int p = 0; p < int'(Phases); p++) begin
          any_ok[v][p] = !self_refresh_q[r] && clear(rank_ref_q[r], v, p, int'(cfg_i.rfc))
              && clear(rank_zqcs_q[r], v, p, int'(cfg_i.zqcs))
              && clear(rank_zqcl_q[r], v, p, int'(cfg_i.zqinit))
              && clear(rank_mrs_q[r], v, p, int'(cfg_i.mod))
              && clear(rank_srx_q[r], v, p, int'(cfg_i.xs));
          idle_ok[v][p] = clear(rank_pre_q[r], v, p, int'(cfg_i.rp));
          prea_ok[v][p] = any_ok[v][p];
          for (int g = 0; g < int'(BankGroups); g++) begin
            for (int b = 0; b < int'(BanksPerGroup); b++) begin
              prea_ok[v][p] &= clear(bank_act_q[r][g][b], v, p, int'(cfg_i.ras))
                  && clear(bank_rd_q[r][g][b], v, p, int'(cfg_i.rtp))
                  && clear(bank_wr_q[r][g][b], v, p, cwl + 4 + int'(cfg_i.wr));
            end
          end
          ref_ok[v][p] = any_ok[v][p] && idle_ok[v][p];
          mrs_ok[v][p] = !self_refresh_q[r] && idle_ok[v][p]
              && clear(rank_ref_q[r], v, p, int'(cfg_i.rfc))
              && clear(rank_zqcs_q[r], v, p, int'(cfg_i.zqcs))
              && clear(rank_zqcl_q[r], v, p, int'(cfg_i.zqinit))
              && clear(rank_mrs_q[r], v, p, int'(cfg_i.mrd))
              && clear(rank_srx_q[r], v, p, int'(cfg_i.xs));
          srx_ok[v][p] = self_refresh_q[r] && clear(rank_sre_q[r], v, p, int'(cfg_i.ckesr));
        end
      end
    end

    assign prea_answer = {legal_next_i.prea[r], legal_now_i.prea[r]};
    assign ref_answer  = {legal_next_i.ref_cmd[r], legal_now_i.ref_cmd[r]};
    assign mrs_answer  = {legal_next_i.mrs[r], legal_now_i.mrs[r]};
    assign zq_answer   = {legal_next_i.zq[r], legal_now_i.zq[r]};
    assign sre_answer  = {legal_next_i.sre[r], legal_now_i.sre[r]};
    assign srx_answer  = {legal_next_i.srx[r], legal_now_i.srx[r]};

    `PDC_ASSERT(ExactPrea, prea_answer == prea_ok)
    `PDC_ASSERT(ExactRef, ref_answer == ref_ok)
    `PDC_ASSERT(ExactMrs, mrs_answer == mrs_ok)
    `PDC_ASSERT(ExactZq, zq_answer == ref_ok)
    `PDC_ASSERT(ExactSre, sre_answer == ref_ok)
    `PDC_ASSERT(ExactSrx, srx_answer == srx_ok)

    for (genvar g = 0; g < BankGroups; g++) begin : g_group
      for (genvar b = 0; b < BanksPerGroup; b++) begin : g_bank
        localparam int unsigned Id = (r << (BgWidth + BankWidth)) | (g << BankWidth) | b;

        logic [1:0][Phases-1:0] act_ok;
        logic [1:0][Phases-1:0] pre_ok;
        logic [1:0][Phases-1:0] rd_ok;
        logic [1:0][Phases-1:0] wr_ok;
        logic [1:0][Phases-1:0] act_answer;
        logic [1:0][Phases-1:0] pre_answer;
        logic [1:0][Phases-1:0] rd_answer;
        logic [1:0][Phases-1:0] wr_answer;

        always_comb begin
          for (int v = 0; v < 2; v++) begin
            for (int p = 0; p < int'(Phases); p++) begin
              logic cas_ok;
              cas_ok = any_ok[v][p] && clear(bank_act_q[r][g][b], v, p, int'(cfg_i.rcd))
                  && clear(group_cas_q[r][g], v, p, int'(cfg_i.ccd_l))
                  && clear(rank_cas_q[r], v, p, int'(cfg_i.ccd_s));

              act_ok[v][p] = any_ok[v][p] && clear(bank_act_q[r][g][b], v, p, int'(cfg_i.rc))
                  && clear(bank_pre_q[r][g][b], v, p, int'(cfg_i.rp))
                  && clear(group_act_q[r][g], v, p, int'(cfg_i.rrd_l))
                  && clear(rank_act_q[r][0], v, p, int'(cfg_i.rrd_s))
                  && clear(rank_act_q[r][3], v, p, int'(cfg_i.faw));
              pre_ok[v][p] = any_ok[v][p] && clear(bank_act_q[r][g][b], v, p, int'(cfg_i.ras))
                  && clear(bank_rd_q[r][g][b], v, p, int'(cfg_i.rtp))
                  && clear(bank_wr_q[r][g][b], v, p, cwl + 4 + int'(cfg_i.wr));
              rd_ok[v][p] = cas_ok && clear(group_wr_q[r][g], v, p, cwl + 4 + int'(cfg_i.wtr_l))
                  && clear(rank_wr_q[r], v, p, cwl + 4 + int'(cfg_i.wtr_s))
                  && clear(rank_dll_q[r], v, p, int'(cfg_i.dllk))
                  && clear(rank_srx_q[r], v, p, int'(cfg_i.xsdll));
              wr_ok[v][p] = cas_ok && clear(any_rd_q, v, p, rl + 4 + 2 - cwl);
              for (int o = 0; o < int'(RANKS); o++) begin
                if (o != r) begin
                  rd_ok[v][p] &= clear(rank_rd_q[o], v, p, 4 + rtrs)
                      && clear(rank_wr_q[o], v, p, cwl + 4 + rtrs - rl);
                  wr_ok[v][p] &= clear(rank_rd_q[o], v, p, rl + 4 + rtrs - cwl)
                      && clear(rank_wr_q[o], v, p, 4 + rtrs);
                end
              end
            end
          end
        end

        assign act_answer = {legal_next_i.act[Id], legal_now_i.act[Id]};
        assign pre_answer = {legal_next_i.pre[Id], legal_now_i.pre[Id]};
        assign rd_answer  = {legal_next_i.rd[Id], legal_now_i.rd[Id]};
        assign wr_answer  = {legal_next_i.wr[Id], legal_now_i.wr[Id]};

        `PDC_ASSERT(ExactAct, act_answer == act_ok)
        `PDC_ASSERT(ExactPre, pre_answer == pre_ok)
        `PDC_ASSERT(ExactRead, rd_answer == rd_ok)
        `PDC_ASSERT(ExactWrite, wr_answer == wr_ok)
      end
    end
  end

endmodule
