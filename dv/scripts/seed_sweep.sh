#!/usr/bin/env bash
# =============================================================================
# seed_sweep.sh  Random modules over many seeds, outside CI
# =============================================================================
# Usage: seed_sweep.sh [-v] [-t MINUTES] FIRST_SEED LAST_SEED [JOBS] [MODULES...]
#   -v          run under Verilator, on one build of the testbench for all seeds
#   -t MINUTES  time limit of one run (default 20)
# Runs from a snapshot of HEAD so that edits in the working tree do not reach
# a run half way. Each commit has its own folder, build/sweep_COMMIT, and one
# line per run goes to its summary.tsv: module, seed, simulator, verdict
# (pass, fail, timeout), seconds and the first failing test or assertion.
# SEED moves every test's own seed by 1000 per step, so each seed draws other
# traffic; under Verilator it also seeds the random initial state.
set -euo pipefail

simulator=sim
limit=20
while getopts "vt:" option; do
  case $option in
    v) simulator=verilator ;;
    t) limit=$OPTARG ;;
    *) exit 2 ;;
  esac
done
shift $((OPTIND - 1))

first=$1
last=$2
jobs=${3:-2}
shift $(( $# > 3 ? 3 : $# ))
modules=${*:-test_random test_random_seeds test_random_init}

root=$(git rev-parse --show-toplevel)
sweep=$root/build/sweep_$(git -C "$root" rev-parse --short HEAD)
src=$sweep/src
# Two sweeps of one commit may start together, so the first to finish its copy keeps it
if [ ! -d "$src" ]; then
  mkdir -p "$sweep"
  copy=$(mktemp -d "$sweep/src.XXXXXX")
  git -C "$root" archive HEAD | tar -x -C "$copy"
  mv -T "$copy" "$src" 2> /dev/null || rm -rf "$copy"
fi

# The modules that start from a random initial state, as the Makefile has them
random_init=$(make -s -C "$src" --eval 'print-%: ; @echo $($*)' print-RANDOM_INIT_TESTS)

# -----------------------------------------------------------------------------
# Verilator: one build, shared by every run
# -----------------------------------------------------------------------------

# The build takes four compile jobs at least, because one is too slow by far
binary=build/coverage/top/obj/Vtop
if [ "$simulator" = verilator ]; then
  echo "building $src/$binary"
  nice -n 10 make -s -C "$src" -j "$(( jobs > 4 ? jobs : 4 ))" "$binary"
fi

# -----------------------------------------------------------------------------
# One run
# -----------------------------------------------------------------------------

run_one() {
  local seed=$1 module=$2 dir out log start status verdict failure plusargs=()
  dir=build/${simulator}_seed_${seed}_${module}
  out=$src/$dir/test/$module
  log=$src/$dir.log
  mkdir -p "$out"
  start=$(date +%s)
  status=0
  if [ "$simulator" = verilator ]; then
    [[ " $random_init " == *" $module "* ]] && plusargs=(+verilator+rand+reset+2)
    (cd "$src" && timeout -k 60 "${limit}m" dv/coverage/run_cocotb.sh "$binary" kh_tb \
       "$module" "$dir/test/$module" "$seed" "${plusargs[@]}") > "$log" 2>&1 || status=$?
    cat "$src/dv/known_failures.txt" "$src/dv/coverage/known_failures.txt" > "$out/known.txt"
  else
    timeout -k 60 "${limit}m" make -C "$src" BUILD="$dir" "$dir/test/$module/results.xml" \
      SEED="$seed" > "$log" 2>&1 || status=$?
    cp "$src/dv/known_failures.txt" "$out/known.txt"
  fi

  # A missing results file, a crash or a charged assertion fails the check
  if [ "$status" -eq 124 ] || [ "$status" -eq 137 ]; then
    verdict=timeout
    failure="no verdict within $limit minutes"
  elif python3 "$src/dv/check_results.py" --known "$out/known.txt" "$out/results.xml" \
       >> "$log" 2>&1; then
    verdict=pass
    failure=
  else
    verdict=fail
    failure=$(sed -n 's/^FAIL   //p' "$log" | head -1)
    failure=${failure:-see $dir.log}
  fi

  printf '%s\t%s\t%s\t%s\t%s\t%s\n' "$module" "$seed" "$simulator" "$verdict" \
    "$(( $(date +%s) - start ))" "$failure" >> "$sweep/summary.tsv"
  # Keep the logs of a failing run only
  if [ "$verdict" = pass ]; then
    rm -rf "${src:?}/$dir" "${src:?}/$dir.log"
  fi
  return 0
}
export -f run_one
export src sweep simulator limit random_init binary

for seed in $(seq "$first" "$last"); do
  for module in $modules; do
    echo "$seed $module"
  done
done | nice -n 10 xargs -P "$jobs" -n 2 bash -c 'run_one "$0" "$1"'
