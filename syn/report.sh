#!/usr/bin/env bash
# =============================================================================
# report.sh : cells, macros and slack per unit at both corners
# =============================================================================

set -euo pipefail

usage="usage: report.sh RESULTS_DIR REPORTS_DIR"
results=${1:?$usage}
reports=${2:?$usage}
netlist=$results/1_2_yosys.v
sdc=$results/1_synth.sdc
corners=(WC BC)

for file in "$netlist" "$sdc"; do
  if [[ ! -s $file ]]; then
    echo "make synth: missing $file" >&2
    exit 1
  fi
done
for corner in "${corners[@]}"; do
  libs=${corner}_LIB_FILES
  if [[ -z ${!libs:-} ]]; then
    echo "make synth: $libs is empty" >&2
    exit 1
  fi
done

mkdir -p "$reports"

# =============================================================================
# Timing script, one run per corner
# =============================================================================

write_script() {
  local corner=$1 libs=$2 summary=$3 paths=$4
  cat << EOF
foreach lib {$libs} {
  read_liberty \$lib
}
read_verilog $netlist
link_design pdc_top
read_sdc $sdc

# Resets are unbuffered until placement, so only data pins are timed here.
set_false_path -from [get_ports rst_ni]
set sta_recovery_removal_checks_enabled 0

# Units by instance name under pdc_top
set unit_of_instance {
  u_port     pdc_axi_port
  u_map_arb  pdc_map_arb
  u_sched    pdc_sched
  u_timing   pdc_timing
  u_maint    pdc_maint
  u_datapath pdc_datapath
  u_dfi      pdc_dfi
  u_csr      pdc_csr
}

proc unit_of {name} {
  if {[regexp {^(g_port\[[0-9]+\]\.)?(u_[a-z_]+)[./]} \$name -> prefix instance]
      && [dict exists \$::unit_of_instance \$instance]} {
    return [dict get \$::unit_of_instance \$instance]
  }
  return pdc_top
}

# Cells and macros
set count [dict create]
set macro_inputs [list]
foreach cell [get_cells -hierarchical *] {
  if {[get_property \$cell is_hierarchical]} {
    continue
  }
  set unit [unit_of [get_full_name \$cell]]
  if {[string match fake* [get_property \$cell ref_name]]} {
    dict incr count \$unit,macros
    lappend macro_inputs {*}[get_pins -of_objects \$cell -filter "direction == input"]
  } else {
    dict incr count \$unit,cells
  }
}

# Worst setup and hold endpoint
set worst [dict create]
foreach pin [concat [all_registers -data_pins] \$macro_inputs [all_outputs]] {
  set unit [unit_of [get_full_name \$pin]]
  foreach check {max min} {
    set slack [get_property \$pin slack_\$check]
    if {![string is double -strict \$slack]} {
      continue
    }
    if {![dict exists \$worst \$unit,\$check]
        || \$slack < [lindex [dict get \$worst \$unit,\$check] 0]} {
      dict set worst \$unit,\$check [list \$slack \$pin]
    }
  }
}

# Summary lines: unit, cells, macros, setup, hold, levels of the setup path
set units [lsort -unique [lmap key [concat [dict keys \$count] [dict keys \$worst]] {
  lindex [split \$key ,] 0
}]]
sta::redirect_file_begin $summary
foreach unit \$units {
  set cells [expr {[dict exists \$count \$unit,cells] ? [dict get \$count \$unit,cells] : 0}]
  set macros [expr {[dict exists \$count \$unit,macros] ? [dict get \$count \$unit,macros] : 0}]
  set setup -
  set hold -
  set levels -
  if {[dict exists \$worst \$unit,min]} {
    set hold [format %.0f [lindex [dict get \$worst \$unit,min] 0]]
  }
  if {[dict exists \$worst \$unit,max]} {
    lassign [dict get \$worst \$unit,max] slack pin
    set setup [format %.0f \$slack]
    set path [find_timing_paths -to \$pin -path_delay max]
    set levels 0
    set through {}
    foreach point [lrange [get_property \$path points] 1 end-1] {
      set driver [get_property \$point pin]
      if {[get_property \$driver direction] eq "output"} {
        incr levels
        set instance [join [lrange [split [get_full_name \$driver] /] 0 end-2] /]
        if {[lindex \$through end-1] eq \$instance} {
          lset through end [expr {[lindex \$through end] + 1}]
        } else {
          lappend through \$instance 1
        }
      }
    }
    dict set worst \$unit,path [list \$pin [get_full_name [get_property \$path startpoint]] \$through]
  }
  puts "\$unit \$cells \$macros \$setup \$hold \$levels"
}
sta::redirect_file_end

# Worst setup path of every unit
sta::redirect_file_begin $paths
foreach unit \$units {
  if {[dict exists \$worst \$unit,path]} {
    lassign [dict get \$worst \$unit,path] pin start through
    puts "\$unit: \$start -> [get_full_name \$pin]"
    foreach {instance levels} \$through {
      puts [format "  %4d levels in %s" \$levels [expr {\$instance eq "" ? "pdc_top" : \$instance}]]
    }
    report_checks -to \$pin -path_delay max -fields {fanout} -digits 0
  }
}
sta::redirect_file_end
EOF
}

