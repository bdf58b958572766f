// =============================================================================
// pdc_tb_sys_if.sv : testbench clock, reset and status signals
// =============================================================================

interface pdc_tb_sys_if (
    input logic clk
);

  logic        rst_n;
  logic        irq;
  int unsigned phy_errors;
  logic        dfi_init_start;
  logic        dfi_init_complete;
  logic        dfi_reset_n;

endinterface
