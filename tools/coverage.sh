#!/usr/bin/env bash
# Line and branch coverage: every test of the regression list rebuilt under Verilator with coverage on.
# Usage: tools/coverage.sh LIST BUILD_DIR
set -u
list=$1
out=$2
jobs=${REGRESS_JOBS:-$(nproc)}
mkdir -p "$out/data"
status=0

build_one() {
  local kind=$1 target=$2 flist top dir
  case "$kind" in
    unit) flist="dv/unit/$target/files.f"; top="car_${target}_tb"; dir="$out/build_unit_$target" ;;
    top)  flist="dv/tb/files.f"; top="car_tb"; dir="$out/build_top" ;;
    *)    return 0 ;;
  esac
  [ -x "$dir/V$top" ] && return 0
  verilator --binary --timing --assert --coverage-line -Wno-fatal -Wno-lint -Wno-style \
    -j "$jobs" -F "$flist" --top-module "$top" -Mdir "$dir" >"$dir.log" 2>&1
}

run_one() {
  local name=$1 kind=$2 target=$3 seed=$4 known=$5 extra=$6 top dir args
  case "$kind" in
    unit) top="car_${target}_tb"; dir="$out/build_unit_$target"; args="" ;;
    top)  top="car_tb"; dir="$out/build_top"; args="+TEST=$target" ;;
    *)    return 0 ;;
  esac
  timeout "${REGRESS_TIMEOUT:-900}" "$dir/V$top" +verilator+quiet +verilator+seed+"$seed" \
    +verilator+coverage+file+"$out/data/$name.dat" $args $extra >"$out/$name.log" 2>&1
  echo "ran $name rc=$?"
}
export -f run_one
export out

# Builds one at a time, each on every core
while read -r name kind target seed known extra; do
  build_one "$kind" "$target" || { echo "coverage build failed: $kind $target"; status=1; }
done < <(grep -v '^[[:space:]]*\(#\|$\)' "$list")

grep -v '^[[:space:]]*\(#\|$\)' "$list" |
  xargs -P "$jobs" -L 1 bash -c 'run_one "$0" "$1" "$2" "$3" "$4" "${*:5}"'

python3 dv/coverage/report.py --exclusions dv/coverage/exclusions.txt "$out"/data/*.dat || status=1
exit $status
