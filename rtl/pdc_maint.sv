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

  assign status_o          = '0;
  assign dfi_ctrl_o        = '0;
  assign admit_en_o        = 1'b0;
  assign port_enable_o     = 1'b0;
  assign rank_block_o      = '1;
  assign maint_cmd_valid_o = 1'b0;
  assign maint_cmd_o       = '0;

endmodule
