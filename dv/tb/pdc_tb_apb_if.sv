// =============================================================================
// pdc_tb_apb_if.sv : APB4 register port bundle with protocol checks
// =============================================================================

interface pdc_tb_apb_if (
    input logic clk,
    input logic rst_n
);
  import pdc_tb_pkg::*;

  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic        pready;
  logic [31:0] prdata;
  logic        pslverr;

  // ===========================================================================
  // Setup and access phases
  // ===========================================================================

  SetupThenAccess :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable)
  else tb_error($sformatf("APB setup phase not followed by access (%m)"));
  EnableNeedsSelect :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel)
  else tb_error($sformatf("APB PENABLE without PSEL (%m)"));
  AccessHeld :
  assert property (@(posedge clk) disable iff (!rst_n)
      psel && penable && !pready |=> psel && penable &&
      $stable(
      {paddr, pwrite, pwdata, pstrb, pprot}
  ))
  else tb_error($sformatf("APB access phase changed before PREADY (%m)"));
  SetupStable :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> $stable(
      {paddr, pwrite, pwdata, pstrb, pprot}
  ))
  else tb_error($sformatf("APB payload changed between setup and access (%m)"));
  AccessEnds :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && pready |=> !penable)
  else tb_error($sformatf("APB PENABLE held after the transfer (%m)"));

  // ===========================================================================
  // Slave responses
  // ===========================================================================

  // The register port is specified to complete in its first access clock
  ReadyAtAccess :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable |-> pready)
  else tb_error($sformatf("APB PREADY low in an access phase (%m)"));
  ResponseKnown :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && pready |-> !$isunknown(
      {prdata, pslverr}
  ))
  else tb_error($sformatf("APB response unknown (%m)"));

endinterface
