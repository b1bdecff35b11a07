#!/bin/bash
# RTL line and branch coverage and the test-plan cover points, from the data that every run
# of the last `make test` wrote (unit tests and top-level suite, instrumented builds):
# merged with verilator_coverage, counted over rtl/, rtl/common/ and rtl/em/ (not checkers), less the points in
# exclusions.txt. Arguments: make test's folder, output folder, minimum percentage.
set -u
repo=$(cd "$(dirname "$0")/../.." && pwd)
tests=$(realpath -m "${1:-$repo/build/test}")
out=$(realpath -m "${2:-$repo/build/coverage}")
min=${3:-90}
runs=$tests/runs.txt
rm -rf "$out" && mkdir -p "$out"

# The runs of make test (runs.txt: id, outcome, data file); every passing run must have
# left its data, and no source may have changed since.
[ -s "$runs" ] || { echo "coverage: no data from make test ($runs missing): run make test first"; exit 1; }
newer=$(cd "$repo" && find rtl dv \( -name '*.sv' -o -name '*.svh' -o -name '*.c' \) -newer "$runs" | head -5)
[ -z "$newer" ] || { echo "coverage: sources changed since make test: $newer"; exit 1; }
dats=() missing=0
while read -r id res dat; do
  if [ -s "$dat" ]; then dats+=("$dat")
  elif [ "$res" = PASS ]; then echo "coverage: run $id passed but left no data ($dat)"; missing=1
  else echo "coverage: run $id $res, no data"; fi
done < "$runs"
echo "coverage: data of ${#dats[@]} of $(wc -l < "$runs") runs"
[ "${#dats[@]}" -gt 0 ] && [ "$missing" = 0 ] || exit 1

# Sources are named relative to each build's folder (../rtl/x.sv, ../../../rtl/x.sv, and
# ../rtl/../rtl/x.sv where Verilator found the file through -I../rtl): the leading ../ and
# each dir/../ are dropped so that every build's points of a file meet.
verilator_coverage --write "$out/raw.dat" "${dats[@]}" || exit 1
LC_ALL=C sed -E 's/\x01f\x02(\.\.\/)+/\x01f\x02/g
  :dir
  s/(\x01f\x02([^\x01]*\/)?)[^\x01\/.][^\x01\/]*\/\.\.\//\1/
  t dir' "$out/raw.dat" > "$out/norm.dat"
verilator_coverage --write "$out/all.dat" "$out/norm.dat" || exit 1
verilator_coverage --write-info "$out/all.info" "$out/all.dat" || exit 1
# Figures count each source point once, merged over instances, parameterizations and builds
# (a build that runs one test would otherwise add instances that count as misses): the
# hierarchy and page keys are dropped from every point and the counts summed.
LC_ALL=C awk '/^C / {
    i = match($0, /\x27 [0-9]+$/); key = substr($0, 1, i); count = substr($0, i + 2) + 0
    gsub(/\001h\002[^\001\x27]*/, "", key); gsub(/\001page\002[^\001\x27]*/, "", key)
    sum[key] += count; next }
  { print }
  END { for (k in sum) print k " " sum[k] }' "$out/all.dat" > "$out/merged.dat"
verilator_coverage --write-info "$out/merged.info" "$out/merged.dat" || exit 1
# Annotated sources for review; unit-test includes (named from their own folder) are not
# found from the repository root.
(cd "$repo" && verilator_coverage --annotate "$out/annotate" --annotate-min 1 "$out/all.dat") \
  > "$out/annotate.log" 2>&1 || echo "annotate: incomplete, see $out/annotate.log"

