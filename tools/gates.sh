#!/usr/bin/env bash
# usage: gates.sh [NETLIST]
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
build=${BUILD:-$root/build}
netlist=${1:-$build/synth/aeg_top.v}
cells=${FLOW_HOME:?FLOW_HOME must name the flow}/platforms/asap7/verilog/stdcell
test=${GATES_TEST:-random_2s}
seed=${GATES_SEED:-1}
reqs=${GATES_REQS:-200}
limit=${GATES_TIMEOUT_S:-5400}

command -v poppy > /dev/null || { echo "gates: poppy not found" >&2; exit 1; }
[ -s "$netlist" ] || { echo "gates: no netlist $netlist, run make synth first" >&2; exit 1; }

# the compiled image in cache/ is kept between runs
out=$build/gates
mkdir -p "$out"
find "$out" -mindepth 1 -maxdepth 1 ! -name cache -exec rm -rf {} +

# the netlist top gives way to a wrapper of the same name that adds the rtl shadow
sed 's/^module aeg_top\b/module aeg_gate_top/' "$netlist" > "$out/aeg_top_net.v"
grep -q '^module aeg_gate_top\b' "$out/aeg_top_net.v" || { echo "gates: no aeg_top in $netlist" >&2; exit 1; }
python3 "$root/dv/gate/bench.py" shadow "$root" "$out"

# the kit's cell models, read where they lie
models=()
for file in "$cells"/asap7sc7p5t_*_RVT_*.v "$cells"/empty.v; do models+=(-v "$file"); done

# unknown start state: no two-state option, and no specify blocks
cd "$root"
start=$(date +%s)
rc=0
# one thread each for the build and the run, to keep memory down on a shared machine
timeout "$limit" poppy sim --cache "$out/cache" --threads 1 --build-threads 1 -nospecify -Irtl/include \
  -f rtl/macros.f "${models[@]}" "$out/aeg_top_net.v" -f "$out/shadow.f" "$out/aeg_top_gate.sv" \
  -f "$out/tb.f" --top tb_top --seed "$seed" +test="$test" +seed="$seed" +reqs="$reqs" \
  > "$out/sim.log" 2>&1 || rc=$?
seconds=$(($(date +%s) - start))
grep -E '^(PASS|FAIL|COVER) ' "$out/sim.log" || tail -n 30 "$out/sim.log"

verdict=FAIL
if [ "$rc" -eq 0 ] && grep -q "^PASS $test " "$out/sim.log" && ! grep -q '^FAIL ' "$out/sim.log"; then
  verdict=PASS
fi
[ "$rc" -eq 124 ] && echo "gates: stopped after ${limit}s" >&2
echo "gates: $verdict $test seed=$seed reqs=$reqs exit=$rc ${seconds}s" | tee "$out/verdict.txt"
[ "$verdict" = PASS ]
