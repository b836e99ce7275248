#!/usr/bin/env bash
# usage: sim_verilator.sh BENCH TEST SEED [PLUSARGS...]
set -euo pipefail
bench=$1 test=$2 seed=$3
shift 3
root=$(cd "$(dirname "$0")/.." && pwd)
build=$(realpath -m "${BUILD:-$root/build}")/verilator/$bench
read -r _ top _ lists < <(awk -v b="$bench" '$1 == b' "$root/dv/benches.txt")
[ -n "${top:-}" ] || { echo "no bench $bench" >&2; exit 2; }

flags=()
for f in $lists; do flags+=(-f "$root/$f"); done

# one build per bench, shared by its tests
mkdir -p "$build"
exec 9>"$build/.lock"
flock 9
if [ ! -x "$build/sim" ] || [ -n "$(find "$root/rtl" "$root/dv" -newer "$build/sim" -name '*.*v' -print -quit)" ]; then
  (cd "$root" && verilator --binary --timing --assert -O2 -j "${VERILATOR_JOBS:-4}" \
    --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
    ${VERILATOR_EXTRA:-} -Irtl/include "${flags[@]}" --top-module "$top" \
    -Mdir "$build/obj" -o "$build/sim") > "$build/build.log" 2>&1 ||
    { tail -30 "$build/build.log"; exit 2; }
fi
flock -u 9

exec "$build/sim" +test="$test" +seed="$seed" +verilator+seed+"$seed" +verilator+rand+reset+2 "$@"
