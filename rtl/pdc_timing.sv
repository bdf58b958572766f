// =============================================================================
// pdc_timing.sv : DRAM timing tracker
// =============================================================================

module pdc_timing
  import pdc_pkg::*;
  import pdc_timing_pkg::*;
#(
    parameter int unsigned DEVICE_WIDTH = 16,
    parameter int unsigned RANKS        = 1
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // Shared structs, of which this unit reads only the timing fields
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                                 cfg_i,
    // Commands on the DFI this clock, from the DFI command register
    input  dram_cmd_t                            row_cmd_i,
    input  dram_cmd_t                            cas_cmd_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // The same commands as holds, decoded ahead of the register with the
    // flags and FAW answers given here
    input  hold_t                                hold_i,
    output close_t                               close_o,
    output logic      [RanksMax-1:0][Limits-1:0] faw_third_next_o,
    output legal_t                               legal_now_o,
    output legal_t                               legal_next_o
);

  `include "pdc_assert.svh"

  localparam int unsigned BankGroups = 1 << bg_bits(DEVICE_WIDTH);

  // ===========================================================================
  // Derived loads and in-flight flags
  // ===========================================================================

  // A command is loaded into the counters one clock after its issue clock,
  // from the DFI command register, so a counter for distance T loaded by a
  // command on phase q takes T + q - 4, floored at zero. A command on phase p
  // is then legal when the counter is at most p.
  function automatic int unsigned load_value(input int distance, input int phase);
    return (distance + phase > 4) ? unsigned'(distance + phase - 4) : 0;
  endfunction

  // The register command itself is checked against T + q - 2, the count it
  // would hold had it been loaded in its issue clock.
  function automatic logic too_close(input int distance, input int phase, input int limit);
    return distance + phase - 2 > limit;
  endfunction

  // The distances, loads and flags are two plain pipeline stages of cfg_i
  // and carry no reset. cfg_i holds its reset values during reset and the
  // static timing registers change only while the controller is idle, so a
  // load is never stale when a command uses it. The first stage keeps the
  // adders of the derived distances away from the compares of the second.
  localparam int unsigned DistWidth = 13;

  logic      [   Dists-1:0][DistWidth-1:0] distance_d;
  logic      [   Dists-1:0][DistWidth-1:0] distance_q;
  logic      [FawWidth-1:0]                faw_q;
  row_load_t [  Phases-1:0]                row_load_d;
  row_load_t [  Phases-1:0]                row_load_q;
  cas_load_t [  Phases-1:0]                cas_load_d;
  cas_load_t [  Phases-1:0]                cas_load_q;
  close_t                                  close_d;
  close_t                                  close_q;

  always_comb begin
    int rl;
    int cwl;
    int rtrs;
    int distance[Dists];

    rl                       = int'(cfg_i.cl) + (cfg_i.rd_dbi_en ? 2 : 0);
    cwl                      = int'(cfg_i.cwl);
    rtrs                     = int'(cfg_i.rtrs);

    distance[DistRcd]        = int'(cfg_i.rcd);
    distance[DistRp]         = int'(cfg_i.rp);
    distance[DistRas]        = int'(cfg_i.ras);
    distance[DistRc]         = int'(cfg_i.rc);
    distance[DistRtp]        = int'(cfg_i.rtp);
    distance[DistWrec]       = cwl + 4 + int'(cfg_i.wr);
    distance[DistCcdS]       = int'(cfg_i.ccd_s);
    distance[DistCcdL]       = int'(cfg_i.ccd_l);
    distance[DistRrdS]       = int'(cfg_i.rrd_s);
    distance[DistRrdL]       = int'(cfg_i.rrd_l);
    distance[DistWtrS]       = cwl + 4 + int'(cfg_i.wtr_s);
    distance[DistWtrL]       = cwl + 4 + int'(cfg_i.wtr_l);
    distance[DistRtw]        = rl + 6 - cwl;
    distance[DistSwitchSame] = 4 + rtrs;
    distance[DistSwitchRtw]  = rl + 4 + rtrs - cwl;
    distance[DistSwitchWtr]  = cwl + 4 + rtrs - rl;
    distance[DistDllk]       = int'(cfg_i.dllk);
    distance[DistXsdll]      = int'(cfg_i.xsdll);
    distance[DistCkesr]      = int'(cfg_i.ckesr);
    distance[DistRfc]        = int'(cfg_i.rfc);
    distance[DistZqcs]       = int'(cfg_i.zqcs);
    distance[DistZqinit]     = int'(cfg_i.zqinit);
    distance[DistMod]        = int'(cfg_i.mod);
    distance[DistXs]         = int'(cfg_i.xs);
    distance[DistMrd]        = int'(cfg_i.mrd);

    for (int d = 0; d < int'(Dists); d++) begin
      distance_d[d] = DistWidth'(unsigned'(distance[d]));
    end
  end

  always_ff @(posedge clk_i) begin
    distance_q <= distance_d;
    faw_q      <= cfg_i.faw;
  end

  always_comb begin
    int distance[Dists];

    for (int d = 0; d < int'(Dists); d++) begin
      distance[d] = int'($signed(distance_q[d]));
    end

    for (int q = 0; q < int'(Phases); q++) begin
      for (int d = 0; d < int'(Dists); d++) begin
        for (int k = 0; k < int'(Limits); k++) begin
          close_d[d][q][k] = too_close(distance[d], q, k);
        end
      end

      row_load_d[q].rcd         = RcdWidth'(load_value(distance[DistRcd], q));
      row_load_d[q].rp          = RpWidth'(load_value(distance[DistRp], q));
      row_load_d[q].ras         = RasWidth'(load_value(distance[DistRas], q));
      row_load_d[q].rc          = RcWidth'(load_value(distance[DistRc], q));
      row_load_d[q].rrd_s       = RrdWidth'(load_value(distance[DistRrdS], q));
      row_load_d[q].rrd_l       = RrdWidth'(load_value(distance[DistRrdL], q));
      row_load_d[q].faw         = FawWidth'(load_value(int'(faw_q), q));
      row_load_d[q].dllk        = DllkWidth'(load_value(distance[DistDllk], q));
      row_load_d[q].xsdll       = XsdllWidth'(load_value(distance[DistXsdll], q));
      row_load_d[q].ckesr       = CkesrWidth'(load_value(distance[DistCkesr], q));
      row_load_d[q].rfc         = RfcWidth'(load_value(distance[DistRfc], q));
      row_load_d[q].zqcs        = ZqcsWidth'(load_value(distance[DistZqcs], q));
      row_load_d[q].zqinit      = ZqinitWidth'(load_value(distance[DistZqinit], q));
      row_load_d[q].mod         = ModWidth'(load_value(distance[DistMod], q));
      row_load_d[q].mrd         = MrdWidth'(load_value(distance[DistMrd], q));
      row_load_d[q].xs          = XsWidth'(load_value(distance[DistXs], q));

      cas_load_d[q].rtp         = RtpWidth'(load_value(distance[DistRtp], q));
      cas_load_d[q].wrec        = WrecWidth'(load_value(distance[DistWrec], q));
      cas_load_d[q].ccd_s       = CcdWidth'(load_value(distance[DistCcdS], q));
      cas_load_d[q].ccd_l       = CcdWidth'(load_value(distance[DistCcdL], q));
      cas_load_d[q].wtr_s       = WtrWidth'(load_value(distance[DistWtrS], q));
      cas_load_d[q].wtr_l       = WtrWidth'(load_value(distance[DistWtrL], q));
      cas_load_d[q].rtw         = RtwWidth'(load_value(distance[DistRtw], q));
      cas_load_d[q].switch_same = SwitchWidth'(load_value(distance[DistSwitchSame], q));
      cas_load_d[q].switch_rtw  = SwitchWidth'(load_value(distance[DistSwitchRtw], q));
      cas_load_d[q].switch_wtr  = SwitchWidth'(load_value(distance[DistSwitchWtr], q));
    end
  end

  always_ff @(posedge clk_i) begin
    row_load_q <= row_load_d;
    cas_load_q <= cas_load_d;
    close_q    <= close_d;
  end

  assign close_o = close_q;

  // ===========================================================================
  // Command decode
  // ===========================================================================

  logic      [BankIdWidth-1:0] row_bank;
  logic      [BankIdWidth-1:0] cas_bank;
  logic                        row_act;
  logic                        row_pre;
  logic                        row_prea;
  logic                        row_ref;
  logic                        row_mrs;
  logic                        row_zqcs;
  logic                        row_zqcl;
  logic                        row_sre;
  logic                        row_srx;
  logic                        row_dll_reset;
  logic                        cas_rd;
  logic                        cas_wr;
  row_load_t                   row_load;
  cas_load_t                   cas_load;

  assign row_bank = {row_cmd_i.rank, row_cmd_i.bg, row_cmd_i.bank};
  assign cas_bank = {cas_cmd_i.rank, cas_cmd_i.bg, cas_cmd_i.bank};

  assign row_act = row_cmd_i.valid && (row_cmd_i.op == CMD_ACT);
  assign row_pre = row_cmd_i.valid && (row_cmd_i.op == CMD_PRE);
  assign row_prea = row_cmd_i.valid && (row_cmd_i.op == CMD_PREA);
  assign row_ref = row_cmd_i.valid && (row_cmd_i.op == CMD_REF);
  assign row_mrs = row_cmd_i.valid && (row_cmd_i.op == CMD_MRS);
  assign row_zqcs = row_cmd_i.valid && (row_cmd_i.op == CMD_ZQCS);
  assign row_zqcl = row_cmd_i.valid && (row_cmd_i.op == CMD_ZQCL);
  assign row_sre = row_cmd_i.valid && (row_cmd_i.op == CMD_SRE);
  assign row_srx = row_cmd_i.valid && (row_cmd_i.op == CMD_SRX);
  assign cas_rd = cas_cmd_i.valid && (cas_cmd_i.op == CMD_RD);
  assign cas_wr = cas_cmd_i.valid && (cas_cmd_i.op == CMD_WR);

  // MR0 is register number {bg[0], bank} = 0, and A8 is its DLL reset bit
  assign row_dll_reset = row_mrs && !row_cmd_i.bg[0] && (row_cmd_i.bank == '0) && row_cmd_i.addr[8];

  assign row_load = row_load_q[row_cmd_i.phase];
  assign cas_load = cas_load_q[cas_cmd_i.phase];

  // ===========================================================================
  // Counters
  // ===========================================================================

  // Every counter is loaded by one kind of command with one distance. A later
  // load is then never below what is left of an earlier one, so no counter
  // compares before it loads. The answers are built from the counters' next
  // counts and registered, and cover every command up to the one before the
  // register command.
  legal_t                base_now_d;
  legal_t                base_now_q;
  legal_t                base_next_d;
  legal_t                base_next_q;
  logic   [RanksMax-1:0] self_refresh;
  logic   [  Limits-1:0] rtw_ok;

  // Most counters are read through their answers alone
  // verilator lint_off PINCONNECTEMPTY

  // Read-to-write turnaround holds on every rank
  pdc_timing_count #(
      .Width(RtwWidth)
  ) u_rtw (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .load_i   (cas_rd),
      .value_i  (cas_load.rtw),
      .limit_i  (cas_load_q[1].rtw),
      .count_o  (),
      .ok_next_o(rtw_ok)
  );

  for (genvar r = 0; r < RanksMax; r++) begin : g_rank
    if (r < RANKS) begin : g_present
      logic                   row_here;
      logic                   cas_here;
      rank_cmd_t              rank_cmd;
      rank_ok_t               rank_ok;
      logic      [Limits-1:0] wr_ok;

      assign row_here = row_cmd_i.valid && (row_cmd_i.rank == RankWidth'(unsigned'(r)));
      assign cas_here = cas_cmd_i.valid && (cas_cmd_i.rank == RankWidth'(unsigned'(r)));

      assign rank_cmd = '{
              act: row_here && row_act,
              pre: row_here && (row_pre || row_prea),
              ref_cmd: row_here && row_ref,
              zqcs: row_here && row_zqcs,
              zqcl: row_here && row_zqcl,
              mrs: row_here && row_mrs,
              dll_reset: row_here && row_dll_reset,
              sre: row_here && row_sre,
              srx: row_here && row_srx,
              cas: cas_here,
              rd: cas_here && cas_rd,
              wr: cas_here && cas_wr,
              other_rd: !cas_here && cas_rd,
              other_wr: !cas_here && cas_wr
          };

      pdc_timing_rank #(
          .RANKS(RANKS)
      ) u_rank (
          .clk_i           (clk_i),
          .rst_ni          (rst_ni),
          .row_load_i      (row_load),
          .cas_load_i      (cas_load),
          .row_limit_i     (row_load_q[1]),
          .cas_limit_i     (cas_load_q[1]),
          .cmd_i           (rank_cmd),
          .ok_o            (rank_ok),
          .self_refresh_o  (self_refresh[r]),
          .faw_third_next_o(faw_third_next_o[r])
      );

      assign wr_ok = rank_ok.wr & rtw_ok;

      for (genvar p = 0; p < Phases; p++) begin : g_rank_answer
        assign base_now_d.prea[r][p]     = rank_ok.prea[p];
        assign base_now_d.ref_cmd[r][p]  = rank_ok.block[p] && rank_ok.idle[p];
        assign base_now_d.zq[r][p]       = rank_ok.block[p] && rank_ok.idle[p];
        assign base_now_d.sre[r][p]      = rank_ok.block[p] && rank_ok.idle[p];
        assign base_now_d.mrs[r][p]      = rank_ok.mrs[p] && rank_ok.idle[p];
        assign base_now_d.srx[r][p]      = rank_ok.srx[p];
        assign base_next_d.prea[r][p]    = rank_ok.prea[Phases+p];
        assign base_next_d.ref_cmd[r][p] = rank_ok.block[Phases+p] && rank_ok.idle[Phases+p];
        assign base_next_d.zq[r][p]      = rank_ok.block[Phases+p] && rank_ok.idle[Phases+p];
        assign base_next_d.sre[r][p]     = rank_ok.block[Phases+p] && rank_ok.idle[Phases+p];
        assign base_next_d.mrs[r][p]     = rank_ok.mrs[Phases+p] && rank_ok.idle[Phases+p];
        assign base_next_d.srx[r][p]     = rank_ok.srx[Phases+p];
      end

      // -----------------------------------------------------------------------
      // Bank groups
      // -----------------------------------------------------------------------

      for (genvar g = 0; g < BankGroupsMax; g++) begin : g_group
        if (g < BankGroups) begin : g_group_present
          logic              row_in_group;
          logic              cas_in_group;
          logic [Limits-1:0] ccd_l_ok;
          logic [Limits-1:0] rrd_l_ok;
          logic [Limits-1:0] wtr_l_ok;

          assign row_in_group = row_here && (row_cmd_i.bg == BgWidth'(unsigned'(g)));
          assign cas_in_group = cas_here && (cas_cmd_i.bg == BgWidth'(unsigned'(g)));

          pdc_timing_count #(
              .Width(CcdWidth)
          ) u_ccd_l (
              .clk_i    (clk_i),
              .rst_ni   (rst_ni),
              .load_i   (cas_in_group),
              .value_i  (cas_load.ccd_l),
              .limit_i  (cas_load_q[1].ccd_l),
              .count_o  (),
              .ok_next_o(ccd_l_ok)
          );

          pdc_timing_count #(
              .Width(RrdWidth)
          ) u_rrd_l (
              .clk_i    (clk_i),
              .rst_ni   (rst_ni),
              .load_i   (row_in_group && row_act),
              .value_i  (row_load.rrd_l),
              .limit_i  (row_load_q[1].rrd_l),
              .count_o  (),
              .ok_next_o(rrd_l_ok)
          );

          pdc_timing_count #(
              .Width(WtrWidth)
          ) u_wtr_l (
              .clk_i    (clk_i),
              .rst_ni   (rst_ni),
              .load_i   (cas_in_group && cas_wr),
              .value_i  (cas_load.wtr_l),
              .limit_i  (cas_load_q[1].wtr_l),
              .count_o  (),
              .ok_next_o(wtr_l_ok)
          );

          // -------------------------------------------------------------------
          // Banks
          // -------------------------------------------------------------------

          for (genvar b = 0; b < BanksPerGroup; b++) begin : g_bank
            localparam int unsigned Id = (r << (BgWidth + BankWidth)) | (g << BankWidth) | b;

            logic              act_hit;
            logic              pre_hit;
            logic              rd_hit;
            logic              wr_hit;
            logic [Limits-1:0] bank_act_ok;
            logic [Limits-1:0] bank_pre_ok;
            logic [Limits-1:0] bank_cas_ok;
            logic [Limits-1:0] act_ok;
            logic [Limits-1:0] pre_ok;
            logic [Limits-1:0] rd_ok;
            logic [Limits-1:0] bank_wr_ok;

            assign act_hit = row_act && (row_bank == BankIdWidth'(Id));
            assign pre_hit = (row_pre && (row_bank == BankIdWidth'(Id))) || (row_here && row_prea);
            assign rd_hit  = cas_rd && (cas_bank == BankIdWidth'(Id));
            assign wr_hit  = cas_wr && (cas_bank == BankIdWidth'(Id));

            pdc_timing_bank u_bank (
                .clk_i      (clk_i),
                .rst_ni     (rst_ni),
                .row_load_i (row_load),
                .cas_load_i (cas_load),
                .row_limit_i(row_load_q[1]),
                .cas_limit_i(cas_load_q[1]),
                .act_i      (act_hit),
                .pre_i      (pre_hit),
                .rd_i       (rd_hit),
                .wr_i       (wr_hit),
                .act_ok_o   (bank_act_ok),
                .pre_ok_o   (bank_pre_ok),
                .cas_ok_o   (bank_cas_ok)
            );

            assign act_ok     = rank_ok.act & rrd_l_ok & bank_act_ok;
            assign pre_ok     = rank_ok.block & bank_pre_ok;
            assign rd_ok      = rank_ok.rd & ccd_l_ok & wtr_l_ok & bank_cas_ok;
            assign bank_wr_ok = wr_ok & ccd_l_ok & bank_cas_ok;

            for (genvar p = 0; p < Phases; p++) begin : g_answer
              assign base_now_d.act[Id][p]  = act_ok[p];
              assign base_now_d.pre[Id][p]  = pre_ok[p];
              assign base_now_d.rd[Id][p]   = rd_ok[p];
              assign base_now_d.wr[Id][p]   = bank_wr_ok[p];
              assign base_next_d.act[Id][p] = act_ok[Phases+p];
              assign base_next_d.pre[Id][p] = pre_ok[Phases+p];
              assign base_next_d.rd[Id][p]  = rd_ok[Phases+p];
              assign base_next_d.wr[Id][p]  = bank_wr_ok[Phases+p];
            end
          end
        end else begin : g_group_absent
          for (genvar b = 0; b < BanksPerGroup; b++) begin : g_bank
            localparam int unsigned Id = (r << (BgWidth + BankWidth)) | (g << BankWidth) | b;

            assign base_now_d.act[Id]  = '0;
            assign base_now_d.pre[Id]  = '0;
            assign base_now_d.rd[Id]   = '0;
            assign base_now_d.wr[Id]   = '0;
            assign base_next_d.act[Id] = '0;
            assign base_next_d.pre[Id] = '0;
            assign base_next_d.rd[Id]  = '0;
            assign base_next_d.wr[Id]  = '0;
          end
        end
      end
    end else begin : g_absent
      for (genvar i = 0; i < BankGroupsMax * BanksPerGroup; i++) begin : g_bank
        localparam int unsigned Id = (r << (BgWidth + BankWidth)) | i;

        assign base_now_d.act[Id]  = '0;
        assign base_now_d.pre[Id]  = '0;
        assign base_now_d.rd[Id]   = '0;
        assign base_now_d.wr[Id]   = '0;
        assign base_next_d.act[Id] = '0;
        assign base_next_d.pre[Id] = '0;
        assign base_next_d.rd[Id]  = '0;
        assign base_next_d.wr[Id]  = '0;
      end

      assign base_now_d.prea[r]     = '0;
      assign base_now_d.ref_cmd[r]  = '0;
      assign base_now_d.mrs[r]      = '0;
      assign base_now_d.zq[r]       = '0;
      assign base_now_d.sre[r]      = '0;
      assign base_now_d.srx[r]      = '0;
      assign base_next_d.prea[r]    = '0;
      assign base_next_d.ref_cmd[r] = '0;
      assign base_next_d.mrs[r]     = '0;
      assign base_next_d.zq[r]      = '0;
      assign base_next_d.sre[r]     = '0;
      assign base_next_d.srx[r]     = '0;
      assign self_refresh[r]        = 1'b0;
      assign faw_third_next_o[r]    = '0;
    end
  end

  // verilator lint_on PINCONNECTEMPTY

  // Answers after reset, with every counter at zero
  function automatic legal_t reset_answers();
    legal_t answers;
    answers = '0;
    for (int unsigned r = 0; r < RANKS; r++) begin
      answers.prea[r]    = '1;
      answers.ref_cmd[r] = '1;
      answers.mrs[r]     = '1;
      answers.zq[r]      = '1;
      answers.sre[r]     = '1;
      for (int unsigned i = 0; i < BankGroups * BanksPerGroup; i++) begin
        answers.act[(r<<(BgWidth+BankWidth))|i] = '1;
        answers.pre[(r<<(BgWidth+BankWidth))|i] = '1;
        answers.rd[(r<<(BgWidth+BankWidth))|i]  = '1;
        answers.wr[(r<<(BgWidth+BankWidth))|i]  = '1;
      end
    end
    return answers;
  endfunction

  localparam legal_t ResetAnswers = reset_answers();

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_now_q  <= ResetAnswers;
      base_next_q <= ResetAnswers;
    end else begin
      base_now_q  <= base_now_d;
      base_next_q <= base_next_d;
    end
  end

  // ===========================================================================
  // Register command
  // ===========================================================================

  pdc_timing_mask #(
      .DEVICE_WIDTH(DEVICE_WIDTH),
      .RANKS       (RANKS)
  ) u_mask (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .hold_i        (hold_i),
      .base_now_i    (base_now_q),
      .base_next_i   (base_next_q),
      .self_refresh_i(self_refresh),
      .legal_now_o   (legal_now_o),
      .legal_next_o  (legal_next_o)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifdef PDC_ASSERT_ON
  // The register commands were issued in the previous clock, against that
  // clock's answers
  legal_t legal_issue_q;
  logic   row_legal;
  logic   cas_legal;
  logic   row_rank_wide;
  logic   row_exists;
  logic   cas_exists;
  logic   same_target;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      legal_issue_q <= '0;
    end else begin
      legal_issue_q <= legal_now_o;
    end
  end

  always_comb begin
    case (row_cmd_i.op)
      CMD_ACT:            row_legal = legal_issue_q.act[row_bank][row_cmd_i.phase];
      CMD_PRE:            row_legal = legal_issue_q.pre[row_bank][row_cmd_i.phase];
      CMD_PREA:           row_legal = legal_issue_q.prea[row_cmd_i.rank][row_cmd_i.phase];
      CMD_REF:            row_legal = legal_issue_q.ref_cmd[row_cmd_i.rank][row_cmd_i.phase];
      CMD_MRS:            row_legal = legal_issue_q.mrs[row_cmd_i.rank][row_cmd_i.phase];
      CMD_ZQCS, CMD_ZQCL: row_legal = legal_issue_q.zq[row_cmd_i.rank][row_cmd_i.phase];
      CMD_SRE:            row_legal = legal_issue_q.sre[row_cmd_i.rank][row_cmd_i.phase];
      CMD_SRX:            row_legal = legal_issue_q.srx[row_cmd_i.rank][row_cmd_i.phase];
      default:            row_legal = 1'b0;
    endcase
  end

  assign cas_legal = (cas_cmd_i.op == CMD_RD) ? legal_issue_q.rd[cas_bank][cas_cmd_i.phase]
                                               : legal_issue_q.wr[cas_bank][cas_cmd_i.phase];
  assign row_rank_wide = !(row_act || row_pre);
  assign row_exists = (int'(row_cmd_i.rank) < RANKS)
                   && (row_rank_wide || (int'(row_cmd_i.bg) < BankGroups));
  assign cas_exists = (int'(cas_cmd_i.rank) < RANKS) && (int'(cas_cmd_i.bg) < BankGroups);
  assign same_target = row_rank_wide ? (row_cmd_i.rank == cas_cmd_i.rank) : (row_bank == cas_bank);

  // Issued commands
  `PDC_ASSERT(RowCmdKind, !row_cmd_i.valid || !(row_cmd_i.op inside {CMD_NOP, CMD_RD, CMD_WR}))
  `PDC_ASSERT(CasCmdKind, !cas_cmd_i.valid || cas_rd || cas_wr)
  `PDC_ASSERT(RowTargetExists, !row_cmd_i.valid || row_exists)
  `PDC_ASSERT(CasTargetExists, !cas_cmd_i.valid || cas_exists)
  `PDC_ASSERT(RowCmdLegal, !row_cmd_i.valid || row_legal)
  `PDC_ASSERT(CasCmdLegal, !cas_cmd_i.valid || cas_legal)

  // Both commands of one clock are placed on different phases, and neither
  // saw the other, so they must not share a bank or a rank-wide command.
  `PDC_ASSERT(SameClockPhases,
              !(row_cmd_i.valid && cas_cmd_i.valid) || (row_cmd_i.phase != cas_cmd_i.phase))
  `PDC_ASSERT(SameClockBanks, !(row_cmd_i.valid && cas_cmd_i.valid) || !same_target)

  // Known values, left out of the proof because Yosys lacks $isunknown
`ifndef FORMAL
  `PDC_ASSERT_KNOWN(RowValidKnown, row_cmd_i.valid)
  `PDC_ASSERT_KNOWN(CasValidKnown, cas_cmd_i.valid)
  `PDC_ASSERT_KNOWN(LegalNowKnown, legal_now_o)
  `PDC_ASSERT_KNOWN(LegalNextKnown, legal_next_o)
`endif

  // Interesting cases
  `PDC_COVER(ReadOnPhaseOne, cas_rd && cas_cmd_i.phase)
  `PDC_COVER(SelfRefreshExit, row_srx)
  `PDC_COVER(DllResetIssued, row_dll_reset)
  `PDC_COVER(RankSwitchRead, cas_rd && (cas_cmd_i.rank != RankWidth'(0)))
`endif

endmodule
