#!/usr/bin/env bash
# =============================================================================
# eqcheck.sh  Routed netlist of one block against its RTL
# =============================================================================
# Usage: eqcheck.sh OUTDIR TOP NETLIST STAGES FILELIST "DEFINES" "PARAMS" "CLOCKS" LIBS..
set -euo pipefail

outdir=$1
top=$2
netlist=$(realpath "$3")
stages=$(realpath "$4")
filelist=$(realpath "$5")
defines=$6
params=$7
clocks=$8
shift 8
root=$(cd "$(dirname "$0")/.." && pwd)

libs=()
for lib in "$@"; do
  libs+=("$(realpath "$lib")")
done

# eqcheck refuses inputs in its working folder and paths through links, so
# the job runs in the real folder with its inputs one folder below
mkdir -p "$outdir/in"
outdir=$(realpath "$outdir")

# Two runs in one folder remove each other's inputs, and end with no answer
exec 9> "$outdir/.lock"
flock 9
rm -rf "$outdir/in/"* "$outdir/eqcheck.log" "$outdir/report.json"

# -----------------------------------------------------------------------------
# Reference
# -----------------------------------------------------------------------------

ref_args=(--top "$top" -o "$outdir/in/ref.v" --findings "$outdir/in/ref.found")
for lib in "${libs[@]}"; do
  ref_args+=(--lib "$lib")
done
for define in $defines; do
  ref_args+=(-D "$define")
done
for param in $params; do
  ref_args+=(-G "$param")
done
(cd "$root" && gatesyn ref "${ref_args[@]}" -f "$filelist") > "$outdir/ref.log" 2>&1 \
  || { tail -20 "$outdir/ref.log"; exit 4; }

cp "$netlist" "$outdir/in/net.v"
cp -r "$stages" "$outdir/in/stages"

# -----------------------------------------------------------------------------
# Job
# -----------------------------------------------------------------------------

quote_list() {
  local out="" item
  for item in "$@"; do
    out+="${out:+, }'$item'"
  done
  printf '[%s]' "$out"
}

# Findings of x or undriven nets let an x of the reference take any value
golden_x=free
if grep -qE '^(x|undriven|full_case|parallel_case)\b' "$outdir/in/ref.found"; then
  golden_x=dont_care
fi

read -r -a clock_list <<< "$clocks"
{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/net.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  echo "liberty_files: $(quote_list "${libs[@]}")"
  echo "mode: replace"
  echo "golden_x: $golden_x"
  echo "coarse_cells: true"
  echo "clock: $(quote_list "${clock_list[@]}")"
  # The gated clock port of a sub-block is a second clock
  if [ "${#clock_list[@]}" -gt 1 ]; then
    echo "control_rule: off"
  fi
  echo "hints: ['in/stages']"
  echo "report_json: report.json"
  echo "budget_wall_s: ${EQ_WALL:-1800}"
  echo "threads: ${EQ_THREADS:-2}"
} > "$outdir/job.yaml"

status=0
(cd "$outdir" && eqcheck --config job.yaml) > "$outdir/eqcheck.log" 2>&1 || status=$?
tail -3 "$outdir/eqcheck.log"
exit "$status"
