#!/usr/bin/env bash
# Runs one check, keeps its log and records PASS or FAIL in the results file.
set -u
name=$1
shift
[ "$1" = "--" ] && shift
logdir=${LOG_DIR:-build/logs}
results=${RESULTS:-build/results.txt}
mkdir -p "$logdir" "$(dirname "$results")"
log="$logdir/$(echo "$name" | tr '/ ' '__').log"
if "$@" >"$log" 2>&1; then
  echo "PASS $name" | tee -a "$results"
else
  echo "FAIL $name (log: $log)" | tee -a "$results"
  tail -n 20 "$log" | sed 's/^/    /'
  exit 1
fi
