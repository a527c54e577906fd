#!/usr/bin/env bash
# Applies each mutant of the table to a copy of the RTL and runs its test.
# A mutant is killed when its test fails (the cycle watchdog included); a build
# error or a wall-clock time-out is no kill.
set -u
table=$1
units=$2
build=${BUILD:-build}/mutants
mkdir -p "$build"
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
  python3 formal/mutants/make_mutants.py build/mutproof/src >"$build/$id.proof.log" 2>&1 || return 1
  for job in "$@"; do
    file=${job%%:*}
    task=${job#*:}
    TMPDIR=/tmp timeout 900 sby -f -d "$build/$id.proof.$(basename "$file" .sby).${task:-all}" "$file" $task \
      >>"$build/$id.proof.log" 2>&1 || return 1
  done
}

while IFS=$'\t' read -r id place kind op old new test; do
  case $id in ''|'#'*) continue ;; esac
  file=${place%%:*}
  line=${place##*:}
  unit=$(basename "$file" .v)
  grep -qx "$unit" "$units" || continue
  reason=$(awk -F '\t' -v id="$id" '$1 == id { print $2 }' "$(dirname "$table")/gone.tsv")
  if [ -n "$reason" ]; then
    echo "GONE mutant $id ($place): $reason"
    gone=$((gone + 1))
    continue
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
      echo "FAIL mutant $id: line $place no longer holds its text"
      skipped=$((skipped + 1))
      continue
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
    outcome=$(
      cd "$work" || { echo none; exit; }
      if BUILD=out timeout 1800 ./dv/regress.sh list >run.log 2>&1; then
        echo survived
        exit
      fi
      while read -r suite name cfg seed; do
        tag="$suite.$name.$cfg.$seed"
        if grep -q '^FAIL' "out/regress/$tag.result" 2>/dev/null \
          && grep -q "^TEST $name " "out/regress/$tag.log"; then
          echo "$name $cfg"
          exit
        fi
      done <list
      echo none
    )
  fi
  if [ "$outcome" = survived ]; then
    dir=$(dirname "$table")
    reason=$(awk -F '\t' -v id="$id" '$1 == id { print $2 }' "$dir/waived.tsv")
    jobs=$(awk -F '\t' -v id="$id" '$1 == id { print $2 }' "$dir/proved.tsv")
    open=$(awk -F '\t' -v id="$id" '$1 == id { print $2 }' "$dir/open.tsv")
    if [ -n "$reason" ]; then
      echo "WAIVED mutant $id survived ($op at $place): $reason"
      waived=$((waived + 1))
    elif [ -n "$jobs" ]; then
      if prove "$id" $jobs; then
        echo "PASS mutant $id survived and is proved equivalent ($jobs)"
        proved=$((proved + 1))
      else
        echo "FAIL mutant $id survived and its equivalence proof did not pass (log $build/$id.proof.log)"
        survived=$((survived + 1))
      fi
    elif [ -n "$open" ]; then
      echo "KNOWN mutant $id survived ($op at $place), listed as a known issue: $open"
      known=$((known + 1))
    else
      echo "FAIL mutant $id survived ($op at $place, tests $tests)"
      survived=$((survived + 1))
    fi
  elif [ "$outcome" != none ]; then
    echo "PASS mutant $id killed by $outcome"
    killed=$((killed + 1))
  else
    echo "FAIL mutant $id: no test result (build error or time-out, not a kill)"
    skipped=$((skipped + 1))
  fi
done <"$table"

echo "mutants: $killed killed, $proved proved equivalent, $survived survived, $waived waived, $known known issues, $gone with their line gone, $skipped without a result"
[ $survived -eq 0 ] && [ $skipped -eq 0 ]
