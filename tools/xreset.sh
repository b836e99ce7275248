#!/usr/bin/env bash
# usage: xreset.sh [NETLIST]
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
build=${BUILD:-$root/build}
netlist=${1:-$build/synth/aeg_top.v}
cells=${FLOW_HOME:?FLOW_HOME must name the flow}/platforms/asap7/verilog/stdcell
limit=${XRESET_TIMEOUT_S:-1800}

command -v poppy > /dev/null || { echo "xreset: poppy not found" >&2; exit 1; }
[ -s "$netlist" ] || { echo "xreset: no netlist $netlist, run make synth first" >&2; exit 1; }

out=$build/xreset
rm -rf "$out"
mkdir -p "$out"
python3 "$root/dv/gate/bench.py" xreset "$root" "$out"

models=()
for file in "$cells"/asap7sc7p5t_*_RVT_*.v "$cells"/empty.v; do models+=(-v "$file"); done

# every register and macro starts unknown
cd "$root"
start=$(date +%s)
rc=0
timeout "$limit" poppy sim --cache "$out/cache" -nospecify -f rtl/macros.f "${models[@]}" \
  "$netlist" "$out/tb_xreset.sv" --top tb_xreset > "$out/sim.log" 2>&1 || rc=$?
seconds=$(($(date +%s) - start))
grep -E '^xreset: |^(PASS|FAIL) ' "$out/sim.log" || tail -n 30 "$out/sim.log"

verdict=FAIL
if [ "$rc" -eq 0 ] && grep -q '^PASS xreset ' "$out/sim.log"; then
  verdict=PASS
fi
echo "xreset: $verdict exit=$rc ${seconds}s" | tee "$out/verdict.txt"
[ "$verdict" = PASS ]
