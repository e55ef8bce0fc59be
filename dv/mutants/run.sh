#!/usr/bin/env bash
# Applies each row of mutants.tsv to a copy of the tree under build/mutants/ and runs its test there.
# Usage: dv/mutants/run.sh [--match] [ID ...]
# With --match it only reports the line each row would change, or that the line is gone.
set -u
cd "$(dirname "$0")/../.."
root=$PWD
table=dv/mutants/mutants.tsv
out=$root/build/mutants
jobs=${MUTANT_JOBS:-$(nproc)}
[ "$jobs" -gt "$(nproc)" ] && jobs=$(nproc)
export MUTANT_TIMEOUT=${MUTANT_TIMEOUT:-300} root out
mkdir -p "$out"

# COPY AND TEST
make_copy() {
  rm -rf "$1" && mkdir -p "$1" && cp -a "$root"/rtl "$root"/dv "$root"/tools "$root"/Makefile "$1"/
}

# Runs test $2 in copy $1. Prints the verdict and the first failure line.
run_test() {
  local dir=$1 test=$2 target
  case "$test" in
    unit:*) target="unit UNIT=${test#unit:}" ;;
    top:*)  target="top TEST=${test#top:}" ;;
    bin:*)  target="bin TEST=${test#bin:}" ;;
    tex:*)  target="tex TEST=${test#tex:}" ;;
    *)      echo "not run|unknown test $test"; return ;;
  esac
  (cd "$dir" && timeout "$MUTANT_TIMEOUT" make --no-print-directory $target) >"$dir/test.log" 2>&1
  local rc=$? log=$dir/test.log last
  last=$(grep -v '^[[:space:]]*$' "$log" | tail -n 1)
  if [ $rc -eq 124 ]; then echo "timeout|no verdict after ${MUTANT_TIMEOUT}s"
  elif grep -qE '^[^ ]+:[0-9]+(:[0-9]+)?: error:|Build failed' "$log"; then
    echo "no build|$(grep -m1 -E ': error:|Build failed' "$log")"
  elif [ $rc -eq 0 ] && [ "$last" = "TEST PASSED" ]; then echo "survived|TEST PASSED"
  elif [ $rc -ne 0 ] && [ $rc -lt 128 ] && grep -qE '^(ERROR|FATAL):' "$log"; then
    echo "killed|$(grep -m1 -E '^(ERROR|FATAL):' "$log" | cut -c1-110)"
  # The binner testbenches end a failing run with TEST FAILED and exit status zero
  elif [ $rc -eq 0 ] && [ "$last" = "TEST FAILED" ] && grep -qE '^(ERROR|FATAL)\b' "$log"; then
    echo "killed|$(grep -m1 -E '^(ERROR|FATAL)\b' "$log" | cut -c1-110)"
  else echo "no verdict|exit $rc, last line: ${last:0:80}"
  fi
}

# Baseline of one test on the unchanged tree
run_base() {
  local dir=$out/base/${1/:/_}
  make_copy "$dir"
  echo "$1|$(run_test "$dir" "$1")" >"$dir/verdict"
}

# Writes file $1 with the line whose stripped text is $OLD and lies nearest to line $LINE
# replaced by $NEW. Fails when no line matches.
apply_row() {
  awk '
    function strip(s) { gsub(/^[ \t\r]+|[ \t\r]+$/, "", s); return s }
    NR == FNR { d = FNR - ENVIRON["LINE"]; d = d < 0 ? -d : d
                if (strip($0) == ENVIRON["OLD"] && (best == "" || d < bestd)) { best = FNR; bestd = d }
                next }
    FNR == best { match($0, /^[ \t]*/); $0 = substr($0, 1, RLENGTH) ENVIRON["NEW"]; hit = 1 }
    { print }
    END { exit hit ? 0 : 3 }' "$1" "$1"
}

