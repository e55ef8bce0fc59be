#!/usr/bin/env bash
# Runs the equivalence proof of every row whose result starts with "proved:", or of the ids given.
# Usage: dv/mutants/equiv/prove.sh [ID ...]
set -u
cd "$(dirname "$0")/../../.."
root=$PWD
table=dv/mutants/mutants.tsv
out=$root/build/mutants
jobs=${EQY_JOBS:-2}
limit=${PROOF_TIMEOUT:-1800}

rows=$(grep -v '^[[:space:]]*\(#\|$\)' "$table" | awk -F'\t' '$9 ~ /^proved:/')
if [ $# -gt 0 ]; then
  rows=$(printf '%s\n' "$rows" | awk -F'\t' -v ids=" $* " 'index(ids, " " $1 " ")')
  [ -n "$rows" ] || { echo "no proved row among $*"; echo "0 proved, 0 failed"; exit 0; }
fi
[ -n "$rows" ] || { echo "no proved row in $table"; echo "0 proved, 1 failed"; exit 1; }

# COPY CHECK
# The copy must differ from the product in the row's file alone, so that the proof is about the
# row's change and nothing else.
copy_ok() {
  local id=$1 file=$2 dir=$out/$1 changed
  [ -s "$dir/change.diff" ] || return 1
  changed=$(diff -rq "$root/rtl" "$dir/rtl" 2>&1)
  [ "$changed" = "Files $root/rtl/$file and $dir/rtl/$file differ" ]
}

# COPIES
# A copy that is missing or stale is made again first, one row at a time, since run.sh rebuilds
# its baseline folder.
while IFS=$'\t' read -r id unit file line class old new test recorded; do
  if [ -f "dv/mutants/equiv/$id.eqy" ] && ! copy_ok "$id" "$file"; then
    dv/mutants/run.sh "$id" >/dev/null 2>&1
  fi
done <<<"$rows"

# PROOFS
# Several at once, each with its own jobs
prove_row() {
  local id=$1 file=$2 dir=$out/$1 job=$root/dv/mutants/equiv/$1.eqy verdict start rc seconds
  if [ ! -f "$job" ]; then
    verdict="not proved|no job file dv/mutants/equiv/$id.eqy"
  elif ! copy_ok "$id" "$file"; then
    verdict="not proved|copy build/mutants/$id does not differ from rtl/ in rtl/$file alone"
  else
    start=$(date +%s)
    (cd "$dir" && rm -rf proof && timeout "$limit" eqy -j "$jobs" -f "$job" -d proof) >"$dir/proof.log" 2>&1
    rc=$?
    seconds=$(($(date +%s) - start))
    if [ $rc -eq 124 ]; then verdict="not proved|no verdict after ${limit}s"
    elif [ $rc -eq 0 ] && grep -q 'DONE (PASS, rc=0)' "$dir/proof.log"; then
      verdict="proved|eqy PASS in ${seconds}s"
    else verdict="not proved|exit $rc, $(grep -v '^[[:space:]]*$' "$dir/proof.log" | tail -n 1 | cut -c1-100)"
    fi
  fi
  [ -d "$dir" ] && echo "$verdict" >"$dir/proof.verdict"
  echo "$id|$file|$verdict"
}
export -f prove_row copy_ok
export root out jobs limit

parallel=${PROOF_PARALLEL:-$(( $(nproc) / jobs ))}
[ "$parallel" -ge 1 ] || parallel=1
results=$(printf '%s\n' "$rows" | cut -f1,3 | tr '\t' ' ' |
  xargs -P "$parallel" -L 1 bash -c 'prove_row "$0" "$1"')

proved=0 failed=0
while IFS=$'\t' read -r id unit file line class old new test recorded; do
  verdict=$(printf '%s\n' "$results" | awk -F'|' -v id="$id" '$1 == id { print $3 "|" $4 }')
  [ -n "$verdict" ] || verdict="not proved|no result"
  case "$verdict" in proved*) proved=$((proved + 1)) ;; *) failed=$((failed + 1)) ;; esac
  printf '%-5s %-12s %-24s %s\n' "$id" "${verdict%%|*}" "rtl/$file" "${verdict#*|}"
done <<<"$rows"

echo "$proved proved, $failed failed"
[ "$failed" -eq 0 ]
