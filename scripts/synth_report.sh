#!/usr/bin/env bash
# Usage: scripts/synth_report.sh <timing log> <synthesis stat report>
set -euo pipefail

log=$1
stat=$2

fail() {
  echo "error: $1" >&2
  exit 1
}

[ -s "$log" ] || fail "timing log $log is missing or empty"
[ -s "$stat" ] || fail "synthesis report $stat is missing or empty"

# Text between a section marker and the next one.
section() {
  awk -v name="== $1" '$0 == name { on = 1; next } /^== / { on = 0 } on' "$log"
}

# CONSTRAINTS
constraints=$(section constraints)
grep -q '^constraint check done$' <<<"$constraints" || fail "constraint check did not run"
if grep -v '^constraint check done$' <<<"$constraints" | grep -q .; then
  echo "$constraints"
  fail "ports or endpoints without constraints"
fi

# SLACK
setup=$(section setup)
hold=$(section hold)
worst_setup=$(awk '/^worst slack max/ { print $4 }' <<<"$setup")
wns=$(awk '/^wns max/ { print $3 }' <<<"$setup")
tns=$(awk '/^tns max/ { print $3 }' <<<"$setup")
worst_hold=$(awk '/^worst slack min/ { print $4 }' <<<"$hold")
for value in worst_setup wns tns worst_hold; do
  [[ ${!value} =~ ^-?[0-9.]+$ ]] || fail "no $value in the timing log"
done

# PATHS BY UNIT
units=$(section "worst paths by unit" | grep '^unit ' || true)
[ -n "$units" ] || fail "no paths grouped by unit in the timing log"

# CELLS
cells=$(awk '$1 == "Total" { print $2 }' <<<"$(section cells)")
macros=$(awk '$1 == "Macro" { print $2 }' <<<"$(section cells)")
[[ $cells =~ ^[0-9]+$ ]] || fail "no cell count in the timing log"
[[ $macros =~ ^[0-9]+$ ]] || macros=0
grep -q 'Chip area' "$stat" || fail "no area in $stat"

echo "setup: worst slack $worst_setup ps, WNS $wns ps, TNS $tns ps (worst of the WC and BC corners, ideal clock)"
echo "hold: worst slack $worst_hold ps (before clock tree and hold repair)"
echo "cells: $cells, of which $macros macros"
section cells | grep '^unit ' || fail "no cell counts by unit in the timing log"
echo "worst setup path ending in each unit and at the output ports (slack in ps, failing endpoints):"
echo "$units"
