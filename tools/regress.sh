#!/usr/bin/env bash
# Runs the regression list under the simulator, several tests at once, and prints one line per test.
# Usage: tools/regress.sh LIST BUILD_DIR
set -u
list=$1
out=$2
jobs=${REGRESS_JOBS:-$(nproc)}
mkdir -p "$out"

run_one() {
  local name=$1 kind=$2 target=$3 seed=$4 known=$5 extra=$6
  local log="$out/$name.log"
  local flist top args
  case "$kind" in
    unit) flist="dv/unit/$target/files.f"; top="car_${target}_tb"; args="" ;;
    ref)  flist="dv/ref/$target.f"; top="car_ref_${target}_tb"; args="" ;;
    top)  flist="dv/tb/files.f"; top="car_tb"
          args="+TEST=$target --two-state=random:$seed --two-state-module car_top" ;;
    macro) flist="dv/tb/macros.f"; top="car_tb"
          args="+TEST=$target --two-state=random:$seed --two-state-module car_top" ;;
    *)    echo "FAIL $name (unknown kind $kind)"; return ;;
  esac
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
export -f run_one
export out

grep -v '^[[:space:]]*\(#\|$\)' "$list" |
  xargs -P "$jobs" -L 1 bash -c 'run_one "$0" "$1" "$2" "$3" "$4" "${*:5}"' |
  tee "$out/summary.txt"

pass=$(grep -c '^PASS' "$out/summary.txt")
fail=$(grep -c '^FAIL' "$out/summary.txt")
known=$(grep -c '^KNOWN' "$out/summary.txt")
xpass=$(grep -c '^XPASS' "$out/summary.txt")
echo "known failures (listed in the README): $known, known failures now passing: $xpass"
echo "$pass passed, $fail failed"
[ "$fail" -eq 0 ]
