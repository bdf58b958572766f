// =============================================================================
// pdc_timing_hold.sv : timing holds of the DFI register commands
// =============================================================================

module pdc_timing_hold
  import pdc_pkg::*;
  import pdc_timing_pkg::*;
#(
    parameter int unsigned DEVICE_WIDTH = 16,
    parameter int unsigned RANKS        = 1
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  close_t                               close_i,
    // Next-clock answer of the third ACT back in the tracker, per rank
    input  logic      [RanksMax-1:0][Limits-1:0] faw_third_ok_i,
    // Only the command fields are read, not the tags or the row address
    /* verilator lint_off UNUSEDSIGNAL */
    input  dram_cmd_t                            row_cmd_i,
    input  dram_cmd_t                            cas_cmd_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output hold_t                                hold_o
);

  `include "pdc_assert.svh"

  localparam int unsigned BankGroups = 1 << bg_bits(DEVICE_WIDTH);

  // ===========================================================================
  // Holds by op
  // ===========================================================================

  // Each slot reads only the distances of its own commands
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [Dists-1:0][Limits-1:0] row_close;
  logic      [Dists-1:0][Limits-1:0] cas_close;
  /* verilator lint_on UNUSEDSIGNAL */
  row_hold_t                         row_hold;
  cas_hold_t                         cas_hold;
  logic                              row_act;
  logic                              row_pre;
  logic                              row_prea;
  logic                              row_ref;
  logic                              row_zqcs;
  logic                              row_zqcl;
  logic                              row_mrs;
  logic                              row_sre;
  logic                              row_srx;
  logic                              row_dll_reset;
  hold_t                             hold_d;
  hold_t                             hold_q;

  always_comb begin
    for (int unsigned d = 0; d < Dists; d++) begin
      row_close[d] = close_i[d][row_cmd_i.phase];
      cas_close[d] = close_i[d][cas_cmd_i.phase];
    end
  end

  assign row_act  = (row_cmd_i.op == CMD_ACT);
  assign row_pre  = (row_cmd_i.op == CMD_PRE);
  assign row_prea = (row_cmd_i.op == CMD_PREA);
  assign row_ref  = (row_cmd_i.op == CMD_REF);
  assign row_zqcs = (row_cmd_i.op == CMD_ZQCS);
  assign row_zqcl = (row_cmd_i.op == CMD_ZQCL);
  assign row_mrs  = (row_cmd_i.op == CMD_MRS);
  assign row_sre  = (row_cmd_i.op == CMD_SRE);
  assign row_srx  = (row_cmd_i.op == CMD_SRX);

  // Each field is an OR of one term per op, so the late op passes a decode
  // and two or three gates
  always_comb begin
    for (int unsigned k = 0; k < Limits; k++) begin
      logic block;

      block = row_sre || (row_ref && row_close[DistRfc][k]) || (row_zqcs && row_close[DistZqcs][k])
          || (row_zqcl && row_close[DistZqinit][k]) || (row_mrs && row_close[DistMod][k])
          || (row_srx && row_close[DistXs][k]);

      row_hold.any[k] = block;
      row_hold.act[k] = block || (row_act && row_close[DistRrdS][k])
          || (row_prea && row_close[DistRp][k]);
      row_hold.prea[k] = block || (row_act && row_close[DistRas][k]);
      row_hold.rd[k] = block || (row_srx && row_close[DistXsdll][k]);
      row_hold.rd_dll[k] = row_mrs && row_close[DistDllk][k];
      row_hold.idle[k] = block || ((row_pre || row_prea) && row_close[DistRp][k]);
      row_hold.mrs[k] = row_sre || (row_ref && row_close[DistRfc][k])
          || (row_zqcs && row_close[DistZqcs][k]) || (row_zqcl && row_close[DistZqinit][k])
          || (row_mrs && row_close[DistMrd][k]) || (row_srx && row_close[DistXs][k])
          || ((row_pre || row_prea) && row_close[DistRp][k]);
      row_hold.srx_after_sre[k] = row_sre && !row_close[DistCkesr][k];
      row_hold.group_act[k] = row_act && row_close[DistRrdL][k];
      row_hold.bank_act[k] = (row_act && row_close[DistRc][k]) || (row_pre && row_close[DistRp][k]);
      row_hold.bank_pre[k] = row_act && row_close[DistRas][k];
      row_hold.bank_cas[k] = row_act && row_close[DistRcd][k];
    end
  end

  // The CAS slot holds only RD and WR, which differ in op bit 0
  always_comb begin
    if (cas_cmd_i.op[0]) begin
      cas_hold = '{
          here_rd: cas_close[DistCcdS] | cas_close[DistWtrS],
          here_wr: cas_close[DistCcdS],
          here_prea: cas_close[DistWrec],
          other_rd: cas_close[DistSwitchWtr],
          other_wr: cas_close[DistSwitchSame],
          any_wr: '0,
          group_rd: cas_close[DistCcdL] | cas_close[DistWtrL],
          group_wr: cas_close[DistCcdL],
          bank_pre: cas_close[DistWrec]
      };
    end else begin
      cas_hold = '{
          here_rd: cas_close[DistCcdS],
          here_wr: cas_close[DistCcdS],
          here_prea: cas_close[DistRtp],
          other_rd: cas_close[DistSwitchSame],
          other_wr: cas_close[DistSwitchRtw],
          any_wr: cas_close[DistRtw],
          group_rd: cas_close[DistCcdL],
          group_wr: cas_close[DistCcdL],
          bank_pre: cas_close[DistRtp]
      };
    end
  end

  // MR0 is register number {bg[0], bank} = 0, and A8 is its DLL reset bit
  assign row_dll_reset = !row_cmd_i.bg[0] && (row_cmd_i.bank == '0) && row_cmd_i.addr[8];

  // ===========================================================================
  // Holds by target
  // ===========================================================================

  always_comb begin
    hold_d              = '0;
    hold_d.group_act    = row_hold.group_act;
    hold_d.bank_act     = row_hold.bank_act;
    hold_d.bank_pre     = row_hold.bank_pre;
    hold_d.bank_cas     = row_hold.bank_cas;
    hold_d.group_rd     = cas_hold.group_rd;
    hold_d.group_wr     = cas_hold.group_wr;
    hold_d.bank_cas_pre = cas_hold.bank_pre;

    for (int unsigned r = 0; r < RANKS; r++) begin
      logic row_here;
      logic cas_here;
      logic cas_other;

      row_here = row_cmd_i.valid && (row_cmd_i.rank == RankWidth'(r));
      cas_here = cas_cmd_i.valid && (cas_cmd_i.rank == RankWidth'(r));
      cas_other = (RANKS > 1) && cas_cmd_i.valid && (cas_cmd_i.rank != RankWidth'(r));

      // The third ACT back closes the four-activate window behind an ACT
      hold_d.any[r] = row_here ? row_hold.any : '0;
      hold_d.act[r] = row_here ? row_hold.act | (row_act ? ~faw_third_ok_i[r] : '0) : '0;
      hold_d.prea[r] = (row_here ? row_hold.prea : '0) | (cas_here ? cas_hold.here_prea : '0);
      hold_d.rd[r] = (row_here ? row_hold.rd | (row_dll_reset ? row_hold.rd_dll : '0) : '0)
          | (cas_here ? cas_hold.here_rd : '0) | (cas_other ? cas_hold.other_rd : '0);
      hold_d.wr[r] = (row_here ? row_hold.any : '0) | (cas_here ? cas_hold.here_wr : '0)
          | (cas_other ? cas_hold.other_wr : '0) | (cas_cmd_i.valid ? cas_hold.any_wr : '0);
      hold_d.idle[r] = row_here ? row_hold.idle : '0;
      hold_d.mrs[r] = row_here ? row_hold.mrs : '0;
      hold_d.srx_after_sre[r] = row_here ? row_hold.srx_after_sre : '0;
      hold_d.srx[r] = row_here && row_srx;

      for (int unsigned g = 0; g < BankGroups; g++) begin
        logic row_in_group;
        logic cas_in_group;

        row_in_group                        = row_here && (row_cmd_i.bg == BgWidth'(g));
        cas_in_group                        = cas_here && (cas_cmd_i.bg == BgWidth'(g));
        hold_d.row_group[r*BankGroupsMax+g] = row_in_group;
        hold_d.cas_group[r*BankGroupsMax+g] = cas_in_group;
        for (int unsigned b = 0; b < BanksPerGroup; b++) begin
          hold_d.row_bank[(r*BankGroupsMax+g)*BanksPerGroup+b] =
              row_in_group && (row_cmd_i.bank == BankWidth'(b));
          hold_d.cas_bank[(r*BankGroupsMax+g)*BanksPerGroup+b] =
              cas_in_group && (cas_cmd_i.bank == BankWidth'(b));
        end
      end
    end
  end

  // ===========================================================================
  // Register
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= '0;
    end else begin
      hold_q <= hold_d;
    end
  end

  assign hold_o = hold_q;

  `PDC_ASSERT(OneRowTarget, (hold_q.row_bank & (hold_q.row_bank - 1'b1)) == '0)
  `PDC_ASSERT(OneCasTarget, (hold_q.cas_bank & (hold_q.cas_bank - 1'b1)) == '0)

endmodule
