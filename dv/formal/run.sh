#!/usr/bin/env bash
# usage: run.sh [FILTER]
set -uo pipefail
here=$(cd "$(dirname "$0")" && pwd)
out=${BUILD:-$here/../../build}/formal
filter=${1:-}
jobs=${FORMAL_JOBS:-$(nproc)}

# abc can stall on a long TMPDIR or an unset TERM
export TMPDIR=/tmp
export TERM=${TERM:-xterm}
[ "$TERM" = dumb ] && export TERM=xterm

for tool in sby yosys yosys-abc yices-smt2 bitwuzla; do
  command -v "$tool" > /dev/null || { echo "FAIL missing tool $tool"; exit 1; }
done

mkdir -p "$out"
list=$(awk -v f="$filter" '$1 !~ /^#/ && NF == 4 && (f == "" || $1 ~ f)' "$here/proofs.txt")
[ -n "$list" ] || { echo "FAIL no proof matches '$filter'"; exit 1; }

prove() {
  local name=$1 file=$2 task=$3 limit=$4
  local dir=$out/$name start end verdict
  [ "$task" = - ] && task=
  start=$(date +%s)
  ( cd "$here" && timeout "$limit" sby -f -d "$dir" "$file" $task ) > "$out/$name.log" 2>&1
  end=$(date +%s)
  verdict=$(awk 'NR == 1 { print $1 }' "$dir/status" 2>/dev/null)
  if [ "$(($end - $start))" -ge "$limit" ]; then
    verdict=TIMEOUT
  fi
  echo "${verdict:-ERROR} $name $(($end - $start))s"
}
export -f prove
export here out

start=$(date +%s)
echo "$list" | xargs -P "$jobs" -L 1 bash -c 'prove "$@"' _ | tee "$out/summary.txt"
end=$(date +%s)

total=$(wc -l < "$out/summary.txt")
passed=$(grep -c '^PASS ' "$out/summary.txt")
echo "formal: $passed of $total proofs passed in $(($end - $start))s"
[ "$passed" -eq "$total" ]
