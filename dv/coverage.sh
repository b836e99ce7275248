#!/usr/bin/env bash
# usage: coverage.sh [LIST]
# LIST rows as in run_tests.sh; JOBS and VERILATOR_JOBS default to the cores of the machine
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
list=$(realpath "${1:-$root/dv/tests/tests.txt}")
out=$(realpath -m "${BUILD:-$root/build}")/coverage
cores=$(nproc)
export COVERAGE=1 BUILD=${BUILD:-$root/build}
export JOBS=${JOBS:-$cores} TEST_TIMEOUT=${TEST_TIMEOUT:-1800}
compile_jobs=${VERILATOR_JOBS:-$cores}
start=$SECONDS
rm -rf "$out/dat"
mkdir -p "$out/dat"

# every bench of the list at once, the small ones finish while the top level compiles
# the top level takes all compile jobs and the others a quarter each
benches=$(awk '$1 !~ /^#/ && NF { print $1 }' "$list" | sort -u)
for bench in $benches; do
  jobs_here=$(( compile_jobs / 4 > 0 ? compile_jobs / 4 : 1 ))
  [ "$bench" = top ] && jobs_here=$compile_jobs
  VERILATOR_JOBS=$jobs_here "$root/dv/sim_verilator.sh" "$bench" --build 0 \
    > "$out/build.$bench.log" 2>&1 &
done
failed=0
for job in $(jobs -p); do
  wait "$job" || failed=1
done
for bench in $benches; do
  sed -n 's/^build: /'"$bench"' build: /p' "$BUILD/verilator_cov/$bench/build.log" 2>/dev/null | tail -1
done
if [ $failed = 1 ]; then
  tail -30 "$out"/build.*.log
  echo "coverage: a bench did not build"
  exit 1
fi
echo "builds done after $((SECONDS - start)) s"

# tests whose verdict is known to differ under verilator are left out, because such a run
# stops without its verdict line and writes no data; the longest tests start first
awk -F' *[|] *' '$1 == "test" { print $2 "\t" $3 }' "$root/dv/coverage/exclusions.txt" > "$out/verdicts.txt"
awk -v order="$root/dv/coverage/order.txt" -v known="$out/verdicts.txt" '
  BEGIN {
    FS = "\t"
    while ((getline line < known) > 0) { split(line, f, "\t"); reason[f[1]] = f[2] }
    FS = " "
    n = 0
    while ((getline line < order) > 0) { if (line !~ /^#/ && line != "") rank[line] = ++n }
  }
  $1 ~ /^#/ || NF == 0 { next }
  {
    name = $1 "/" $2
    if (name in reason) {
      print "not run under verilator: " name " seed=" $3 ": " reason[name] > "/dev/stderr"
      next
    }
    printf "%04d\t%s\n", (name in rank) ? rank[name] : 1000, $0
  }' "$list" | sort -s -k1,1n | cut -f2- > "$out/tests.txt"
"$root/dv/run_tests.sh" "$root/dv/sim_verilator.sh" "$out/tests.txt" | tee "$out/tests.log"
tests_rc=${PIPESTATUS[0]}
echo "tests done after $((SECONDS - start)) s"

# line, branch and cover-point figures
python3 "$root/dv/coverage/report.py" --root "$root" --out "$out" --list "$out/tests.txt" \
  --exclusions "$root/dv/coverage/exclusions.txt" --doc "$root/doc/verification.rst"
report_rc=$?
echo "coverage: $((SECONDS - start)) s in all"
[ $tests_rc -eq 0 ] || echo "coverage: a test failed under verilator"
[ $tests_rc -eq 0 ] && [ $report_rc -eq 0 ]
