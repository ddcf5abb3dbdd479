#!/usr/bin/env bash
# Usage: dv/unit/prim/run.sh [build directory [configuration ...]] | --configs
set -euo pipefail

# Coverage is collected unless COVERAGE=0 (the mutant runs do not need it).
coverage=--coverage-line
[[ ${COVERAGE:-1} == 0 ]] && coverage=

# Under make, the C++ compile takes its jobs from the jobserver of that make.
build_jobs="-j 2"
[[ ${MAKEFLAGS:-} == *jobserver-auth* ]] && build_jobs="--output-groups 2"

build_dir=${1:-build/prim}
shift || true
selected=" $* "
seed=${SEED:-1}

passed=0
failed=0

# name | top | sources | parameters
tests=(
  "fifo_d1|awl_fifo_tb|rtl/prim/awl_fifo.sv|-GDEPTH=1"
  "fifo_d3|awl_fifo_tb|rtl/prim/awl_fifo.sv|-GDEPTH=3"
  "fifo_d16|awl_fifo_tb|rtl/prim/awl_fifo.sv|-GDEPTH=16"
  "fifo_d2|awl_fifo_tb|rtl/prim/awl_fifo.sv|-GDEPTH=2"
  "fifo_d4|awl_fifo_tb|rtl/prim/awl_fifo.sv|-GDEPTH=4"
  "rr_arb_n1|awl_rr_arb_tb|rtl/prim/awl_rr_arb.sv|-GN=1"
  "rr_arb_n3|awl_rr_arb_tb|rtl/prim/awl_rr_arb.sv|-GN=3"
  "rr_arb_n13|awl_rr_arb_tb|rtl/prim/awl_rr_arb.sv|-GN=13"
  "rr_arb_n4|awl_rr_arb_tb|rtl/prim/awl_rr_arb.sv|-GN=4"
  "rr_arb_n5|awl_rr_arb_tb|rtl/prim/awl_rr_arb.sv|-GN=5"
  "rr_arb_n7|awl_rr_arb_tb|rtl/prim/awl_rr_arb.sv|-GN=7"
  "rr_arb_n8|awl_rr_arb_tb|rtl/prim/awl_rr_arb.sv|-GN=8"
  "rr_arb_n16|awl_rr_arb_tb|rtl/prim/awl_rr_arb.sv|-GN=16"
  "secded|awl_secded_tb|rtl/awl_pkg.sv rtl/prim/awl_secded_enc.sv rtl/prim/awl_secded_dec.sv|"
  "ram_256x64|awl_ram_sp_tb|rtl/prim/awl_ram_sp.sv|-GDEPTH=256 -GWIDTH=64"
  "ram_6x3|awl_ram_sp_tb|rtl/prim/awl_ram_sp.sv|-GDEPTH=6 -GWIDTH=3"
  "ram_syn_8x16|awl_ram_sp_tb|syn/ram/*.sv|-GDEPTH=8 -GWIDTH=16"
  "ram_syn_1024x576|awl_ram_sp_tb|syn/ram/*.sv|-GDEPTH=1024 -GWIDTH=576"
  "ram_syn_64x672|awl_ram_sp_tb|syn/ram/*.sv|-GDEPTH=64 -GWIDTH=672"
  "ram_syn_512x672|awl_ram_sp_tb|syn/ram/*.sv|-GDEPTH=512 -GWIDTH=672"
  "ram_syn_16x512|awl_ram_sp_tb|syn/ram/*.sv|-GDEPTH=16 -GWIDTH=512"
  "ram_syn_300x100|awl_ram_sp_tb|syn/ram/*.sv|-GDEPTH=300 -GWIDTH=100"
  "ram2p_32x288|awl_ram_2p_tb|rtl/prim/awl_ram_2p.sv|-GDEPTH=32 -GWIDTH=288"
  "ram2p_6x3|awl_ram_2p_tb|rtl/prim/awl_ram_2p.sv|-GDEPTH=6 -GWIDTH=3"
  "ram2p_syn_32x256|awl_ram_2p_tb|syn/ram/*.sv|-GDEPTH=32 -GWIDTH=256"
  "ram2p_syn_16x288|awl_ram_2p_tb|syn/ram/*.sv|-GDEPTH=16 -GWIDTH=288"
  "ram2p_syn_16x576|awl_ram_2p_tb|syn/ram/*.sv|-GDEPTH=16 -GWIDTH=576"
  "ram2p_syn_64x128|awl_ram_2p_tb|syn/ram/*.sv|-GDEPTH=64 -GWIDTH=128"
  "ram2p_syn_96x90|awl_ram_2p_tb|syn/ram/*.sv|-GDEPTH=96 -GWIDTH=90"
  "ram2p_syn_256x64|awl_ram_2p_tb|syn/ram/*.sv|-GDEPTH=256 -GWIDTH=64"
  "ram2p_syn_8x64|awl_ram_2p_tb|syn/ram/*.sv|-GDEPTH=8 -GWIDTH=64"
)

if [[ $build_dir == --configs ]]; then
  printf '%s\n' "${tests[@]%%|*}"
  exit 0
fi
mkdir -p "$build_dir/coverage"

for entry in "${tests[@]}"; do
  IFS='|' read -r name top sources params <<<"$entry"
  [[ $selected == "  " || $selected == *" $name "* ]] || continue
  dir="$build_dir/$name"
  log="$dir.log"
  # shellcheck disable=SC2086
  if verilator --binary $build_jobs --quiet --assert --timing $coverage \
    --x-assign unique --x-initial unique --top-module "$top" --Mdir "$dir" \
    $params $sources "dv/unit/prim/$top.sv" >"$log" 2>&1 &&
    "$dir/V$top" +verilator+rand+reset+2 +verilator+seed+"$seed" \
      +verilator+coverage+file+"$build_dir/coverage/$name.dat" >>"$log" 2>&1 &&
    grep -q '^PASS' "$log" && ! grep -q '^FAIL\|%Error' "$log"; then
    echo "PASS $name"
    passed=$((passed + 1))
  else
    echo "FAIL $name (see $log)"
    failed=$((failed + 1))
  fi
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
