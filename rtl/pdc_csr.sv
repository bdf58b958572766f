// =============================================================================
// pdc_csr.sv : APB4 register block
// =============================================================================

module pdc_csr
  import pdc_pkg::*;
#(
    parameter int unsigned RANKS       = 1,
    parameter int unsigned QUEUE_DEPTH = 32,
    parameter int unsigned PORTS       = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // APB4 slave
    input  logic        psel_i,
    input  logic        penable_i,
    input  logic        pwrite_i,
    input  logic [11:0] paddr_i,
    input  logic [31:0] pwdata_i,
    input  logic [ 3:0] pstrb_i,
    input  logic [ 2:0] pprot_i,
    output logic        pready_o,
    output logic [31:0] prdata_o,
    output logic        pslverr_o,

    // Configuration and commands
    output cfg_t      cfg_o,
    output ctrl_cmd_t ctrl_o,

    // Status and events
    input  maint_status_t             maint_status_i,
    input  sched_status_t             sched_status_i,
    input  port_stats_t   [PORTS-1:0] port_stats_i,
    output logic          [PORTS-1:0] stats_clear_o,
    input  logic                      unexpected_rd_i,
    input  logic          [PORTS-1:0] fixed_err_i,
    output logic                      irq_o
);

  `include "pdc_assert.svh"

  assign pready_o      = 1'b1;
  assign prdata_o      = '0;
  assign pslverr_o     = 1'b0;
  assign cfg_o         = '0;
  assign ctrl_o        = '0;
  assign stats_clear_o = '0;
  assign irq_o         = 1'b0;

endmodule
