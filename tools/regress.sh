#!/usr/bin/env bash
# Runs the regression list under the simulator, several tests at once, and prints one line per test.
# Usage: tools/regress.sh LIST BUILD_DIR
set -u
source "$(dirname "$0")/testlist.sh"
list=$1
out=$2
jobs=${REGRESS_JOBS:-$(nproc)}
mkdir -p "$out"

run_one() {
  local name=$1 kind=$2 target=$3 seed=$4 known=$5 extra=$6
  local log="$out/$name.log"
  local flist top args=""
  testlist_bench "$kind" "$target" || { echo "FAIL $name (unknown kind $kind)"; return; }
  local dut module
  if testlist_scenario "$kind"; then
    args="+TEST=$target --two-state=random:$seed"
    for module in $dut; do args="$args --two-state-module $module"; done
  fi
  if [ "$kind" = sys ] || [ "$kind" = tex ]; then
    args="$args +SEED=$seed"
  fi
  local start=$SECONDS
  timeout "${REGRESS_TIMEOUT:-900}" poppy sim -F "$flist" --top "$top" --seed "$seed" $args $extra \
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
export -f run_one testlist_bench testlist_scenario
export out

testlist_entries "$list" >"$out/tests.txt" || exit 1
xargs -P "$jobs" -L 1 bash -c 'run_one "$0" "$1" "$2" "$3" "$4" "${*:5}"' <"$out/tests.txt" |
  tee "$out/summary.txt"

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
