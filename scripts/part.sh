#!/usr/bin/env bash
# ============================================================================
# part.sh : run one part of a check and log its wall time
# ============================================================================
# Usage: part.sh NAME COMMAND...
set -uo pipefail

name=$1
shift

note() {
  local line="part: ${name} $1 $(date -u +%T) load $(cut -d' ' -f1 /proc/loadavg) cores $(nproc)$2"
  echo "${line}"
  if [[ -n "${PART_LOG:-}" ]]; then
    echo "${line}" >>"${PART_LOG}"
  fi
}

# CPU seconds of every process below this one. The builtin runs in this
# shell, outside any pipeline or substitution, to see its children.
cpu_seconds() {
  local record
  record=$(mktemp)
  times >"${record}"
  cpu=$(awk 'NR == 2 {
    split($1, usr, /[ms]/); split($2, sys, /[ms]/)
    printf "%.0f", usr[1] * 60 + usr[2] + sys[1] * 60 + sys[2] }' "${record}")
  rm -f "${record}"
}

note started ""
start=${EPOCHSECONDS}
"$@"
status=$?
cpu_seconds
note ended " after $((EPOCHSECONDS - start)) s exit ${status} cpu ${cpu} s"
exit "${status}"