# One row: copy, apply the change nearest to the recorded line, test
run_row() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6 dir=$out/$id base
  make_copy "$dir"
  base=$(cut -d'|' -f2 "$out/base/${test/:/_}/verdict" 2>/dev/null)
  if [ "$base" != survived ]; then
    echo "rtl/$file|not run|$test does not pass on the unchanged tree" >"$dir/verdict"; return
  fi
  OLD=$old NEW=$new LINE=$line apply_row "$dir/rtl/$file" >"$dir/mutated.sv"
  if [ $? -ne 0 ]; then echo "rtl/$file|line gone|old text not found" >"$dir/verdict"; return; fi
  diff "$dir/rtl/$file" "$dir/mutated.sv" >"$dir/change.diff"
  mv "$dir/mutated.sv" "$dir/rtl/$file"
  echo "rtl/$file:$(sed -n '1s/[acd].*//p' "$dir/change.diff")|$(run_test "$dir" "$test")" >"$dir/verdict"
}
export -f make_copy run_test run_base apply_row run_row

match_only=0
if [ "${1:-}" = --match ]; then match_only=1; shift; fi

rows=$(grep -v '^[[:space:]]*\(#\|$\)' "$table")
if [ $# -gt 0 ]; then
  rows=$(printf '%s\n' "$rows" | awk -F'\t' -v ids=" $* " 'index(ids, " " $1 " ")')
fi
[ -n "$rows" ] || { echo "no row selected"; echo "0 passed, 1 failed"; exit 1; }

# MATCH ONLY
if [ $match_only -eq 1 ]; then
  gone=0
  while IFS=$'\t' read -r id unit file line class old new test recorded; do
    if [ -f "rtl/$file" ] && mutated=$(OLD=$old NEW=$new LINE=$line apply_row "rtl/$file"); then
      changed=$(diff "rtl/$file" - <<<"$mutated" | sed -n '1s/[acd].*//p')
      printf '%-5s %-10s %s\n' "$id" matched "rtl/$file:$changed"
    else
      printf '%-5s %-10s %s\n' "$id" "line gone" "rtl/$file"; gone=$((gone + 1))
    fi
  done <<<"$rows"
  echo "$gone lines gone"
  [ "$gone" -eq 0 ]; exit
fi

# BASELINE
rm -rf "$out/base"
printf '%s\n' "$rows" | cut -f8 | sort -u | xargs -P "$jobs" -I{} bash -c 'run_base "$0"' {}
for verdict in "$out"/base/*/verdict; do
  IFS='|' read -r test result detail <"$verdict"
  [ "$result" = survived ] && result="passes"
  printf '%-5s %-10s %-20s %s\n' base "$result" "$test" "$detail"
done

# MUTANTS
printf '%s\n' "$rows" | tr '\t' '\034' |
  xargs -P "$jobs" -d '\n' -I{} bash -c 'IFS=$'"'\034'"' read -r id u f l c o n t r <<<"$0"
    run_row "$id" "$f" "$l" "$o" "$n" "$t"' {}

# SUMMARY
passed=0 failed=0 waivers=0
while IFS=$'\t' read -r id unit file line class old new test recorded; do
  IFS='|' read -r location result detail <"$out/$id/verdict"
  shown=$result
  if [ "${recorded%%:*}" = waived ]; then
    waivers=$((waivers + 1))
    if [ $waivers -le 2 ]; then shown=waived; detail="$result, ${recorded#waived: }"
    else shown="waived over limit"; fi
  fi
  # A proved row stands only together with equiv/prove.sh, which reruns its proof
  [ "${recorded%%:*}" = proved ] && [ "$result" = survived ] && shown=proved
  case "$shown" in killed | waived | proved) passed=$((passed + 1)) ;; *) failed=$((failed + 1)) ;; esac
  printf '%-5s %-10s %-20s %-32s %s\n' "$id" "$shown" "$test" "$location" "$detail"
done <<<"$rows"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
