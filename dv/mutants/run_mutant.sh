#!/bin/bash
# Applies one mutant of mutants.tsv to a copy of the repository in $MUTANT_BUILD/<id>/ and
# runs its test there (unit:<dv/unit dir>, mutants:<dv/mutants dir> or top:<dv test>);
# prints "<id> KILLED|SURVIVED|BUILD_ERROR|TIMEOUT|BAD_MUTANT <seconds>".
# Lines were drawn once by dv/mutants/draw.sh (see the table header).
set -u
id=$1
repo=$(cd "$(dirname "$0")/../.." && pwd)
table=$repo/dv/mutants/mutants.tsv
out=${MUTANT_BUILD:-$repo/build/mutants}/$id
limit=${MUTANT_TIMEOUT:-1500}  # wall clock, seconds; a time-out is no kill

row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
[ -n "$row" ] || { echo "$id BAD_MUTANT (not in the table)"; exit 2; }
IFS=$'\t' read -r _ file line _ old new test _ <<< "$row"

start=$(date +%s)
rm -rf "$out" && mkdir -p "$out/src"
git -C "$repo" archive HEAD | tar -x -C "$out/src"  # the committed tree

# Literal replacement on the one line; the old text must be there exactly once.
awk -v n="$line" -v old="$old" -v new="$new" '
  NR == n {
    i = index($0, old)
    if (i == 0 || index(substr($0, i + 1), old) != 0) { bad = 1 }
    else { $0 = substr($0, 1, i - 1) new substr($0, i + length(old)) }
  }
  { print }
  END { exit bad }' "$out/src/$file" > "$out/mutated" ||
  { echo "$id BAD_MUTANT (old text not found once on $file:$line)"; exit 2; }
mv "$out/mutated" "$out/src/$file"
diff <(cd "$repo" && git show "HEAD:$file") "$out/src/$file" > "$out/diff.txt"

# Built as make test builds (no job count: a count makes Verilator merge its C++ into that
# many files), so ccache serves every object that the mutation leaves alone.
case $test in
  unit:*) cmd=(make -C "$out/src/dv/unit/${test#unit:}" run JOBS= BUILD_DIR="$out/build") ;;
  mutants:*) cmd=(make -C "$out/src/dv/mutants/${test#mutants:}" run JOBS= BUILD_DIR="$out/build") ;;
  top:*) cmd=(make -C "$out/src/dv" run JOBS= TESTS="${test#top:}" EXTRA_TESTS= BUILD_DIR="$out/build") ;;
  *) echo "$id BAD_MUTANT (test '$test')"; exit 2 ;;
esac
timeout "$limit" "${cmd[@]}" > "$out/test.log" 2>&1
rc=$?

# A kill is a failing check: the test ran and reported a failure. A compile error is not.
if [ $rc = 124 ]; then
  result=TIMEOUT
elif grep -qE "Exiting due to [0-9]+ error|^[^ ]*\.(cpp|h):[0-9]+:[0-9]+: error:" "$out/test.log"; then
  result=BUILD_ERROR
elif [ $rc != 0 ] && grep -qiE "fail|assert|error|mismatch|watchdog|fatal" "$out/test.log"; then
  result=KILLED
elif grep -qE "[0-9]+ passed, [1-9][0-9]* failed" "$out/test.log"; then
  # a failed-test summary counts even where the test's run exits 0 (as `make test` does)
  result=KILLED
else
  result=SURVIVED
fi
echo "$id $result $(( $(date +%s) - start ))s" | tee "$out/result"
[ $result = KILLED ]
