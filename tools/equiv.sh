#!/usr/bin/env bash
# usage: equiv.sh NETLIST UNIT [STAGES]
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
netlist=${1:?netlist}
unit=${2:?unit name, such as aeg_cfg}
stages=${3:-}
build=${BUILD:-$root/build}
platform=${FLOW_HOME:?FLOW_HOME must name the flow}/platforms/asap7
budget=${EQUIV_BUDGET_S:-3600}
threads=${EQUIV_THREADS:-2}

for tool in gatesyn eqcheck; do
  command -v "$tool" > /dev/null || { echo "equiv: $tool not found" >&2; exit 1; }
done
[ -s "$netlist" ] || { echo "equiv: no netlist $netlist" >&2; exit 1; }
netlist=$(readlink -f "$netlist")

# the checker takes no path through a symbolic link and no input in its own folder
work=$(readlink -m "$build/equiv/$unit")
rm -rf "$work"
mkdir -p "$work/in"
cd "$work"

lib_dir=$platform/lib/NLDM
libs=()
for group in AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz; do
  libs+=("$lib_dir/asap7sc7p5t_$group")
done
macros=()
for macro in fakeram7_256x256 fakeregfile_128x64 fakeregfile_64x64; do
  macros+=("$lib_dir/$macro.lib")
done

# reference from the rtl
sources=()
while read -r file; do
  case $file in '' | '#'* | '//'*) continue ;; esac
  sources+=("$root/$file")
done < "$root/rtl/aeg.f"
lib_args=()
for lib in "${macros[@]}"; do lib_args+=(--lib "$lib"); done
reference() {
  gatesyn ref --top "$unit" -I"$root/rtl/include" "${lib_args[@]}" "$@" -o in/ref.v \
    --findings in/ref.findings "${sources[@]}" > ref.log 2>&1 || {
    cat ref.log
    echo "equiv: $unit: no reference" >&2
    exit 1
  }
  if grep -q '^stop ' in/ref.findings; then
    grep '^stop ' in/ref.findings
    echo "equiv: $unit: no reference" >&2
    exit 1
  fi
}
reference

# the unit's own module of the netlist, with the ports that synthesis added or dropped resolved
cut=0
python3 "$root/syn/unit_netlist.py" "$netlist" "$unit" in/net.v in/ref.v > ports.log 2>&1 || cut=$?
cat ports.log
[ "$cut" -eq 0 ] || { echo "equiv: $unit: not separable from the netlist" >&2; exit 1; }

# outputs that synthesis dropped, because nothing reads them or the top drives their constant
if [ -s in/net.v.removed ]; then
  removed=()
  while read -r bit; do removed+=(--remove-port "$bit"); done < in/net.v.removed
  mv in/net.v.removed removed_ports.txt
  reference "${removed[@]}"
fi
rm -f in/net.v.removed

# x in the rtl lets the netlist take any value there, as synthesis may
golden_x=free
if grep -q -E '^(x|undriven|full_case|parallel_case) ' in/ref.findings; then
  golden_x=dont_care
  grep -E '^(x|undriven|full_case|parallel_case|z) ' in/ref.findings > x_findings.txt
fi

quote() {
  local out="" item
  for item in "$@"; do out+="${out:+, }'$item'"; done
  echo "[$out]"
}

{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/net.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$unit'"
  echo "verilog_design2_top: '$unit'"
  echo "liberty_files: $(quote "${libs[@]}" "${macros[@]}")"
  echo "mode: replace"
  echo "golden_x: $golden_x"
  echo "coarse_cells: true"
  # aeg_rse holds no registers and has no clock
  if grep -q -E '^\s*input\s+clk\s*;' in/ref.v; then
    echo "clock: ['clk']"
  fi
  echo "budget_wall_s: $budget"
  echo "threads: $threads"
  echo "report_json: 'report.json'"
  echo "log_file: 'eqcheck.log'"
  if [ -n "$stages" ]; then
    cp -r "$stages" in/stages
    echo "hints: ['in/stages']"
  fi
} > job.yaml

# only exit 0 is a proof, and no answer within the budget is a failure
start=$(date +%s)
rc=0
timeout $((budget + 300)) eqcheck --config job.yaml > run.log 2>&1 || rc=$?
seconds=$(($(date +%s) - start))
tail -n 20 run.log
case $rc in
  0) verdict=equivalent ;;
  1) verdict="not equivalent" ;;
  2) verdict="no answer" ;;
  3) verdict="netlist refused" ;;
  4) verdict="job or reference refused" ;;
  124) verdict="timed out" ;;
  *) verdict="did not run (exit $rc)" ;;
esac
echo "$unit $verdict ${seconds}s golden_x=$golden_x" | tee verdict.txt
[ "$rc" -eq 0 ]
