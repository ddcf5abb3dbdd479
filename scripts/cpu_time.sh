# Sourced by .ci/run and dv/run_tests.sh.
# cpu_time VARIABLE sets VARIABLE to the user and system CPU seconds of this shell and of every
# process it has waited for. The times builtin must run in the calling shell, never in a
# subshell or pipeline, because a forked shell starts its own count.
cpu_time() {
  local usage
  usage=$(mktemp)
  times >"$usage"
  printf -v "$1" '%s' "$(awk '
    { for (i = 1; i <= NF; i++) { split($i, part, "m"); cpu += part[1] * 60 + part[2] } }
    END { printf "%.1f", cpu }' "$usage")"
  rm -f "$usage"
}
