#!/usr/bin/env bash
# usage: sim_verilator.sh BENCH TEST SEED [PLUSARGS...], or BENCH --build 0 to build only
set -euo pipefail
bench=$1 test=$2 seed=$3
shift 3
root=$(cd "$(dirname "$0")/.." && pwd)
out=$(realpath -m "${BUILD:-$root/build}")
build=$out/verilator/$bench
read -r _ top _ lists < <(awk -v b="$bench" '$1 == b' "$root/dv/benches.txt")
[ -n "${top:-}" ] || { echo "no bench $bench" >&2; exit 2; }

flags=()
for f in $lists; do flags+=(-f "$root/$f"); done

# line, branch and cover-point counts, in a build of their own
cov=() run=()
if [ -n "${COVERAGE:-}" ]; then
  build=$out/verilator_cov/$bench
  cov=(--coverage-line --coverage-user dv/coverage/coverage.vlt)
  mkdir -p "$out/coverage/dat"
  run=(+verilator+coverage+file+"$out/coverage/dat/$bench.$test.$seed.dat")
fi

# one build per bench, shared by its tests, rebuilt when a source or the command changes
# task inlining is off, because inlined the tests fold into one coroutine of about
# 300,000 lines that the compiler does not finish. IMPURE flags the testbench tasks
# that write module variables, and is waived for that reason.
cmd=(verilator --binary --timing --assert -O2 -fno-inline-funcs -Wno-IMPURE
  --output-groups 0 --output-split-cfuncs 5000
  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"
  --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style
  ${VERILATOR_EXTRA:-} "${cov[@]}" -Irtl/include "${flags[@]}" --top-module "$top"
  -Mdir "$build/obj" -o "$build/sim")
mkdir -p "$build"
exec 9>"$build/.lock"
flock 9
if [ ! -x "$build/sim" ] || [ "$(cat "$build/command" 2>/dev/null)" != "${cmd[*]}" ] ||
   [ -n "$(find "$root/rtl" "$root/dv" -newer "$build/sim" \( -name '*.*v' -o -name '*.svh' -o -name '*.vh' \) -print -quit)" ]; then
  start=$SECONDS
  (cd "$root" && "${cmd[@]}" -j "${VERILATOR_JOBS:-3}") > "$build/build.log" 2>&1 ||
    { tail -30 "$build/build.log"; exit 2; }
  echo "${cmd[*]}" > "$build/command"
  echo "build: $((SECONDS - start)) s" >> "$build/build.log"
fi
flock -u 9
[ "$test" = --build ] && exit 0

exec "$build/sim" +test="$test" +seed="$seed" +verilator+seed+"$seed" +verilator+rand+reset+2 "${run[@]}" "$@"