for corner in "${corners[@]}"; do
  libs=${corner}_LIB_FILES
  script=$reports/synth_units_$corner.tcl
  summary=$reports/synth_units_$corner.txt
  paths=$reports/synth_unit_paths_$corner.txt
  log=$reports/synth_units_$corner.log
  rm -f "$summary" "$paths"
  write_script "$corner" "${!libs}" "$summary" "$paths" > "$script"
  if ! sta -no_init -no_splash -exit "$script" > "$log" 2>&1 || [[ ! -s $summary ]]; then
    tail -n 20 "$log" >&2
    echo "make synth: timing at $corner failed, see $log" >&2
    exit 1
  fi
done

# =============================================================================
# Table and verdict
# =============================================================================

table=$reports/synth_units.txt
awk '
  FNR == 1 { corner++ }
  NF != 6 { print "make synth: unparsed line in " FILENAME ": " $0 > "/dev/stderr"; bad = 1; next }
  corner == 1 { order[++units] = $1; cells[$1] = $2; macros[$1] = $3; wc_setup[$1] = $4;
                wc_hold[$1] = $5; levels[$1] = $6 }
  corner == 2 { bc_setup[$1] = $4; bc_hold[$1] = $5 }
  function worst(current, value) {
    return (value == "-" || (current != "-" && current <= value + 0)) ? current : value + 0
  }
  END {
    if (bad || units == 0) exit 1
    format = "%-14s %8s %7s %9s %9s %9s %9s %7s\n"
    printf format, "unit", "cells", "macros", "WC_setup", "WC_hold", "BC_setup", "BC_hold", "levels"
    total_wc_setup = total_wc_hold = total_bc_setup = total_bc_hold = "-"
    for (i = 1; i <= units; i++) {
      unit = order[i]
      printf format, unit, cells[unit], macros[unit], wc_setup[unit], wc_hold[unit],
             bc_setup[unit], bc_hold[unit], levels[unit]
      total_cells += cells[unit]
      total_macros += macros[unit]
      total_wc_setup = worst(total_wc_setup, wc_setup[unit])
      total_wc_hold = worst(total_wc_hold, wc_hold[unit])
      total_bc_setup = worst(total_bc_setup, bc_setup[unit])
      total_bc_hold = worst(total_bc_hold, bc_hold[unit])
    }
    printf format, "total", total_cells, total_macros, total_wc_setup, total_wc_hold,
           total_bc_setup, total_bc_hold, "-"
  }
' "$reports/synth_units_WC.txt" "$reports/synth_units_BC.txt" > "$table"

echo "make synth: slack in ps per unit, ideal clock, 1875 ps"
cat "$table"
sed -n '/^[a-z_]*: \|^  .* levels in /p' "$reports/synth_unit_paths_WC.txt"

read -r wc_setup wc_hold bc_setup bc_hold < <(awk '$1 == "total" { print $4, $5, $6, $7 }' "$table")
status=0
for figure in "WC setup $wc_setup" "WC hold $wc_hold" "BC setup $bc_setup" "BC hold $bc_hold"; do
  read -r corner check slack <<< "$figure"
  if [[ $slack == - ]]; then
    echo "make synth: no $check slack at $corner" >&2
    status=1
  elif ((slack < 0)); then
    echo "make synth: $check slack $slack ps at $corner" >&2
    status=1
  fi
done
exit $status
