#!/usr/bin/env bash
# Usage: run_eqy.sh OUT_DIR TIME_LIMIT_S PROOF...
# A proof is formal/eqy/PROOF.eqy (eqy) or formal/eqy/PROOF.sby (sby).
# Each verdict is printed and, when RESULTS names a file, appended to it.
set -u

out_dir=$1
limit=$2
shift 2
mkdir -p "$out_dir"
status=0

report() {
  echo "$1"
  if [ -n "${RESULTS:-}" ]; then
    mkdir -p "$(dirname "$RESULTS")"
    echo "$1" >>"$RESULTS"
  fi
}

for proof in "$@"; do
  log="$out_dir/$proof.log"
  if [ -f "formal/eqy/$proof.eqy" ]; then
    command=(eqy -f -j 1 -d "$out_dir/$proof" "formal/eqy/$proof.eqy")
  elif [ -f "formal/eqy/$proof.sby" ]; then
    command=(sby -f -d "$out_dir/$proof" "formal/eqy/$proof.sby")
  else
    report "FAIL eqy/$proof (no formal/eqy/$proof.eqy or .sby)"
    status=1
    continue
  fi

  start=$(date +%s)
  timeout --kill-after=10 "$limit" "${command[@]}" >"$log" 2>&1
  rc=$?
  seconds=$(($(date +%s) - start))

  # A pass needs both the exit code and the tool's own verdict line.
  if [ "$rc" -eq 0 ] && grep -q "DONE (PASS, rc=0)" "$log"; then
    report "PASS eqy/$proof (${seconds} s)"
  elif [ "$rc" -eq 124 ] || [ "$rc" -eq 137 ]; then
    report "FAIL eqy/$proof (no verdict within ${limit} s)"
    status=1
  else
    report "FAIL eqy/$proof (exit $rc, log: $log)"
    status=1
  fi
done

exit "$status"
