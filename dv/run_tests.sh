#!/usr/bin/env bash
# Usage: dv/run_tests.sh [name ...]
# With no name, runs every line of the test list and every unit testbench configuration. A name
# selects the list lines of that top-level test, or with a "unit/" prefix a unit testbench
# (unit/tagpipe) or one of its configurations (unit/tagpipe/small). Jobs run in parallel, JOBS at
# a time, or on the jobserver of a calling make when JOBS is not set, or else one per processor.
# LIST and KNOWN_ISSUES name another test list and known-issue file.
# Prints one line per test, a count of listed known failures, and a final "N passed, N failed"
# line.
set -uo pipefail

# Coverage is collected unless COVERAGE=0.
coverage=--coverage-line
[[ ${COVERAGE:-1} == 0 ]] && coverage=
cd "$(dirname "$0")/.."

list=${LIST:-dv/tests/list.txt}
known_file=${KNOWN_ISSUES:-dv/tests/known_issues.txt}
build=${BUILD:-build/tb}
run_limit=${RUN_LIMIT:-3600} # seconds per test run, a backstop behind the cycle watchdog
jobs_max=${JOBS:-$(nproc)}
mkdir -p "$build/results"
rm -f "$build"/results/* "$build/times.txt"

# Every run writes its own coverage file, and dv/coverage.sh merges those of the last run.
rm -rf "$build/coverage" "$build"/unit/*/coverage
mkdir -p "$build/coverage"

# CONFIGURATIONS
declare -A config_defines=(
  [full]=""
  [small]="+define+AWL_SETS=16 +define+AWL_WAYS=4 +define+AWL_TRACKERS=8 +define+AWL_WB_ENTRIES=4"
)
config_defines[one_credit]="${config_defines[small]} +define+AWL_WB_CREDITS=1 +define+AWL_ST_CREDITS=1"

