#!/usr/bin/env bash
# =============================================================================
# report.sh : cells, macros and slow-corner slack per unit
# =============================================================================

set -euo pipefail

results=${1:?usage: report.sh RESULTS_DIR REPORTS_DIR}
reports=${2:?usage: report.sh RESULTS_DIR REPORTS_DIR}
netlist=$results/1_2_yosys.v
sdc=$results/1_synth.sdc
script=$reports/synth_units.tcl
summary=$reports/synth_units.txt
paths=$reports/synth_unit_paths.txt

for file in "$netlist" "$sdc"; do
  if [[ ! -s $file ]]; then
    echo "report.sh: missing $file" >&2
    exit 1
  fi
done
if [[ -z ${WC_LIB_FILES:-} ]]; then
  echo "report.sh: WC_LIB_FILES is empty" >&2
  exit 1
fi

mkdir -p "$reports"
rm -f "$summary" "$paths"

# =============================================================================
# Timing script
# =============================================================================

cat > "$script" << EOF
foreach lib {$WC_LIB_FILES} {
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

# Worst endpoint
set worst [dict create]
foreach pin [concat [all_registers -data_pins] \$macro_inputs [all_outputs]] {
  set slack [get_property \$pin slack_max]
  if {![string is double -strict \$slack]} {
    continue
  }
  set unit [unit_of [get_full_name \$pin]]
  if {![dict exists \$worst \$unit] || \$slack < [lindex [dict get \$worst \$unit] 0]} {
    dict set worst \$unit [list \$slack \$pin]
  }
}

# Summary table
set units [lsort -unique [concat [dict keys \$worst] [lmap key [dict keys \$count] {lindex [split \$key ,] 0}]]]
set total_cells 0
set total_macros 0
set total_slack {}
set line [format "%-14s %8s %7s %10s %7s" unit cells macros slack_ps levels]
sta::redirect_file_begin $summary
puts \$line
foreach unit \$units {
  set cells [expr {[dict exists \$count \$unit,cells] ? [dict get \$count \$unit,cells] : 0}]
  set macros [expr {[dict exists \$count \$unit,macros] ? [dict get \$count \$unit,macros] : 0}]
  incr total_cells \$cells
  incr total_macros \$macros
  set slack -
  set levels -
  if {[dict exists \$worst \$unit]} {
    lassign [dict get \$worst \$unit] slack pin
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
    if {\$total_slack eq "" || \$slack < \$total_slack} {
      set total_slack \$slack
    }
    set slack [format %.0f \$slack]
    set start [get_full_name [get_property \$path startpoint]]
    dict set worst \$unit [list \$slack \$pin \$start \$through]
  }
  puts [format "%-14s %8d %7d %10s %7s" \$unit \$cells \$macros \$slack \$levels]
}
puts [format "%-14s %8d %7d %10.0f %7s" total \$total_cells \$total_macros \$total_slack -]
sta::redirect_file_end

# Worst path of every unit
sta::redirect_file_begin $paths
foreach unit \$units {
  if {[dict exists \$worst \$unit]} {
    lassign [dict get \$worst \$unit] slack pin start through
    puts "\$unit: \$start -> [get_full_name \$pin]"
    foreach {instance count} \$through {
      puts [format "  %4d levels in %s" \$count [expr {\$instance eq "" ? "pdc_top" : \$instance}]]
    }
    report_checks -to \$pin -path_delay max -fields {fanout} -digits 0
  }
}
sta::redirect_file_end
EOF

sta -no_init -no_splash -exit "$script" > "$reports/synth_units.log" 2>&1 || {
  tail -n 20 "$reports/synth_units.log" >&2
  exit 1
}
if ! grep -q '^total ' "$summary"; then
  tail -n 20 "$reports/synth_units.log" >&2
  exit 1
fi

cat "$summary"
sed -n '/^[a-z_]*: \|^  .* levels in /p' "$paths"

# =============================================================================
# Verdict
# =============================================================================

worst=$(awk '$1 == "total" { print $4 }' "$summary")
if (( worst < 0 )); then
  echo "report.sh: setup slack $worst ps at the slow corner" >&2
  exit 1
fi
