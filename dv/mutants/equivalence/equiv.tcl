# =============================================================================
# equiv.tcl : equivalence of a mutated module with the original
# =============================================================================

# EQUIV_TOP names the module and EQUIV_FILES its sources, relative to rtl/
set top   $::env(EQUIV_TOP)
set files $::env(EQUIV_FILES)

proc read_design {root top files name} {
  set paths [list]
  foreach file $files {
    lappend paths $root/rtl/$file
  }
  yosys read_slang -I $root/rtl {*}$paths --top $top
  yosys hierarchy -top $top
  yosys proc
  yosys flatten
  yosys opt_clean
  yosys rename $top $name
}

# Original, then mutant
read_design $::env(GOLD_ROOT) $top $files gold
yosys design -stash gold
read_design $::env(GATE_ROOT) $top $files gate
yosys design -copy-from gold -as gold gold

# Every register and output pair proved equal
yosys async2sync
yosys equiv_make gold gate equiv
yosys hierarchy -top equiv
yosys equiv_simple -seq 2
yosys equiv_status -assert
