#!/bin/bash
# Runs every mutant of mutants.tsv (3 at a time) and fails unless each non-waived one is killed.
repo=$(cd "$(dirname "$0")/../.." && pwd)
table=$repo/dv/mutants/mutants.tsv
export MUTANT_BUILD=${MUTANT_BUILD:-$repo/build/mutants}
mkdir -p "$MUTANT_BUILD"
start=$(date +%s)
# top-level tests first: their builds take longest, so they should not start last
awk -F'\t' '$1 ~ /^m[0-9]+$/ {print ($7 ~ /^top:/ ? 0 : 1), $1}' "$table" | sort -s -n -k1,1 |
  cut -d' ' -f2 | xargs -P "${MUTANT_JOBS:-3}" -n 1 "$repo/dv/mutants/run_mutant.sh" > "$MUTANT_BUILD/results.txt"
sort -o "$MUTANT_BUILD/results.txt" "$MUTANT_BUILD/results.txt"
killed=0; waived=0; missed=0
while read -r id result seconds; do
  status=$(awk -F'\t' -v id="$id" '$1 == id {print $8}' "$table")
  if [ "$result" = KILLED ]; then killed=$((killed + 1)); echo "$id $result $seconds"
  elif [ "${status%%:*}" = WAIVED ]; then waived=$((waived + 1)); echo "$id $result $seconds (waived)"
  else missed=$((missed + 1)); echo "$id $result $seconds (log $MUTANT_BUILD/$id/test.log)"; fi
done < "$MUTANT_BUILD/results.txt"
# a mutant with no result line (the runner died) counts as not killed
ran=$(wc -l < "$MUTANT_BUILD/results.txt")
drawn=$(awk -F'\t' '$1 ~ /^m[0-9]+$/' "$table" | wc -l)
missed=$((missed + drawn - ran))
echo "mutants: $killed killed, $waived waived, $missed not killed, $(( $(date +%s) - start )) s"
[ $missed = 0 ]