# SELECTION
declare -A want_top=()
declare -A want_unit=()
for name in "$@"; do
  if [[ $name == unit/* ]]; then
    want_unit[${name#unit/}]=1
  else
    want_top[$name]=1
  fi
done
select_all=$(($# == 0))

top_runs=()
while read -r name seed config _; do
  [[ -z ${name:-} || $name == \#* ]] && continue
  if ((select_all)) || [[ -n ${want_top[$name]:-} ]]; then
    top_runs+=("$name $seed $config")
  fi
done <"$list"

unit_runs=()
for script in dv/unit/*/run.sh; do
  unit=$(basename "$(dirname "$script")")
  for config in $(bash "$script" --configs); do
    if ((select_all)) || [[ -n ${want_unit[$unit]:-} || -n ${want_unit[$unit/$config]:-} ]]; then
      unit_runs+=("$unit $config")
    fi
  done
done

# KNOWN ISSUES
# A line names one run and gives its reason after a colon: a top-level run by the test, seed
# and configuration of its line in the test list, or a unit testbench configuration as
# unit/<tb>/<config>. A line in neither form stops the script, because it would hide nothing or
# too much.
declare -A known=()
declare -A known_seen=()
if [[ -f $known_file ]]; then
  number=0
  while IFS= read -r line; do
    number=$((number + 1))
    [[ -z ${line//[[:space:]]/} || $line == \#* ]] && continue
    key=${line%%:*}
    read -r name seed config extra <<<"$key"
    if [[ $line != *:* || -z ${line#*:} ]]; then
      key=
    elif [[ $name =~ ^unit/[a-z0-9_]+/[a-z0-9_]+$ && -z ${seed:-} ]]; then
      key=$name
    elif [[ $name != unit/* && ${seed:-} =~ ^[0-9]+$ && -n ${config:-} && -z ${extra:-} ]]; then
      key="$name $seed $config"
    else
      key=
    fi
    if [[ -z $key ]]; then
      echo "$known_file:$number: not \"test seed config: reason\" or \"unit/<tb>/<config>: reason\""
      echo "0 passed, 1 failed"
      exit 1
    fi
    known[$key]=1
  done <"$known_file"
fi

# COMPILER CACHE
# The unit builds recompile the same Verilator runtime, and the unit builds of the mutant copies
# of the tree recompile many unchanged generated files, so every C++ compile goes through ccache
# where it is installed. The cache sits in the build folder of the tree that owns it, and paths
# are hashed relative to the tree, so that the mutant copies share it.
if command -v ccache >/dev/null; then
  export OBJCACHE=ccache CCACHE_DIR=${CCACHE_DIR:-$PWD/build/ccache} CCACHE_BASEDIR=$PWD
  export CCACHE_NOHASHDIR=1 CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime
fi

# JOBS
# Every build and run is a target of one generated makefile, so that a single make jobserver shares
# JOBS cores between the simulations and the C++ compiles of the builds.
export build run_limit coverage
export TB_CXX_OPT=${TB_CXX_OPT:--O1}

# Each job writes its verdict lines (PASS|FAIL name detail) to its own result file.
# TB_CXX_OPT sets the C++ optimization of the top-level builds (default -O1, which compiles in
# about three quarters of the CPU time of Verilator's -Os). The code that runs once (Verilator's
# slow files) keeps its own default, because gcc writes a different precompiled header on each
# run, and slow and fast headers of equal flags would share one entry of the compiler cache, so
# that every later build missed on the other.
# DFG is off in the top-level builds, because it numbers its temporaries across the whole model,
# so that a one-line fault that adds or removes one renumbers the rest, changes the model header,
# and leaves a mutant row no object to share with the build of make test.
# Verilator writes the model in many files with no large function, and make compiles them on the
# jobserver, the largest first, so that the build does not end on one long compile.
build_top() {
  local config=$1 defines=$2 dir=$build/$1
  local make_flags=() objects lock cached=() fresh=()
  # The mutant rows wait on this lock for the objects of the build.
  exec {lock}>"$dir.lock"
  flock "$lock"
  [[ -n $TB_CXX_OPT ]] && make_flags=("OPT_FAST=$TB_CXX_OPT" "OPT_GLOBAL=$TB_CXX_OPT")
  mkdir -p "$dir"
  rm -f "$dir/ccache.log"
  printf '%s\n' "$TB_CXX_OPT" "$(c++ --version | head -n 1)" >"$dir/compiler"
  [[ -n ${OBJCACHE:-} ]] && export CCACHE_STATSLOG=$PWD/$dir/ccache.log
  # shellcheck disable=SC2086
  verilator --cc --exe --main --timing --assert $coverage -O2 -fno-dfg --output-groups 0 \
    --output-split-cfuncs 10000 -Wall -Wno-fatal --x-initial unique --x-assign unique \
    --timescale 1ns/1ps --top-module tb_top --Mdir "$dir/obj" $defines \
    -f rtl/awl.f -f dv/tb.f >"$dir/build.log" 2>&1 || return 0
  objects=$(cd "$dir/obj" &&
    sed -n 's/^  \(Vtb_top[A-Za-z0-9_]*\) \\$/\1.cpp/p' Vtb_top_classes.mk |
    xargs ls -S | sed 's/\.cpp$/.o/')
  mapfile -t cached <<<"$objects"

  # FRESH FILES
  # A mutant copy names in TB_REFERENCE the build folder of the make test whose objects it can
  # share. A file that differs from that build's copy, or every file once a header differs, is
  # compiled at -O0 without the precompiled header, because the short test of a row gains less
  # from optimization than the compile costs.
  if [[ -n ${TB_REFERENCE:-} ]]; then
    local reference=$TB_REFERENCE/$config/obj file same_headers=1
    for file in "$dir"/obj/*.h "$reference"/*.h; do
      cmp -s "$dir/obj/${file##*/}" "$reference/${file##*/}" || same_headers=0
    done
    cached=()
    for file in $objects; do
      if ((same_headers)) && cmp -s "$dir/obj/${file%.o}.cpp" "$reference/${file%.o}.cpp"; then
        cached+=("$file")
      else
        fresh+=("$file")
      fi
    done
    echo "build_top: ${#fresh[@]} of $((${#cached[@]} + ${#fresh[@]})) files differ from" \
      "$reference" >>"$dir/build.log"

    # SHARED OBJECTS
    # The unchanged files take their objects from the reference build when it is complete and was
    # compiled with the same flags and compiler, so that a row never depends on what the compiler
    # cache still holds. The precompiled headers are copied before the objects, which must not
    # look older to make.
    if ((same_headers && ${#cached[@]})) && [[ -e $TB_REFERENCE/$config/built ]] &&
      cmp -s "$dir/compiler" "$TB_REFERENCE/$config/compiler"; then
      local destination
      destination=$(realpath "$dir/obj")
      cp "$reference"/Vtb_top__pch.h.* "$destination/" &&
        (cd "$reference" && cp verilated*.o verilated*.d "${cached[@]}" "${cached[@]/%.o/.d}" \
          "$destination/") &&
        echo "build_top: ${#cached[@]} objects taken from $reference" >>"$dir/build.log" &&
        cached=()
    fi
  fi
  if ((${#cached[@]})); then
    make -C "$dir/obj" -f Vtb_top.mk "${make_flags[@]}" "${cached[@]}" >>"$dir/build.log" 2>&1 ||
      return 0
  fi
  if ((${#fresh[@]})); then
    make -C "$dir/obj" -f Vtb_top.mk "${make_flags[@]}" OPT_FAST=-O0 VK_PCH_I_FAST= \
      "${fresh[@]}" >>"$dir/build.log" 2>&1 || return 0
  fi
  make -C "$dir/obj" -f Vtb_top.mk "${make_flags[@]}" Vtb_top >>"$dir/build.log" 2>&1 &&
    touch "$dir/built"

  # The cache misses show whether a build that should have come from the cache did.
  if [[ -f $dir/ccache.log ]]; then
    echo "build_top: $(grep -cx cache_miss "$dir/ccache.log") of $(grep -c '^# ' \
      "$dir/ccache.log") compiles missed the compiler cache" >>"$dir/build.log"
  fi
  return 0
}

run_top() {
  local name=$1 seed=$2 config=$3 index=$4
  local log=$build/$config/$name.$seed.log result=$build/results/top.$index
  if [[ ! -e $build/$config/built ]]; then
    echo "FAIL $name seed $seed $config (no build, see $build/$config/build.log)" >"$result"
    return
  fi
  local start=$SECONDS
  timeout "$run_limit" "$build/$config/obj/Vtb_top" +TEST="$name" +SEED="$seed" \
    +verilator+rand+reset+2 +verilator+seed+"$seed" \
    +verilator+coverage+file+"$build/coverage/top.$config.$name.$seed.dat" >"$log" 2>&1
  local status=$? took="($((SECONDS - start)) s)"
  if [[ $status -eq 0 ]] && grep -q "^TEST $name PASSED$" "$log"; then
    echo "PASS $name seed $seed $config $took" >"$result"
  elif [[ $status -eq 124 ]]; then
    echo "FAIL $name seed $seed $config (time-out after ${run_limit} s, see $log)" >"$result"
  else
    local reason
    reason=$(grep -m1 "^TEST $name FAILED" "$log" | sed "s/^TEST $name FAILED //")
    echo "FAIL $name seed $seed $config $took ${reason:-(exit $status, see $log)}" >"$result"
  fi
}

# A unit script prints PASS or FAIL lines and a summary. A script that fails without a FAIL line,
# or prints nothing, fails as a whole.
run_unit() {
  local unit=$1 config=$2 index=$3
  local log=$build/unit/$unit.$config.log result=$build/results/unit.$index
  mkdir -p "$build/unit"
  bash "dv/unit/$unit/run.sh" "$build/unit/$unit" "$config" >"$log" 2>&1
  local status=$?
  grep -E '^(PASS|FAIL) ' "$log" | sed -E "s#^(PASS|FAIL) ([^ :]*):?#\1 unit/$unit/\2#" >"$result"
  if [[ ! -s $result || ($status -ne 0 && $(grep -c '^FAIL ' "$result") -eq 0) ]]; then
    echo "FAIL unit/$unit/$config (script exit $status, see $log)" >>"$result"
  fi
}
# Each job appends "label wall-seconds CPU-seconds" to the times file, its CPU time being that of the
# job's shell and every process it waited for.
source scripts/cpu_time.sh
timed() {
  local label=$1 start=$EPOCHREALTIME cpu
  shift
  "$@"
  cpu_time cpu
  awk -v label="$label" -v start="$start" -v end="$EPOCHREALTIME" -v cpu="$cpu" \
    'BEGIN { printf "%s %.1f %.1f\n", label, end - start, cpu }' >>"$build/times.txt"
}
export -f build_top run_top run_unit timed cpu_time

# RUNS
# Make takes the goals in order whenever a job slot comes free, so the longest jobs come first:
# the top-level builds, the runs of the full configuration, which start as soon as their build is
# done, and the full-size unit configurations. The other unit configurations fill the cores while
# the builds compile, and the short runs of the small configuration come last.
jobs_file=$build/jobs.mk
{
  echo "SHELL := bash"
  echo ".SHELLFLAGS := -c"
  configs=()
  for config in $(printf '%s\n' "${top_runs[@]}" | awk '{print $3}' | sort -u); do
    if [[ -z ${config_defines[$config]+set} ]]; then
      echo "unknown configuration $config in $list" >&2
      continue
    fi
    configs+=("$config")
    rm -f "$build/$config/built"
    printf 'build.%s:\n\t+timed build.%s build_top %s "%s"\n' "$config" "$config" "$config" \
      "${config_defines[$config]}"
  done
  goals=("${configs[@]/#/build.}")

  index=0
  unit_first=()
  unit_rest=()
  for entry in "${unit_runs[@]}"; do
    printf 'unit.%d:\n\t+timed unit/%s run_unit %s %d\n' "$index" "${entry/ //}" "$entry" "$index"
    if [[ $entry == *" full" ]]; then
      unit_first+=("unit.$index")
    else
      unit_rest+=("unit.$index")
    fi
    index=$((index + 1))
  done

  index=0
  first=()
  rest=()
  for entry in "${top_runs[@]}"; do
    read -r name seed config <<<"$entry"
    if [[ -n ${config_defines[$config]+set} ]]; then
      printf 'top.%d: build.%s\n' "$index" "$config"
    else
      printf 'top.%d:\n' "$index"
    fi
    printf '\ttimed %s.%s.%s run_top %s %s %s %d\n' "$name" "$seed" "$config" "$name" "$seed" \
      "$config" "$index"
    if [[ $config == full ]]; then
      first+=("top.$index")
    else
      rest+=("top.$index")
    fi
    index=$((index + 1))
  done
  goals+=("${first[@]}" "${unit_first[@]}" "${unit_rest[@]}" "${rest[@]}")
  echo ".PHONY: all ${goals[*]}"
  echo "all: ${goals[*]}"
} >"$jobs_file"

# Without JOBS, the jobs join the jobserver of a make above this script where there is one.
if [[ -z ${JOBS:-} && ${MAKEFLAGS:-} == *jobserver-auth=* ]]; then
  make -k -f "$jobs_file" all >"$build/jobs.log" 2>&1
else
  env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make -k -j "$jobs_max" -f "$jobs_file" all \
    >"$build/jobs.log" 2>&1
fi

# SUMMARY
# A failing run whose test, seed and configuration, or for a unit testbench whose configuration
# (unit/tagpipe/small), is listed as a known issue is reported as KNOWN and counted apart. A
# listed run that passes counts as passed, and its known-issue line is reported as one that can go.
# A job that left no result file, because it or the build it needs was stopped, fails.
passed=0
failed=0
known_failed=0
for kind in top unit; do
  if [[ $kind == top ]]; then
    entries=("${top_runs[@]}")
  else
    entries=("${unit_runs[@]}")
  fi
  for ((i = 0; i < ${#entries[@]}; i++)); do
    result=$build/results/$kind.$i
    read -r name seed config <<<"${entries[$i]}"
    if [[ $kind == top ]]; then
      key="$name $seed $config"
    else
      key="unit/$name/$seed"
    fi
    if [[ ! -s $result ]]; then
      if [[ $kind == top ]]; then
        echo "FAIL $name seed $seed $config (no result, see $build/jobs.log)" >"$result"
      else
        echo "FAIL unit/$name/$seed (no result, see $build/jobs.log)" >"$result"
      fi
    fi
    listed=${known[$key]:-}
    [[ -n $listed ]] && known_seen[$key]=1
    entry_failed=0
    while read -r verdict test detail; do
      if [[ $verdict == PASS ]]; then
        passed=$((passed + 1))
        echo "PASS  $test $detail"
      elif [[ -n $listed ]]; then
        entry_failed=1
        known_failed=$((known_failed + 1))
        echo "KNOWN $test $detail (listed in $known_file)"
      else
        failed=$((failed + 1))
        echo "FAIL  $test $detail"
      fi
    done <"$result"
    if [[ -n $listed && $entry_failed -eq 0 ]]; then
      echo "NOTE  $key passed, so its line in $known_file can go"
    fi
  done
done
if ((select_all)); then
  for key in "${!known[@]}"; do
    [[ -z ${known_seen[$key]:-} ]] && echo "NOTE  $key of $known_file names no run of $list"
  done
fi
if [[ -f $build/times.txt ]]; then
  awk -v elapsed=$SECONDS '{ cpu += $3 } END {
    printf "jobs: %d, %.1f CPU minutes, %.1f minutes elapsed (per job in %s)\n", NR, cpu / 60,
      elapsed / 60, FILENAME }' "$build/times.txt"
fi
echo "$known_failed known failures (listed in $known_file)"
echo "$passed passed, $failed failed"
[[ $failed -eq 0 && $passed -gt 0 ]]
