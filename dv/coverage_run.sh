#!/usr/bin/env bash
# Runs the default-set top-level lines of a regression list on the coverage
# build, JOBS at a time, and merges the coverage files. A test that fails or
# does not print its PASSED line fails the step, unless its line is marked
# known-coverage, a listed known issue under Verilator. The count saturation
# tests start their counts close to 0xFFFF here (+count_preload).
set -u
list=$1
binary=$2
out=$3
jobs=${JOBS:-$(nproc)}
[ -x "$binary" ] || { echo "FAIL coverage: no coverage build at $binary"; exit 1; }
mkdir -p "$out/runs"
rm -f "$out"/runs/*

run_one() {
  local name=$1 seed=$2 flag=${3:-} log rc random_state=""
  log="$out/runs/$name.$seed.log"
  # Verilator draws every four-state variable without an initial value from the seed,
  # the testbench's too, where the test step draws those of mkh_home alone.
  [ "$flag" = "random-state" ] && random_state=+verilator+rand+reset+2
  # wall, user and system seconds of the run, beside its log
  TIMEFORMAT='%R %U %S'
  { time dv/run_limited.sh "${TEST_TIMEOUT:-1200}" "$binary" +test="$name" +seed="$seed" +verilator+seed+"$seed" $random_state +count_preload \
    +verilator+coverage+file+"$out/runs/$name.$seed.dat" >"$log" 2>&1; } 2>"$out/runs/$name.$seed.time"
  rc=$?
  if [ $rc -eq 0 ] && grep -q "^TEST $name PASSED" "$log"; then
    echo "PASS coverage run $name seed $seed"
  elif [ "$flag" = "known-coverage" ]; then
    echo "KNOWN coverage run $name seed $seed (listed known issue under Verilator, log $log)"
  else
    echo "FAIL coverage run $name seed $seed (log $log)"
  fi
}
export -f run_one
export binary out
load_start=$(cut -d ' ' -f 1-3 /proc/loadavg)

# Long runs start first, by the wall time of the same line in the last make test,
# where the regression folder holds it. No trailing blank, which xargs -L would
# read as a continued line.
awk '$1 == "top" && $3 == "default" && $5 != "known" {print $2, $4 ($5 == "" ? "" : " " $5)}' "$list" |
  while read -r name seed rest; do
    read -r wall _ 2>/dev/null <"${BUILD:-build}/regress/top.$name.default.$seed.time" || wall=0
    echo "$wall $name $seed${rest:+ $rest}"
  done | sort -s -k 1,1gr | cut -d ' ' -f 2- |
  xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _ | tee "$out/runs.txt"

# TEN LONGEST RUNS
limit=${TEST_TIMEOUT:-1200}
echo "coverage runs, longest by wall time, wall and CPU seconds, $jobs at a time, limit $limit s of CPU time, load average $load_start at the start and $(cut -d ' ' -f 1-3 /proc/loadavg) at the end:" | tee "$out/longest.txt"
for file in "$out"/runs/*.time; do
  [ -e "$file" ] || continue
  run=$(basename "$file" .time)
  read -r wall user sys <"$file" && echo "$wall $user $sys ${run%.*} ${run##*.}"
done | sort -k 1,1 -g -r | head -n 10 | awk -v limit="$limit" '{
  note = $2 + $3 > limit / 2 ? "  (over half the limit)" : ""
  printf "  %8.1f %8.1f  %s seed %s%s\n", $1, $2 + $3, $4, $5, note }' | tee -a "$out/longest.txt"

grep -q '^PASS' "$out/runs.txt" || { echo "FAIL coverage: no run passed"; exit 1; }
! grep -q '^FAIL' "$out/runs.txt" || exit 1
verilator_coverage --write "$out/merged.dat" "$out"/runs/*.dat || exit 1
verilator_coverage --write-info "$out/merged.info" "$out/merged.dat" || exit 1
