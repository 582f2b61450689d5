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

mkdir -p "$outdir"
outdir=$(realpath "$outdir")
root=$(cd "$(dirname "$0")/../.." && pwd)

export COCOTB_TEST_MODULES=$module
export COCOTB_TOPLEVEL=$toplevel
export COCOTB_RANDOM_SEED=$seed
export COCOTB_RESULTS_FILE=$outdir/results.xml
export PYGPI_PYTHON_BIN
PYGPI_PYTHON_BIN=$(command -v python3)
export GPI_USERS
GPI_USERS="$(cocotb-config --libpython);$(cocotb-config --pygpi-entry-point)"
export PYTHONPATH="$root/dv:$root/dv/tests${PYTHONPATH:+:$PYTHONPATH}"

rm -f "$outdir/results.xml" "$outdir/assertions.tsv" "$outdir/coverage.dat"
cd "$root"
status=0
# A failed assertion is charged to its test and the run goes on, as in the
# simulator, so that the later tests of the module still run
"$binary" +verilator+coverage+file+"$outdir/coverage.dat" +verilator+seed+"$seed" \
  +verilator+error+limit+"${SIM_ERROR_LIMIT:-100000}" "$@" \
  > "$outdir/sim.log" 2>&1 || status=$?

# Assertion failures and run-time errors are charged to the running test
awk -v status="$status" -v module="$module" '
  /cocotb.regression +running / { current = $0
                                 sub(/.*running /, "", current); sub(/ \(.*/, "", current) }
  /%Error/ { name = current == "" ? module ".(start)" : current
             msg = $0; sub(/.*%Error: /, "", msg); print name "\t" msg; seen = 1 }
  END { if (status != 0 && !seen) print module ".(run)\tsimulator exit " status }
' "$outdir/sim.log" | sort -u > "$outdir/assertions.tsv"

if [ ! -s "$outdir/coverage.dat" ]; then
  echo "$module: no coverage data written (see $outdir/sim.log)"
  exit 1
fi
if [ "$status" -ne 0 ]; then
  echo "simulator exited with status $status for $module (see $outdir/sim.log)"
  tail -5 "$outdir/sim.log"
fi
exit 0
