# =============================================================================
# M14.tcl : equivalence of mutant M14 with the timing tracker
# =============================================================================

set ::env(EQUIV_TOP) pdc_timing
set ::env(EQUIV_FILES) "pdc_pkg.sv pdc_timing.sv"
source [file join [file dirname [info script]] equiv.tcl]
