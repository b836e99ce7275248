#!/usr/bin/env bash
# synthesis lint of the shipped design: no latch, loop, undriven or multiply driven net
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
ours=()
while read -r f; do ours+=(--ours "$f"); done < rtl/macros.f

log=$(mktemp)
trap 'rm -f "$log"' EXIT
rc=0
gatesyn lint --top aeg_top --rules chip --no-latches "${ours[@]}" -Irtl/include -f rtl/aeg.f \
  > "$log" 2>&1 || rc=$?
cat "$log"
[ "$rc" -eq 0 ] || exit "$rc"

# gatesyn lint passes a read past the end of an array (SV-276) as a warning, but simulation
# then gives x where the netlist gives any value, and the equivalence check fails
if grep -q '^Warning: \[SV-276\]' "$log"; then
  echo "elab: $(grep -c '^Warning: \[SV-276\]' "$log") read(s) past the end of an array (SV-276)" >&2
  exit 1
fi
