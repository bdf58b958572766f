#!/usr/bin/env bash
# =============================================================================
# run_top.sh : runs top-level test lists and tallies results
# =============================================================================

set -u

known=$1
shift
build_dir=${BUILD_DIR:-build}
timeout_s=${TB_TIMEOUT:-1800}
jobs=${TOP_JOBS:-1}

# Coverage data and one result file per run, for make coverage
cov_dir=${COV_DATA:-}
run_dir=${RUN_DIR:-}
work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

passed=0
failed=0
declare -A build_ok
declare -A known_reason
runs=()

# Known failures: test name, or build/test for one build, then the reason
if [[ -f $known ]]; then
  while read -r test reason; do
    [[ -z $test || $test == \#* ]] && continue
    known_reason[$test]=$reason
  done <"$known"
fi

# One run; its result goes to $work/index
run_one() {
  local index=$1 build=$2 test=$3 seed=$4
  local log=$build_dir/tb_$build/logs/${test}_$seed.log
  local data= result=FAIL status
  local args=(+test="$test" +seed="$seed" +build="$build" +verilator+seed+"$seed"
    +verilator+rand+reset+2 +verilator+error+limit+100)

  mkdir -p "$(dirname "$log")"
  if [[ -n $cov_dir ]]; then
    data=$cov_dir/top__${build}__${test}__$seed.dat
    rm -f "$data"
    args+=(+verilator+coverage+file+"$data")
  fi

  if [[ ${build_ok[$build]} == 1 ]]; then
    timeout "$timeout_s" "$build_dir/tb_$build/Vtb_top" "${args[@]}" >"$log" 2>&1
    status=$?
    if [[ $status == 0 ]] && grep -q "^RESULT PASS" "$log"; then
      result=PASS
    fi
    if [[ $result == PASS && -n $data && ! -s $data ]]; then
      echo "run_top: no coverage data in $data" >>"$log"
      result=FAIL
    fi
  else
    echo "build $build failed, see $build_dir/tb_$build/build.log" >"$log"
  fi

  # A failed run was not checked, so its data is dropped
  [[ $result != PASS && -n $data ]] && rm -f "$data"
  echo "$result $log" >"$work/$index"
}

# Builds go one at a time, runs up to TOP_JOBS at a time
for list in "$@"; do
  while read -r build test seed; do
    [[ -z ${build:-} || $build == \#* ]] && continue

    # Coverage builds are made beforehand, so only their binaries are checked
    if [[ -z ${build_ok[$build]:-} ]]; then
      build_ok[$build]=0
      if [[ -n ${TB_PREBUILT:-} ]]; then
        [[ -x $build_dir/tb_$build/Vtb_top ]] && build_ok[$build]=1
      elif $MAKE --no-print-directory -s tb-build-"$build"; then
        build_ok[$build]=1
      fi
    fi

    while (($(jobs -rp | wc -l) >= jobs)); do wait -n; done
    run_one "${#runs[@]}" "$build" "$test" "$seed" &
    runs+=("$build $test $seed")
  done <"$list"
done
wait

# Results in list order
for index in "${!runs[@]}"; do
  read -r build test seed <<<"${runs[$index]}"
  read -r result log <"$work/$index"
  reason=${known_reason[$build/$test]:-${known_reason[$test]:-}}

  if [[ $result == PASS ]]; then
    passed=$((passed + 1))
    line="PASS  $build $test $seed"
    [[ -n $reason ]] && line+=" (listed as known failing: $reason)"
  elif [[ -n $reason ]]; then
    line="KNOWN $build $test $seed ($reason) log $log"
  else
    failed=$((failed + 1))
    line="FAIL  $build $test $seed log $log"
  fi
  echo "$line"
  [[ $line == FAIL* ]] && grep -m 3 "ERROR\|%Error" "$log" | sed 's/^/      /'
  [[ -n $run_dir ]] && echo "$line" >"$run_dir/${build}__${test}__$seed.top"
done

echo "top: $passed passed, $failed failed"
[[ $failed == 0 ]]
