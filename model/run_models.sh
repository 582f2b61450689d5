#!/usr/bin/env bash
# =============================================================================
# run_models.sh  Check the Murphi protocol models with rumur
# =============================================================================

set -u

root="$(cd "$(dirname "$0")/.." && pwd)"
out="${MODEL_BUILD_DIR:-$root/build/model}"
limit="${MODEL_TIME_LIMIT:-300}"
threads="${MODEL_THREADS:-2}"
status=0

for tool in rumur gcc timeout; do
  if ! command -v "$tool" > /dev/null; then
    echo "FAIL: $tool not found" >&2
    exit 1
  fi
done
mkdir -p "$out"

# -----------------------------------------------------------------------------
# Build and run one model, expecting a given last line of its verdict
# -----------------------------------------------------------------------------

check() {
  local name="$1" source="$2" expect="$3" jobs="$4"
  local log="$out/$name.log"

  if ! rumur --threads "$jobs" --output "$out/$name.c" "$source" > "$log" 2>&1; then
    echo "FAIL: $name does not translate (see $log)"
    status=1
    return
  fi
  if ! gcc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread >> "$log" 2>&1; then
    echo "FAIL: $name does not compile (see $log)"
    status=1
    return
  fi

  local start end rc
  start=$(date +%s)
  timeout "$limit" "$out/$name" > "$log" 2>&1
  rc=$?
  end=$(date +%s)

  local states
  states=$(grep -Eo '[0-9]+ states, [0-9]+ rules fired' "$log" | tail -1)
  if [ "$rc" -eq 124 ]; then
    echo "FAIL: $name timed out after ${limit} s"
    status=1
  elif [ "$expect" = "pass" ]; then
    if [ "$rc" -eq 0 ] && grep -q "No error found" "$log"; then
      echo "PASS: $name, $states, $((end - start)) s"
    else
      echo "FAIL: $name reports an error (see $log)"
      status=1
    fi
  else
    if [ "$rc" -ne 0 ] && grep -qE "$expect" "$log"; then
      echo "PASS: $name finds the expected error ($expect), $states"
    else
      echo "FAIL: $name does not find the expected error ($expect)"
      status=1
    fi
  fi
}

# Copy of a model with some constants changed, as "NAME value" pairs
variant() {
  local source="$1" target="$2"
  shift 2
  cp "$source" "$target"
  while [ $# -gt 1 ]; do
    sed -i -E "s/^(  $1 *: )(true|false);/\1$2;/" "$target"
    if ! grep -Eq "^  $1 *: $2;" "$target"; then
      echo "FAIL: constant $1 not found in $source"
      status=1
    fi
    shift 2
  done
}

# -----------------------------------------------------------------------------
# Models as shipped
# -----------------------------------------------------------------------------

check kh_protocol "$root/model/kh_protocol.m" pass "$threads"

# Far atomics in a run of their own
variant "$root/model/kh_protocol.m" "$out/protocol_far.m" FAR_ATOMICS true
check protocol_far "$out/protocol_far.m" pass "$threads"
check kh_pipeline "$root/model/kh_pipeline.m" pass "$threads"

# Way shutdown is checked without injected errors to stay within the limit
variant "$root/model/kh_pipeline.m" "$out/pipeline_way_shutdown.m" WAY_SHUTDOWN true WITH_ERRORS false
check pipeline_way_shutdown "$out/pipeline_way_shutdown.m" pass "$threads"

# -----------------------------------------------------------------------------
# Unsafe rules, each of which must still be caught
# -----------------------------------------------------------------------------

# One thread keeps the search breadth-first, so the shortest trace is reported.

variant "$root/model/kh_protocol.m" "$out/protocol_no_ack_lock.m" LOCK_TO_ACK false
check protocol_no_ack_lock "$out/protocol_no_ack_lock.m" \
  'invariant "(presence covers every copy|unique copy recorded unique|at most one unique copy)" failed' 1

variant "$root/model/kh_protocol.m" "$out/protocol_no_drain.m" DRAIN_FIRST false
check protocol_no_drain "$out/protocol_no_drain.m" 'snoop reached a disconnected node' 1

variant "$root/model/kh_protocol.m" "$out/protocol_no_spec_discard.m" SPEC_DISCARD false
check protocol_no_spec_discard "$out/protocol_no_spec_discard.m" \
  'atomic reads a stale value|invariant "memory current when no dirty data exists" failed' 1

variant "$root/model/kh_protocol.m" "$out/protocol_far_early.m" FAR_ATOMICS true FAR_AFTER_WRITE false
check protocol_far_early "$out/protocol_far_early.m" 'far atomic reads a stale value' 1

variant "$root/model/kh_pipeline.m" "$out/pipeline_no_swap.m" VICTIM_SWAP false WITH_ERRORS false
check pipeline_no_swap "$out/pipeline_no_swap.m" 'deadlock' 1

variant "$root/model/kh_pipeline.m" "$out/pipeline_no_damage_retry.m" DAMAGE_RETRY false
check pipeline_no_damage_retry "$out/pipeline_no_damage_retry.m" 'invariant "presence covers every copy" failed' 1

variant "$root/model/kh_pipeline.m" "$out/pipeline_no_bypass.m" ROW_BYPASS false WITH_ERRORS false
check pipeline_no_bypass "$out/pipeline_no_bypass.m" 'invariant "presence covers every copy" failed' 1

exit "$status"
