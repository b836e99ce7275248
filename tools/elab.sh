#!/usr/bin/env bash
# synthesis lint of the shipped design: no latch, loop, undriven or multiply driven net
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
ours=()
while read -r f; do ours+=(--ours "$f"); done < rtl/macros.f
exec gatesyn lint --top aeg_top --rules chip --no-latches "${ours[@]}" -Irtl/include -f rtl/aeg.f
