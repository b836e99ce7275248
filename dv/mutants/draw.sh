#!/usr/bin/env bash
# usage: draw.sh COUNT SEED >> mutants.tsv
# draws RTL lines with shuf, half of them control lines, and picks a fault
# for each from the operator list below
set -euo pipefail
count=$1 seed=$2
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"

# operator list, tried in order from a per-row offset
ops=('==::!=' '!=::==' '&&::||' '||::&&' ' & :: | ' ' | :: & ' '+ 1::- 1' '- 1::+ 1' "1'b1::1'b0" "1'b0::1'b1" ' < :: <= ' ' > :: >= ' '(!::(' ' ~:: ' '? ::? ~')

candidates() {
  for f in rtl/{rqt,rfa,rse,hom,snp,biv,lnk,cfg}/*.v; do
    awk -v f="$f" '
      /^[[:space:]]*\/\// { next }
      /(localparam|parameter|input|output|wire[[:space:]]|reg[[:space:]]|`include|module|endmodule|rst_n|for \()/ { next }
      /(==|!=|&&|\|\||[^&]& |[^|]\| |\+ 1|- 1|1'"'"'b[01]| < | > |\(!| ~|\? )/ { print f "\t" FNR }
    ' "$f"
  done
}

is_control() {
  grep -qE "(valid|ready|state|busy|grant|retry|wake|pin|credit|full|empty|if \(|case|\? )" <<< "$1"
}

randsrc() { openssl enc -aes-256-ctr -pass pass:"$seed" -nosalt < /dev/zero 2> /dev/null; }

mapfile -t rows < <(candidates | shuf --random-source=<(randsrc))
control=0 data=0 half=$((count / 2)) row=0
for entry in "${rows[@]}"; do
  [ $((control + data)) -ge "$count" ] && break
  file=${entry%%$'\t'*} line=${entry##*$'\t'}
  text=$(sed -n "${line}p" "$file")
  if is_control "$text"; then kind=control; [ $control -ge $half ] && continue
  else kind=data; [ $data -ge $((count - half)) ] && continue; fi
  new=""
  for ((k = 0; k < ${#ops[@]}; k++)); do
    op=${ops[$(((row + k) % ${#ops[@]}))]}
    from=${op%%::*} to=${op#*::}
    if [[ "$text" == *"$from"* ]]; then new=${text/"$from"/"$to"}; break; fi
  done
  [ -n "$new" ] || continue
  row=$((row + 1))
  [ $kind = control ] && control=$((control + 1)) || data=$((data + 1))
  unit=$(basename "$(dirname "$file")")
  printf '%s\t%s\t%s\t%s\t%s\t%s\n' "$unit" "$file" "$line" "$kind" "$text" "$new"
done
