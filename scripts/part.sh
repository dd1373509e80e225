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

note started ""
start=${EPOCHSECONDS}
"$@"
status=$?
note ended " after $((EPOCHSECONDS - start)) s exit ${status}"
exit "${status}"
