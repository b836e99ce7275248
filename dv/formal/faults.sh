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

for tool in sby yosys yosys-abc yices-smt2 bitwuzla; do
  command -v "$tool" > /dev/null || { echo "ERROR missing tool $tool"; exit 1; }
done

proofs=$(awk -v f="$filter" '$1 !~ /^#/ && NF == 4 && (f == "" || $1 ~ f) { print $1 }' "$here/proofs.txt")
[ -n "$proofs" ] || { echo "ERROR no proof matches '$filter'"; exit 1; }

mkdir -p "$out"
status=0

# every proof needs a fault
for name in $proofs; do
  if ! awk -v n="$name" '$1 == n { found = 1 } END { exit !found }' "$here/faults.txt"; then
    echo "ERROR $name has no fault"
    status=1
  fi
done

while read -r name file expr; do
  copy=$out/$name
  rm -rf "$copy"
  read -r _ sby task limit < <(awk -v n="$name" '$1 !~ /^#/ && NF == 4 && $1 == n' "$here/proofs.txt")
  if [ -z "${limit:-}" ]; then
    echo "ERROR $name is not a proof"
    status=1
    continue
  fi

  mkdir -p "$copy/dv"
  cp -r "$root/rtl" "$copy/rtl"
  cp -r "$here" "$copy/dv/formal"
  sed -i "$expr" "$copy/$file"
  changed=$(diff "$root/$file" "$copy/$file" | grep -c '^<')
  if [ "$changed" -ne 1 ]; then
    echo "ERROR $name fault changes $changed lines of $file"
    status=1
    continue
  fi

  [ "$task" = - ] && task=
  start=$(date +%s)
  ( cd "$copy/dv/formal" && timeout "$limit" sby -f -d "$copy/run" "$sby" $task ) > "$copy.log" 2>&1
  end=$(date +%s)
  verdict=$(awk 'NR == 1 { print $1 }' "$copy/run/status" 2>/dev/null)
  [ "$(($end - $start))" -ge "$limit" ] && verdict=TIMEOUT
  if [ "${verdict:-}" = FAIL ]; then
    echo "CAUGHT $name $(($end - $start))s $(grep -a -m1 'failed assertion' "$copy.log" | sed 's/.*failed assertion //')"
  else
    echo "MISSED $name ${verdict:-ERROR} $(($end - $start))s"
    status=1
  fi
done < <(awk -v f="$filter" '$1 !~ /^#/ && NF >= 3 && (f == "" || $1 ~ f)' "$here/faults.txt")
exit $status
