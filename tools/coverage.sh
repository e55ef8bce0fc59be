#!/usr/bin/env bash
# Line and branch coverage: every test of the list run under Verilator with coverage on, each
# testbench built once.
# Usage: tools/coverage.sh LIST BUILD_DIR
set -u
tools=$(cd "$(dirname "$0")" && pwd)
source "$tools/testlist.sh"

# BUILD
# Verilates one testbench and compiles it. Files above COVERAGE_BIG_KB (a testbench's initial
# block with every test inlined, one coroutine of several hundred thousand lines) are compiled
# unoptimized, because optimized they take a quarter of an hour; the rest at COVERAGE_OPT.
build_bench() {
  local kind=$1 target=$2 dir=$3 flist top dut scenario seedarg model big start=$SECONDS
  testlist_bench "$kind" "$target" || { echo "coverage: unknown kind $kind"; return 1; }
  rm -rf "$dir"
  verilator --cc --exe --main --timing --assert --coverage-line --coverage-user -Wno-fatal -Wno-lint \
    -Wno-style -j 2 --output-split 20000 --output-groups 16 -F "$flist" --top-module "$top" -Mdir "$dir" >"$dir.log" 2>&1 ||
    { echo "coverage build failed: $kind $target (see $dir.log)"; return 1; }
  big=$(find "$dir" -maxdepth 1 -name '*.cpp' -size +"${COVERAGE_BIG_KB:-8192}"k -printf '%f\n' | sed 's/\.cpp$/.o/')
  # Such a file also leaves out the precompiled header, which holds the other level's flags
  for object in $big; do
    printf '%s: override OPT_FAST = -O0\n%s: override VK_PCH_I_FAST =\n' "$object" "$object"
  done >"$dir/unoptimized.mk"
  local parallel=-j${COVERAGE_BUILD_JOBS:-2}
  [[ "${MAKEFLAGS:-}" == *jobserver* ]] && parallel=""
  make -C "$dir" -f "V$top.mk" -f unoptimized.mk $parallel OPT_FAST="${COVERAGE_OPT:--O1}" OPT_SLOW=-O0 \
    OPT_GLOBAL=-O1 >>"$dir.log" 2>&1 || { echo "coverage build failed: $kind $target (see $dir.log)"; return 1; }
  printf 'built  %-32s %4ds\n' "$kind $target" $((SECONDS - start))
}

# RUN
run_test() {
  local name=$1 kind=$2 target=$3 seed=$4 known=$5 dir=$6
  shift 6
  local flist top dut scenario seedarg model args="" start=$SECONDS rc took
  testlist_bench "$kind" "$target" || { echo "ran $name 0s rc=unknown kind $kind"; return; }
  if [ "$scenario" = 1 ]; then
    args="+TEST=$target"
    # Long tests are cut down. A list line that needs its full size to reach its case gives its
    # own +SCALE, which comes first on the command line and so wins.
    case "$target" in perf_*) ;; *) args="$args +SCALE=${COVERAGE_SCALE:-30}" ;; esac
  fi
  [ "$seedarg" = 1 ] && args="$args +SEED=$seed"
  timeout "${COVERAGE_TIMEOUT:-1200}" "$dir/V$top" +verilator+quiet +verilator+seed+"$seed" \
    +verilator+coverage+file+"$out/data/$name.dat" "$@" $args >"$out/$name.log" 2>&1
  rc=$?
  took=$((SECONDS - start))
  if [ "$known" = known ]; then echo "ran $name ${took}s rc=$rc known"; else echo "ran $name ${took}s rc=$rc"; fi
}

# One testbench: built when missing or older than a source that Verilator read, its file list or
# this script, then its tests, each a rule of its own make file
bench_tests() {
  local kind=$1 target=$2 dir=$3 flist top dut scenario seedarg model source
  testlist_bench "$kind" "$target" || { echo "coverage: unknown kind $kind"; return 1; }
  local fresh=1
  [ -x "$dir/V$top" ] || fresh=0
  for source in "$flist" "$tools/coverage.sh" $(sed -n 's/^[^:]*://p' "$dir/V${top}__ver.d" 2>/dev/null |
                  tr ' ' '\n' | grep -E '\.(sv|svh|v|vh)$'); do
    [ "$fresh" = 1 ] && [ "$source" -nt "$dir/V$top" ] && fresh=0
  done
  if [ "$fresh" = 0 ]; then build_bench "$kind" "$target" "$dir" || return 1; fi
  make -k --no-print-directory -f "$dir.mk" all
}

