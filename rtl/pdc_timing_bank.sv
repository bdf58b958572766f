// =============================================================================
// pdc_timing_bank.sv : timing counters of one bank
// =============================================================================

module pdc_timing_bank
  import pdc_timing_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    // Each bank reads only its own distances, and the limits, the largest
    // loads, serve the assertions alone
    /* verilator lint_off UNUSEDSIGNAL */
    input  row_load_t              row_load_i,
    input  cas_load_t              cas_load_i,
    input  row_load_t              row_limit_i,
    input  cas_load_t              cas_limit_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                   act_i,
    input  logic                   pre_i,
    input  logic                   rd_i,
    input  logic                   wr_i,
    output logic      [Limits-1:0] act_ok_o,
    output logic      [Limits-1:0] pre_ok_o,
    output logic      [Limits-1:0] cas_ok_o
);

  `include "pdc_assert.svh"

  logic [Limits-1:0] ras_ok;
  logic [Limits-1:0] rc_ok;
  logic [Limits-1:0] rp_ok;
  logic [Limits-1:0] rtp_ok;
  logic [Limits-1:0] wrec_ok;

  // The counts are read through their answers alone
  // verilator lint_off PINCONNECTEMPTY

  pdc_timing_count #(
      .Width(RcdWidth)
  ) u_rcd (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .load_i   (act_i),
      .value_i  (row_load_i.rcd),
      .limit_i  (row_limit_i.rcd),
      .count_o  (),
      .ok_next_o(cas_ok_o)
  );

  pdc_timing_count #(
      .Width(RasWidth)
  ) u_ras (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .load_i   (act_i),
      .value_i  (row_load_i.ras),
      .limit_i  (row_limit_i.ras),
      .count_o  (),
      .ok_next_o(ras_ok)
  );

  pdc_timing_count #(
      .Width(RcWidth)
  ) u_rc (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .load_i   (act_i),
      .value_i  (row_load_i.rc),
      .limit_i  (row_limit_i.rc),
      .count_o  (),
      .ok_next_o(rc_ok)
  );

  pdc_timing_count #(
      .Width(RpWidth)
  ) u_rp (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .load_i   (pre_i),
      .value_i  (row_load_i.rp),
      .limit_i  (row_limit_i.rp),
      .count_o  (),
      .ok_next_o(rp_ok)
  );

  pdc_timing_count #(
      .Width(RtpWidth)
  ) u_rtp (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .load_i   (rd_i),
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
      .load_i   (wr_i),
      .value_i  (cas_load_i.wrec),
      .limit_i  (cas_limit_i.wrec),
      .count_o  (),
      .ok_next_o(wrec_ok)
  );

  // verilator lint_on PINCONNECTEMPTY

  assign act_ok_o = rc_ok & rp_ok;
  assign pre_ok_o = ras_ok & rtp_ok & wrec_ok;

  `PDC_ASSERT(OneRowCommand, !(act_i && pre_i))
  `PDC_ASSERT(OneColumnCommand, !(rd_i && wr_i))

endmodule
