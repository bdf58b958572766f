// =============================================================================
// pdc_timing.sv : DRAM timing tracker
// =============================================================================

module pdc_timing
  import pdc_pkg::*;
#(
    parameter int unsigned DEVICE_WIDTH = 16,
    parameter int unsigned RANKS        = 1
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    input  cfg_t      cfg_i,
    input  dram_cmd_t row_cmd_i,
    input  dram_cmd_t cas_cmd_i,
    output legal_t    legal_now_o,
    output legal_t    legal_next_o
);

  `include "pdc_assert.svh"

  assign legal_now_o  = '0;
  assign legal_next_o = '0;

endmodule
