#!/usr/bin/env bash
# Usage: run_sby.sh PROOF OUT_DIR TIME_LIMIT_S
# Runs formal/PROOF/PROOF.sby and passes only on the tool's own PASS verdict.
set -u
proof=$1
out_dir=$2
limit=$3
mkdir -p "$out_dir"
log="$out_dir/$proof.log"
timeout --kill-after=10 "$limit" sby -f -d "$out_dir/$proof" "formal/$proof/$proof.sby" >"$log" 2>&1
rc=$?
grep -v "Warning: Treating undriven" "$log" | tail -n 15
if [ "$rc" -eq 124 ] || [ "$rc" -eq 137 ]; then
  echo "no verdict within $limit s"
  exit 1
fi
[ "$rc" -eq 0 ] && grep -q "DONE (PASS, rc=0)" "$log"
