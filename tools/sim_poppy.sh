#!/usr/bin/env bash
# usage: sim_poppy.sh BENCH TEST SEED [PLUSARGS...]
set -euo pipefail
bench=$1 test=$2 seed=$3
shift 3
root=$(cd "$(dirname "$0")/.." && pwd)
cache=${BUILD:-$root/build}/poppy/cache
read -r _ top dut lists < <(awk -v b="$bench" '$1 == b' "$root/dv/benches.txt")
[ -n "${top:-}" ] || { echo "no bench $bench" >&2; exit 2; }

flags=()
for f in $lists; do flags+=(-f "$f"); done
mkdir -p "$cache"
cd "$root"
# the design starts from a random two-state value drawn from the seed
exec poppy sim --cache "$cache" -Irtl/include "${flags[@]}" --top "$top" --seed "$seed" \
  --two-state=random:"$seed" --two-state-module "$dut" +test="$test" +seed="$seed" "$@"
