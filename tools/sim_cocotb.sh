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

mkdir -p "$outdir"
outdir=$(realpath "$outdir")
root=$(cd "$(dirname "$0")/.." && pwd)

export COCOTB_TEST_MODULES=$module
export COCOTB_TOPLEVEL=$toplevel
export COCOTB_RANDOM_SEED=$seed
export COCOTB_RESULTS_FILE=$outdir/results.xml
export PYGPI_PYTHON_BIN
PYGPI_PYTHON_BIN=$(command -v python3)
export GPI_USERS
GPI_USERS="$(cocotb-config --libpython);$(cocotb-config --pygpi-entry-point)"
export PYTHONPATH="$root/dv:$root/dv/tests${PYTHONPATH:+:$PYTHONPATH}"

rm -f "$outdir/results.xml" "$outdir/assertions.tsv"
cd "$root"
status=0
poppy sim --timescale 1ns/1ps -f "$filelist" --top "$toplevel" --seed "$seed" \
  -vpi "$(cocotb-config --lib-name-path vpi icarus)" \
  ${SIM_ERROR_LIMIT:+--stop-after-errors "$SIM_ERROR_LIMIT"} "$@" > "$outdir/sim.log" 2>&1 || status=$?

# Every failed assertion or error the simulator reports is charged to the test
# that was running, so the verdict sees it even when the test itself passed
awk -v status="$status" -v module="$module" '
  /cocotb.regression +running / { current = $0
                                 sub(/.*running /, "", current); sub(/ \(.*/, "", current) }
  /^ERROR: / { name = current == "" ? module ".(start)" : current
               msg = $0; sub(/^ERROR: /, "", msg); print name "\t" msg; seen = 1 }
  END { if (status != 0 && !seen) print module ".(run)\tsimulator exit " status }
' "$outdir/sim.log" | sort -u > "$outdir/assertions.tsv"

if [ "$status" -ne 0 ]; then
  echo "simulator exited with status $status for $module (see $outdir/sim.log)"
  tail -5 "$outdir/sim.log"
fi
exit "$status"
