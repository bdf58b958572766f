// =============================================================================
// pdc_timing_mask.sv : answers with the DFI register commands applied
// =============================================================================

module pdc_timing_mask
  import pdc_pkg::*;
  import pdc_timing_pkg::*;
#(
    parameter int unsigned DEVICE_WIDTH = 16,
    parameter int unsigned RANKS        = 1
) (
    // Clock and reset serve the assertions alone. ZQ and SRE answers follow
    // REF, and a one-rank build leaves rank 1 open.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  hold_t                 hold_i,
    input  legal_t                base_now_i,
    input  legal_t                base_next_i,
    input  logic   [RanksMax-1:0] self_refresh_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output legal_t                legal_now_o,
    output legal_t                legal_next_o
);

  `include "pdc_assert.svh"

  localparam int unsigned BankGroups = 1 << bg_bits(DEVICE_WIDTH);

  // ===========================================================================
  // Answers
  // ===========================================================================

  // Every hold comes from a register, so each answer is the counters' answer
  // cleared by a few gates
  for (genvar r = 0; r < RanksMax; r++) begin : g_rank
    if (r < RANKS) begin : g_present
      logic              awake;
      logic [Limits-1:0] base_prea;
      logic [Limits-1:0] base_ref;
      logic [Limits-1:0] base_mrs;
      logic [Limits-1:0] base_srx;
      logic [Limits-1:0] prea_ok;
      logic [Limits-1:0] ref_ok;
      logic [Limits-1:0] mrs_ok;
      logic [Limits-1:0] srx_ok;

      // A register SRX ends self-refresh before its count is loaded
      assign awake     = !self_refresh_i[r] || hold_i.srx[r];

      assign base_prea = {base_next_i.prea[r], base_now_i.prea[r]};
      assign base_ref  = {base_next_i.ref_cmd[r], base_now_i.ref_cmd[r]};
      assign base_mrs  = {base_next_i.mrs[r], base_now_i.mrs[r]};
      assign base_srx  = {base_next_i.srx[r], base_now_i.srx[r]};

      always_comb begin
        for (int unsigned k = 0; k < Limits; k++) begin
          prea_ok[k] = base_prea[k] && awake && !hold_i.prea[r][k];
          ref_ok[k]  = base_ref[k] && awake && !hold_i.idle[r][k];
          mrs_ok[k]  = base_mrs[k] && awake && !hold_i.mrs[r][k];
          srx_ok[k]  = (base_srx[k] && !hold_i.srx[r]) || hold_i.srx_after_sre[r][k];
        end
      end

      for (genvar p = 0; p < Phases; p++) begin : g_rank_answer
        assign legal_now_o.prea[r][p]     = prea_ok[p];
        assign legal_now_o.ref_cmd[r][p]  = ref_ok[p];
        assign legal_now_o.zq[r][p]       = ref_ok[p];
        assign legal_now_o.sre[r][p]      = ref_ok[p];
        assign legal_now_o.mrs[r][p]      = mrs_ok[p];
        assign legal_now_o.srx[r][p]      = srx_ok[p];
        assign legal_next_o.prea[r][p]    = prea_ok[Phases+p];
        assign legal_next_o.ref_cmd[r][p] = ref_ok[Phases+p];
        assign legal_next_o.zq[r][p]      = ref_ok[Phases+p];
        assign legal_next_o.sre[r][p]     = ref_ok[Phases+p];
        assign legal_next_o.mrs[r][p]     = mrs_ok[Phases+p];
        assign legal_next_o.srx[r][p]     = srx_ok[Phases+p];
      end

      for (genvar g = 0; g < BankGroupsMax; g++) begin : g_group
        if (g < BankGroups) begin : g_group_present
          localparam int unsigned Group = r * BankGroupsMax + g;

          for (genvar b = 0; b < BanksPerGroup; b++) begin : g_bank
            localparam int unsigned Id = (r << (BgWidth + BankWidth)) | (g << BankWidth) | b;

            logic [Limits-1:0] base_act;
            logic [Limits-1:0] base_pre;
            logic [Limits-1:0] base_rd;
            logic [Limits-1:0] base_wr;
            logic [Limits-1:0] act_ok;
            logic [Limits-1:0] pre_ok;
            logic [Limits-1:0] rd_ok;
            logic [Limits-1:0] wr_ok;

            assign base_act = {base_next_i.act[Id], base_now_i.act[Id]};
            assign base_pre = {base_next_i.pre[Id], base_now_i.pre[Id]};
            assign base_rd  = {base_next_i.rd[Id], base_now_i.rd[Id]};
            assign base_wr  = {base_next_i.wr[Id], base_now_i.wr[Id]};

            always_comb begin
              for (int unsigned k = 0; k < Limits; k++) begin
                act_ok[k] = base_act[k] && awake && !hold_i.act[r][k]
                    && !(hold_i.row_group[Group] && hold_i.group_act[k])
                    && !(hold_i.row_bank[Id] && hold_i.bank_act[k]);
                pre_ok[k] = base_pre[k] && awake && !hold_i.any[r][k]
                    && !(hold_i.row_bank[Id] && hold_i.bank_pre[k])
                    && !(hold_i.cas_bank[Id] && hold_i.bank_cas_pre[k]);
                rd_ok[k] = base_rd[k] && awake && !hold_i.rd[r][k]
                    && !(hold_i.cas_group[Group] && hold_i.group_rd[k])
                    && !(hold_i.row_bank[Id] && hold_i.bank_cas[k]);
                wr_ok[k] = base_wr[k] && awake && !hold_i.wr[r][k]
                    && !(hold_i.cas_group[Group] && hold_i.group_wr[k])
                    && !(hold_i.row_bank[Id] && hold_i.bank_cas[k]);
              end
            end

            for (genvar p = 0; p < Phases; p++) begin : g_answer
              assign legal_now_o.act[Id][p]  = act_ok[p];
              assign legal_now_o.pre[Id][p]  = pre_ok[p];
              assign legal_now_o.rd[Id][p]   = rd_ok[p];
              assign legal_now_o.wr[Id][p]   = wr_ok[p];
              assign legal_next_o.act[Id][p] = act_ok[Phases+p];
              assign legal_next_o.pre[Id][p] = pre_ok[Phases+p];
              assign legal_next_o.rd[Id][p]  = rd_ok[Phases+p];
              assign legal_next_o.wr[Id][p]  = wr_ok[Phases+p];
            end
          end
        end else begin : g_group_absent
          for (genvar b = 0; b < BanksPerGroup; b++) begin : g_bank
            localparam int unsigned Id = (r << (BgWidth + BankWidth)) | (g << BankWidth) | b;

            assign legal_now_o.act[Id]  = '0;
            assign legal_now_o.pre[Id]  = '0;
            assign legal_now_o.rd[Id]   = '0;
            assign legal_now_o.wr[Id]   = '0;
            assign legal_next_o.act[Id] = '0;
            assign legal_next_o.pre[Id] = '0;
            assign legal_next_o.rd[Id]  = '0;
            assign legal_next_o.wr[Id]  = '0;
          end
        end
      end
    end else begin : g_absent
      for (genvar i = 0; i < BankGroupsMax * BanksPerGroup; i++) begin : g_bank
        localparam int unsigned Id = (r << (BgWidth + BankWidth)) | i;

        assign legal_now_o.act[Id]  = '0;
        assign legal_now_o.pre[Id]  = '0;
        assign legal_now_o.rd[Id]   = '0;
        assign legal_now_o.wr[Id]   = '0;
        assign legal_next_o.act[Id] = '0;
        assign legal_next_o.pre[Id] = '0;
        assign legal_next_o.rd[Id]  = '0;
        assign legal_next_o.wr[Id]  = '0;
      end

      assign legal_now_o.prea[r]     = '0;
      assign legal_now_o.ref_cmd[r]  = '0;
      assign legal_now_o.mrs[r]      = '0;
      assign legal_now_o.zq[r]       = '0;
      assign legal_now_o.sre[r]      = '0;
      assign legal_now_o.srx[r]      = '0;
      assign legal_next_o.prea[r]    = '0;
      assign legal_next_o.ref_cmd[r] = '0;
      assign legal_next_o.mrs[r]     = '0;
      assign legal_next_o.zq[r]      = '0;
      assign legal_next_o.sre[r]     = '0;
      assign legal_next_o.srx[r]     = '0;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // A register command never makes a command legal that the counters forbid,
  // except SRX after a register SRE
  `PDC_ASSERT(
      MaskOnlyNarrows,
      ((legal_now_o.act & ~base_now_i.act) == '0) && ((legal_now_o.rd & ~base_now_i.rd) == '0) && ((legal_now_o.wr & ~base_now_i.wr) == '0) && ((legal_now_o.pre & ~base_now_i.pre) == '0))
  `PDC_COVER(ActBesideRegisterAct, (|hold_i.row_bank) && (|legal_now_o.act))

endmodule
