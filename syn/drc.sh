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

# Every job stops after DRC_JOB_CPU_S seconds of processor time, which no job of the largest unit
# comes near. A job runs on one core, so this is also about its wall-clock time on a free core.
job_cpu_s=${DRC_JOB_CPU_S:-3600}
# Jobs run DRC_JOBS at a time
jobs_max=${DRC_JOBS:-3}
# The routing part runs in horizontal bands of at most DRC_BAND_UM, each on the shapes within
# halo_um of it. The farthest reach of a routing rule is 2 um (M8.W.5 and M9.W.5).
band_um=${DRC_BAND_UM:-60}
halo_um=4
reach_um=2

# Runs deck $1 on layout $2 into report $3, with at most $4 seconds of processor time if given
run_deck() {
  (
    [ -z "${4:-}" ] || ulimit -S -t "$4"
    exec /usr/bin/time -f '%e s, %U s user, %S s system, %M KB' -o "$3.time" \
      klayout -zz -rd in_gds="$2" -rd report_file="$3.lyrdb" -r "$1" > "$3.log" 2>&1
  )
  local status=$?
  if [ $status -ne 0 ] || [ ! -s "$3.lyrdb" ]; then
    if [ -n "${4:-}" ] && grep -q "signal 24" "$3.time" 2>/dev/null; then
      echo "stopped at its limit of $4 s of processor time" > "$3.status"
    else
      echo "did not finish (exit $status)" > "$3.status"
    fi
    echo "DRC $(cat "$3.status"): $3" >&2
    tail -20 "$3.log" >&2
    return 1
  fi
  echo "finished" > "$3.status"
}

if [ "$mode" = full ]; then
  run_deck "$deck" "$work/pins.gds" "$work/full" || exit 1
  python3 "$root/syn/drc_count.py" "$work/full.lyrdb" > "$work/drc.txt" || exit 1
  tail -1 "$work/drc.txt"
  exit 0
fi

# The deck's parts are copies made at run time outside the repository
parts=$(mktemp -d)
trap 'rm -rf "$parts"' EXIT
python3 "$root/syn/drc_deck.py" "$deck" cells "$parts/cells.lydrc" || exit 1
python3 "$root/syn/drc_deck.py" "$deck" groups "$parts/groups" || exit 1

# The cell part runs while the routing part's layouts are written
(
  python3 "$root/syn/drc_cells.py" "$work/pins.gds" "$work/cells.gds" > "$work/placement.log" 2>&1 \
    || { cat "$work/placement.log" >&2; echo "no placement of the cells" > "$work/cells.status"; exit 1; }
  run_deck "$parts/cells.lydrc" "$work/cells.gds" "$work/cells" "$job_cpu_s"
) &

# The routing part's layouts are written band by band, and the jobs of a band start once its
# layouts are written
python3 "$root/syn/drc_layers.py" "$work/pins.gds" "$parts/groups/groups.txt" "$work/groups" "$band_um" "$halo_um" "$reach_um" \
  > "$work/layers.log" 2>&1 &
layers=$!
ready() {
  while [ ! -e "$1" ]; do
    if ! kill -0 "$layers" 2>/dev/null && [ ! -e "$1" ]; then
      cat "$work/layers.log" >&2
      return 1
    fi
    sleep 2
  done
}

# JOBS
mkdir -p "$work/routing"
reports=()
launch() {
  while [ "$(jobs -rp | wc -l)" -ge "$jobs_max" ]; do
    wait -n
  done
  run_deck "$@" &
}
status=0
if ready "$work/groups/bands.txt"; then
  # Bands of the routing part, one a line: the band's number and its own rows for drc_count.py
  mapfile -t bands < "$work/groups/bands.txt"
  for ((k = 0; k < ${#bands[@]}; k++)); do
    read -r number rows <<< "${bands[$k]}"
    ready "$work/groups/$number.done" || { status=1; break; }
    while read -r group _; do
      job=$work/routing/${group}_$number
      launch "$parts/groups/$group.lydrc" "$work/groups/${group}_$number.gds" "$job" "$job_cpu_s"
      reports+=("$job.lyrdb@$rows")
    done < "$parts/groups/groups.txt"
  done
else
  status=1
fi
wait

# COUNT
stopped=$(grep -L '^finished$' "$work"/routing/*.status | head -1)
if [ $status -ne 0 ]; then
  echo "its layouts were not written" > "$work/routing.status"
elif [ "$(ls "$work"/routing/*.status | wc -l)" -ne "${#reports[@]}" ]; then
  echo "a job left no status" > "$work/routing.status"
  status=1
elif [ -n "$stopped" ]; then
  name=$(basename "$stopped" .status)
  echo "$(cat "$stopped") (${name%_*}, band ${name##*_} of ${#bands[@]})" > "$work/routing.status"
  status=1
elif python3 "$root/syn/drc_count.py" "${reports[@]}" > "$work/routing.txt"; then
  echo finished > "$work/routing.status"
else
  rm -f "$work/routing.txt"
  echo "no count" > "$work/routing.status"
  status=1
fi
if [ "$(cat "$work/cells.status")" != finished ]; then
  status=1
elif ! python3 "$root/syn/drc_count.py" "$work/cells.lyrdb" > "$work/cells.txt"; then
  rm -f "$work/cells.txt"
  echo "no count" > "$work/cells.status"
  status=1
fi
[ $status -eq 0 ] || exit 1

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