case "${1:-}" in
  --bench) out=$5; bench_tests "$2" "$3" "$4"; exit ;;
  --run) out=$2; shift 2; run_test "$@"; exit ;;
esac

list=$1
out=$2
jobs=${REGRESS_JOBS:-$(nproc)}
rm -rf "$out/data" "$out/runs"
mkdir -p "$out/data" "$out/runs"
status=0

testlist_entries "$list" >"$out/tests.txt" || exit 1

# PLAN
# One make rule a testbench, which builds it and then runs its tests from a make file of its own,
# so a test starts as soon as its testbench is built. A single make file with a rule a test would
# start every build before the first test. Scenario benches come first, being the longest. The
# model self-tests exercise no RTL and are left out.
while read -r name kind target seed known extra; do
  testlist_bench "$kind" "$target" || { echo "coverage: unknown kind $kind"; exit 1; }
  [ "$model" = 1 ] && continue
  if [ "$scenario" = 1 ]; then bench=$kind; rank=0; else bench=unit_$target; rank=1; fi
  echo "$rank $bench $kind $target $top $name $seed $known $extra"
done <"$out/tests.txt" | sort -s -k1,1n >"$out/plan.txt"

awk '!seen[$2]++ {print $2, $3, $4}' "$out/plan.txt" >"$out/benches.txt"
while read -r bench kind target; do
  awk -v bench="$bench" -v out="$out" -v tools="$tools" '
    $2 == bench { runs = runs " " out "/runs/" $6
      extra = ""; for (i = 9; i <= NF; i++) extra = extra " " $i
      rules = rules sprintf("%s/runs/%s:\n\t@%s/coverage.sh --run %s %s %s %s %s %s %s/build_%s%s | tee %s/runs/%s\n",
        out, $6, tools, out, $6, $3, $4, $7, $8, out, $2, extra, out, $6) }
    END { printf "all:%s\n%s", runs, rules }' "$out/plan.txt" >"$out/build_$bench.mk"
done <"$out/benches.txt"
{
  echo "all:$(awk '{printf " bench-%s", $1}' "$out/benches.txt")"
  awk -v out="$out" -v tools="$tools" '{
    printf "bench-%s:\n\t+@%s/coverage.sh --bench %s %s %s/build_%s %s\n", $1, tools, $2, $3, out, $1, out }' \
    "$out/benches.txt"
} >"$out/coverage.mk"

# A jobserver from an enclosing make is shared; otherwise this run has its own
if [[ "${MAKEFLAGS:-}" == *jobserver* ]]; then
  make -k --no-print-directory -f "$out/coverage.mk" all
else
  make -k --no-print-directory -j "$jobs" -f "$out/coverage.mk" all
fi

# RESULTS
awk '{print $6}' "$out/plan.txt" | while read -r name; do
  if [ -s "$out/runs/$name" ]; then cat "$out/runs/$name"; else echo "ran $name 0s rc=not run"; fi
done >"$out/runs.txt"

# A test that fails under coverage is a failure too, unless the list marks it as a known failure
if grep -v ' rc=0$' "$out/runs.txt" | grep -v ' known$' | grep -q .; then
  echo "coverage: some tests failed under coverage:"
  grep -v ' rc=0$' "$out/runs.txt" | grep -v ' known$'
  status=1
fi
if grep -v ' rc=0 known$' "$out/runs.txt" | grep -q ' known$'; then
  echo "coverage: known failures (listed in the README):"
  grep -v ' rc=0 known$' "$out/runs.txt" | grep ' known$'
fi

if [ "${COVERAGE_REPORT:-on}" = off ]; then
  echo "coverage: report left out (COVERAGE_REPORT=off), $(grep -c ' rc=0' "$out/runs.txt") of $(wc -l <"$out/runs.txt") runs passed"
  exit $status
fi
python3 dv/coverage/report.py --exclusions dv/coverage/exclusions.txt --missed "$out/missed.txt" \
  --list "$list" "$out"/data/*.dat || status=1
exit $status
