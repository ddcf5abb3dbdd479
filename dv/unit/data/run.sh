#!/usr/bin/env bash
# Usage: dv/unit/data/run.sh [build directory [configuration ...]] | --configs
set -euo pipefail

# Coverage is collected unless COVERAGE=0 (the mutant runs do not need it).
coverage=--coverage-line
[[ ${COVERAGE:-1} == 0 ]] && coverage=

# Under make, the C++ compile takes its jobs from the jobserver of that make.
build_jobs="-j 2"
[[ ${MAKEFLAGS:-} == *jobserver-auth* ]] && build_jobs="--output-groups 2"

build_dir=${1:-build/data}
shift || true
selected=" $* "
seed=${SEED:-1}

sources="rtl/awl_pkg.sv rtl/awl_data_pkg.sv rtl/prim/awl_fifo.sv rtl/prim/awl_rr_arb.sv
  rtl/prim/awl_secded_enc.sv rtl/prim/awl_secded_dec.sv rtl/prim/awl_ram_sp.sv
  rtl/awl_data_ecc_enc.sv rtl/awl_data_ecc_dec.sv rtl/awl_data_bank.sv rtl/awl_data_fill.sv
  rtl/awl_data_store.sv rtl/awl_data_rsp.sv rtl/awl_data.sv dv/unit/data/awl_data_tb.sv"
wdata_sources="rtl/awl_pkg.sv rtl/prim/awl_fifo.sv rtl/awl_ingress_wdata.sv
  dv/unit/data/awl_ingress_wdata_tb.sv"

# The behavioural two-port RAM, or the synthesis copy on macro models that return random data
# after a cycle without a read.
ram_rtl="rtl/prim/awl_ram_2p.sv"
ram_syn="syn/ram/awl_ram_2p.sv syn/ram/awl_fakeregfile_model.sv syn/ram/fakeregfile_32x46.sv
  syn/ram/fakeregfile_64x64.sv syn/ram/fakeregfile_128x64.sv"

passed=0
failed=0

# name | top module | RAM | parameters
configs=(
  "full|awl_data_tb|rtl|-GSETS=2048 -GWAYS=16 -GWB_ENTRIES=16"
  "small|awl_data_tb|rtl|-GSETS=4 -GWAYS=4 -GWB_ENTRIES=4"
  "small_macro|awl_data_tb|syn|-GSETS=4 -GWAYS=4 -GWB_ENTRIES=4"
  "wdata|awl_ingress_wdata_tb|rtl|"
  "wdata_macro|awl_ingress_wdata_tb|syn|"
  "wdata_one|awl_ingress_wdata_tb|rtl|-GSLOTS=1"
  "wdata_one_macro|awl_ingress_wdata_tb|syn|-GSLOTS=1"
  "wdata_two|awl_ingress_wdata_tb|rtl|-GSLOTS=2"
  "wdata_two_macro|awl_ingress_wdata_tb|syn|-GSLOTS=2"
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
  files=$sources
  [[ $top == awl_ingress_wdata_tb ]] && files=$wdata_sources
  # The synthesis copy of the wrapper is not counted in the RTL coverage.
  ram_files=$ram_rtl
  config_coverage=$coverage
  if [[ $ram == syn ]]; then
    ram_files=$ram_syn
    config_coverage=
  fi
  # shellcheck disable=SC2086
  if verilator --binary $build_jobs --quiet --assert --timing $config_coverage -Wno-fatal -Wno-lint -Wno-style \
    --x-assign unique --x-initial unique --top-module "$top" --Mdir "$dir" \
    $params -GSEED="$seed" $ram_files $files >"$log" 2>&1 &&
    "$dir/V$top" +verilator+rand+reset+2 +verilator+seed+"$seed" \
      +verilator+coverage+file+"$build_dir/coverage/$name.dat" >>"$log" 2>&1; then
    :
  fi
  result=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$log" | tail -1 || true)
  # A check that a configuration cannot reach is printed as SKIP with its reason, and counted here.
  skipped=$(grep -c '^SKIP ' "$log" || true)
  [[ $skipped -gt 0 ]] && result="$result, $skipped checks skipped"
  if [ -n "$result" ] && [[ $result == *" passed, 0 failed"* ]] && ! grep -q '%Error' "$log"; then
    echo "PASS $name: $result $(grep '^RATE' "$log" || true)"
    passed=$((passed + 1))
  else
    echo "FAIL $name: ${result:-no result} (see $log)"
    failed=$((failed + 1))
  fi
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
