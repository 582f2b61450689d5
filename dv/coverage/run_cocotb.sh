#!/usr/bin/env bash
# =============================================================================
# run_cocotb.sh  One cocotb module on the Verilator coverage build
# =============================================================================
# Usage: run_cocotb.sh BINARY TOPLEVEL MODULE OUTDIR SEED [PLUSARGS]
set -euo pipefail

binary=$(realpath "$1")
toplevel=$2
module=$3
outdir=$4
seed=$5
shift 5

# shellcheck source=../scripts/cocotb_env.sh
source "$(dirname "$0")/../scripts/cocotb_env.sh"
cocotb_setup "$module" "$toplevel" "$outdir" "$seed"
rm -f "$cocotb_out/coverage.dat"

# A failed assertion is charged to its test and the run goes on, as in the
# simulator, so that the later tests of the module still run
cd "$cocotb_root"
status=0
"$binary" +verilator+coverage+file+"$cocotb_out/coverage.dat" +verilator+seed+"$seed" \
  +verilator+error+limit+"${SIM_ERROR_LIMIT:-100000}" "$@" \
  > "$cocotb_out/sim.log" 2>&1 || status=$?

cocotb_verdict "$module" "$status" '%Error: '

if [ ! -s "$cocotb_out/coverage.dat" ]; then
  echo "$module: no coverage data written (see $cocotb_out/sim.log)"
  exit 1
fi
exit 0
