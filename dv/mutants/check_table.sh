#!/bin/bash
# Checks mutants.tsv against the committed HEAD of a repository (default: this one): each
# mutant's old text must occur exactly once on its recorded line; moved ones are listed
# with the lines where the text now is. Exits non-zero if any moved. With -u, moves each
# recorded line to the one line that now holds the text, where there is only one.
set -u
update=0
if [ "${1:-}" = -u ]; then update=1; shift; fi
repo=${1:-$(cd "$(dirname "$0")/../.." && pwd)}
table=$(dirname "$0")/mutants.tsv
fixes=()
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
    [[ $where =~ ^[0-9]+$ ]] && fixes+=("$id $where")
  fi
done < "$table"
echo "$moved moved"
if [ $update = 1 ] && [ ${#fixes[@]} -gt 0 ]; then
  for fix in "${fixes[@]}"; do
    awk -F'\t' -v OFS='\t' -v id="${fix% *}" -v n="${fix#* }" '$1 == id { $3 = n } { print }' \
      "$table" > "$table.new" && mv "$table.new" "$table"
    echo "${fix% *}: line set to ${fix#* }"
  done
fi
[ $moved = 0 ]
