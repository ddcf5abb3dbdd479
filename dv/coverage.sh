#!/usr/bin/env bash
# Usage: dv/coverage.sh, after dv/run_tests.sh with the same BUILD (default build/tb)
set -euo pipefail
cd "$(dirname "$0")/.."

build=${BUILD:-build/tb}
waivers=dv/coverage_waivers.txt
minimum=90
report=$build/coverage_report

# MERGE
[[ -f $waivers ]] || { echo "missing $waivers"; exit 1; }
shopt -s nullglob
data=("$build"/coverage/*.dat "$build"/unit/*/coverage/*.dat)
if [[ ${#data[@]} -eq 0 ]]; then
  echo "no coverage data in $build, run dv/run_tests.sh first"
  exit 1
fi
rm -rf "$report"
mkdir -p "$report"
verilator_coverage --write "$report/merged.dat" "${data[@]}"
verilator_coverage --annotate "$report/annotated" --annotate-min 1 "$report/merged.dat" >/dev/null

# WAIVERS
# An entry is file:first[-last], or file-pattern:SECTION for the lines from that section's
# capital comment to endmodule. Each becomes "entry file first last" lines.
while read -r place reason; do
  [[ -z $place || $place == \#* ]] && continue
  pattern=${place%%:*}
  lines=${place#*:}
  if [[ -z $reason || $place != *:* ]]; then
    echo "waiver without file:lines and a reason: $place $reason"
    exit 1
  elif [[ $lines =~ ^[A-Z]+$ ]]; then
    # shellcheck disable=SC2086
    for file in $pattern; do
      awk -v entry="$place" -v section="// $lines" '
        $0 ~ "^ *" section "$" { first = FNR }
        /^endmodule/ && first { print entry, FILENAME, first, FNR; first = 0 }' "$file"
    done
  elif [[ $lines =~ ^([0-9]+)(-([0-9]+))?$ ]]; then
    echo "$place $pattern ${BASH_REMATCH[1]} ${BASH_REMATCH[3]:-${BASH_REMATCH[1]}}"
  else
    echo "waiver with bad lines: $place"
    exit 1
  fi
done <"$waivers" >"$report/waived_lines.txt"

# SUMMARY
# Verilator writes line points (statement blocks with their line span) and branch points (each
# arm of an if, case or ?:) per module. A point counts as hit when any run of any build hit it,
# and a source line is hit when a hit point spans it. Waived lines drop out of both figures.
echo "${#data[@]} coverage files, waivers from $waivers"
: >"$report/holes.txt"
awk -v minimum="$minimum" -v waiver_list="$report/waived_lines.txt" -v holes="$report/holes.txt" '
  BEGIN {
    while ((getline entry < waiver_list) > 0) {
      split(entry, word, " ")
      waivers++
      waiver_text[waivers] = word[1]
      waiver_file[waivers] = word[2]
      waiver_first[waivers] = word[3] + 0
      waiver_last[waivers] = word[4] + 0
    }
  }

  function waived(file, line,    i) {
    for (i = 1; i <= waivers; i++) {
      if (waiver_file[i] == file && line >= waiver_first[i] && line <= waiver_last[i]) {
        used[waiver_text[i]] = 1
        return 1
      }
    }
    return 0
  }

  function unit_of(file,    name) {
    name = file
    sub(/^.*\//, "", name)
    sub(/^awl_/, "", name)
    sub(/[_.].*$/, "", name)
    return (file ~ /^rtl\/prim\//) ? "prim" : name
  }

  function percent(hit, total) {
    return total ? sprintf("%.1f%%", 100 * hit / total) : "-"
  }

  # POINTS
  /^C / {
    count = $NF
    key = substr($0, 4, length($0) - length(count) - 5)
    delete field
    parts = split(key, part, "\001")
    for (i = 1; i <= parts; i++) {
      split(part[i], pair, "\002")
      field[pair[1]] = pair[2]
    }
    file = field["f"]
    sub(/^\.\//, "", file)
    if (file !~ /^rtl\// || (field["t"] != "line" && field["t"] != "branch")) next

    # The span is a list of lines and ranges (12-14,20).
    spans = split(("S" in field) ? field["S"] : field["l"], span, ",")
    for (j = 1; j <= spans; j++) {
      split(span[j], range, "-")
      last = (2 in range) ? range[2] + 0 : range[1] + 0
      for (line = range[1] + 0; line <= last; line++) {
        if (waived(file, line)) continue
        line_seen[file, line] = 1
        if (count > 0) line_hit[file, line] = 1
      }
    }

    if (waived(file, field["l"] + 0)) next
    point = file ":" field["l"] " " field["t"] " " field["o"] " (column " field["n"] ")"
    point_file[point] = file
    if (field["t"] == "branch") branch_seen[point] = 1
    if (count > 0) point_hit[point] = 1
  }

  # TOTALS
  END {
    for (key in line_seen) {
      split(key, place, SUBSEP)
      file = place[1]
      lines[file]++
      lines_hit[file] += (key in line_hit)
    }
    for (point in branch_seen) {
      file = point_file[point]
      branches[file]++
      branches_hit[file] += (point in point_hit)
    }
    for (point in point_file) {
      if (!(point in point_hit)) print point | "sort -V > " holes
    }

    format = "%-30s %7s %7s %7s %9s %7s %7s\n"
    printf format, "file", "lines", "hit", "", "branches", "hit", ""
    for (file in lines) {
      unit = unit_of(file)
      unit_lines[unit] += lines[file]
      unit_lines_hit[unit] += lines_hit[file]
      unit_branches[unit] += branches[file]
      unit_branches_hit[unit] += branches_hit[file]
      total_lines += lines[file]
      total_lines_hit += lines_hit[file]
      total_branches += branches[file]
      total_branches_hit += branches_hit[file]
      printf format, file, lines[file], lines_hit[file], percent(lines_hit[file], lines[file]),
        branches[file] + 0, branches_hit[file] + 0, percent(branches_hit[file], branches[file]) \
        | "sort"
    }
    close("sort")

    printf "\n" format, "unit", "lines", "hit", "", "branches", "hit", ""
    for (unit in unit_lines) {
      printf format, unit, unit_lines[unit], unit_lines_hit[unit],
        percent(unit_lines_hit[unit], unit_lines[unit]), unit_branches[unit],
        unit_branches_hit[unit], percent(unit_branches_hit[unit], unit_branches[unit]) | "sort"
    }
    close("sort")
    printf format, "total", total_lines + 0, total_lines_hit + 0,
      percent(total_lines_hit, total_lines), total_branches + 0, total_branches_hit + 0,
      percent(total_branches_hit, total_branches)

    # A waiver whose lines hold no point has gone stale with an RTL change.
    for (i = 1; i <= waivers; i++) {
      if (!(waiver_text[i] in used) && !(waiver_text[i] in reported)) {
        printf "waiver %s matches no coverage point\n", waiver_text[i]
        reported[waiver_text[i]] = 1
        bad = 1
      }
    }
    ok = total_lines && total_branches && 100 * total_lines_hit >= minimum * total_lines &&
      100 * total_branches_hit >= minimum * total_branches
    printf "\ncoverage: lines %s, branches %s, minimum %d%% each, uncovered points in %s\n",
      percent(total_lines_hit, total_lines), percent(total_branches_hit, total_branches),
      minimum, holes
    exit (bad || !ok)
  }
' "$report/merged.dat"
