#!/usr/bin/env bash
# =============================================================================
# layout_report.sh : figures and verdict of one layout run
# =============================================================================

set -euo pipefail

usage="usage: layout_report.sh WORK_DIR FLOW_SUBDIR"
work=${1:?$usage}
subdir=${2:?$usage}
results=$work/results/$subdir
reports=$work/reports/$subdir
odb=$results/6_final.odb
sdc=$results/6_final.sdc
spef=$results/6_final.spef
drc=$reports/5_route_drc.rpt
script=$reports/layout_figures.tcl
figures=$reports/layout_figures.txt
log=$reports/layout_figures.log

for file in "$odb" "$sdc" "$spef" "$drc"; do
  if [[ ! -e $file ]]; then
    echo "make pnr: missing $file" >&2
    exit 1
  fi
done
for libs in WC_LIB_FILES BC_LIB_FILES; do
  if [[ -z ${!libs:-} ]]; then
    echo "make pnr: $libs is empty" >&2
    exit 1
  fi
done

# =============================================================================
# Figures from the final database
# =============================================================================

cat > "$script" << EOF
define_corners WC BC
foreach lib {$WC_LIB_FILES} {
  read_liberty -corner WC \$lib
}
foreach lib {$BC_LIB_FILES} {
  read_liberty -corner BC \$lib
}
read_db $odb
read_sdc $sdc
read_spef $spef
set_propagated_clock [all_clocks]

# Cells and area, without fill, decap and tap cells
set block [ord::get_db_block]
set dbu [[\$block getTech] getDbUnitsPerMicron]
set cells 0
set macros 0
set area 0.0
foreach inst [\$block getInsts] {
  set master [\$inst getMaster]
  if {[\$master isFiller] || [string match *WELLTAP* [\$master getType]]
      || [string match *ENDCAP* [\$master getType]]} {
    continue
  }
  if {[\$master isBlock]} {
    incr macros
  } else {
    incr cells
  }
  set area [expr {\$area + double([\$master getWidth]) * [\$master getHeight] / \$dbu / \$dbu}]
}

# Signal nets with two or more pins, and those with a routed wire
set nets 0
set routed 0
foreach net [\$block getNets] {
  if {[\$net isSpecial] || [\$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [\$net getITerms]] + [llength [\$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[\$net getWire] ne "NULL"} {
    incr routed
  }
}

sta::redirect_file_begin $figures
puts "cells \$cells"
puts "macros \$macros"
puts [format "area_um2 %.1f" \$area]
foreach corner {WC BC} {
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -path_delay \$delay -scenes \$corner -sort_by_slack]
    if {[llength \$paths] > 0} {
      set slack [get_property [lindex \$paths 0] slack]
      puts [format "%s_%s_ps %.0f" \$corner \$check \$slack]
    }
  }
}
puts "nets \$nets"
puts "routed_nets \$routed"
sta::redirect_file_end
EOF

rm -f "$figures"
if ! openroad -no_init -no_splash -exit "$script" > "$log" 2>&1; then
  tail -n 20 "$log" >&2
  echo "make pnr: figures failed, see $log" >&2
  exit 1
fi

# =============================================================================
# Table and verdict
# =============================================================================

declare -A figure
keys=(cells macros area_um2 WC_setup_ps WC_hold_ps BC_setup_ps BC_hold_ps nets routed_nets)
while read -r key value extra; do
  if [[ -n ${extra:-} || ! " ${keys[*]} " =~ " $key " || ! $value =~ ^-?[0-9.]+$ ]]; then
    echo "make pnr: unparsed line in $figures: $key $value ${extra:-}" >&2
    exit 1
  fi
  figure[$key]=$value
done < "$figures"
for key in "${keys[@]}"; do
  if [[ -z ${figure[$key]:-} ]]; then
    echo "make pnr: no $key in $figures" >&2
    exit 1
  fi
done

# The router writes one entry per violation, each with a violation type line.
violations=$(grep -c "violation type" "$drc" || true)
figure[drc_violations]=$violations

echo "make pnr: $(basename "$work"), slack in ps at 1875 ps"
for key in "${keys[@]}" drc_violations; do
  printf "%-16s %s\n" "$key" "${figure[$key]}"
done

status=0
for key in WC_setup_ps WC_hold_ps BC_setup_ps BC_hold_ps; do
  if ((${figure[$key]} < 0)); then
    echo "make pnr: negative ${key%_ps}" >&2
    status=1
  fi
done
if ((figure[routed_nets] != figure[nets])); then
  echo "make pnr: $((figure[nets] - figure[routed_nets])) nets not routed" >&2
  status=1
fi
if ((violations > 0)); then
  echo "make pnr: $violations router DRC violations" >&2
  status=1
fi
exit $status