# Per-file lines (DA) and branches (BRDA if/else/elsif/case/cond, one per instance) of
# rtl/*.sv, rtl/common/*.sv and rtl/em/*.sv, less the excluded lines.
awk -v min="$min" '
  FNR == NR { if ($0 !~ /^#/ && NF) excl[$1] = 1; next }
  /^SF:/ { f = substr($0, 4); keep = f ~ /^rtl\/((common|em)\/)?[^\/]+\.sv$/; sub(/.*\//, "", f); next }
  !keep { next }
  /^DA:/ { split(substr($0, 4), a, ","); if ((f ":" a[1]) in excl) { ex++; next }
           lt[f]++; lh[f] += a[2] > 0; files[f] = 1 }
  /^BRDA:/ { split(substr($0, 6), a, ","); if (a[3] == "block" || (f ":" a[1]) in excl) next
             bt[f]++; bh[f] += a[4] > 0 && a[4] != "-"; files[f] = 1 }
  function pct(h, t) { return t ? 100 * h / t : 100 }
  END {
    printf "%-32s %14s %14s\n", "file", "lines", "branches"
    for (f in files) {
      printf "%-32s %5d/%-5d %5.1f%% %5d/%-5d %5.1f%%\n", f, lh[f], lt[f], pct(lh[f], lt[f]),
             bh[f], bt[f], pct(bh[f], bt[f]) | "sort"
      LH += lh[f]; LT += lt[f]; BH += bh[f]; BT += bt[f] }
    close("sort")
    printf "%-32s %5d/%-5d %5.1f%% %5d/%-5d %5.1f%%\n", "total", LH, LT, pct(LH, LT),
           BH, BT, pct(BH, BT)
    printf "excluded line points: %d; minimum %d%%\n", ex, min
    if (LT == 0 || pct(LH, LT) < min || pct(BH, BT) < min) { print "coverage: FAIL"; exit 1 }
    print "coverage: PASS" }
' "$repo/dv/coverage/exclusions.txt" "$out/merged.info" | tee "$out/summary.txt"
rc=${PIPESTATUS[0]}
# For information: branches counted per instance, as the points stand in all.info.
awk '
  FNR == NR { if ($0 !~ /^#/ && NF) excl[$1] = 1; next }
  /^SF:/ { f = substr($0, 4); keep = f ~ /^rtl\/((common|em)\/)?[^\/]+\.sv$/; sub(/.*\//, "", f); next }
  keep && /^BRDA:/ { split(substr($0, 6), a, ","); if (a[3] == "block" || (f ":" a[1]) in excl) next
                     t++; h += a[4] > 0 && a[4] != "-" }
  END { printf "branches per instance (not gated): %d/%d %.1f%%\n", h, t, t ? 100 * h / t : 0 }
' "$repo/dv/coverage/exclusions.txt" "$out/all.info" | tee -a "$out/summary.txt"

# Test-plan cover points (dv/tb/ilx_tb_cover.sv, user points of the top-level builds, summed
# by name over builds and runs): every point must be hit unless cover_known_misses.txt lists
# it with a reason.
tr '\001\002' '|=' < "$out/all.dat" | grep "|t=user|" | grep "|page=v_user/ilx_tb_cover|" |
  sed -E "s/.*\|o=([^|]*)\|.*' ([0-9]+)$/\1 \2/" |
  awk '{ n[$1] += $2 } END { for (p in n) print p, n[p] }' | sort > "$out/cover_points.txt"
awk '
  FNR == NR { if ($0 !~ /^#/ && NF) { known[$1] = 1 } next }
  { total++; if ($2 > 0) hit++; else if ($1 in known) kmiss[$1] = 1; else { miss[$1] = 1; nmiss++ }
    if ($2 > 0 && $1 in known) fixed[$1] = 1 }
  END {
    printf "cover points: %d/%d hit\n", hit, total
    for (p in kmiss) print "  known miss: " p
    for (p in miss) print "  MISSED: " p
    for (p in fixed) print "  hit, still listed as a known miss: " p
    if (total == 0) { print "cover points: none found"; exit 1 }
    if (nmiss > 0) { print "cover points: FAIL"; exit 1 }
    print "cover points: PASS" }
' "$repo/dv/coverage/cover_known_misses.txt" "$out/cover_points.txt" | tee -a "$out/summary.txt"
[ "${PIPESTATUS[0]}" -eq 0 ] || rc=1
exit "$rc"
