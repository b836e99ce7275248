#!/usr/bin/env bash
# usage: run_tests.sh SIM_SCRIPT LIST [FILTER]
# LIST rows: bench test seed [xfail reason...]
set -uo pipefail
sim=$1 list=$2 filter=${3:-}
root=$(cd "$(dirname "$0")/.." && pwd)
logs=${BUILD:-$root/build}/logs
jobs=${JOBS:-$(( $(nproc) > 2 ? $(nproc) / 2 : 1 ))}
mkdir -p "$logs"

run_one() {
  local n=$1 bench=$2 test=$3 seed=$4 mark=$5 reason=$6
  local log="$logs/$bench.$test.$seed.log" start=$SECONDS rc verdict ok=0
  timeout "${TEST_TIMEOUT:-600}" "$sim" "$bench" "$test" "$seed" > "$log" 2>&1
  rc=$?
  verdict=$(grep -E "^(PASS|FAIL) " "$log" | tail -1)
  [ $rc -eq 0 ] && [[ "$verdict" == PASS* ]] && ok=1
  printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$n" "$bench/$test" "$seed" "$ok" "$rc" \
    "$((SECONDS - start))" "$mark" "$reason" "$verdict" > "$results/$n"
}
export -f run_one
# results of this run only, so runs sharing a build folder do not mix
results=$(mktemp -d "$logs/.results.XXXXXX")
export sim logs results

n=0
while read -r bench test seed mark reason; do
  case "$bench" in ''|'#'*) continue ;; esac
  [ -n "$filter" ] && [[ "$bench/$test" != *$filter* ]] && continue
  n=$((n + 1))
  printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$n" "$bench" "$test" "$seed" "${mark:--}" "${reason:--}"
done < "$list" | xargs -0 -n 6 -P "$jobs" bash -c 'run_one "$@"' _

pass=0 fail=0 xfail=0 xpass=0
failed=()
for r in $(ls "$results" | sort -n); do
  IFS=$'\t' read -r _ name seed ok rc took mark reason verdict < "$results/$r"
  log="$logs/${name/\//.}.$seed.log"
  if [ "$mark" = xfail ]; then
    # a known failure must still run to its own verdict; a time-out or crash is a failure
    if [ "$ok" = 1 ]; then xpass=$((xpass + 1)); echo "XPASS $name seed=$seed (${took}s)"
    elif [[ "$verdict" == FAIL* ]] && [ "$rc" != 124 ]; then
      xfail=$((xfail + 1)); echo "XFAIL $name seed=$seed (${took}s): $reason"
    else
      fail=$((fail + 1)); failed+=("$name/$seed")
      echo "FAIL  $name seed=$seed rc=$rc (${took}s) known failure without its verdict, log=$log"
    fi
  elif [ "$ok" = 1 ]; then
    pass=$((pass + 1)); echo "ok    $name seed=$seed (${took}s) ${verdict#PASS }"
  else
    fail=$((fail + 1)); failed+=("$name/$seed")
    echo "FAIL  $name seed=$seed rc=$rc (${took}s) log=$log"
    grep -E "^(FAIL|%Error|Error|ERROR)|Assertion" "$log" | head -5
  fi
done

rm -rf "$results"
echo "known failures: $xfail, unexpected passes: $xpass"
[ ${#failed[@]} -gt 0 ] && echo "failed: ${failed[*]}"
echo "$pass passed, $fail failed"
[ $((pass + xfail + xpass)) -gt 0 ] || { echo "no test ran"; exit 1; }
[ $fail -eq 0 ]
