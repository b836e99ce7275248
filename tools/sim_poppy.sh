#!/usr/bin/env bash
# usage: sim_poppy.sh BENCH TEST SEED [PLUSARGS...]
set -euo pipefail
bench=$1 test=$2 seed=$3
shift 3
root=$(cd "$(dirname "$0")/.." && pwd)
cache=${BUILD:-$root/build}/poppy/cache
read -r _ top lists < <(awk -v b="$bench" '$1 == b' "$root/dv/benches.txt")
[ -n "${top:-}" ] || { echo "no bench $bench" >&2; exit 2; }

flags=()
for f in $lists; do flags+=(-f "$f"); done
mkdir -p "$cache"
cd "$root"
exec poppy sim --cache "$cache" -Irtl/include "${flags[@]}" --top "$top" --seed "$seed" \
  +test="$test" +seed="$seed" "$@"
