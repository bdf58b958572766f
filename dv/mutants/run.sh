#!/usr/bin/env bash
# =============================================================================
# run.sh : apply each mutant to a copy and run its test
# =============================================================================
# Usage: run.sh [--run | --report] [ID...]   (every row when no ID is given)
# --run applies and runs the mutants, --report tallies their verdicts, and
# without either they run one after another and are tallied. make mutants
# runs one --run per test in parallel. A mutant is killed when its test
# fails. A build error, a wall-clock time-out or a missing verdict is reported
# as such and never counts as a kill.
set -uo pipefail
cd "$(dirname "$0")/../.."
root=$PWD
table=dv/mutants/mutants.tsv
work=${BUILD_DIR:-$root/build}/mutants

# Wall-clock limit of one mutant, build and run. The slowest, a scheduler
# bench mutant, takes about 150 s on two idle cores and twice that beside
# the other CI steps on them, so 1,800 s leaves a margin of six. A live test
# ends on its cycle watchdog, so only a hang that stops simulated time can
# reach the limit.
limit=${MUTANT_TIMEOUT:-1800}
mode=both
case ${1:-} in
  --run | --report)
    mode=${1#--}
    shift
    ;;
esac

# Reason per mutant from a table of id and reason
load_reasons() {
  local -n reasons=$1
  local id reason
  while IFS=$'\t' read -r id reason; do
    [[ $id == M* ]] && reasons[$id]=$reason
  done <"$2"
}

declare -A waiver known
load_reasons waiver dv/mutants/waivers.tsv
load_reasons known dv/mutants/known_survivors.tsv

# One mutant; its log and verdict go to $work/$id. The mutants of one test
# take turns in one copy, so their generated C++ names the same source paths
# and ccache reuses every file that the fault leaves unchanged.
run_one() {
  local id=$1 test=$8
  local copy=$work/copy-$test

  rm -rf "${work:?}/$id"
  mkdir -p "$work/$id"
  (
    flock 9
    mutate "$@"
  ) 9>"$copy.lock"
}

mutate() {
  local id=$1 unit=$2 kind=$3 file=$4 line=$5 old=$6 new=$7 test=$8
  local copy=$work/copy-$test result=$work/$id current matches start status verdict

  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r Makefile rtl dv sw syn "$copy"/

  # Follow the drawn text when edits above it have moved the line
  current=$(sed -n "${line}p" "$copy/$file" | sed 's/^[[:space:]]*//')
  if [[ $current != "$old" ]]; then
    matches=$(sed 's/^[[:space:]]*//' "$copy/$file" | grep -n -x -F -- "$old" | cut -d: -f1)
    if [[ $(wc -w <<<"$matches") -ne 1 ]]; then
      echo "broken	the drawn line is gone from $file" >"$result/verdict"
      return
    fi
    line=$matches
  fi
  OLD="$old" NEW="$new" perl -i -pe 'if ($. == '"$line"') { s/\Q$ENV{OLD}\E/$ENV{NEW}/ }' \
    "$copy/$file"
  cp "$copy/$file" "$result/"

  # A mutant listed in the equivalence table is proved the same design instead
  if grep -q -P "^$id\t" dv/mutants/equivalence/equiv.tsv; then
    if TMPDIR=/tmp timeout "$limit" dv/mutants/equivalence/prove.sh "$id" "$old" "$root" "$copy" \
      "$result/eqy" >"$result/equiv.log" 2>&1 </dev/null; then
      echo "equivalent	proved equivalent by eqy (dv/mutants/equivalence/equiv.tsv)" >"$result/verdict"
    else
      echo "survived	equivalence not proved by eqy, see $result/equiv.log" >"$result/verdict"
    fi
    return
  fi

  start=$SECONDS
  timeout "$limit" make -C "$copy" --no-print-directory PDC_ROOT="$copy" \
    BUILD_DIR="$copy/build" "$test" >"$result/run.log" 2>&1 </dev/null
  status=$?

  # Build errors from Verilator, the C++ compiler or the linker, not a failing
  # run. Verilator ends every failed build with "Command Failed".
  if grep -q -E '%Error: (Exiting due to|Command Failed)|\.(c|cpp|h):[0-9]+:[0-9]+: (fatal )?error:' \
    "$result/run.log"; then
    verdict="broken	build error, not a kill"
  elif ((status == 124)); then
    verdict="survived	wall-clock time-out, not a kill"
  elif ((status != 0)); then
    verdict="killed	killed by $test"
  elif [[ -n ${waiver[$id]:-} ]]; then
    verdict="waived	survived $test, waived: ${waiver[$id]}"
  elif [[ -n ${known[$id]:-} ]]; then
    verdict="known	survived $test, a known issue: ${known[$id]}"
  else
    verdict="survived	survived $test"
  fi
  echo "$verdict ($((SECONDS - start)) s)" >"$result/verdict"
}

ids=()
while IFS=$'\t' read -r id unit kind file line old new test; do
  [[ $id == M* ]] || continue
  if (($#)) && [[ " $* " != *" $id "* ]]; then continue; fi
  ids+=("$id")
  [[ $mode == report ]] || run_one "$id" "$unit" "$kind" "$file" "$line" "$old" "$new" "$test"
done < <(cat "$table")
[[ $mode == run ]] && exit 0
if ((${#ids[@]} == 0)); then
  echo "mutants: no row of $table selected"
  exit 1
fi

killed=0
waived=0
equivalent=0
open=0
failed=0
for id in "${ids[@]}"; do
  result=missing
  text="no verdict, the run did not finish"
  [[ -s $work/$id/verdict ]] && IFS=$'\t' read -r result text <"$work/$id/verdict"
  echo "mutant $id: $text"
  case $result in
    killed) killed=$((killed + 1)) ;;
    waived) waived=$((waived + 1)) ;;
    equivalent) equivalent=$((equivalent + 1)) ;;
    known) open=$((open + 1)) ;;
    *) failed=$((failed + 1)) ;;
  esac
done

echo "mutants: $killed killed, $equivalent proved equivalent, $waived waived, $open known survivors"
echo "mutants: $((killed + equivalent + waived)) passed, $failed failed"
((failed == 0))
