#!/usr/bin/env bash
# usage: faults.sh [FILTER]
# each fault goes into a copy of the design, and its proof must fail there
set -uo pipefail
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
out=${BUILD:-$root/build}/formal/faults
filter=${1:-}
export TMPDIR=/tmp
export TERM=${TERM:-xterm}
[ "$TERM" = dumb ] && export TERM=xterm

mkdir -p "$out"
status=0
while read -r name file expr; do
  copy=$out/$name
  rm -rf "$copy"
  mkdir -p "$copy/dv"
  cp -r "$root/rtl" "$copy/rtl"
  cp -r "$here" "$copy/dv/formal"
  sed -i "$expr" "$copy/$file"
  if cmp -s "$root/$file" "$copy/$file"; then
    echo "ERROR $name fault not applied"
    status=1
    continue
  fi
  read -r _ sby task limit < <(awk -v n="$name" '$1 == n' "$here/proofs.txt")
  [ "$task" = - ] && task=
  start=$(date +%s)
  ( cd "$copy/dv/formal" && timeout "$limit" sby -f -d "$copy/run" "$sby" $task ) > "$copy.log" 2>&1
  end=$(date +%s)
  verdict=$(awk 'NR == 1 { print $1 }' "$copy/run/status" 2>/dev/null)
  if [ "${verdict:-}" = FAIL ]; then
    echo "CAUGHT $name $(($end - $start))s $(grep -a -m1 'failed assertion' "$copy.log" | sed 's/.*failed assertion //')"
  else
    echo "MISSED $name ${verdict:-ERROR} $(($end - $start))s"
    status=1
  fi
done < <(awk -v f="$filter" '$1 !~ /^#/ && NF >= 3 && (f == "" || $1 ~ f)' "$here/faults.txt")
exit $status
