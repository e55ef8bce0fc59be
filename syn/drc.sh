#!/usr/bin/env bash
# KLayout DRC of a unit's final GDS with the platform's deck. Arguments: unit, layout folder, work folder, and "full" for the deck in one run.
set -u -o pipefail

unit=$1
layout=$2
work=$3
mode=${4:-parts}
root=$(pwd)
gds=$(realpath "$layout")/results/asap7/$unit/base/6_final.gds
deck=$FLOW_HOME/platforms/asap7/drc/asap7.lydrc

rm -rf "$work"
mkdir -p "$work"
# The deck opens the report relative to the GDS, so every path is made absolute
work=$(realpath "$work")
if [ ! -f "$gds" ]; then
  echo "no final GDS: $gds" >&2
  exit 1
fi

# The flow writes the pins of the block and of the cells on datatype 251 alone, which the deck does
# not read, so they are copied onto the drawing datatype first.
python3 "$root/syn/drc_pins.py" "$gds" "$work/pins.gds" > "$work/pins.log" 2>&1 || { cat "$work/pins.log"; exit 1; }

# The routing part stops after DRC_ROUTING_CPU_S seconds of processor time. The default is the
# time that car_regs took, 106 s, with a margin. Processor time, unlike the wall clock, does not
# grow with the load of a shared machine.
routing_cpu_s=${DRC_ROUTING_CPU_S:-120}

# Runs deck $1 on layout $2 into report $3, with at most $4 seconds of processor time if given
run_deck() {
  (
    [ -z "${4:-}" ] || ulimit -S -t "$4"
    exec /usr/bin/time -f '%e s, %U s user, %S s system, %M KB' -o "$3.time" \
      klayout -zz -rd in_gds="$2" -rd report_file="$3.lyrdb" -r "$1" > "$3.log" 2>&1
  )
  local status=$?
  if [ $status -ne 0 ] || [ ! -s "$3.lyrdb" ]; then
    tail -20 "$3.log"
    if [ -n "${4:-}" ] && grep -q "signal 24" "$3.time" 2>/dev/null; then
      echo "stopped at its limit of $4 s of processor time" > "$3.status"
    else
      echo "did not finish (exit $status)" > "$3.status"
    fi
    echo "DRC $(cat "$3.status"): $3" >&2
    return 1
  fi
  python3 "$root/syn/drc_count.py" "$3.lyrdb" > "$3.txt" || { echo "no count" > "$3.status"; return 1; }
  echo "finished" > "$3.status"
}

if [ "$mode" = full ]; then
  run_deck "$deck" "$work/pins.gds" "$work/full" || exit 1
  cp "$work/full.txt" "$work/drc.txt"
  tail -1 "$work/drc.txt"
  exit 0
fi

# The deck's two parts are copies made at run time outside the repository
parts=$(mktemp -d)
trap 'rm -rf "$parts"' EXIT
python3 "$root/syn/drc_deck.py" "$deck" routing "$parts/routing.lydrc" || exit 1
python3 "$root/syn/drc_deck.py" "$deck" cells "$parts/cells.lydrc" || exit 1
python3 "$root/syn/drc_cells.py" "$work/pins.gds" "$work/cells.gds" > "$work/placement.log" 2>&1 || { cat "$work/placement.log"; exit 1; }

run_deck "$parts/routing.lydrc" "$work/pins.gds" "$work/routing" "$routing_cpu_s" &
routing=$!
run_deck "$parts/cells.lydrc" "$work/cells.gds" "$work/cells"
cells=$?
wait $routing || exit 1
[ $cells -eq 0 ] || exit 1

{
  sed -n 's/^rule /rule routing /p' "$work/routing.txt"
  sed -n 's/^rule /rule cells /p' "$work/cells.txt"
  routing_total=$(sed -n 's/^violations //p' "$work/routing.txt")
  cells_total=$(sed -n 's/^violations //p' "$work/cells.txt")
  if [ -z "$routing_total" ] || [ -z "$cells_total" ]; then
    echo "a part's count has no total" >&2
    exit 1
  fi
  echo "violations $((routing_total + cells_total))"
} > "$work/count.txt" || exit 1
mv "$work/count.txt" "$work/drc.txt"
tail -1 "$work/drc.txt"
