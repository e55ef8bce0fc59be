#!/usr/bin/env bash
# Runs the regression list under the simulator, several tests at once, and prints one line per test.
# Usage: tools/regress.sh LIST BUILD_DIR
set -u
tools=$(cd "$(dirname "$0")" && pwd)
source "$tools/testlist.sh"

run_one() {
  local name=$1 kind=$2 target=$3 seed=$4 known=$5
  shift 5
  local log="$out/$name.log"
  local flist top dut scenario seedarg model module args=""
  testlist_bench "$kind" "$target" || { echo "FAIL $name (unknown kind $kind)"; return; }
  if [ "$scenario" = 1 ]; then
    args="+TEST=$target --two-state=random:$seed"
    for module in $dut; do args="$args --two-state-module $module"; done
  fi
  if [ "$seedarg" = 1 ]; then
    args="$args +SEED=$seed"
  fi
  local start=$SECONDS
  timeout "${REGRESS_TIMEOUT:-900}" poppy sim -F "$flist" --top "$top" --seed "$seed" $args "$@" \
    >"$log" 2>&1
  local rc=$?
  local last
  last=$(grep -v '^[[:space:]]*$' "$log" | tail -n 1)
  local verdict=FAIL
  if [ $rc -eq 0 ] && [ "$last" = "TEST PASSED" ]; then verdict=PASS; fi
  if [ "$verdict" = FAIL ] && [ "$known" = known ]; then verdict=KNOWN; fi
  if [ "$verdict" = PASS ] && [ "$known" = known ]; then verdict=XPASS; fi
  printf '%-6s %-32s %4ds rc=%d\n' "$verdict" "$name" $((SECONDS - start)) $rc
}

if [ "${1:-}" = --run ]; then
  out=$2
  shift 2
  run_one "$@"
  exit
fi

list=$1
out=$2
jobs=${REGRESS_JOBS:-$(nproc)}
rm -rf "$out/verdicts"
mkdir -p "$out/verdicts"

testlist_entries "$list" >"$out/tests.txt" || exit 1

# One make rule a test, so that an enclosing make's jobserver can be shared. Scenario tests go
# first, since they are the long ones.
while read -r name kind target seed known extra; do
  testlist_bench "$kind" "$target" || { echo "regression: unknown kind $kind"; exit 1; }
  echo "$((1 - scenario)) $name $kind $target $seed $known $extra"
done <"$out/tests.txt" | sort -s -k1,1n >"$out/plan.txt"

{
  echo "all: $(awk -v out="$out" '{printf " %s/verdicts/%s", out, $2}' "$out/plan.txt")"
  awk -v out="$out" -v tools="$tools" '{
    extra = ""; for (i = 7; i <= NF; i++) extra = extra " " $i
    printf "%s/verdicts/%s:\n\t@%s/regress.sh --run %s %s %s %s %s %s%s | tee %s/verdicts/%s\n",
      out, $2, tools, out, $2, $3, $4, $5, $6, extra, out, $2 }' "$out/plan.txt"
} >"$out/regress.mk"

# A jobserver from an enclosing make is shared; otherwise this run has its own
if [[ "${MAKEFLAGS:-}" == *jobserver* ]]; then
  make -k --no-print-directory -f "$out/regress.mk" all
else
  make -k --no-print-directory -j "$jobs" -f "$out/regress.mk" all
fi

awk '{print $2}' "$out/plan.txt" | while read -r name; do
  cat "$out/verdicts/$name" 2>/dev/null
done >"$out/summary.txt"

pass=$(grep -c '^PASS' "$out/summary.txt")
fail=$(grep -c '^FAIL' "$out/summary.txt")
known=$(grep -c '^KNOWN' "$out/summary.txt")
xpass=$(grep -c '^XPASS' "$out/summary.txt")
echo "known failures (listed in the README): $known, known failures now passing: $xpass"
echo "$pass passed, $fail failed"
if [ "$(wc -l <"$out/summary.txt")" -ne "$(wc -l <"$out/tests.txt")" ] || [ ! -s "$out/tests.txt" ]; then
  echo "regression: $(wc -l <"$out/tests.txt") tests listed, $(wc -l <"$out/summary.txt") reported"
  exit 1
fi
[ "$fail" -eq 0 ]
