#!/usr/bin/env bash
# Usage: dv/netlist/run.sh <netlist> <build folder> <sets>
# Runs smoke_paths on a synthesized slice in Verilator and the start from X in Icarus. Prints one
# PASS or FAIL line per check and exits non-zero unless both pass.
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

for tool in verilator iverilog vvp; do
  command -v "$tool" >/dev/null || fail "netlist checks: $tool not found"
done
[[ -s $netlist ]] || fail "netlist checks: no netlist at $netlist"
cell_dir=${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow}/platforms/asap7/verilog/stdcell
cells=("$cell_dir"/*RVT*.v "$cell_dir/empty.v")
for file in "${cells[@]}"; do
  [[ -s $file ]] || fail "netlist checks: no cell model $file"
done

# The macro models close the synthesis file list, and the testbench needs the packages.
mapfile -t macros < <(grep -E '^syn/ram/(fakeram|fakeregfile|awl_fakeram_model|awl_fakeregfile_model)' syn/awl_syn.f)
mapfile -t packages < <(grep -E '_pkg\.sv$' rtl/awl.f)
((${#macros[@]} > 0)) || fail "netlist checks: no macro models in syn/awl_syn.f"

status=0

# SMOKE TEST
# Cell models are UDPs with specify blocks, which Verilator ignores. The netlist has no parameter
# ports, so the testbench's parameter overrides are dropped (PINNOTFOUND).
log=$build/smoke_paths.log
if verilator --binary --timing --assert -O2 -j 2 -Wno-fatal -Wno-lint -Wno-style -Wno-PINNOTFOUND \
  --timescale 1ns/1ps --top-module tb_top --Mdir "$build/obj" \
  +define+AWL_NETLIST +define+AWL_SETS="$sets" \
  "${packages[@]}" -f dv/tb.f "$netlist" "${macros[@]}" "${cells[@]}" >"$build/build.log" 2>&1; then
  timeout 3600 "$build/obj/Vtb_top" +TEST=smoke_paths +SEED=1 +verilator+rand+reset+2 \
    +verilator+seed+1 >"$log" 2>&1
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
log=$build/xcheck.log
if iverilog -g2012 -o "$build/xcheck.vvp" -s awl_netlist_xcheck dv/netlist/awl_netlist_xcheck.sv \
  "$netlist" "${macros[@]}" "${cells[@]}" >"$build/xcheck_build.log" 2>&1; then
  timeout 3600 vvp -n "$build/xcheck.vvp" >"$log" 2>&1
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
