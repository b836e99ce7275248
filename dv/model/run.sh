#!/bin/sh
# usage: run.sh [build folder]
set -u
here=$(cd "$(dirname "$0")" && pwd)
build=${1:-$here/../../build/model}
limit=${MODEL_TIME_LIMIT:-300}
parallel=${MODEL_JOBS:-4}
mkdir -p "$build"

command -v rumur >/dev/null 2>&1 || { echo "model: rumur not found (apt package rumur)"; exit 1; }
command -v cc >/dev/null 2>&1 || { echo "model: cc not found"; exit 1; }

# build one model and run it, writing a one-line verdict to name.result
check() {
  name=$1
  source=$2
  expect=$3
  result="$build/$name.result"
  rumur --threads 1 --pack-state off --deadlock-detection stuttering \
    --output "$build/$name.c" "$source" > "$build/$name.rumur" 2>&1 \
    || { echo "$name: FAIL, rumur could not translate the model" > "$result"; return; }
  cc -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread > "$build/$name.cc" 2>&1 \
    || { echo "$name: FAIL, compile error" > "$result"; return; }

  start=$(date +%s)
  timeout "$limit" stdbuf -oL "$build/$name" > "$build/$name.log" 2>&1
  rc=$?
  seconds=$(( $(date +%s) - start ))
  states=$(sed -n 's/^[[:space:]]*\([0-9][0-9]*\) states, .*/\1/p' "$build/$name.log" | tail -n 1)
  if [ -z "$states" ]; then
    states=$(sed -n 's/^[[:space:]]*\([0-9][0-9]*\) states explored.*/\1/p' "$build/$name.log" | tail -n 1)
    states="${states:-unknown} (partial)"
  fi

  if [ $rc -eq 124 ]; then
    echo "$name: FAIL, time limit of $limit s reached, $states states" > "$result"
  elif [ -z "$expect" ]; then
    if [ $rc -eq 0 ] && grep -q 'No error found' "$build/$name.log"; then
      echo "$name: pass, $states states, $seconds s" > "$result"
    else
      why=$(grep -m 1 -E 'failed|violated|deadlock|error ' "$build/$name.log" | sed 's/^[[:space:]]*//')
      echo "$name: FAIL (exit $rc), $states states, $seconds s: ${why:-unparsed result}" > "$result"
    fi
  else
    why=$(grep -m 1 -E "$expect" "$build/$name.log" | sed 's/^[[:space:]]*//')
    if [ $rc -ne 0 ] && [ -n "$why" ]; then
      echo "$name: counterexample found, $states states, $seconds s: $why" > "$result"
    else
      echo "$name: FAIL, expected counterexample ($expect) not found (exit $rc), $states states" > "$result"
    fi
  fi
}

# copy of a model with one switch flipped
variant() {
  model=$1
  switch=$2
  value=$3
  out="$build/${model}_$(echo "$switch" | tr 'A-Z' 'a-z').m"
  sed "s/^\([[:space:]]*$switch:\) [a-z]*;/\1 $value;/" "$here/$model.m" > "$out"
  grep -q "^[[:space:]]*$switch: $value;" "$out" || { echo "$model: switch $switch missing" >&2; return 1; }
  echo "$out"
}

# runs as name, model, switch, value, expected error
runs="aeg_msg aeg_msg - - -
aeg_pipe aeg_pipe - - -
mc1_llc_order aeg_msg LLC_LINE_ORDER false stale value|holds the last write
mc2_given aeg_msg GIVEN_MARK false stale value|holds the last write|two dirty snoop responses
mc3_home_write aeg_msg HOME_WRITES_DIRTY false stale value|holds the last write
mc4_flush aeg_msg FLUSH_AFTER_READS false departed socket holds nothing
mc5_init aeg_msg PEER_ANSWERS_INIT false drain
mc6_search_p1 aeg_pipe SEARCH_IN_P1 true pinned entry kept|inclusion
mc7_mark_p1 aeg_pipe MARK_IN_P1 true neither snooped nor marked|misses a holder
mc8_wake aeg_pipe NO_WAKE_IN_FLIGHT true parked read has a wake-up
mc9_wb_present aeg_msg WB_REGION_PRESENT false snoop set misses"
[ "${MODEL_COUNTEREXAMPLES:-1}" = 1 ] || runs=$(echo "$runs" | head -n 2)

status=0
names=""
running=0
while read -r name model switch value expect; do
  rm -f "$build/$name.result"
  names="$names $name"
  if [ "$switch" = - ]; then
    source="$here/$model.m"
    expect=""
  else
    source=$(variant "$model" "$switch" "$value") || { status=1; continue; }
  fi
  check "$name" "$source" "$expect" &
  running=$((running + 1))
  if [ $running -ge "$parallel" ]; then
    wait
    running=0
  fi
done <<EOF
$runs
EOF
wait

for name in $names; do
  if [ -f "$build/$name.result" ]; then
    cat "$build/$name.result"
    grep -q -E ': (pass|counterexample found),' "$build/$name.result" || status=1
  else
    echo "$name: FAIL, no result"
    status=1
  fi
done

exit $status
