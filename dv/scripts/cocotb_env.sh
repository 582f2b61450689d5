# shellcheck shell=bash
# =============================================================================
# cocotb_env.sh  cocotb environment and per-test error verdict
# =============================================================================
# Sourced by the cocotb runners of every simulator.

# -----------------------------------------------------------------------------
# Environment
# -----------------------------------------------------------------------------

# cocotb_setup MODULE TOPLEVEL OUTDIR SEED
# Sets cocotb_root (project root) and cocotb_out (OUTDIR, absolute).
cocotb_setup() {
  local module=$1
  local toplevel=$2
  local outdir=$3
  local seed=$4

  mkdir -p "$outdir"
  cocotb_out=$(realpath "$outdir")
  cocotb_root=$(cd "$(dirname "${BASH_SOURCE[0]}")/../.." && pwd)

  export COCOTB_TEST_MODULES=$module
  export COCOTB_TOPLEVEL=$toplevel
  export COCOTB_RANDOM_SEED=$seed
  export COCOTB_RESULTS_FILE=$cocotb_out/results.xml
  export PYGPI_PYTHON_BIN
  PYGPI_PYTHON_BIN=$(command -v python3)
  export GPI_USERS
  GPI_USERS="$(cocotb-config --libpython);$(cocotb-config --pygpi-entry-point)"
  export PYTHONPATH="$cocotb_root/dv:$cocotb_root/dv/tests${PYTHONPATH:+:$PYTHONPATH}"

  rm -f "$cocotb_out/results.xml" "$cocotb_out/assertions.tsv"
}

# -----------------------------------------------------------------------------
# Verdict
# -----------------------------------------------------------------------------

# cocotb_verdict MODULE STATUS ERROR_REGEX
# Reads sim.log in cocotb_out and writes assertions.tsv beside it.
#
# Every line that matches ERROR_REGEX is charged to the test that was running,
# so that check_results.py fails a test whose own checks passed while the
# simulator reported a failed assertion. The message is the text after the
# match. A non-zero exit with no such line is charged to the module.
cocotb_verdict() {
  local module=$1
  local status=$2
  local error_regex=$3

  awk -v status="$status" -v module="$module" -v error_regex="$error_regex" '
    /cocotb.regression +running / { current = $0
                                   sub(/.*running /, "", current); sub(/ \(.*/, "", current) }
    match($0, error_regex) { name = current == "" ? module ".(start)" : current
                             print name "\t" substr($0, RSTART + RLENGTH); seen = 1 }
    END { if (status != 0 && !seen) print module ".(run)\tsimulator exit " status }
  ' "$cocotb_out/sim.log" | sort -u > "$cocotb_out/assertions.tsv"

  if [ "$status" -ne 0 ]; then
    echo "simulator exited with status $status for $module (see $cocotb_out/sim.log)"
    tail -5 "$cocotb_out/sim.log"
  fi
}
