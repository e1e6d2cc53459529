#!/usr/bin/env bash

set -u
model_dir=$1
build_dir=$2
threads=${3:-2}
timeout_seconds=${4:-300}
mkdir -p "$build_dir"
failures=0
runs=0

# NAME MODEL EXPECTED_TEXT SED_EXPRESSION...
check() {
  local name=$1 source=$2 expect=$3
  shift 3
  local copy=$build_dir/$name.m
  local before
  if [ -n "${FAULTS_ONLY:-}" ] && [[ " $FAULTS_ONLY " != *" $name "* ]]; then
    return
  fi
  runs=$((runs + 1))
  cp "$model_dir/$source.m" "$copy"
  for expression in "$@"; do
    before=$(cat "$copy")
    sed -i "$expression" "$copy"
    if [ "$before" = "$(cat "$copy")" ]; then
      echo "$name: FAIL, fault did not apply: $expression"
      failures=$((failures + 1))
      return
    fi
  done
  if ! rumur --threads "$threads" --deadlock-detection off "$copy" \
         --output "$build_dir/$name.c" > "$build_dir/$name.gen.log" 2>&1 \
     || ! cc -O2 -mcx16 -o "$build_dir/$name" "$build_dir/$name.c" -lpthread; then
    echo "$name: FAIL, copy does not build"
    failures=$((failures + 1))
    return
  fi
  local start end status
  start=$(date +%s)
  timeout "$timeout_seconds" "$build_dir/$name" > "$build_dir/$name.log" 2>&1
  status=$?
  end=$(date +%s)
  if [ "$status" -eq 1 ] && grep -qF "$expect" "$build_dir/$name.log"; then
    echo "$name: caught in $((end - start)) s: $expect"
  else
    echo "$name: FAIL, not caught (exit $status), see $build_dir/$name.log"
    failures=$((failures + 1))
  fi
}

# REMOVED FENCES

check msg_msi_no_fence order_msg \
  "MSI seen before an earlier write" \
  '/^function PostedMayIssue/,/^end;/{/^  case Msi:/{n;s/return forall j: Id do/return true | forall j: Id do/}}'

check ingress_msi_no_fence order_ingress \
  "MSI issued before every earlier write completed" \
  '/^function PostedNeeds/,/^end;/s/case Msi: return true;/case Msi: return false;/'

check egress_no_stamp order_egress \
  "NP sent ahead of an earlier P" \
  's/^    np_eligible := Released(nonposted\[1\]);/    np_eligible := true;/'

# COMPARE AND CHOICE ALTERNATIVES

check ingress_serial_compare order_ingress \
  "strict write issued before an earlier write to another destination completed" \
  's/^    return fence.done\[f\] | CounterHit(completed\[f\], fence.snap\[f\]);/    return CountSub(completed[f], fence.snap[f]) < COUNT_MOD \/ 2;/'

check ingress_serial_compare_held order_ingress \
  'liveness property "every request drains once traffic stops" violated' \
  's/^    return fence.done\[f\] | CounterHit(completed\[f\], fence.snap\[f\]);/    return CountSub(completed[f], fence.snap[f]) < COUNT_MOD \/ 2;/' \
  's/^  OUTSTANDING_MAX: 3; /  OUTSTANDING_MAX: 2; /'

check ingress_unsigned_compare order_ingress \
  "strict write issued before an earlier write to another destination completed" \
  's/^    return fence.done\[f\] | CounterHit(completed\[f\], fence.snap\[f\]);/    return completed[f] >= fence.snap[f];/' \
  's/^  Normalize();$//'

check ingress_no_outstanding_limit order_ingress \
  "strict write issued before an earlier write to another destination completed" \
  's/ CountSub(issued\[f\], completed\[f\]) < OUTSTANDING_MAX;$/ ghost_inflight[f] < COUNT_MOD;/' \
  's/of 0..OUTSTANDING_MAX;/of 0..COUNT_MOD;/' \
  's/^  GHOST_MAX: 5; /  GHOST_MAX: 6; /' \
  '/assert ghost_inflight\[f\] < OUTSTANDING_MAX/d' \
  '/^invariant "outstanding writes fit/,/^  endforall;/d'

check ingress_stamp_not_sticky order_ingress \
  'released once every earlier P has issued' \
  's/^  return entry.released | StampHit(posted_issued, entry.stamp);/  return StampHit(posted_issued, entry.stamp);/'

check egress_stamp_not_sticky order_egress \
  'released once every earlier P has been sent' \
  's/^  return entry.released | StampHit(sent, entry.stamp);/  return StampHit(sent, entry.stamp);/'

check egress_posted_first order_egress \
  "eligible head with credits passed over too long" \
  's/^  if np_ready & (!cpl_ready | nonposted\[1\].completions_ahead = 0) then/  if posted_count > 0 \& posted_credit then send_posted := true; elsif np_ready \& (!cpl_ready | nonposted[1].completions_ahead = 0) then/'

echo "$((runs - failures)) passed, $failures failed"
[ "$failures" -eq 0 ]
