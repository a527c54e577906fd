#!/usr/bin/env bash
# Applies each mutant of the table to a copy of the RTL and runs its test.
# A mutant is killed when its test fails (the cycle watchdog included); a build
# error or a time-out (dv/run_limited.sh) is no kill. Rows run JOBS at a time, each in a
# copy of its own, and are reported in table order.
set -u
table=$1
units=$2
build=${BUILD:-build}/mutants
jobs=${JOBS:-$(nproc)}
mkdir -p "$build"
dir=$(dirname "$table")
killed=0
survived=0
skipped=0
waived=0
proved=0
known=0
gone=0

# equivalence proof of a surviving mutant: every listed sby job must pass
prove() {
  local id=$1 job file task
  shift
  cp "$build/proof_sources.log" "$build/$id.proof.log"
  [ -e "$build/proof_sources.failed" ] && return 1
  for job in "$@"; do
    file=${job%%:*}
    task=${job#*:}
    TMPDIR=/tmp dv/run_limited.sh 900 sby -f -d "$build/$id.proof.$(basename "$file" .sby).${task:-all}" "$file" $task \
      >>"$build/$id.proof.log" 2>&1 || return 1
  done
}

# One row, in its own copy. The first word of the outcome file is the class the
# summary counts, the rest is the line it prints.
mutate_one() {
  local id=$1 place kind op old new test file line unit reason work current matches indent tests outcome
  local jobs_proof open_reason
  IFS=$'\t' read -r _ place kind op old new test < <(awk -F '\t' -v id="$id" '$1 == id' "$table")
  file=${place%%:*}
  line=${place##*:}
  unit=$(basename "$file" .v)
  grep -qx "$unit" "$units" || { echo "skip" >"$build/$id.outcome"; return; }
  reason=$(awk -F '\t' -v id="$id" '$1 == id { print $2 }' "$dir/gone.tsv")
  if [ -n "$reason" ]; then
    echo "gone GONE mutant $id ($place): $reason" >"$build/$id.outcome"
    return
  fi
  work="$build/$id"
  rm -rf "$work"
  mkdir -p "$work"
  cp -r rtl dv "$work/"
  current=$(sed -n "${line}p" "$work/$file" | sed 's/^[[:space:]]*//')
  if [ "$current" != "$old" ]; then
    # the line may have moved; take it only where its text is unique
    matches=$(awk -v want="$old" '{ text = $0; sub(/^[ \t]+/, "", text); if (text == want) print NR }' "$work/$file")
    if [ "$(echo "$matches" | grep -c .)" -ne 1 ]; then
      echo "skipped FAIL mutant $id: line $place no longer holds its text" >"$build/$id.outcome"
      return
    fi
    line=$matches
  fi
  indent=$(sed -n "${line}p" "$work/$file" | sed 's/[^[:space:]].*//')
  NEWLINE="$indent$new" LINE=$line python3 -c '
import os, sys
p = sys.argv[1]
lines = open(p).read().split("\n")
lines[int(os.environ["LINE"]) - 1] = os.environ["NEWLINE"]
open(p, "w").write("\n".join(lines))' "$work/$file"
  # a row may name several tests, separated by commas; any failing test kills
  echo "$test" | tr ',' '\n' | awk 'NF == 4 { print $1, $2, $3, $4 }' >"$work/list"
  tests=$(awk '{ printf "%s%s %s", sep, $2, $3; sep = ", " }' "$work/list")
  if [ "$(grep -c . "$work/list")" -ne "$(echo "$test" | tr ',' '\n' | grep -c .)" ]; then
    outcome=none
  else
    # the tests run one at a time, and the first that fails after its test began kills
    outcome=$(
      cd "$work" || { echo none; exit; }
      all_passed=1
      while read -r suite name cfg seed; do
        tag="$suite.$name.$cfg.$seed"
        echo "$suite $name $cfg $seed" >one.list
        BUILD=out JOBS=1 ./dv/run_limited.sh 1800 ./dv/regress.sh one.list >>run.log 2>&1 || all_passed=0
        if grep -q '^FAIL' "out/regress/$tag.result" 2>/dev/null \
          && grep -q "^TEST $name " "out/regress/$tag.log"; then
          echo "$name $cfg"
          exit
        fi
      done <list
      if [ $all_passed -eq 1 ]; then echo survived; else echo none; fi
    )
  fi
  if [ "$outcome" = survived ]; then
    reason=$(awk -F '\t' -v id="$id" '$1 == id { print $2 }' "$dir/waived.tsv")
    jobs_proof=$(awk -F '\t' -v id="$id" '$1 == id { print $2 }' "$dir/proved.tsv")
    open_reason=$(awk -F '\t' -v id="$id" '$1 == id { print $2 }' "$dir/open.tsv")
    if [ -n "$reason" ]; then
      echo "waived WAIVED mutant $id survived ($op at $place): $reason"
    elif [ -n "$jobs_proof" ]; then
      echo "prove $jobs_proof"
    elif [ -n "$open_reason" ]; then
      echo "known KNOWN mutant $id survived ($op at $place), listed as a known issue: $open_reason"
    else
      echo "survived FAIL mutant $id survived ($op at $place, tests $tests)"
    fi
  elif [ "$outcome" != none ]; then
    echo "killed PASS mutant $id killed by $outcome"
  else
    echo "skipped FAIL mutant $id: no test result (build error or time-out, not a kill)"
  fi >"$build/$id.outcome"
}
# The proof of a surviving row, after every row has run: with the simulations
# beside it, a proof could reach its time limit.
prove_one() {
  local id=$1 class jobs_proof
  read -r class jobs_proof <"$build/$id.outcome"
  # shellcheck disable=SC2086
  if prove "$id" $jobs_proof; then
    echo "proved PASS mutant $id survived and is proved equivalent ($jobs_proof)"
  else
    echo "survived FAIL mutant $id survived and its equivalence proof did not pass (log $build/$id.proof.log)"
  fi >"$build/$id.outcome"
}
export -f prove mutate_one prove_one
export table units build dir

# The proofs read the mutated copies from one folder, written once before the rows start.
rm -f "$build"/*.outcome "$build"/*.proof.log "$build/proof_sources.failed"
python3 formal/mutants/make_mutants.py build/mutproof/src >"$build/proof_sources.log" 2>&1 ||
  touch "$build/proof_sources.failed"
awk -F '\t' '$1 !~ /^(#|$)/ { print $1 }' "$table" | xargs -P "$jobs" -n 1 bash -c 'mutate_one "$1"' _
grep -l '^prove ' "$build"/*.outcome 2>/dev/null | xargs -r -n 1 basename | sed 's/\.outcome$//' |
  xargs -r -P "$jobs" -n 1 bash -c 'prove_one "$1"' _

while IFS=$'\t' read -r id _; do
  case $id in ''|'#'*) continue ;; esac
  if ! read -r class text <"$build/$id.outcome" 2>/dev/null; then
    echo "FAIL mutant $id: the row left no outcome"
    skipped=$((skipped + 1))
    continue
  fi
  [ "$class" = skip ] && continue
  echo "$text"
  case $class in
    killed) killed=$((killed + 1)) ;;
    proved) proved=$((proved + 1)) ;;
    waived) waived=$((waived + 1)) ;;
    known) known=$((known + 1)) ;;
    gone) gone=$((gone + 1)) ;;
    survived) survived=$((survived + 1)) ;;
    *) skipped=$((skipped + 1)) ;;
  esac
done <"$table"

echo "mutants: $killed killed, $proved proved equivalent, $survived survived, $waived waived, $known known issues, $gone with their line gone, $skipped without a result"
[ $survived -eq 0 ] && [ $skipped -eq 0 ]
