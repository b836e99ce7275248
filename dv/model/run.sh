#!/bin/sh
# usage: run.sh [build folder] [run name...]
set -u
here=$(cd "$(dirname "$0")" && pwd)
build=${1:-${BUILD:-$here/../../build}/model}
[ $# -gt 0 ] && shift
limit=${MODEL_TIME_LIMIT:-300}
threads=${MODEL_THREADS:-3}
mkdir -p "$build"

command -v rumur >/dev/null 2>&1 ||
  { echo "model: FAIL, rumur not found (install the Debian package rumur)"; exit 1; }
command -v cc >/dev/null 2>&1 || { echo "model: FAIL, cc not found"; exit 1; }

# copy of a model with constants set, given as NAME=value,NAME=value
variant() {
  name=$1
  model=$2
  settings=$3
  out="$build/$name.m"
  cp "$here/$model.m" "$out"
  [ "$settings" = - ] && { echo "$out"; return 0; }
  for pair in $(echo "$settings" | tr ',' ' '); do
    constant=${pair%%=*}
    value=${pair#*=}
    grep -q "^  $constant: [a-z0-9]*;" "$out" || { echo "$name: constant $constant missing" >&2; return 1; }
    sed -i "s/^  $constant: [a-z0-9]*;/  $constant: $value;/" "$out"
  done
  echo "$out"
}

# first error of a log: the line after the trace header, or a liveness or deadlock report
reason() {
  awk '/error trace for the error/ { found = 1; next }
       found && NF { sub(/^[ \t]+/, ""); print; exit }
       /violated|deadlock/ { sub(/^[ \t]+/, ""); print; exit }' "$1"
}

# build one model and run it, writing a one-line verdict to name.result
check() {
  name=$1
  source=$2
  expect=$3
  result="$build/$name.result"
  rumur --threads "$threads" --pack-state off --deadlock-detection stuttering \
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
    states=$(sed -n 's/.*[^0-9]\([0-9][0-9]*\) states explored.*/\1/p' "$build/$name.log" | tail -n 1)
    states="${states:-unknown} (partial)"
  fi

  if [ $rc -eq 124 ]; then
    echo "$name: FAIL, time limit of $limit s reached, $states states" > "$result"
  elif [ "$expect" = - ]; then
    if [ $rc -eq 0 ] && grep -q 'No error found' "$build/$name.log"; then
      echo "$name: pass, $states states, $seconds s" > "$result"
    else
      why=$(reason "$build/$name.log")
      echo "$name: FAIL (exit $rc), $states states, $seconds s: ${why:-unparsed result}" > "$result"
    fi
  else
    why=$(reason "$build/$name.log")
    if [ $rc -ne 0 ] && [ -n "$why" ] && echo "$why" | grep -q -E "$expect"; then
      echo "$name: counterexample found, $states states, $seconds s: $why" > "$result"
    else
      echo "$name: FAIL, expected counterexample ($expect) not found (exit $rc), $states states, $seconds s: ${why:-no error}" > "$result"
    fi
  fi
}

# name, model, constants, expected error (- for none)
runs="msg_one aeg_msg CONFIG=1,READS=1,PROGRESS=false -
pipe_reads aeg_pipe SNOOPING=false,TRACKERS=2,PROGRESS=true -
msg_race aeg_msg CONFIG=2,READS=2,PROGRESS=false -
mc9_wb_present aeg_msg CONFIG=1,READS=1,PROGRESS=false,WB_REGION_PRESENT=false snoop set misses
mc2_given aeg_msg CONFIG=1,READS=1,PROGRESS=false,GIVEN_MARK=false stale|last write|two dirty
msg_backinv aeg_msg CONFIG=3,READS=1,PROGRESS=false -
mc1_llc_order aeg_msg CONFIG=3,READS=1,PROGRESS=false,LLC_LINE_ORDER=false stale|last write
msg_leave aeg_msg CONFIG=4,READS=1,PROGRESS=false -
mc4_flush aeg_msg CONFIG=4,READS=1,PROGRESS=false,FLUSH_AFTER_READS=false departed socket holds nothing
msg_epoch aeg_msg CONFIG=5,READS=1,PROGRESS=true -
pipe_snoop aeg_pipe SNOOPING=true,TRACKERS=1,PROGRESS=false -
pipe_learn aeg_pipe SNOOPING=false,TRACKERS=2,LINES=2,REGIONS=2,WAYS=1,PROGRESS=true -
pipe_learn_ways aeg_pipe SNOOPING=false,TRACKERS=2,LINES=2,REGIONS=2,WAYS=2,PROGRESS=true -
pipe_race aeg_pipe SNOOPING=true,TRACKERS=2,LINES=2,REGIONS=1,WAYS=1,PROGRESS=true -
pipe_race_victim aeg_pipe SNOOPING=true,TRACKERS=2,LINES=1,REGIONS=2,WAYS=1,PROGRESS=true -
mc6_search_p1 aeg_pipe SNOOPING=false,TRACKERS=2,SEARCH_IN_P1=true pinned entry kept|inclusion
mc8_wake aeg_pipe SNOOPING=false,TRACKERS=2,NO_WAKE_IN_FLIGHT=true parked read has a wake-up
mc7_mark_p1 aeg_pipe SNOOPING=true,TRACKERS=1,MARK_IN_P1=true neither snooped nor marked|misses a holder
mc10_learn_park aeg_pipe SNOOPING=false,TRACKERS=2,LINES=2,REGIONS=2,WAYS=1,LEARN_PARKS_ON_SLOT=true parked read has a wake-up
mc11_one_merge aeg_pipe SNOOPING=true,TRACKERS=1,ONE_MERGE=true misses a holder
mc3_home_write aeg_msg CONFIG=2,READS=2,PROGRESS=false,HOME_WRITES_DIRTY=false stale|last write|granted M
mc17_snpinv_fill aeg_msg CONFIG=2,READS=2,PROGRESS=false,CLEAR_AFTER_FILL=false presence bit is backed
mc5_init aeg_msg CONFIG=4,READS=1,PEER_ANSWERS_INIT=false join again
msg_memory aeg_msg CONFIG=6,READS=1,MEMORY_PORT=true,PROGRESS=true -
mc12_early_kept aeg_msg CONFIG=6,READS=1,MEMORY_PORT=true,PROGRESS=false,DISCARD_EARLY_READ=false stale|last write
mc13_same_tag aeg_msg CONFIG=6,READS=1,MEMORY_PORT=true,PROGRESS=false,REREAD_AFTER_ANSWER=false stale|last write
mc14_write_ack aeg_msg CONFIG=6,READS=1,MEMORY_PORT=true,PROGRESS=false,RELEASE_AFTER_WRITE_ACK=false stale|last write
pipe_reserve aeg_pipe SNOOPING=false,EVICTING=false,RESERVING=true,TRACKERS=3,LINES=2,REGIONS=2,WAYS=1,PROGRESS=false -
mc15_rsv_p1 aeg_pipe SNOOPING=false,EVICTING=false,RESERVING=true,TRACKERS=3,LINES=2,REGIONS=2,WAYS=1,PROGRESS=false,RSV_CHECK_IN_P1=true only the holder pins
mc16_rsv_wake aeg_pipe SNOOPING=false,EVICTING=false,RESERVING=true,TRACKERS=3,LINES=2,REGIONS=2,WAYS=1,PROGRESS=false,NO_RSV_WAKE=true parked read has a wake-up"
[ "${MODEL_COUNTEREXAMPLES:-1}" = 1 ] || runs=$(echo "$runs" | grep -v '^mc')

status=0
names=""
while read -r name model settings expect; do
  if [ $# -gt 0 ]; then
    case " $* " in *" $name "*) ;; *) continue ;; esac
  fi
  rm -f "$build/$name.result"
  names="$names $name"
  source=$(variant "$name" "$model" "$settings") || { status=1; continue; }
  check "$name" "$source" "$expect"
  cat "$build/$name.result"
done <<EOF
$runs
EOF

echo "summary:"
for name in $names; do
  if [ -f "$build/$name.result" ]; then
    cat "$build/$name.result"
    grep -q -E ': (pass|counterexample found),' "$build/$name.result" || status=1
  else
    echo "$name: FAIL, no result"
    status=1
  fi
done
[ -n "$names" ] || { echo "model: FAIL, no run selected"; status=1; }

exit $status
