#!/usr/bin/env bash
# Runs one check, keeps its log and records PASS or FAIL in the results file.
# With --known the check is a listed known issue, recorded as KNOWN-PASS or
# KNOWN-FAIL, and its failure does not fail the caller.
set -u
known=
if [ "$1" = "--known" ]; then
  known=KNOWN-
  shift
fi
name=$1
shift
[ "$1" = "--" ] && shift
logdir=${LOG_DIR:-build/logs}
results=${RESULTS:-build/results.txt}
mkdir -p "$logdir" "$(dirname "$results")"
log="$logdir/$(echo "${name%% *}" | tr '/' '_').log"
if "$@" >"$log" 2>&1; then
  echo "${known}PASS $name" | tee -a "$results"
else
  echo "${known}FAIL $name (log: $log)" | tee -a "$results"
  tail -n 20 "$log" | sed 's/^/    /'
  [ -n "$known" ] || exit 1
fi
