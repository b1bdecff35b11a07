#!/bin/bash
# Counts the outcomes of the mutants of mutants.tsv (each run by `make mutants` as a job of the
# test list, dv/test.mk), per unit and in all, and fails unless each mutant is killed or waived
# with a reason in the table.
repo=$(cd "$(dirname "$0")/../.." && pwd)
table=$repo/dv/mutants/mutants.tsv
export MUTANT_BUILD=${MUTANT_BUILD:-$repo/build/mutants}
mkdir -p "$MUTANT_BUILD"
# both blocks' units: ilx_top's (units.tsv) and ilx_em_top's (units_em.tsv)
units=$MUTANT_BUILD/units.txt
cat "$repo/dv/mutants/units.tsv" "$repo/dv/mutants/units_em.tsv" > "$units"
# every mutant's last line of outcome; a mutant without one has NO_RESULT below
cat "$MUTANT_BUILD"/m*/result 2> /dev/null | sort > "$MUTANT_BUILD/results.txt"

# one line per drawn mutant: id, unit, outcome (KILLED, WAIVED or what the runner said, NO_RESULT)
awk -F'\t' -v results="$MUTANT_BUILD/results.txt" -v units="$units" '
  BEGIN {
    while ((getline line < units) > 0) if (line !~ /^#/) { split(line, u, "\t"); order[++n] = u[1]; regex[u[1]] = u[2] }
    while ((getline line < results) > 0) { split(line, r, " "); outcome[r[1]] = r[2]; secs[r[1]] = r[3] }
  }
  $1 ~ /^m[0-9]+$/ {
    file = $2; sub(/^.*\//, "", file)
    unit = "?"
    for (i = 1; i <= n; i++) if (file ~ ("^(" regex[order[i]] ")[a-z_0-9]*\\.sv$")) { unit = order[i]; break }
    res = ($1 in outcome) ? outcome[$1] : "NO_RESULT"
    if (res != "KILLED" && $8 ~ /^WAIVED:/) res = "WAIVED"
    printf "%s %s %s %s\n", $1, unit, res, ($1 in secs) ? secs[$1] : "-"
  }' "$table" > "$MUTANT_BUILD/outcomes.txt"

while read -r id unit res secs; do
  case $res in
    KILLED | WAIVED) echo "$id $unit $res $secs" ;;
    *) echo "$id $unit $res $secs (log $MUTANT_BUILD/$id/test.log)" ;;
  esac
done < "$MUTANT_BUILD/outcomes.txt"
awk '{ drawn[$2]++; if ($3 == "KILLED") killed[$2]++; else if ($3 == "WAIVED") waived[$2]++; else missed[$2]++ }
  END { for (u in drawn) printf "unit %s: %d drawn, %d killed, %d waived, %d not killed\n", u, drawn[u], killed[u], waived[u], missed[u] }' \
  "$MUTANT_BUILD/outcomes.txt" | sort
killed=$(awk '$3 == "KILLED"' "$MUTANT_BUILD/outcomes.txt" | wc -l)
waived=$(awk '$3 == "WAIVED"' "$MUTANT_BUILD/outcomes.txt" | wc -l)
missed=$(awk '$3 != "KILLED" && $3 != "WAIVED"' "$MUTANT_BUILD/outcomes.txt" | wc -l)
unknown=$(awk '$2 == "?"' "$MUTANT_BUILD/outcomes.txt" | wc -l)
echo "mutants: $killed killed, $waived waived, $missed not killed"
[ "$unknown" = 0 ] || echo "mutants: $unknown in a file of no unit in units.tsv"
[ "$waived" -le 2 ] || echo "mutants: $waived waived, more than the two allowed"
[ "$missed" = 0 ] && [ "$unknown" = 0 ] && [ "$waived" -le 2 ]
