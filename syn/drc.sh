#!/usr/bin/env bash
# KLayout DRC of a unit's final GDS with the platform's deck. Arguments: unit, layout folder, work folder.
set -u -o pipefail

unit=$1
layout=$2
work=$3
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

/usr/bin/time -f '%e s, %M KB' -o "$work/time.txt" \
  klayout -zz -rd in_gds="$work/pins.gds" -rd report_file="$work/drc.lyrdb" -r "$deck" > "$work/drc.log" 2>&1
status=$?
if [ $status -ne 0 ] || [ ! -s "$work/drc.lyrdb" ]; then
  tail -20 "$work/drc.log"
  echo "DRC did not finish (exit $status)" >&2
  exit 1
fi

python3 "$root/syn/drc_count.py" "$work/drc.lyrdb" > "$work/count.txt" || exit 1
mv "$work/count.txt" "$work/drc.txt"
tail -1 "$work/drc.txt"
