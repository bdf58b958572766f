// =============================================================================
// pdc_timing_rank.sv : timing counters of one rank
// =============================================================================

module pdc_timing_rank
  import pdc_timing_pkg::*;
#(
    parameter int unsigned RANKS = 1
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    // The rank switch loads are unused in a one-rank build, and the limits,
    // the largest loads, serve the assertions alone
    /* verilator lint_off UNUSEDSIGNAL */
    input  row_load_t              row_load_i,
    input  cas_load_t              cas_load_i,
    input  row_load_t              row_limit_i,
    input  cas_load_t              cas_limit_i,
    input  rank_cmd_t              cmd_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output rank_ok_t               ok_o,
    output logic                   self_refresh_o,
    // Next-clock answer of the third ACT back, for the register holds
    output logic      [Limits-1:0] faw_third_next_o
);

  `include "pdc_assert.svh"

  localparam int unsigned FawDepth = 4;

  logic                              self_refresh_q;
  logic [FawDepth-2:0][FawWidth-1:0] faw_count;
  logic [FawDepth-1:0][FawWidth-1:0] faw_value;
  logic [FawDepth-1:0][  Limits-1:0] faw_ok;
  logic                              self_refresh_d;
  logic [  Limits-1:0]               rfc_ok;
  logic [  Limits-1:0]               zqcs_ok;
  logic [  Limits-1:0]               zqinit_ok;
  logic [  Limits-1:0]               mod_ok;
  logic [  Limits-1:0]               mrd_ok;
  logic [  Limits-1:0]               xs_ok;
  logic [  Limits-1:0]               block_ok;
  logic [  Limits-1:0]               rrd_s_ok;
  logic [  Limits-1:0]               ccd_s_ok;
  logic [  Limits-1:0]               wtr_s_ok;
  logic [  Limits-1:0]               rp_ok;
  logic [  Limits-1:0]               ras_ok;
  logic [  Limits-1:0]               rtp_ok;
  logic [  Limits-1:0]               wrec_ok;
  logic [  Limits-1:0]               dllk_ok;
  logic [  Limits-1:0]               xsdll_ok;
  logic [  Limits-1:0]               ckesr_ok;
  logic [  Limits-1:0]               switch_rd_ok;
  logic [  Limits-1:0]               switch_wr_ok;

  // Most counters are read through their answers alone
  // verilator lint_off PINCONNECTEMPTY

  // ===========================================================================
  // Rank holds
  // ===========================================================================

  // Refresh, calibration, mode-register writes and self-refresh exit hold
  // off the rank, and MRS after MRS waits tMRD instead of tMOD
  pdc_timing_count #(
      .Width(RfcWidth)
  ) u_rfc (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .load_i   (cmd_i.ref_cmd),
      .value_i  (row_load_i.rfc),
      .limit_i  (row_limit_i.rfc),
      .count_o  (),
      .ok_next_o(rfc_ok)
  );

  pdc_timing_count #(
      .Width(ZqcsWidth)
  ) u_zqcs (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .load_i   (cmd_i.zqcs),
      .value_i  (row_load_i.zqcs),
      .limit_i  (row_limit_i.zqcs),
      .count_o  (),
      .ok_next_o(zqcs_ok)
  );

  pdc_timing_count #(
      .Width(ZqinitWidth)
  ) u_zqinit (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .load_i   (cmd_i.zqcl),
      .value_i  (row_load_i.zqinit),
      .limit_i  (row_limit_i.zqinit),
      .count_o  (),
      .ok_next_o(zqinit_ok)
  );

  pdc_timing_count #(
      .Width(ModWidth)
  ) u_mod (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .load_i   (cmd_i.mrs),
      .value_i  (row_load_i.mod),
      .limit_i  (row_limit_i.mod),
      .count_o  (),
      .ok_next_o(mod_ok)
  );

  pdc_timing_count #(
      .Width(MrdWidth)
  ) u_mrd (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .load_i   (cmd_i.mrs),
      .value_i  (row_load_i.mrd),
      .limit_i  (row_limit_i.mrd),
      .count_o  (),
      .ok_next_o(mrd_ok)
  );

  pdc_timing_count #(
      .Width(XsWidth)
  ) u_xs (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .load_i   (cmd_i.srx),
      .value_i  (row_load_i.xs),
      .limit_i  (row_limit_i.xs),
      .count_o  (),
      .ok_next_o(xs_ok)
  );

  assign block_ok = rfc_ok & zqcs_ok & zqinit_ok & mod_ok & xs_ok;

  // ===========================================================================
  // Activates
  // ===========================================================================

  pdc_timing_count #(
      .Width(RrdWidth)
  ) u_rrd_s (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .load_i   (cmd_i.act),
      .value_i  (row_load_i.rrd_s),
      .limit_i  (row_limit_i.rrd_s),
      .count_o  (),
      .ok_next_o(rrd_s_ok)
  );

  // Entry i holds the ACT i activates back, so a new ACT moves each on
  assign faw_value[0] = row_load_i.faw;
  for (genvar i = 1; i < FawDepth; i++) begin : g_faw_shift
    assign faw_value[i] = (faw_count[i-1] > FawWidth'(1'b1)) ? faw_count[i-1] - FawWidth'(2'd2) : '0;
  end

  for (genvar i = 0; i < FawDepth - 1; i++) begin : g_faw
    pdc_timing_count #(
        .Width(FawWidth)
    ) u_faw (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .load_i   (cmd_i.act),
        .value_i  (faw_value[i]),
        .limit_i  (row_limit_i.faw),
        .count_o  (faw_count[i]),
        .ok_next_o(faw_ok[i])
    );
  end

  pdc_timing_count #(
      .Width(FawWidth)
  ) u_faw_oldest (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .load_i   (cmd_i.act),
      .value_i  (faw_value[FawDepth-1]),
      .limit_i  (row_limit_i.faw),
      .count_o  (),
      .ok_next_o(faw_ok[FawDepth-1])
  );

  // ===========================================================================
  // Precharge
  // ===========================================================================

  // Rank precharge, and the largest remaining PRE distance of the banks,
  // which PREA waits for
  pdc_timing_count #(
      .Width(RpWidth)
  ) u_rp (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .load_i   (cmd_i.pre),
      .value_i  (row_load_i.rp),
      .limit_i  (row_limit_i.rp),
      .count_o  (),
      .ok_next_o(rp_ok)
  );

  pdc_timing_count #(
      .Width(RasWidth)
  ) u_ras (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .load_i   (cmd_i.act),
      .value_i  (row_load_i.ras),
      .limit_i  (row_limit_i.ras),
      .count_o  (),
      .ok_next_o(ras_ok)
  );

  pdc_timing_count #(
      .Width(RtpWidth)
  ) u_rtp (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .load_i   (cmd_i.rd),
      .value_i  (cas_load_i.rtp),
      .limit_i  (cas_limit_i.rtp),
      .count_o  (),
      .ok_next_o(rtp_ok)
  );

  pdc_timing_count #(
      .Width(WrecWidth)
  ) u_wrec (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .load_i   (cmd_i.wr),
      .value_i  (cas_load_i.wrec),
      .limit_i  (cas_limit_i.wrec),
      .count_o  (),
      .ok_next_o(wrec_ok)
  );

  // ===========================================================================
  // Column commands
  // ===========================================================================

  pdc_timing_count #(
      .Width(CcdWidth)
  ) u_ccd_s (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .load_i   (cmd_i.cas),
      .value_i  (cas_load_i.ccd_s),
      .limit_i  (cas_limit_i.ccd_s),
      .count_o  (),
      .ok_next_o(ccd_s_ok)
  );

  pdc_timing_count #(
      .Width(WtrWidth)
  ) u_wtr_s (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .load_i   (cmd_i.wr),
      .value_i  (cas_load_i.wtr_s),
      .limit_i  (cas_limit_i.wtr_s),
      .count_o  (),
      .ok_next_o(wtr_s_ok)
  );

  // READ holds after a DLL reset and after self-refresh exit
  pdc_timing_count #(
      .Width(DllkWidth)
  ) u_dllk (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .load_i   (cmd_i.dll_reset),
      .value_i  (row_load_i.dllk),
      .limit_i  (row_limit_i.dllk),
      .count_o  (),
      .ok_next_o(dllk_ok)
  );

  pdc_timing_count #(
      .Width(XsdllWidth)
  ) u_xsdll (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .load_i   (cmd_i.srx),
      .value_i  (row_load_i.xsdll),
      .limit_i  (row_limit_i.xsdll),
      .count_o  (),
      .ok_next_o(xsdll_ok)
  );

  // Rank switch on the data bus, between the data windows of two ranks
  if (RANKS > 1) begin : g_switch
    logic [Limits-1:0] rd_after_rd_ok;
    logic [Limits-1:0] rd_after_wr_ok;
    logic [Limits-1:0] wr_after_wr_ok;
    logic [Limits-1:0] wr_after_rd_ok;

    pdc_timing_count #(
        .Width(SwitchWidth)
    ) u_rd_after_rd (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .load_i   (cmd_i.other_rd),
        .value_i  (cas_load_i.switch_same),
        .limit_i  (cas_limit_i.switch_same),
        .count_o  (),
        .ok_next_o(rd_after_rd_ok)
    );

    pdc_timing_count #(
        .Width(SwitchWidth)
    ) u_wr_after_rd (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .load_i   (cmd_i.other_rd),
        .value_i  (cas_load_i.switch_rtw),
        .limit_i  (cas_limit_i.switch_rtw),
        .count_o  (),
        .ok_next_o(wr_after_rd_ok)
    );

    pdc_timing_count #(
        .Width(SwitchWidth)
    ) u_wr_after_wr (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .load_i   (cmd_i.other_wr),
        .value_i  (cas_load_i.switch_same),
        .limit_i  (cas_limit_i.switch_same),
        .count_o  (),
        .ok_next_o(wr_after_wr_ok)
    );

    pdc_timing_count #(
        .Width(SwitchWidth)
    ) u_rd_after_wr (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .load_i   (cmd_i.other_wr),
        .value_i  (cas_load_i.switch_wtr),
        .limit_i  (cas_limit_i.switch_wtr),
        .count_o  (),
        .ok_next_o(rd_after_wr_ok)
    );

    assign switch_rd_ok = rd_after_rd_ok & rd_after_wr_ok;
    assign switch_wr_ok = wr_after_wr_ok & wr_after_rd_ok;
  end else begin : g_no_switch
    assign switch_rd_ok = '1;
    assign switch_wr_ok = '1;
  end

  // ===========================================================================
  // Self-refresh
  // ===========================================================================

  pdc_timing_count #(
      .Width(CkesrWidth)
  ) u_ckesr (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .load_i   (cmd_i.sre),
      .value_i  (row_load_i.ckesr),
      .limit_i  (row_limit_i.ckesr),
      .count_o  (),
      .ok_next_o(ckesr_ok)
  );

  // verilator lint_on PINCONNECTEMPTY

  always_comb begin
    self_refresh_d = self_refresh_q;
    if (cmd_i.sre) begin
      self_refresh_d = 1'b1;
    end else if (cmd_i.srx) begin
      self_refresh_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      self_refresh_q <= 1'b0;
    end else begin
      self_refresh_q <= self_refresh_d;
    end
  end

  // ===========================================================================
  // Answers
  // ===========================================================================

  assign ok_o = '{
          block: block_ok,
          mrs: rfc_ok & zqcs_ok & zqinit_ok & mrd_ok & xs_ok,
          act: block_ok & rrd_s_ok & faw_ok[FawDepth-1],
          rd: block_ok & ccd_s_ok & wtr_s_ok & dllk_ok & xsdll_ok & switch_rd_ok,
          wr: block_ok & ccd_s_ok & switch_wr_ok,
          prea: block_ok & ras_ok & rtp_ok & wrec_ok,
          idle: rp_ok,
          srx: self_refresh_d ? ckesr_ok : '0
      };

  assign self_refresh_o = self_refresh_q;
  assign faw_third_next_o = faw_ok[FawDepth-2];

  `PDC_ASSERT(FawOrdered, faw_count[1] <= faw_count[0] && faw_count[2] <= faw_count[1])
  `PDC_ASSERT(SelfRefreshEdges, !(cmd_i.sre && cmd_i.srx))

endmodule
