#!/usr/bin/env bash
# place and route of single units under the flow in $FLOW_HOME: gatesyn synthesizes each unit
# from the flow's own variables, and laypnr runs the flow's steps on that netlist
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
out=${BUILD:-$root/build}/pnr
units=${UNITS:-aeg_cfg aeg_rse aeg_snp aeg_biv}
cores=${NUM_CORES:-2}
: "${FLOW_HOME:?FLOW_HOME must name the flow}"
export TMPDIR=/tmp

status=0
for unit in $units; do
  work=$out/$unit
  rm -rf "$work"
  mkdir -p "$work/synth"
  flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/pnr/config.mk"
    DESIGN_NAME="$unit" WORK_HOME="$work" NUM_CORES="$cores"
    OPENROAD_EXE="$(command -v laypnr)")

  # synthesis of the unit alone, with the flow's variables
  "${flow[@]}" vars > "$work/synth/vars.log" 2>&1
  vars=$(find "$work/objects" -name vars.sh | head -n 1)
  (
    set +u
    # shellcheck disable=SC1090
    source "$vars"
    export SYNTH_GATESYN_TCL=$root/tools/pnr_synth.tcl
    export NUM_CORES=$cores
    cd "$work/synth"
    gatesyn --orfs -o "$work/synth/$unit.v"
  ) > "$work/synth/synth.log" 2>&1 || {
    tail -n 30 "$work/synth/synth.log"
    status=1
    continue
  }
  grep -h "^Note: \[FLOW-04[06]\]" "$work/synth/synth.log" || true

  # floorplan to final report on that netlist
  "${flow[@]}" SYNTH_NETLIST_FILES="$work/synth/$unit.v" > "$work/flow.log" 2>&1 || {
    tail -n 30 "$work/flow.log"
    status=1
    continue
  }
done

python3 "$root/syn/pnr/report.py" "$out" $units || status=1
exit $status
