#!/usr/bin/env bash
# Usage: dv/netlist/run.sh <netlist> <build folder> <sets>
# Checks the cell models against the platform's, runs smoke_paths on a synthesized slice in
# Verilator and the start from X in Icarus. Prints one PASS or FAIL line per check, and the time and
# peak memory of each build and run, and exits non-zero unless all three pass.
set -uo pipefail
cd "$(dirname "$0")/../.."

netlist=$(realpath -m "$1")
build=$2
sets=$3
mkdir -p "$build"

fail() {
  echo "FAIL $1"
  exit 1
}

for tool in verilator iverilog vvp python3 /usr/bin/time; do
  command -v "$tool" >/dev/null || fail "netlist checks: $tool not found"
done
[[ -s $netlist ]] || fail "netlist checks: no netlist at $netlist"
cell_dir=${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow}/platforms/asap7/verilog/stdcell
cells=("$cell_dir"/*RVT*.v "$cell_dir/empty.v")
for file in "${cells[@]}"; do
  [[ -s $file ]] || fail "netlist checks: no cell model $file"
done
models=dv/netlist/asap7_cell_models.sv

# The macro models close the synthesis file list, and the testbench needs the packages.
mapfile -t macros < <(grep -E '^syn/ram/(fakeram|fakeregfile|awl_fakeram_model|awl_fakeregfile_model)' syn/awl_syn.f)
mapfile -t packages < <(grep -E '_pkg\.sv$' rtl/awl.f)
((${#macros[@]} > 0)) || fail "netlist checks: no macro models in syn/awl_syn.f"

# Runs a command under GNU time and prints its wall time and peak memory on the summary.
exec 3>&1
measure() {
  local name=$1
  shift
  /usr/bin/time -f '%e %M' -o "$build/$name.time" "$@"
  local status=$?
  # GNU time puts a line about a failing command before its figures.
  read -r seconds kilobytes < <(tail -n 1 "$build/$name.time")
  echo "TIME $name ${seconds%.*} s, peak $((kilobytes / 1024)) MB" >&3
  return $status
}

status=0

# CELL MODELS
# Every cell type of the netlist is driven through the same inputs with the platform's models and
# with the generated ones, and the outputs must match.
log=$build/cell_check.log
if python3 dv/netlist/cell_check.py "$netlist" "$models" >"$build/cell_check.sv" 2>"$log" &&
  iverilog -g2012 -o "$build/cell_platform.vvp" -s awl_cell_check "$build/cell_check.sv" \
    "${cells[@]}" >>"$log" 2>&1 &&
  iverilog -g2012 -o "$build/cell_generated.vvp" -s awl_cell_check "$build/cell_check.sv" \
    "$models" >>"$log" 2>&1 &&
  vvp -n "$build/cell_platform.vvp" >"$build/cell_platform.txt" 2>>"$log" &&
  vvp -n "$build/cell_generated.vvp" >"$build/cell_generated.txt" 2>>"$log"; then
  if [[ -s $build/cell_platform.txt ]] && diff "$build/cell_platform.txt" \
    "$build/cell_generated.txt" >>"$log"; then
    echo "PASS cell models on $(cut -d' ' -f1 "$build/cell_platform.txt" | sort -u | wc -l) cell types"
  else
    echo "FAIL cell models differ from the platform's, see $log"
    status=1
  fi
else
  echo "FAIL cell models: no check, see $log"
  status=1
fi

# SMOKE TEST
# Verilator inlines cell instances one at a time, which did not finish in 27 minutes on 400,000 of
# them, so every instance is replaced by the body of its generated model first. The netlist has no
# parameter ports, so the testbench's parameter overrides are dropped (PINNOTFOUND). The model is
# compiled without optimization, because the test runs for seconds and the compile for minutes.
log=$build/smoke_paths.log
rm -rf "$build/obj"
if python3 dv/netlist/expand_cells.py "$netlist" "$models" >"$build/netlist_sim.v" \
  2>"$build/build.log" &&
  measure verilator verilator --cc --exe --main --timing --assert -O2 --output-split 20000 \
    --output-split-cfuncs 10000 -Wno-fatal -Wno-lint -Wno-style -Wno-PINNOTFOUND \
    --x-initial unique --x-assign unique --timescale 1ns/1ps --top-module tb_top \
    --Mdir "$build/obj" +define+AWL_NETLIST +define+AWL_SETS="$sets" \
    "${packages[@]}" -f dv/tb.f "$build/netlist_sim.v" "${macros[@]}" >>"$build/build.log" 2>&1 &&
  measure compile make -C "$build/obj" -f Vtb_top.mk -j 2 OPT_FAST=-O0 OPT_SLOW=-O0 \
    >>"$build/build.log" 2>&1; then
  measure smoke_paths timeout 3600 "$build/obj/Vtb_top" +TEST=smoke_paths +SEED=1 \
    +verilator+rand+reset+2 +verilator+seed+1 >"$log" 2>&1
  if grep -q '^TEST smoke_paths PASSED$' "$log"; then
    echo "PASS smoke_paths on the netlist"
  else
    echo "FAIL smoke_paths on the netlist, see $log"
    status=1
  fi
else
  echo "FAIL smoke_paths on the netlist: no build, see $build/build.log"
  status=1
fi

# START FROM X
# The platform's own cell models keep their X handling here.
log=$build/xcheck.log
if measure xcheck_build iverilog -g2012 -o "$build/xcheck.vvp" -s awl_netlist_xcheck \
  dv/netlist/awl_netlist_xcheck.sv "$netlist" "${macros[@]}" "${cells[@]}" \
  >"$build/xcheck_build.log" 2>&1; then
  measure xcheck timeout 3600 vvp -n "$build/xcheck.vvp" >"$log" 2>&1
  if grep -q '^XCHECK PASSED' "$log"; then
    echo "PASS control outputs known after reset from X"
  else
    grep '^XCHECK' "$log"
    echo "FAIL control outputs after reset from X, see $log"
    status=1
  fi
else
  echo "FAIL start from X: no build, see $build/xcheck_build.log"
  status=1
fi

exit $status
