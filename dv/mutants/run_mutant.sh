#!/bin/bash
# Applies one mutant of mutants.tsv to a copy of the repository in $MUTANT_BUILD/<id>/ and
# runs its test there (unit:<dv/unit dir>[:<build>[:<test>]], mutants:<dv/mutants dir>,
# top:<dv test> for ilx_top or top_em:<dv/em test> for ilx_em_top);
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
# many files), so ccache serves every object that the mutation leaves alone. Warnings are
# not fatal (the generated C++ is the same): a mutant that only trips a -Wall unit build
# still runs its test, as a build error is no kill.
# A unit test may name one of its builds and one of its tests: the cheapest run that kills.
# A unit's builds go one at a time, each made in the job slots of make -jN and then run
# outside the job server: the stop at the first failure report kills the make that runs the
# test, and a make killed while it runs two jobs never gives the second slot back. Once a run
# has killed the mutant, the unit's later builds are not made.
unit_builds=
case $test in
  unit:*)
    IFS=: read -r _ unit_dir unit_build unit_test <<< "$test"
    unit_args=(-C "$out/src/dv/unit/$unit_dir" JOBS= BUILD_DIR="$out/build" EXTRA_WARN=-Wno-fatal
      ${unit_test:+TEST=$unit_test})
    unit_builds=${unit_build:-$(MAKEFLAGS= make -s --no-print-directory "${unit_args[@]}" builds)}
    [ -n "$unit_builds" ] || { echo "$id BAD_MUTANT (no builds in dv/unit/$unit_dir)"; exit 2; } ;;
  mutants:*) cmd=(make -C "$out/src/dv/mutants/${test#mutants:}" run JOBS= BUILD_DIR="$out/build" EXTRA_WARN=-Wno-fatal) ;;
  top:*) cmd=(make -C "$out/src/dv" run JOBS= TESTS="${test#top:}" EXTRA_TESTS= BUILD_DIR="$out/build") ;;
  # one C++ job: the mutant is one job slot of make -jN
  top_em:*) cmd=(make -C "$out/src/dv/em" run JOBS=1 TESTS="${test#top_em:}" BUILD_DIR="$out/build") ;;
  *) echo "$id BAD_MUTANT (test '$test')"; exit 2 ;;
esac
# The test's own failure reports: a unit test prints each failing check as a line starting
# (after any time stamp) with ERROR or FAIL and ends with "N passed, M failed"; a checker
# assertion or $fatal stops the simulator; a top-level run ends with make's summary (where
# a known failure counts as neither). Every such line fails the run it is in, so the first
# one is the kill and the run stops there. A build error is never a kill.
fail_report='^ *([0-9]+ +)?(FAIL|ERROR)([ :[]|$)|^\[[0-9]+\] %(Error|Fatal): .*Assertion failed|[0-9]+ passed, [1-9][0-9]* failed'
build_error='Exiting due to [0-9]+ (error|warning)|^[^ ]*\.(cpp|h):[0-9]+:[0-9]+: error:|collect2: error|undefined reference to'
stopped=0
rc=0
# Runs "$@" into the log in the time left (rc 124 past it), stopped at the first failure
# report. Line-buffered so that a report reaches the log when printed; timeout leads its
# own process group and passes a TERM on to all of it.
watched() {
  local left=$((limit - ($(date +%s) - start))) pid
  if [ $left -le 0 ]; then rc=124; return; fi
  timeout "$left" stdbuf -oL -eL "$@" >> "$out/test.log" 2>&1 &
  pid=$!
  while kill -0 "$pid" 2> /dev/null; do
    if grep -qE "$fail_report" "$out/test.log" && ! grep -qE "$build_error" "$out/test.log"; then
      kill -TERM "$pid"
      stopped=1
      break
    fi
    sleep 1
  done
  wait "$pid"
  rc=$?
}
: > "$out/test.log"
if [ -n "$unit_builds" ]; then
  for build in $unit_builds; do
    left=$((limit - ($(date +%s) - start)))
    if [ $left -le 0 ]; then rc=124; break; fi
    timeout "$left" make "${unit_args[@]}" BUILDS="$build" "build.$build" >> "$out/test.log" 2>&1 ||
      { rc=$?; break; }
    watched env MAKEFLAGS= make "${unit_args[@]}" BUILDS="$build" "run.$build"
    [ $stopped = 0 ] && [ $rc != 124 ] || break
    ! grep -qE "$fail_report" "$out/test.log" || break  # a run that ended on its report
  done
else
  watched "${cmd[@]}"
fi
[ $stopped = 0 ] || echo "run_mutant: stopped at the test's first failure report" >> "$out/test.log"

if [ $stopped = 0 ] && [ $rc = 124 ]; then
  result=TIMEOUT
elif grep -qE "$build_error" "$out/test.log"; then
  result=BUILD_ERROR
elif grep -qE "$fail_report" "$out/test.log"; then
  result=KILLED
else
  result=SURVIVED
fi
echo "$id $result $(( $(date +%s) - start ))s" | tee "$out/result"
# The build (up to 0.5 GB a mutant) goes once the outcome is written: thirty of them would
# hold more disk than the unmutated builds. The mutated sources, diff and log stay.
rm -rf "$out/build"
[ $result = KILLED ]
