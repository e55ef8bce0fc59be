#!/usr/bin/env bash
# Usage: tools/elab.sh TOP FILE_LIST WAIVERS
set -u
top=$1
list=$2
waivers=$3
log=$(mktemp)
trap 'rm -f "$log"' EXIT

(cd "$(dirname "$list")" && gatesyn lint --top "$top" --rules chip --no-latches -f "$(basename "$list")") \
  >"$log" 2>&1
status=$?
cat "$log"
if [ $status -ne 0 ]; then
  echo "elab: structural check failed with exit code $status"
  exit 1
fi

# Waiver lines: code, file, a word of the message, reason
if ! awk '!/^[[:space:]]*(#|$)/ && NF < 4 { print "elab: waiver without a reason: " $0; bad = 1 }
          END { exit bad }' "$waivers"; then
  exit 1
fi

awk -v waivers="$waivers" '
  BEGIN {
    while ((getline line < waivers) > 0) {
      if (line ~ /^[[:space:]]*(#|$)/) continue
      split(line, field)
      count++
      code[count] = field[1]; file[count] = field[2]; word[count] = field[3]
    }
  }
  /^Warning: / {
    this_code = $2; gsub(/[][]/, "", this_code)
    this_file = $3; sub(/:.*/, "", this_file); sub(/.*\//, "", this_file)
    for (i = 1; i <= count; i++) {
      if (code[i] == this_code && file[i] == this_file && index($0, word[i]) > 0) {
        used[i] = 1; next
      }
    }
    print "elab: warning not waived: " $0; bad = 1
  }
  END {
    for (i = 1; i <= count; i++) {
      if (!used[i]) print "elab: waiver matches no warning: " code[i] " " file[i] " " word[i]
    }
    exit bad
  }' "$log"
