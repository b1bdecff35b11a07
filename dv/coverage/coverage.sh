#!/bin/bash
# RTL line and branch coverage and the test-plan cover points of both blocks, from the data
# that every run of the last `make test` wrote: ilx_top (rtl/ilx.f) over its runs and
# ilx_em_top (rtl/ilx_em.f) over its own, each merged with verilator_coverage, less the points
# in exclusions.txt, each gated at the minimum. Arguments: make test's folder, output folder,
# minimum percentage.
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

# A block's runs: ilx_em_top's are dv/em's and the unit tests of its units and of the slot
# generator; ilx_top's are the rest (the slot generator's unit test counts for both).
em_units="em_hash em_upd slot_gen"
is_em_run() {
  case $1 in em.*) return 0;; unit.*) local u=${1#unit.}; u=${u%%.*}
    [[ " $em_units " == *" $u "* ]];; *) return 1;; esac
}
is_ilx_run() {
  case $1 in em.*|unit.em_hash.*|unit.em_upd.*) return 1;; *) return 0;; esac
}
ilx_dats=() em_dats=()
while read -r id res dat; do
  [ -s "$dat" ] || continue
  if is_ilx_run "$id"; then ilx_dats+=("$dat"); fi
  if is_em_run "$id"; then em_dats+=("$dat"); fi
done < "$runs"

# Sources are named relative to each build's folder (../rtl/x.sv, ../../../rtl/x.sv, and
# ../rtl/../rtl/x.sv where Verilator found the file through -I../rtl): the leading ../ and
# each dir/../ are dropped so that every build's points of a file meet.
merge() {  # <folder> <data files...>: all.dat, all.info, merged.info in <folder>
  local dir=$1; shift
  mkdir -p "$dir"
  verilator_coverage --write "$dir/raw.dat" "$@" || return 1
  LC_ALL=C sed -E 's/\x01f\x02(\.\.\/)+/\x01f\x02/g
    :dir
    s/(\x01f\x02([^\x01]*\/)?)[^\x01\/.][^\x01\/]*\/\.\.\//\1/
    t dir' "$dir/raw.dat" > "$dir/norm.dat"
  verilator_coverage --write "$dir/all.dat" "$dir/norm.dat" || return 1
  verilator_coverage --write-info "$dir/all.info" "$dir/all.dat" || return 1
  # Figures count each source point once, merged over instances, parameterizations and
  # builds (a build that runs one test would otherwise add instances that count as misses):
  # the hierarchy and page keys are dropped from every point and the counts summed.
  LC_ALL=C awk '/^C / {
      i = match($0, /\x27 [0-9]+$/); key = substr($0, 1, i); count = substr($0, i + 2) + 0
      gsub(/\001h\002[^\001\x27]*/, "", key); gsub(/\001page\002[^\001\x27]*/, "", key)
      sum[key] += count; next }
    { print }
    END { for (k in sum) print k " " sum[k] }' "$dir/all.dat" > "$dir/merged.dat"
  verilator_coverage --write-info "$dir/merged.info" "$dir/merged.dat" || return 1
}

