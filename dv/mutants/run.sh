#!/usr/bin/env bash
# usage: run.sh SIM_SCRIPT [UNIT...]
# applies each mutant of the table to a copy of the tree and runs its test;
# a mutant is killed when the test reports FAIL or an assertion fires
set -uo pipefail
sim=$1
shift
units=" $* "
root=$(cd "$(dirname "$0")/../.." && pwd)
table=${TABLE:-$root/dv/mutants/mutants.tsv}
work=${BUILD:-$root/build}/$(basename "$table" .tsv)
mkdir -p "$work"

run_one() {
  local id=$1 unit=$2 file=$3 line=$4 old=$5 new=$6 test=$7
  local dir=$work/m$id
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r "$root/rtl" "$root/dv" "$root/tools" "$dir/"

  # find the line by its text, nearest to the recorded number
  local at
  at=$(awk -v t="$old" -v n="$line" '$0 == t { d = FNR - n; if (d < 0) d = -d; if (best == "" || d < bd) { best = FNR; bd = d } } END { print best }' "$dir/$file")
  if [ -z "$at" ]; then echo "GONE   m$id $file:$line"; return; fi
  NEW="$new" awk -v n="$at" 'FNR == n { print ENVIRON["NEW"]; next } { print }' "$dir/$file" > "$dir/$file.tmp"
  mv "$dir/$file.tmp" "$dir/$file"

  local bench=${test%%/*} rest=${test#*/}
  local name=${rest%%/*} seed=${rest#*/}
  BUILD=$dir/build timeout "${MUTANT_TIMEOUT:-1500}" "$dir/${sim}" "$bench" "$name" "$seed" > "$dir/run.log" 2>&1
  local rc=$?
  if grep -qE "^FAIL |ProcAssertFail|Assertion failed|%Error: .*Assertion" "$dir/run.log"; then
    echo "KILLED m$id $unit $file:$at by $test"
  elif [ $rc -eq 124 ]; then
    echo "TIMEOUT m$id $unit $file:$at ($test)"
  elif grep -qE "^PASS " "$dir/run.log"; then
    echo "SURVIVED m$id $unit $file:$at ($test)"
  else
    echo "NOBUILD m$id $unit $file:$at ($test)"
  fi
}
export -f run_one
export work root sim

# rows without a catching test are listed survivors or proved equivalent, and are not run
tail -n +2 "$table" | while IFS=$'\t' read -r id unit file line kind old new test expect; do
  [ "$expect" = killed ] || continue
  [ "$units" != "  " ] && [[ "$units" != *" $unit "* ]] && continue
  printf '%s\0%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$unit" "$file" "$line" "$old" "$new" "$test"
done | xargs -0 -r -n 7 -P "${MUTANT_JOBS:-4}" bash -c 'run_one "$@"' _ | tee "$work/results.txt"

killed=$(grep -c '^KILLED' "$work/results.txt")
other=$(grep -vc '^KILLED' "$work/results.txt")
survivors=$(tail -n +2 "$table" | awk -F'\t' '$9 == "survives"' | wc -l)
equivalent=$(tail -n +2 "$table" | awk -F'\t' '$9 == "equivalent"' | wc -l)
echo "listed survivors, not run: $survivors"
echo "listed equivalent, not run (make mutant_proofs): $equivalent"
echo "$killed passed, $other failed"
[ "$other" -eq 0 ] && [ "$killed" -gt 0 ]
