#!/usr/bin/env bash
# full-size synthesis of aeg_top at the slow corner, one run for each seed
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
out=${BUILD:-$root/build}/synth
platform=${FLOW_HOME:?FLOW_HOME must name the flow}/platforms/asap7
threads=${SYNTH_THREADS:-2}
seeds=${SYNTH_SEEDS:-0 1 2}
jobs=${SYNTH_JOBS:-1}

rm -rf "$out"
mkdir -p "$out"
export TMPDIR=/tmp

# one run for each seed, SYNTH_JOBS of them at a time
run_seed() {
  local seed=$1 run=$out/seed_$1
  mkdir -p "$run"
  (cd "$run" && gatesyn "$root/tools/synth.tcl" "$root" "$run" "$platform" "$threads" "$seed" \
    > "$run/synth.log" 2>&1) || {
    tail -n 40 "$run/synth.log"
    return 1
  }

  # logic depth of each unit's worst path, counting the gates after the start point
  awk '
    /^worst path / { unit = $3; depth = 0; next }
    unit != "" && / -> / && !/\/(CLK|clk|rclk) -> / { depth++ }
    unit != "" && /slack \(/ { print unit, depth; unit = "" }
  ' "$run/synth.log" > "$run/depth.txt"
}
export -f run_seed
export root out platform threads
printf '%s\n' $seeds | xargs -P "$jobs" -I {} bash -c 'run_seed {}' || exit 1

# the log's own layout estimate of the whole design (FLOW-040) beside the pre-repair figures;
# a run without that note, or with a note that does not parse, fails like a negative estimate
estimate_failed=0
for seed in $seeds; do
  run=$out/seed_$seed
  echo "seed $seed"
  grep -h "^Note: \[FLOW-04[06]\]" "$run/synth.log" || true
  estimate=$(grep -h "^Note: \[FLOW-040\]" "$run/synth.log" | sed -n -E \
    -e 's/.* is met with (-?[0-9.]+) ps to spare.*/\1/p' \
    -e 's/.* (is )?missed by (-?[0-9.]+) ps.*/-\2/p' | head -n 1)
  if [ -z "$estimate" ]; then
    echo "layout_estimate_ps missing or unparsed"
    estimate_failed=1
  else
    echo "layout_estimate_ps $estimate"
    awk -v slack="$estimate" 'BEGIN { exit !(slack + 0 < 0) }' && estimate_failed=1
  fi
  echo "$estimate" > "$run/estimate.txt"
  grep -v -e '^aeg_' -e '^unit ' "$run/summary.txt"
  {
    echo "unit worst_slack_ps cells area_um2 depth"
    join -a 1 <(grep '^aeg_' "$run/summary.txt" | sort) <(sort "$run/depth.txt")
  } | column -t
  echo
done

# worst and best of the runs, by unit
for seed in $seeds; do
  awk -v seed="$seed" '$1 == "wns_ps" { print "design", $2, seed } $1 ~ /^aeg_/ { print $1, $2, seed }' \
    "$out/seed_$seed/summary.txt"
done | awk '
  !($1 in worst) { order[++n] = $1; worst[$1] = $2; best[$1] = $2; at[$1] = $3; next }
  $2 + 0 < worst[$1] + 0 { worst[$1] = $2; at[$1] = $3 }
  $2 + 0 > best[$1] + 0 { best[$1] = $2 }
  END {
    print "unit worst_slack_ps seed best_slack_ps spread_ps"
    for (i = 1; i <= n; i++) {
      u = order[i]
      printf "%s %.1f %s %.1f %.1f\n", u, worst[u], at[u], best[u], best[u] - worst[u]
    }
  }' > "$out/summary.txt"
echo "seeds $seeds"
column -t "$out/summary.txt"
for seed in $seeds; do
  echo "seed $seed layout_estimate_ps $(cat "$out/seed_$seed/estimate.txt")"
done
if [ "$estimate_failed" -ne 0 ]; then
  echo "synth: the layout estimate of the full design is negative or missing" >&2
  exit 1
fi
