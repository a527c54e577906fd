#!/usr/bin/env bash
# Runs every line of a regression list (suite test config seed [known|random-state]),
# JOBS at a time. A known line is a listed known issue: its failure is reported but
# does not fail the run.
set -u
list=$1
build=${BUILD:-build}/regress
jobs=${JOBS:-$(nproc)}
mkdir -p "$build"

# A config whose parameter variable is unset would run at the default size.
for cfg in $(grep -v '^[[:space:]]*\(#\|$\)' "$list" | awk '{print $3}' | sort -u); do
  var="CFG_$cfg"
  if [ -z "${!var+set}" ]; then
    echo "FAIL regression: $var is not set (make exports it)"
    exit 1
  fi
done

# The ten longest runs by wall time, with the limit and the load they ran under. The
# limit counts processor seconds (dv/run_limited.sh).
longest_runs() {
  local list=$1 dir=$2 limit=$3 jobs=$4 load=$5 suite name cfg seed wall user sys
  echo "test runs, longest by wall time, wall and CPU seconds, $jobs at a time, limit $limit s of CPU time, load average $load at the start and $(cut -d ' ' -f 1-3 /proc/loadavg) at the end:"
  while read -r suite name cfg seed _; do
    case $suite in ''|'#'*) continue ;; esac
    read -r wall user sys 2>/dev/null <"$dir/$suite.$name.$cfg.$seed.time" &&
      echo "$wall $user $sys $suite $name $cfg $seed"
  done <"$list" | sort -k 1,1 -g -r | head -n 10 | awk -v limit="$limit" '{
    note = $2 + $3 > limit / 2 ? "  (over half the limit)" : ""
    printf "  %8.1f %8.1f  %s %s %s seed %s%s\n", $1, $2 + $3, $4, $5, $6, $7, note }'
}

run_one() {
  local suite=$1 name=$2 cfg=$3 seed=$4 flag=${5:-}
  local files params="" extra="" cfg_var="CFG_$cfg" log rc p
  case $suite in
    top) files="-f dv/tb/tb.f dv/model/mkh_ref.c --top tb_home" ;;
    dir) files="-f dv/unit/dir/dir.f --top tb_dir" ;;
    amo) files="-f dv/unit/amo_exec/amo_exec.f --top tb_amo_exec" ;;
    sat) files="-f dv/unit/sat_count/sat_count.f --top tb_sat_count" ;;
    snoop) files="-f dv/unit/snoop/snoop.f --top tb_snoop" ;;
    *) echo "FAIL" >"$build/$suite.$name.$cfg.$seed.result"; return ;;
  esac
  for p in ${!cfg_var-}; do params="$params -G$p"; done
  [ "$flag" = "random-state" ] && extra=${SIM_RANDOM_STATE//SEED/$seed}
  log="$build/$suite.$name.$cfg.$seed.log"
  # wall, user and system seconds of the run, beside its result
  TIMEFORMAT='%R %U %S'
  # shellcheck disable=SC2086
  { time dv/run_limited.sh "${TEST_TIMEOUT:-1200}" $SIM $SIM_CACHE $files $params --seed "$seed" +seed="$seed" \
    +test="$name" $extra >"$log" 2>&1; } 2>"$build/$suite.$name.$cfg.$seed.time"
  rc=$?
  if [ $rc -eq 0 ] && grep -q "^TEST $name PASSED" "$log"; then
    echo "PASS $rc" >"$build/$suite.$name.$cfg.$seed.result"
  else
    echo "FAIL $rc" >"$build/$suite.$name.$cfg.$seed.result"
  fi
}
export -f run_one
export build

# Long runs start first, so that none is left running alone at the end: by the wall
# time of each line's last run where the folder holds one for every line, else the
# lines of the maximum set first.
grep -v '^[[:space:]]*\(#\|$\)' "$list" | sed 's/[[:space:]]*$//' | while read -r suite name cfg seed rest; do
  time_file="$build/$suite.$name.$cfg.$seed.time"
  if read -r wall _ 2>/dev/null <"$time_file"; then
    echo "$wall $suite $name $cfg $seed${rest:+ $rest}"
  else
    echo "none $suite $name $cfg $seed${rest:+ $rest}"
  fi
done >"$build/order.txt"
if grep -q '^none ' "$build/order.txt"; then
  awk '{ print ($4 == "max" ? 0 : 1), NR, $0 }' "$build/order.txt" | sort -k 1,1n -k 2,2n | cut -d ' ' -f 4-
else
  sort -k 1,1gr "$build/order.txt" | cut -d ' ' -f 2-
fi >"$build/start_order.txt"
rm -f "$build"/*.result "$build"/*.time
load_start=$(cut -d ' ' -f 1-3 /proc/loadavg)

xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _ <"$build/start_order.txt"

pass=0
fail=0
known_fail=0
known_pass=0
while read -r suite name cfg seed flag; do
  case $suite in ''|'#'*) continue ;; esac
  tag="$suite.$name.$cfg.$seed"
  read -r result rc <"$build/$tag.result" 2>/dev/null || { result=FAIL; rc=none; }
  grep '^PERF' "$build/$tag.log" 2>/dev/null | sed "s/^/  [$cfg] /"
  if [ "$flag" = "known" ]; then
    if [ "$result" = PASS ]; then
      known_pass=$((known_pass + 1))
      echo "PASS $suite $name $cfg seed $seed (listed as a known issue, now passes)"
    else
      known_fail=$((known_fail + 1))
      echo "KNOWN $suite $name $cfg seed $seed (listed known issue, log $build/$tag.log)"
    fi
  elif [ "$result" = PASS ]; then
    pass=$((pass + 1))
    echo "PASS $suite $name $cfg seed $seed"
  else
    fail=$((fail + 1))
    echo "FAIL $suite $name $cfg seed $seed (rc $rc, log $build/$tag.log)"
    grep -m 3 'ERROR\|FATAL\|failed' "$build/$tag.log" | sed 's/^/  /'
  fi
done <"$list"

longest_runs "$list" "$build" "${TEST_TIMEOUT:-1200}" "$jobs" "$load_start"
cat "$build"/*.time 2>/dev/null | awk '{ cpu += $2 + $3 } END { printf "test runs: %.1f min of processor time in all\n", cpu / 60 }'
echo "test: $pass passed, $fail failed, $known_fail known issues failing, $known_pass known issues passing"
[ $fail -eq 0 ]
