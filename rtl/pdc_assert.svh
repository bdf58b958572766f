// =============================================================================
// pdc_assert.svh : assertion macros
// =============================================================================

`ifndef PDC_ASSERT_SVH
`define PDC_ASSERT_SVH

// Concurrent properties, clocked on clk_i and disabled in reset. Simulation
// defines PDC_ASSERT_ON; synthesis and elaboration leave them out.
`ifdef PDC_ASSERT_ON

`define PDC_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("assertion %m failed");

`define PDC_ASSUME(name, prop) \
  name : assume property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("assumption %m failed");

`define PDC_COVER(name, prop) \
  name : cover property (@(posedge clk_i) disable iff (!rst_ni) (prop));

`else

`define PDC_ASSERT(name, prop)
`define PDC_ASSUME(name, prop)
`define PDC_COVER(name, prop)

`endif

// Yosys has no $isunknown, and a proof has no X to find
`ifdef FORMAL
`define PDC_ASSERT_KNOWN(name, sig)
`else
`define PDC_ASSERT_KNOWN(name, sig) `PDC_ASSERT(name, !$isunknown(sig))
`endif

// Static parameter checks, evaluated at elaboration
`define PDC_ASSERT_STATIC(name, cond) \
  if (!(cond)) begin : name \
    $error("static assertion %m failed"); \
  end

`endif
