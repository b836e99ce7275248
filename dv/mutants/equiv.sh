#!/usr/bin/env bash
# usage: equiv.sh [ID...]
set -uo pipefail
# table fields hold wildcards for module and net names, never for files
set -f
root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/mutants.tsv
proofs=${PROOFS:-$root/dv/mutants/equiv.tsv}
work=${BUILD:-$root/build}/equiv
mkdir -p "$work"
ids=${*:-$(tail -n +2 "$proofs" | cut -f1)}

prove() {
  local id=$1
  local row top boxed unmatched grouped unit file line old new
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
  IFS=$'\t' read -r _ unit file line _ old new _ _ <<< "$row"
  IFS=$'\t' read -r _ top boxed unmatched grouped < <(awk -F'\t' -v id="$id" '$1 == id' "$proofs")
  if [ -z "$row" ] || [ -z "$top" ]; then echo "ERROR  m$id: no row"; return 1; fi

  local dir=$work/m$id
  rm -rf "$dir"
  mkdir -p "$dir/gold" "$dir/gate"
  cp -r "$root/rtl" "$dir/gold/"
  cp -r "$root/rtl" "$dir/gate/"

  # the mutant line, found by its text nearest to the recorded number
  local at
  at=$(awk -v t="$old" -v n="$line" '$0 == t { d = FNR - n; if (d < 0) d = -d; if (best == "" || d < bd) { best = FNR; bd = d } } END { print best }' "$dir/gate/$file")
  if [ -z "$at" ]; then echo "GONE   m$id $file:$line"; return 1; fi
  NEW="$new" awk -v n="$at" 'FNR == n { print ENVIRON["NEW"]; next } { print }' "$dir/gate/$file" > "$dir/gate/$file.tmp"
  mv "$dir/gate/$file.tmp" "$dir/gate/$file"

  # black boxes by module name, wildcards expanded over the sources
  local files modules boxes="" m pattern
  files=$(cat "$root/rtl/macros.f" "$root/rtl/aeg.f")
  modules=$(cd "$root" && sed -n 's/^module \([a-z0-9_]*\).*/\1/p' $files)
  for pattern in $boxed; do
    for m in $modules; do
      # shellcheck disable=SC2053
      [[ $m == $pattern && $m != "$top" ]] && boxes+=" --blackboxed-module $m"
    done
  done

  # nets compared only through the logic that reads them
  local nomatch=""
  for pattern in $unmatched; do
    [ "$pattern" = - ] && continue
    nomatch+="gold-nomatch $pattern\\ngate-nomatch $pattern\\n"
  done

  # wide buses that only carry wiring, proved as one partition each
  local group=""
  for pattern in $grouped; do
    [ "$pattern" = - ] && continue
    group+="group $pattern\\n"
  done

  sed -e "s#@TOP@#$top#g" -e "s#@BOXES@#$boxes#g" -e "s#@NOMATCH@#$nomatch#" -e "s#@GROUP@#$group#" \
      -e "s#@FILES_GOLD@#$(echo $files | sed 's#\(^\| \)# gold/#g')#" \
      -e "s#@FILES_GATE@#$(echo $files | sed 's#\(^\| \)# gate/#g')#" \
      "$root/dv/mutants/equiv.eqy" > "$dir/m$id.eqy"
  (cd "$dir" && timeout "${EQUIV_TIMEOUT:-3600}" eqy -f -j "${JOBS:-2}" "m$id.eqy" > eqy.log 2>&1)
  local rc=$?
  if [ $rc -eq 0 ] && grep -q "Successfully proved designs equivalent" "$dir/eqy.log"; then
    echo "PROVED m$id $unit $file:$at ($top)"
  elif [ $rc -eq 124 ]; then
    echo "TIMEOUT m$id $unit $file:$at ($top)"
  else
    echo "FAILED m$id $unit $file:$at ($top), see $dir/eqy.log"
  fi
}

for id in $ids; do prove "$id"; done | tee "$work/results.txt"
proved=$(grep -c '^PROVED' "$work/results.txt")
other=$(grep -vc '^PROVED' "$work/results.txt")
echo "$proved passed, $other failed"
[ "$other" -eq 0 ] && [ "$proved" -gt 0 ]
