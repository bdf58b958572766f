#!/usr/bin/env bash
# =============================================================================
# run.sh : apply each mutant to a copy and run its test
# =============================================================================
# Usage: run.sh [ID...]   (all rows when no ID is given)
# A mutant is killed when its test fails. A build error or a wall-clock
# time-out is reported as such and never counts as a kill.
set -uo pipefail
cd "$(dirname "$0")/../.."
root=$PWD
table=dv/mutants/mutants.tsv
work=${BUILD_DIR:-$root/build}/mutants
limit=${MUTANT_TIMEOUT:-900}

killed=0
survived=0
broken=0
waived=0
declare -A waiver
while IFS=$'\t' read -r id reason; do
  [[ $id == M* ]] && waiver[$id]=$reason
done <dv/mutants/waivers.tsv
while IFS=$'\t' read -r id unit kind file line old new test; do
  [[ $id == M* ]] || continue
  if (($#)) && [[ " $* " != *" $id "* ]]; then continue; fi

  copy=$work/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r Makefile rtl dv sw syn "$copy"/
  # Follow the drawn text when edits above it have moved the line
  current=$(sed -n "${line}p" "$copy/$file" | sed 's/^[[:space:]]*//')
  if [[ $current != "$old" ]]; then
    matches=$(sed 's/^[[:space:]]*//' "$copy/$file" | grep -n -x -F -- "$old" | cut -d: -f1)
    if [[ $(wc -w <<<"$matches") -ne 1 ]]; then
      echo "mutant $id: the drawn line is gone from $file"
      broken=$((broken + 1))
      continue
    fi
    line=$matches
  fi
  OLD="$old" NEW="$new" perl -i -pe 'if ($. == '"$line"') { s/\Q$ENV{OLD}\E/$ENV{NEW}/ }' "$copy/$file"

  log=$copy/run.log
  timeout "$limit" make -C "$copy" --no-print-directory PDC_ROOT="$copy" \
    BUILD_DIR="$copy/build" "$test" >"$log" 2>&1 </dev/null
  status=$?
  # Compile errors from Verilator or the C++ compiler, not a failing run
  if grep -q -E '%Error: Exiting due to|\.(cpp|h):[0-9]+:[0-9]+: error:' "$log"; then
    echo "mutant $id ($unit $kind): build error, not a kill"
    broken=$((broken + 1))
  elif ((status == 124)); then
    echo "mutant $id ($unit $kind): wall-clock time-out, not a kill"
    survived=$((survived + 1))
  elif ((status != 0)); then
    echo "mutant $id ($unit $kind): killed by $test"
    killed=$((killed + 1))
  elif [[ -n ${waiver[$id]:-} ]]; then
    echo "mutant $id ($unit $kind): survived $test, waived: ${waiver[$id]}"
    waived=$((waived + 1))
  else
    echo "mutant $id ($unit $kind): survived $test"
    survived=$((survived + 1))
  fi
done <"$table"

echo "mutants: $killed killed, $waived waived"
echo "mutants: $((killed + waived)) passed, $((survived + broken)) failed"
((survived + broken == 0))
