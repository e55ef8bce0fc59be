#!/usr/bin/env bash
# Line and branch coverage: every test of the regression list rebuilt under Verilator with coverage on.
# Usage: tools/coverage.sh LIST BUILD_DIR
set -u
source "$(dirname "$0")/testlist.sh"
list=$1
out=$2
jobs=${REGRESS_JOBS:-$(nproc)}
mkdir -p "$out/data"
status=0

# The model self-tests exercise no RTL, so coverage leaves them out.
build_one() {
  local kind=$1 target=$2 flist top dir="$out/build_unit_$2" opt=-O1
  [ "$kind" = ref ] || [ "$kind" = binref ] || [ "$kind" = texref ] && return 0
  testlist_bench "$kind" "$target" || { echo "coverage: unknown kind $kind"; return 1; }
  if testlist_scenario "$kind"; then
    dir="$out/build_$kind"
    opt=-O0
  fi
  [ -x "$dir/V$top" ] && return 0
  # The whole-block model is one very large function, which only compiles in time unoptimized.
  verilator --binary --timing --assert --coverage-line --coverage-user -Wno-fatal -Wno-lint -Wno-style \
    -j 2 --output-split 20000 -CFLAGS "$opt" -F "$flist" --top-module "$top" -Mdir "$dir" \
    >"$dir.log" 2>&1 || { echo "coverage build failed: $kind $target"; return 1; }
}

run_one() {
  local name=$1 kind=$2 target=$3 seed=$4 known=$5 extra=$6
  local flist top dir="$out/build_unit_$3" args=""
  [ "$kind" = ref ] || [ "$kind" = binref ] || [ "$kind" = texref ] && return 0
  testlist_bench "$kind" "$target" || { echo "ran $name rc=unknown kind $kind"; return; }
  if testlist_scenario "$kind"; then
    dir="$out/build_$kind"
    args="+TEST=$target"
    # Long tests are cut down. A list line that needs its full size to reach its case gives its
    # own +SCALE, which comes first on the command line and so wins.
    case "$target" in perf_*) ;; *) args="$args +SCALE=${COVERAGE_SCALE:-30}" ;; esac
  fi
  timeout "${COVERAGE_TIMEOUT:-2400}" "$dir/V$top" +verilator+quiet +verilator+seed+"$seed" \
    +verilator+coverage+file+"$out/data/$name.dat" $extra $args >"$out/$name.log" 2>&1
  local rc=$?
  if [ "$known" = known ]; then echo "ran $name rc=$rc known"; else echo "ran $name rc=$rc"; fi
}
export -f run_one build_one testlist_bench testlist_scenario
export out

testlist_entries "$list" >"$out/tests.txt" || exit 1

# Each distinct testbench is built once, several at a time
awk '{print $2, $3}' "$out/tests.txt" | sort -u |
  awk '$1 ~ /^(top|macro|bin|sys|tex)$/ {print $1, "all"; next} {print}' | sort -u |
  xargs -P "$(( (jobs + 1) / 2 ))" -L 1 bash -c 'build_one "$0" "$1"' || status=1

xargs -P "$jobs" -L 1 bash -c 'run_one "$0" "$1" "$2" "$3" "$4" "${*:5}"' <"$out/tests.txt" |
  tee "$out/runs.txt"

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

python3 dv/coverage/report.py --exclusions dv/coverage/exclusions.txt --missed "$out/missed.txt" \
  "$out"/data/*.dat || status=1
exit $status
