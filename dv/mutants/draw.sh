#!/bin/bash
# Draws the mutant lines once: shares the count (default 30) among the units of a units file
# (default units.tsv) by their count of logic lines (candidates.sh, largest remainder), then
# shuffles each unit's lines with a fixed seed. Prints "unit share control datapath" and each
# unit's lines in draw order; mutants.tsv keeps the result. Arguments: [count [units file]].
cd "$(dirname "$0")/../.." || exit 1
total=${1:-30}
units_file=${2:-dv/mutants/units.tsv}
declare -A files=()
while IFS=$'\t' read -r unit regex; do files[$unit]=$regex; done < <(grep -v '^#' "$units_file")
seeded() { openssl enc -aes-256-ctr -pass pass:"ilx-mutants-$1" -nosalt < /dev/zero 2> /dev/null; }
dv/mutants/candidates.sh > /tmp/ilx_candidates.$$
for unit in "${!files[@]}"; do
  printf '%s %d\n' "$unit" "$(grep -cE "^rtl/(common/|em/)?(${files[$unit]})[a-z_0-9]*\.sv:" /tmp/ilx_candidates.$$)"
done | sort -k2,2nr -k1,1 > /tmp/ilx_sizes.$$
all=$(awk '{s += $2} END {print s}' /tmp/ilx_sizes.$$)
# Largest remainder; odd shares alternate between one more control and one more datapath line,
# in size order, so that half of the count are control.
awk -v total=$total -v all="$all" '
  { unit[NR] = $1; size[NR] = $2; q = size[NR] * total / all; share[NR] = int(q); rem[NR] = q - int(q); given += share[NR] }
  END {
    for (k = given; k < total; k++) { best = 0; for (i = 1; i <= NR; i++) if (!used[i] && (best == 0 || rem[i] > rem[best])) best = i; used[best] = 1; share[best]++ }
    odd = 0
    for (i = 1; i <= NR; i++) {
      c = int(share[i] / 2); d = c
      if (share[i] % 2) { if (odd % 2 == 0) c++; else d++; odd++ }
      printf "%s %d %d %d %d\n", unit[i], size[i], share[i], c, d
    }
  }' /tmp/ilx_sizes.$$ > /tmp/ilx_shares.$$
echo "# unit lines share control datapath"
cat /tmp/ilx_shares.$$
while read -r unit _ share _ _; do
  echo "## $unit"
  grep -E "^rtl/(common/|em/)?(${files[$unit]})[a-z_0-9]*\.sv:" /tmp/ilx_candidates.$$ | shuf --random-source=<(seeded "$unit")
done < /tmp/ilx_shares.$$
rm -f /tmp/ilx_candidates.$$ /tmp/ilx_sizes.$$ /tmp/ilx_shares.$$
