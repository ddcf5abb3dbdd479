#!/usr/bin/env bash
# Usage: dv/unit/mshr/run.sh [build directory [configuration ...]] | --configs
set -euo pipefail

# Coverage is collected unless COVERAGE=0 (the mutant runs do not need it).
coverage=--coverage-line
[[ ${COVERAGE:-1} == 0 ]] && coverage=

# Under make, the C++ compile takes its jobs from the jobserver of that make.
build_jobs="-j 2"
[[ ${MAKEFLAGS:-} == *jobserver-auth* ]] && build_jobs="--output-groups 2"

build_dir=${1:-build/mshr}
shift || true
selected=" $* "
seed=${SEED:-1}

sources="rtl/awl_pkg.sv rtl/awl_mshr_pkg.sv rtl/prim/awl_fifo.sv rtl/prim/awl_rr_arb.sv rtl/awl_mshr_pick.sv
  rtl/awl_mshr_trk.sv rtl/awl_mshr_wb.sv rtl/awl_mshr.sv dv/unit/mshr/awl_mshr_tb.sv
  dv/unit/mshr/awl_mshr_pick_tb.sv"

# RAM wrappers: the behavioural model, or the synthesis copy on the macro models
declare -A rams=(
  [model]="rtl/prim/awl_ram_2p.sv"
  [macro]="syn/ram/awl_ram_2p.sv syn/ram/awl_fakeregfile_model.sv syn/ram/fakeregfile_32x46.sv
    syn/ram/fakeregfile_64x64.sv syn/ram/fakeregfile_128x64.sv"
)

passed=0
failed=0

# name | top | RAM wrapper | parameters
configs=(
  "full|awl_mshr_tb|model|-GSETS=2048 -GWAYS=16 -GTRACKERS=64 -GWB_ENTRIES=16"
  "odd|awl_mshr_tb|model|-GSETS=256 -GWAYS=8 -GTRACKERS=20 -GWB_ENTRIES=6"
  "formal|awl_mshr_tb|model|-GSETS=4 -GWAYS=4 -GTRACKERS=4 -GWB_ENTRIES=4"
  "pnr_macro|awl_mshr_tb|macro|-GSETS=256 -GWAYS=16 -GTRACKERS=64 -GWB_ENTRIES=16"
  "pick|awl_mshr_pick_tb|model|-GN=64"
  "pick_odd|awl_mshr_pick_tb|model|-GN=20"
)

if [[ $build_dir == --configs ]]; then
  printf '%s\n' "${configs[@]%%|*}"
  exit 0
fi
mkdir -p "$build_dir/coverage"

for entry in "${configs[@]}"; do
  IFS='|' read -r name top ram params <<<"$entry"
  [[ $selected == "  " || $selected == *" $name "* ]] || continue
  dir="$build_dir/$name"
  log="$dir.log"
  # shellcheck disable=SC2086
  if verilator --binary $build_jobs --quiet --assert --timing $coverage -Wno-fatal -Wno-lint -Wno-style --unroll-count 4 \
    --x-assign unique --x-initial unique --top-module "$top" --Mdir "$dir" \
    $params -GSEED="$seed" ${rams[$ram]} $sources >"$log" 2>&1 &&
    "$dir/V$top" +verilator+rand+reset+2 +verilator+seed+"$seed" \
      +verilator+coverage+file+"$build_dir/coverage/$name.dat" >>"$log" 2>&1; then
    :
  fi
  result=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$log" | tail -1 || true)
  if [ -n "$result" ] && [ "${result#* passed, }" = "0 failed" ] && ! grep -q '%Error' "$log"; then
    echo "PASS $name: $result"
    passed=$((passed + 1))
  else
    echo "FAIL $name: ${result:-no result} (see $log)"
    failed=$((failed + 1))
  fi
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
