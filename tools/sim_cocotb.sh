#!/usr/bin/env bash
# =============================================================================
# sim_cocotb.sh  Run one cocotb test module in the simulator
# =============================================================================
# Usage: sim_cocotb.sh FILELIST TOPLEVEL MODULE OUTDIR SEED [EXTRA SIM ARGS]
set -euo pipefail

filelist=$(realpath "$1")
toplevel=$2
module=$3
outdir=$4
seed=$5
shift 5

# shellcheck source=../dv/scripts/cocotb_env.sh
source "$(dirname "$0")/../dv/scripts/cocotb_env.sh"
cocotb_setup "$module" "$toplevel" "$outdir" "$seed"

cd "$cocotb_root"
status=0
poppy sim --timescale 1ns/1ps -f "$filelist" --top "$toplevel" --seed "$seed" \
  -vpi "$(cocotb-config --lib-name-path vpi icarus)" \
  ${SIM_ERROR_LIMIT:+--stop-after-errors "$SIM_ERROR_LIMIT"} "$@" > "$cocotb_out/sim.log" 2>&1 || status=$?

cocotb_verdict "$module" "$status" '^ERROR: '
exit "$status"
