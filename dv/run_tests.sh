#!/usr/bin/env bash
# usage: run_tests.sh SIM_SCRIPT LIST [FILTER]
# LIST rows: bench test seed [xfail reason...]
set -uo pipefail
sim=$1 list=$2 filter=${3:-}
root=$(cd "$(dirname "$0")/.." && pwd)
logs=${BUILD:-$root/build}/logs
mkdir -p "$logs"

pass=0 fail=0 xfail=0 xpass=0
failed=()
while read -r bench test seed mark reason; do
  case "$bench" in ''|'#'*) continue ;; esac
  [ -n "$filter" ] && [[ "$bench/$test" != *$filter* ]] && continue
  log="$logs/$bench.$test.$seed.log"
  start=$SECONDS
  timeout "${TEST_TIMEOUT:-600}" "$sim" "$bench" "$test" "$seed" > "$log" 2>&1
  rc=$?
  verdict=$(grep -E "^(PASS|FAIL) " "$log" | tail -1)
  ok=0
  [ $rc -eq 0 ] && [[ "$verdict" == PASS* ]] && ok=1
  took=$((SECONDS - start))
  if [ "$mark" = xfail ]; then
    if [ $ok -eq 1 ]; then xpass=$((xpass + 1)); echo "XPASS $bench/$test seed=$seed (${took}s)"
    else xfail=$((xfail + 1)); echo "XFAIL $bench/$test seed=$seed (${took}s): $reason"; fi
  elif [ $ok -eq 1 ]; then
    pass=$((pass + 1)); echo "ok    $bench/$test seed=$seed (${took}s) ${verdict#PASS }"
  else
    fail=$((fail + 1)); failed+=("$bench/$test/$seed")
    echo "FAIL  $bench/$test seed=$seed rc=$rc (${took}s) log=$log"
    grep -E "^(FAIL|%Error|Error|ERROR)|Assertion|\\\$fatal" "$log" | head -5
  fi
done < "$list"

echo "known failures: $xfail, unexpected passes: $xpass"
[ ${#failed[@]} -gt 0 ] && echo "failed: ${failed[*]}"
echo "$pass passed, $fail failed"
[ $((pass + xfail + xpass)) -gt 0 ] || { echo "no test ran"; exit 1; }
[ $fail -eq 0 ]
