# =============================================================================
# depth.tcl : longest gate path of one unit, generic gates
# =============================================================================

set unit $::env(PDC_UNIT)
set params [list]
if {[info exists ::env(PDC_PARAMS)]} {
  set params [split [string trim $::env(PDC_PARAMS)]]
}

# Read and map to two-input gates and muxes
yosys read_slang -f $::env(PDC_ROOT)/rtl/pdc.f --top $unit {*}$params
yosys synth -top $unit -flatten -run begin:fine
yosys opt -fast
yosys techmap
yosys opt -fast
yosys abc -g AND,NAND,OR,NOR,XOR,XNOR,MUX,ANDNOT,ORNOT

# Path length counts gates between flops and ports
yosys tee -o $::env(PDC_DEPTH_REPORT) ltp -noff
