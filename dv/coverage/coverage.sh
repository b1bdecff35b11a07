#!/bin/bash
# RTL line and branch coverage: instrumented unit-test and top-level builds, merged with
# verilator_coverage, counted over rtl/*.sv (not checkers), less the points in exclusions.txt;
# then the test-plan cover points of the top-level testbench.
# Arguments: output folder, minimum percentage, jobs.
set -u
repo=$(cd "$(dirname "$0")/../.." && pwd)
out=$(realpath -m "${1:-$repo/build/coverage}")
min=${2:-90}
jobs=${3:-3}
top_jobs=$((jobs > 2 ? jobs - 1 : 2))
vl_cov="--coverage-line --coverage-user"
rm -rf "$out/dat" && mkdir -p "$out/dat" "$out/unit"
units=$(ls -d "$repo"/dv/unit/*/ | xargs -n1 basename)

# Unit tests: each Makefile's own run commands, every simulator run sent to its own file.
# A worker takes the next unit not yet claimed.
unit_worker() {
  for u in $units; do
    mkdir "$out/unit/$u.claim" 2> /dev/null || continue
    make -s -C "$repo/dv/unit/$u" -n run JOBS=1 BUILD_DIR="$out/unit/$u" \
      VERILATOR="verilator $vl_cov" |
      awk -v b="$out/unit/$u" -v d="$out/dat/unit_$u" \
        'index($0, b) == 1 {$0 = $0 " +verilator+coverage+file+" d "_" ++n ".dat"} {print}' |
      (cd "$repo/dv/unit/$u" && bash -e) > "$out/unit/$u.log" 2>&1
    rc=$?
    echo "unit $u: rc $rc $(grep -oE '[0-9]+ passed, [0-9]+ failed' "$out/unit/$u.log" | tail -1)"
    [ "$rc" = 0 ] || tail -15 "$out/unit/$u.log" | sed "s/^/  $u: /"
  done
}

# Top-level suite (small builds): one coverage file per run, named after it.
run_top() {
  names=$(make -s -C "$repo/dv" --eval 'cov_runs: ; @echo $(RUNS)' cov_runs | tr ' ' '\n' |
          sed 's/@.*//' | sort -u)
  args=()
  for n in $names; do args+=("ARGS_$n=+verilator+coverage+file+\$(LOG_DIR)/\$*.dat"); done
  make -s -C "$repo/dv" -j"$top_jobs" run JOBS=1 BUILD_DIR="$out/dv" EXTRA_VFLAGS="$vl_cov" "${args[@]}" \
    > "$out/dv.log" 2>&1
  rc=$?
  echo "top level: rc $rc $(grep -oE '[0-9]+ passed, [0-9]+ failed' "$out/dv.log" | tail -1)"
  [ "$rc" = 0 ] || tail -25 "$out/dv.log" | sed "s/^/  top: /"
  cp "$out"/dv/logs/*.dat "$out/dat/" 2>/dev/null
}

# One unit worker beside the top level, which takes the other jobs; then a worker per job.
rm -rf "$out"/unit/*.claim
unit_worker &
{ run_top; for _ in $(seq 2 "$jobs"); do unit_worker & done; wait; }
wait

dats=$(ls "$out"/dat/*.dat 2>/dev/null)
[ -n "$dats" ] || { echo "coverage: no coverage data"; df -h "$out"; exit 1; }
verilator_coverage --write "$out/all.dat" $dats || exit 1
verilator_coverage --write-info "$out/all.info" $dats || exit 1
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
rm -rf "$out/annotate"
# Annotated sources for review; unit-test includes given by relative path are not found here.
verilator_coverage --annotate "$out/annotate" --annotate-min 1 $dats > "$out/annotate.log" 2>&1 ||
  echo "annotate: incomplete, see $out/annotate.log"

# Per-file lines (DA) and branches (BRDA if/else/elsif/case/cond, one per instance) under rtl/,
# less the excluded lines.
awk -v rtl="$repo/rtl/" -v min="$min" '
  FNR == NR { if ($0 !~ /^#/ && NF) excl[$1] = 1; next }
  /^SF:/ { f = substr($0, 4); keep = index(f, rtl) == 1 && f !~ /\/checkers\//; sub(/.*\//, "", f); next }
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
awk -v rtl="$repo/rtl/" '
  FNR == NR { if ($0 !~ /^#/ && NF) excl[$1] = 1; next }
  /^SF:/ { f = substr($0, 4); keep = index(f, rtl) == 1 && f !~ /\/checkers\//; sub(/.*\//, "", f); next }
  keep && /^BRDA:/ { split(substr($0, 6), a, ","); if (a[3] == "block" || (f ":" a[1]) in excl) next
                     t++; h += a[4] > 0 && a[4] != "-" }
  END { printf "branches per instance (not gated): %d/%d %.1f%%\n", h, t, t ? 100 * h / t : 0 }
' "$repo/dv/coverage/exclusions.txt" "$out/all.info" | tee -a "$out/summary.txt"

# Test-plan cover points (dv/tb/ilx_tb_cover.sv, user points of the top-level builds, summed
# by name over builds and runs): every point must be hit unless cover_known_misses.txt lists
# it with a reason.
verilator_coverage --write "$out/all.dat" $dats || exit 1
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
