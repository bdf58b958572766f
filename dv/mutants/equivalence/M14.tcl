# =============================================================================
# M14.tcl : equivalence of mutant M14 with the timing tracker
# =============================================================================

set gold $::env(GOLD_ROOT)/rtl
set gate $::env(GATE_ROOT)/rtl

# Gold design
yosys read_slang -I $gold $gold/pdc_pkg.sv $gold/pdc_timing.sv --top pdc_timing
yosys hierarchy -top pdc_timing
yosys proc
yosys flatten
yosys opt_clean
yosys rename pdc_timing gold
yosys design -stash gold

# Mutant
yosys read_slang -I $gate $gate/pdc_pkg.sv $gate/pdc_timing.sv --top pdc_timing
yosys hierarchy -top pdc_timing
yosys proc
yosys flatten
yosys opt_clean
yosys rename pdc_timing gate
yosys design -copy-from gold -as gold gold

# Every register and output pair proved equal
yosys async2sync
yosys equiv_make gold gate equiv
yosys hierarchy -top equiv
yosys equiv_simple -seq 2
yosys equiv_status -assert
