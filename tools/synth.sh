#!/usr/bin/env bash
# full-size synthesis of aeg_top at the slow corner
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
out=${BUILD:-$root/build}/synth
platform=${FLOW_HOME:?FLOW_HOME must name the flow}/platforms/asap7
threads=${SYNTH_THREADS:-4}

mkdir -p "$out"
rm -f "$out"/summary.txt "$out"/aeg_top.v
export TMPDIR=/tmp

cd "$out"
gatesyn "$root/tools/synth.tcl" "$root" "$out" "$platform" "$threads" \
  > "$out/synth.log" 2>&1 || {
  tail -n 40 "$out/synth.log"
  exit 1
}

# logic depth of each unit's worst path, counting the gates after the start point
awk '
  /^worst path / { unit = $3; depth = 0; next }
  unit != "" && / -> / && !/\/(CLK|clk|rclk) -> / { depth++ }
  unit != "" && /slack \(/ { print unit, depth; unit = "" }
' "$out/synth.log" > "$out/depth.txt"

grep -h "^Note: \[FLOW-04[06]\]" "$out/synth.log" || true
grep -v -e '^aeg_' -e '^unit ' "$out/summary.txt"
{
  echo "unit worst_slack_ps cells area_um2 depth"
  join -a 1 <(grep '^aeg_' "$out/summary.txt" | sort) <(sort "$out/depth.txt")
} | column -t
column -t "$out/unit_tns.txt"
