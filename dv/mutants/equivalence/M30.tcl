# =============================================================================
# M30.tcl : equivalence of mutant M30 with the scheduler's stage 2
# =============================================================================

set ::env(EQUIV_TOP) pdc_sched_stage2
set ::env(EQUIV_FILES) "pdc_pkg.sv pdc_sched_pkg.sv pdc_sched_stage2.sv"
source [file join [file dirname [info script]] equiv.tcl]
