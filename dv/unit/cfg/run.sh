#!/usr/bin/env bash
# Usage: dv/unit/cfg/run.sh [build directory [configuration ...]] | --configs
set -euo pipefail

# Coverage is collected unless COVERAGE=0 (the mutant runs do not need it).
coverage=--coverage-line
[[ ${COVERAGE:-1} == 0 ]] && coverage=

# Under make, the C++ compile takes its jobs from the jobserver of that make.
build_jobs="-j 2"
[[ ${MAKEFLAGS:-} == *jobserver-auth* ]] && build_jobs="--output-groups 2"

cd "$(dirname "$0")/../../.."
root=$(pwd)
build_dir=${1:-build/cfg}
shift || true
selected=" $* "
seed=${SEED:-1}

sources="rtl/awl_pkg.sv rtl/awl_part.sv rtl/awl_cfg_maint.sv rtl/awl_cfg.sv
  dv/unit/cfg/awl_cfg_harness.sv dv/unit/cfg/awl_cfg_test.cpp"

passed=0
failed=0

# name | parameters
configs=(
  "small|-GSETS=16 -GWAYS=4 -GWB_ENTRIES=4"
  "full|-GSETS=2048 -GWAYS=16 -GWB_ENTRIES=16"
)

if [[ $build_dir == --configs ]]; then
  printf '%s\n' "${configs[@]%%|*}"
  exit 0
fi
mkdir -p "$build_dir/coverage"

for entry in "${configs[@]}"; do
  IFS='|' read -r name params <<<"$entry"
  [[ $selected == "  " || $selected == *" $name "* ]] || continue
  dir="$build_dir/$name"
  log="$dir.log"
  # shellcheck disable=SC2086
  if verilator --cc --exe --build $build_jobs --quiet --assert $coverage -Wno-fatal -Wno-lint -Wno-style \
    --x-assign unique --x-initial unique --top-module awl_cfg_harness --Mdir "$dir" \
    -CFLAGS "-O1 -I$root/sw" -o Vawl_cfg_harness $params $sources >"$log" 2>&1 &&
    "$dir/Vawl_cfg_harness" +verilator+rand+reset+2 +verilator+seed+"$seed" +seed="$seed" \
      +verilator+coverage+file+"$build_dir/coverage/$name.dat" >>"$log" 2>&1; then
    :
  fi
  sed -n 's/^\(PASS\|FAIL\) /\1 '"$name"' /p' "$log"
  result=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$log" | tail -1 || true)
  if [ -n "$result" ] && [ "${result#* passed, }" = "0 failed" ] && ! grep -q '%Error' "$log"; then
    passed=$((passed + 1))
  else
    echo "FAIL $name: ${result:-no result} (see $log)"
    failed=$((failed + 1))
  fi
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
