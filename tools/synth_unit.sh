#!/usr/bin/env bash
# usage: synth_unit.sh UNIT
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
unit=${1:?unit name, such as aeg_cfg}
out=${BUILD:-$root/build}/synth_unit/$unit
platform=${FLOW_HOME:?FLOW_HOME must name the flow}/platforms/asap7
threads=${SYNTH_THREADS:-2}

rm -rf "$out"
mkdir -p "$out"
export TMPDIR=/tmp

# the same cells and rules as the full-size run, and the stages that guide the equivalence checker
lib_dir=$platform/lib/NLDM
libs=()
for group in AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz \
  fakeram7_256x256.lib fakeregfile_128x64.lib fakeregfile_64x64.lib; do
  case $group in fake*) libs+=(--lib "$lib_dir/$group") ;; *) libs+=(--lib "$lib_dir/asap7sc7p5t_$group") ;; esac
done
sources=()
while read -r file; do
  case $file in '' | '#'* | '//'*) continue ;; esac
  sources+=("$root/$file")
done < "$root/rtl/aeg.f"

cd "$out"
gatesyn --top "$unit" "${libs[@]}" --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' \
  --dont-use 'SDF*' --dont-use 'ICG*' --tie-cells TIELOx1_ASAP7_75t_R L TIEHIx1_ASAP7_75t_R H \
  --same-polarity --reset rst_n --period 1667 --threads "$threads" --stages "$out/stages" \
  -I"$root/rtl/include" -o "$out/$unit.v" "${sources[@]}" > "$out/synth.log" 2>&1 || {
  tail -n 40 "$out/synth.log"
  exit 1
}
grep -h '^Note: \[FLOW-040\]' "$out/synth.log" || true
