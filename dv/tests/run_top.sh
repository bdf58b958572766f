#!/usr/bin/env bash
# =============================================================================
# run_top.sh : runs the top-level test list and tallies results
# =============================================================================

set -u

list=$1
known=$2
build_dir=${BUILD_DIR:-build}
timeout_s=${TB_TIMEOUT:-900}

passed=0
failed=0
declare -A build_ok
declare -A known_reason

# Known failures: test name, or build/test for one build, then the reason
if [[ -f $known ]]; then
  while read -r test reason; do
    [[ -z $test || $test == \#* ]] && continue
    known_reason[$test]=$reason
  done < "$known"
fi

while read -r build test seed; do
  [[ -z ${build:-} || $build == \#* ]] && continue

  # Build each binary once; a build that fails fails all of its tests
  if [[ -z ${build_ok[$build]:-} ]]; then
    if $MAKE --no-print-directory -s tb-build-"$build"; then
      build_ok[$build]=1
    else
      build_ok[$build]=0
    fi
  fi

  log=$build_dir/tb_$build/logs/${test}_$seed.log
  mkdir -p "$(dirname "$log")"
  result=FAIL
  if [[ ${build_ok[$build]} == 1 ]]; then
    timeout "$timeout_s" "$build_dir/tb_$build/Vtb_top" +test="$test" +seed="$seed" \
      +build="$build" +verilator+seed+"$seed" +verilator+rand+reset+2 +verilator+error+limit+100 > "$log" 2>&1
    status=$?
    if [[ $status == 0 ]] && grep -q "^RESULT PASS" "$log"; then
      result=PASS
    fi
  else
    echo "build $build failed, see $build_dir/tb_$build/build.log" > "$log"
  fi

  reason=${known_reason[$build/$test]:-${known_reason[$test]:-}}
  if [[ $result == PASS ]]; then
    passed=$((passed + 1))
    if [[ -n $reason ]]; then
      echo "PASS  $build $test $seed (listed as known failing: $reason)"
    else
      echo "PASS  $build $test $seed"
    fi
  elif [[ -n $reason ]]; then
    echo "KNOWN $build $test $seed ($reason) log $log"
  else
    failed=$((failed + 1))
    echo "FAIL  $build $test $seed log $log"
    grep -m 3 "ERROR\|%Error" "$log" | sed 's/^/      /'
  fi
done < "$list"

echo "top: $passed passed, $failed failed"
[[ $failed == 0 ]]