# Per-file lines (DA) and branches (BRDA if/else/elsif/case/cond) of a block's file list
# (checkers left out), less the excluded lines. <title> <file list> <folder>.
figures() {
  local title=$1 list=$2 dir=$3
  echo "== $title: $(wc -l < "$dir/files.txt" 2>/dev/null || echo 0) data files"
  sed 's|//.*||' "$repo/$list" | awk 'NF && $1 ~ /\.sv$/ && $1 !~ /^rtl\/checkers\// {print $1}' \
    > "$dir/sources.txt"
  awk -v min="$min" -v srcs="$dir/sources.txt" '
    BEGIN { while ((getline line < srcs) > 0) listed[line] = 1 }
    FNR == NR { if ($0 !~ /^#/ && NF) excl[$1] = 1; next }
    /^SF:/ { f = substr($0, 4); keep = f in listed; sub(/.*\//, "", f); next }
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
  ' "$repo/dv/coverage/exclusions.txt" "$dir/merged.info" || return 1
  # For information: branches counted per instance, as the points stand in all.info.
  awk -v srcs="$dir/sources.txt" '
    BEGIN { while ((getline line < srcs) > 0) listed[line] = 1 }
    FNR == NR { if ($0 !~ /^#/ && NF) excl[$1] = 1; next }
    /^SF:/ { f = substr($0, 4); keep = f in listed; sub(/.*\//, "", f); next }
    keep && /^BRDA:/ { split(substr($0, 6), a, ","); if (a[3] == "block" || (f ":" a[1]) in excl) next
                       t++; h += a[4] > 0 && a[4] != "-" }
    END { printf "branches per instance (not gated): %d/%d %.1f%%\n", h, t, t ? 100 * h / t : 0 }
  ' "$repo/dv/coverage/exclusions.txt" "$dir/all.info"
}

rc=0
block() {  # <title> <file list> <folder> <data files...>
  local title=$1 list=$2 dir=$3; shift 3
  mkdir -p "$dir"
  if [ $# = 0 ]; then echo "== $title: no data from its runs"; echo "coverage: FAIL"; return 1; fi
  printf '%s\n' "$@" > "$dir/files.txt"
  merge "$dir" "$@" || { echo "== $title: merge failed"; echo "coverage: FAIL"; return 1; }
  figures "$title" "$list" "$dir"
}
block "ilx_top (rtl/ilx.f)" rtl/ilx.f "$out/ilx_top" "${ilx_dats[@]}" | tee "$out/summary.txt"
[ "${PIPESTATUS[0]}" -eq 0 ] || rc=1
block "ilx_em_top (rtl/ilx_em.f)" rtl/ilx_em.f "$out/ilx_em_top" "${em_dats[@]}" |
  tee -a "$out/summary.txt"
[ "${PIPESTATUS[0]}" -eq 0 ] || rc=1

# Annotated sources for review; unit-test includes (named from their own folder) are not
# found from the repository root.
(cd "$repo" && verilator_coverage --annotate "$out/annotate" --annotate-min 1 \
   $(ls "$out"/ilx_top/all.dat "$out"/ilx_em_top/all.dat 2>/dev/null)) \
  > "$out/annotate.log" 2>&1 || echo "annotate: incomplete, see $out/annotate.log"

# Test-plan cover points, each block's summed by name over its runs: every point must be hit
# unless cover_known_misses.txt lists it with a reason. <title> <points file>.
check_points() {
  awk -v title="$1" '
    FNR == NR { if ($0 !~ /^#/ && NF) { known[$1] = 1 } next }
    { total++; if ($2 > 0) hit++; else if ($1 in known) kmiss[$1] = 1; else { miss[$1] = 1; nmiss++ }
      if ($2 > 0 && $1 in known) fixed[$1] = 1 }
    END {
      printf "%s cover points: %d/%d hit\n", title, hit, total
      for (p in kmiss) print "  known miss: " p
      for (p in miss) print "  MISSED: " p
      for (p in fixed) print "  hit, still listed as a known miss: " p
      if (total == 0) { print "cover points: none found"; exit 1 }
      if (nmiss > 0) { print "cover points: FAIL"; exit 1 }
      print "cover points: PASS" }
  ' "$repo/dv/coverage/cover_known_misses.txt" "$2"
}

# ilx_top: the cover statements of dv/tb/ilx_tb_cover.sv (user points of its top-level builds).
if [ -s "$out/ilx_top/all.dat" ]; then
  tr '\001\002' '|=' < "$out/ilx_top/all.dat" | grep "|t=user|" | grep "|page=v_user/ilx_tb_cover|" |
    sed -E "s/.*\|o=([^|]*)\|.*' ([0-9]+)$/\1 \2/" |
    awk '{ n[$1] += $2 } END { for (p in n) print p, n[p] }' | sort > "$out/cover_points.txt"
fi
touch "$out/cover_points.txt"
check_points ilx_top "$out/cover_points.txt" | tee -a "$out/summary.txt"
[ "${PIPESTATUS[0]}" -eq 0 ] || rc=1

# ilx_em_top: the points of em_cover_points.txt, from the "COVER <point> <count>" lines that
# the testbench prints at the end of each run of dv/em and dv/unit/em_hash. A passing run
# without its log fails.
em_logs=() missing=0
while read -r id res dat; do
  case $id in
    em.*) log=$(dirname "$dat")/${id#em.}.log;;
    unit.em_hash.*) log=$tests/jobs/$id.log;;
    *) continue;;
  esac
  if [ -s "$log" ]; then em_logs+=("$log")
  elif [ "$res" = PASS ]; then echo "coverage: run $id passed but left no log ($log)"; missing=1; fi
done < "$runs"
[ "$missing" = 0 ] || rc=1
cat "${em_logs[@]}" /dev/null | awk '$1 == "COVER" && NF == 3 { n[$2] += $3 }
  END { for (p in n) print p, n[p] }' > "$out/em_seen.txt"
awk 'FNR == NR { n[$1] = $2; next } $0 !~ /^#/ && NF { print $1, $1 in n ? n[$1] : 0 }' \
  "$out/em_seen.txt" "$repo/dv/coverage/em_cover_points.txt" | sort > "$out/em_cover_points.txt"
echo "ilx_em_top: COVER lines of ${#em_logs[@]} runs" | tee -a "$out/summary.txt"
check_points ilx_em_top "$out/em_cover_points.txt" | tee -a "$out/summary.txt"
[ "${PIPESTATUS[0]}" -eq 0 ] || rc=1
exit "$rc"
