#!/usr/bin/env bash
# Usage: dv/unit/tagpipe/run.sh [build directory [configuration ...]] | --configs
set -euo pipefail

# Coverage is collected unless COVERAGE=0 (the mutant runs do not need it).
coverage=--coverage-line
[[ ${COVERAGE:-1} == 0 ]] && coverage=

# Under make, the C++ compile takes its jobs from the jobserver of that make.
build_jobs="-j 2"
[[ ${MAKEFLAGS:-} == *jobserver-auth* ]] && build_jobs="--output-groups 2"

build_dir=${1:-build/tagpipe}
shift || true
selected=" $* "
seed=${SEED:-1}

sources=(
  rtl/awl_pkg.sv
  rtl/prim/awl_ram_sp.sv
  rtl/awl_tagpipe_first.sv
  rtl/awl_tagpipe_pick.sv
  rtl/awl_tagpipe_keys.sv
  rtl/awl_tagpipe_wbuf.sv
  rtl/awl_tagpipe_resv.sv
  rtl/awl_tagpipe_fwd.sv
  rtl/awl_tagpipe_decide.sv
  rtl/awl_tagpipe.sv
  dv/unit/tagpipe/awl_tagpipe_tb.sv
)

# name | parameters
configs=(
  "small|-GSETS=16 -GWAYS=4 -GTRACKERS=8 -GWB_ENTRIES=4"
  "wide|-GSETS=16 -GWAYS=16 -GTRACKERS=16 -GWB_ENTRIES=8 -GRANDOM_OPS=10000"
  "formal_size|-GSETS=4 -GWAYS=4 -GTRACKERS=4 -GWB_ENTRIES=4 -GRANDOM_OPS=5000"
  "full|-GSETS=2048 -GWAYS=16 -GTRACKERS=64 -GWB_ENTRIES=16 -GPERF=1 -GRANDOM_OPS=20000"
)

if [[ $build_dir == --configs ]]; then
  printf '%s\n' "${configs[@]%%|*}"
  exit 0
fi
mkdir -p "$build_dir/coverage"

passed=0
failed=0
for entry in "${configs[@]}"; do
  IFS='|' read -r name params <<<"$entry"
  [[ $selected == "  " || $selected == *" $name "* ]] || continue
  dir="$build_dir/$name"
  log="$dir.log"
  # shellcheck disable=SC2086
  if ! verilator --binary $build_jobs --quiet --assert --timing $coverage -Wall -Wno-fatal \
    --x-assign unique --x-initial unique --top-module awl_tagpipe_tb --Mdir "$dir" \
    $params "${sources[@]}" >"$log" 2>&1; then
    echo "FAIL $name/build (see $log)"
    failed=$((failed + 1))
    continue
  fi
  "$dir/Vawl_tagpipe_tb" +verilator+rand+reset+2 +verilator+seed+"$seed" +seed="$seed" \
    +verilator+coverage+file+"$build_dir/coverage/$name.dat" >>"$log" 2>&1 || true
  grep -E '^INFO ' "$log" | sed "s#^INFO #  $name: #"
  grep -E '^(PASS|FAIL) ' "$log" | sed -E "s#^(PASS|FAIL) #\1 $name/#"
  summary=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$log" | tail -n 1 || true)
  if [ -z "$summary" ] || grep -q '%Error' "$log"; then
    echo "FAIL $name/result (no summary or an assertion failed, see $log)"
    failed=$((failed + 1))
    continue
  fi
  passed=$((passed + $(echo "$summary" | cut -d' ' -f1)))
  failed=$((failed + $(echo "$summary" | cut -d' ' -f3)))
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
