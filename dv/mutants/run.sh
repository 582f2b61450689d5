#!/usr/bin/env bash
# =============================================================================
# run.sh  Apply each listed mutant to a copy and run its test
# =============================================================================
# Usage: run.sh [UNIT...]   (no argument: every unit listed in units_in_ci.txt)
set -uo pipefail
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
table=$here/mutants.tsv
units=("$@")
if [ ${#units[@]} -eq 0 ]; then
  mapfile -t units < <(grep -v '^#' "$here/units_in_ci.txt" | awk 'NF {print $1}')
fi
[ ${#units[@]} -gt 0 ] || { echo "no units selected"; exit 1; }

killed=0
survived=0
failed_build=0
while IFS=$'\t' read -r id unit file line kind operator old new test; do
  [ "$id" = "id" ] && continue
  printf '%s\n' "${units[@]}" | grep -qx "$unit" || continue
  work=$root/build/mutants/$id
  rm -rf "$work"
  mkdir -p "$work"
  # Copy of the tree without build output
  (cd "$root" && git ls-files -co --exclude-standard | grep -v '^build/' | \
    tar -cf - -T - ) | tar -xf - -C "$work"
  actual=$(sed -n "${line}p" "$work/$file")
  if [ "$(echo "$actual" | sed 's/[[:space:]]*$//' | sed 's/^[[:space:]]*//')" != "$old" ]; then
    echo "$id: line $file:$line no longer holds the drawn text"
    failed_build=$((failed_build + 1))
    continue
  fi
  python3 - "$work/$file" "$line" "$old" "$new" <<'PY'
import sys
path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
lines[line - 1] = lines[line - 1].replace(old, new, 1)
open(path, "w").write("\n".join(lines))
PY
  module=${test%%.*}
  if make -C "$work" -s test TESTS="$module" > "$work/run.log" 2>&1; then
    echo "SURVIVED $id $unit $file:$line ($operator) under $test"
    survived=$((survived + 1))
  elif grep -q "no results file" "$work/run.log" && ! grep -q "watchdog" "$work/build/test/$module/sim.log" 2>/dev/null; then
    echo "NO-RESULT $id (build error or crash, not a kill)"
    failed_build=$((failed_build + 1))
  else
    echo "KILLED   $id $unit $file:$line ($operator) by $test"
    killed=$((killed + 1))
  fi
done < "$table"

echo "mutants: $killed killed, $survived survived, $failed_build did not run"
[ "$survived" -eq 0 ] && [ "$failed_build" -eq 0 ] && [ "$killed" -gt 0 ]
