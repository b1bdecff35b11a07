#!/bin/bash
# Checks mutants.tsv against the committed HEAD of a repository (default: this one): each
# mutant's old text must occur exactly once on its recorded line; moved ones are listed
# with the lines where the text now is. Exits non-zero if any moved.
set -u
repo=${1:-$(cd "$(dirname "$0")/../.." && pwd)}
table=$(dirname "$0")/mutants.tsv
echo "table $table against $repo HEAD $(git -C "$repo" rev-parse HEAD)"
moved=0
while IFS=$'\t' read -r id file line _ old _; do
  [[ $id =~ ^m[0-9]+$ ]] || continue
  text=$(git -C "$repo" show "HEAD:$file" 2> /dev/null) ||
    { echo "$id MOVED: $file is not in HEAD"; moved=$((moved + 1)); continue; }
  # count of the old text on the recorded line, and every line that holds it exactly once
  found=$(awk -v n="$line" -v old="$old" '
    {
      count = 0; rest = $0
      while ((i = index(rest, old)) > 0) { count++; rest = substr(rest, i + 1) }
      if (NR == n) at_line = count
      if (count == 1) lines = lines " " NR
    }
    END { printf "%d%s", at_line, lines }' <<< "$text")
  read -r at_line where <<< "$found"
  if [ "$at_line" != 1 ]; then
    moved=$((moved + 1))
    echo "$id MOVED: $file:$line holds the old text $at_line times; now once on line(s): ${where:-none}"
  fi
done < "$table"
echo "$moved moved"
[ $moved = 0 ]
