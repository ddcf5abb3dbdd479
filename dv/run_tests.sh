#!/usr/bin/env bash
# Usage: dv/run_tests.sh [test list]
# Builds the top-level testbench once per configuration, runs every test of the list, then every
# unit test script, and prints one line per test and a final "N passed, N failed" line.
set -uo pipefail
cd "$(dirname "$0")/.."

list=${1:-dv/tests/list.txt}
known_file=dv/tests/known_issues.txt
build=build/tb
run_limit=${RUN_LIMIT:-900}  # seconds per test run
mkdir -p "$build"

# CONFIGURATIONS
declare -A config_defines=(
  [full]=""
  [small]="+define+AWL_SETS=16 +define+AWL_WAYS=4 +define+AWL_TRACKERS=8 +define+AWL_WB_ENTRIES=4"
)

# KNOWN ISSUES: a test name, then its reason
declare -A known=()
if [[ -f $known_file ]]; then
  while read -r name _; do
    [[ -z $name || $name == \#* ]] && continue
    known[$name]=1
  done <"$known_file"
fi

passed=0
failed=0
results=()

record() {
  local verdict=$1 name=$2 detail=$3
  if [[ $verdict == PASS ]]; then
    passed=$((passed + 1))
    results+=("PASS  $name $detail")
  elif [[ -n ${known[$name]:-} ]]; then
    results+=("KNOWN $name $detail (listed in $known_file)")
  else
    failed=$((failed + 1))
    results+=("FAIL  $name $detail")
  fi
}

# BUILDS
declare -A built=()
for config in $(awk '!/^#/ && NF >= 3 {print $3}' "$list" | sort -u); do
  if [[ -z ${config_defines[$config]+set} ]]; then
    echo "unknown configuration $config in $list"
    built[$config]=0
    continue
  fi
  dir=$build/$config
  mkdir -p "$dir"
  # shellcheck disable=SC2086
  if verilator --binary --timing --assert -O2 -j 2 -Wall -Wno-fatal \
    --x-initial unique --x-assign unique --timescale 1ns/1ps \
    --top-module tb_top --Mdir "$dir/obj" ${config_defines[$config]} \
    -f rtl/awl.f -f dv/tb.f >"$dir/build.log" 2>&1; then
    built[$config]=1
    echo "built $config"
  else
    built[$config]=0
    echo "build of $config failed, see $dir/build.log"
  fi
done

# TOP-LEVEL TESTS
while read -r name seed config _; do
  [[ -z ${name:-} || $name == \#* ]] && continue
  log=$build/$config/$name.$seed.log
  if [[ ${built[$config]:-0} != 1 ]]; then
    record FAIL "$name" "seed $seed $config (no build)"
    continue
  fi
  timeout "$run_limit" "$build/$config/obj/Vtb_top" +TEST="$name" +SEED="$seed" \
    +verilator+rand+reset+2 +verilator+seed+"$seed" >"$log" 2>&1
  status=$?
  if [[ $status -eq 0 ]] && grep -q "^TEST $name PASSED$" "$log"; then
    record PASS "$name" "seed $seed $config"
  elif [[ $status -eq 124 ]]; then
    record FAIL "$name" "seed $seed $config (time-out after ${run_limit} s, see $log)"
  else
    reason=$(grep -m1 "^TEST $name FAILED" "$log" | sed "s/^TEST $name FAILED //")
    record FAIL "$name" "seed $seed $config ${reason:-(exit $status, see $log)}"
  fi
done <"$list"

# UNIT TESTS
# A unit test is known to fail when its first word, or the name of its unit, is listed.
for script in dv/unit/*/run.sh; do
  [[ -f $script ]] || continue
  unit=$(basename "$(dirname "$script")")
  log=$build/unit/$unit.log
  mkdir -p "$build/unit"
  bash "$script" "$build/unit/$unit" >"$log" 2>&1
  status=$?
  count=0
  while read -r verdict name rest; do
    count=$((count + 1))
    name=${name%:}
    if [[ $verdict == FAIL && -n ${known[$unit]:-} ]]; then
      results+=("KNOWN unit $unit: $name $rest (listed in $known_file)")
    else
      record "$verdict" "$name" "(unit $unit) $rest"
    fi
  done < <(grep -E '^(PASS|FAIL) ' "$log")
  if [[ $count -eq 0 || ($status -ne 0 && $(grep -c '^FAIL ' "$log") -eq 0) ]]; then
    record FAIL "$unit" "(unit script exit $status, see $log)"
  fi
done

# SUMMARY
printf '%s\n' "${results[@]}"
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
