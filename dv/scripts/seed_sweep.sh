#!/usr/bin/env bash
# =============================================================================
# seed_sweep.sh  Random modules over many seeds, outside CI
# =============================================================================
# Usage: seed_sweep.sh FIRST_SEED LAST_SEED [JOBS] [MODULES...]
# Runs from a snapshot of HEAD so that edits in the working tree do not reach
# a run half way. Each commit has its own folder, build/sweep_COMMIT, and one
# line per run goes to its summary.tsv. SEED moves every test's own seed
# by 1000 per step, so each seed draws other traffic.
set -euo pipefail

first=$1
last=$2
jobs=${3:-2}
shift $(( $# > 3 ? 3 : $# ))
modules=${*:-test_random test_random_seeds test_random_init}

root=$(git rev-parse --show-toplevel)
sweep=$root/build/sweep_$(git -C "$root" rev-parse --short HEAD)
src=$sweep/src
if [ ! -d "$src" ]; then
  mkdir -p "$src"
  git -C "$root" archive HEAD | tar -x -C "$src"
fi

run_one() {
  local seed=$1 module=$2 dir verdict
  dir=build/seed_${seed}_${module}
  mkdir -p "$src/build"
  if make -C "$src" BUILD="$dir" test-top TESTS="$module" SEED="$seed" \
       > "$src/$dir.log" 2>&1; then
    verdict=pass
  else
    verdict=fail
  fi
  printf '%s\t%s\t%s\t%s\n' "$module" "$seed" "$verdict" \
    "$(grep -h -v '^$' "$src/$dir/test/$module/assertions.tsv" 2>/dev/null | head -1)" \
    >> "$sweep/summary.tsv"
  # Keep the logs of a failing run only
  if [ "$verdict" = pass ]; then
    rm -rf "${src:?}/$dir" "${src:?}/$dir.log"
  fi
  return 0
}
export -f run_one
export src sweep

for seed in $(seq "$first" "$last"); do
  for module in $modules; do
    echo "$seed $module"
  done
done | nice -n 10 xargs -P "$jobs" -n 2 bash -c 'run_one "$0" "$1"'
