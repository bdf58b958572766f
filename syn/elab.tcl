# =============================================================================
# elab.tcl : structural checks of the whole design
# =============================================================================

set params [list]
if {[info exists ::env(PDC_PARAMS)]} {
  set params [split [string trim $::env(PDC_PARAMS)]]
}

# Read and elaborate
yosys read_slang --threads 1 -f $::env(PDC_ROOT)/rtl/pdc.f --top pdc_top {*}$params
yosys hierarchy -check -top pdc_top
yosys proc
yosys flatten
yosys opt_clean

# No latches, loops, undriven or multiply driven nets
yosys select -assert-none {t:$dlatch} {t:$adlatch} {t:$dlatchsr} {t:$sr}
yosys check -assert
yosys stat -top pdc_top
