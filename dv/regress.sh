#!/usr/bin/env bash
# Runs every line of a regression list: suite test config seed [known].
# A known line is a listed known issue: its failure is reported but does not fail the run.
set -u
list=$1
build=${BUILD:-build}/regress
mkdir -p "$build"
pass=0
fail=0
known_fail=0
known_pass=0

suite_files() {
  case $1 in
    top) echo "-f dv/tb/tb.f dv/model/mkh_ref.c --top tb_home" ;;
    dir) echo "-f dv/unit/dir/dir.f --top tb_dir" ;;
    *) return 1 ;;
  esac
}

while read -r suite name cfg seed flag; do
  case $suite in ''|'#'*) continue ;; esac
  files=$(suite_files "$suite") || { echo "FAIL $suite $name $cfg: unknown suite"; fail=$((fail + 1)); continue; }
  cfg_var="CFG_$cfg"
  params=""
  for p in ${!cfg_var-}; do params="$params -G$p"; done
  extra=""
  if [ "$flag" = "random-state" ]; then
    extra=${SIM_RANDOM_STATE//SEED/$seed}
  fi
  log="$build/$suite.$name.$cfg.$seed.log"
  # shellcheck disable=SC2086
  timeout 1200 $SIM $SIM_CACHE $files $params --seed "$seed" +seed="$seed" +test="$name" $extra >"$log" 2>&1
  rc=$?
  if [ $rc -eq 0 ] && grep -q "^TEST $name PASSED" "$log"; then
    result=PASS
  else
    result=FAIL
  fi
  grep '^PERF ' "$log" | sed "s/^/  [$cfg] /"
  if [ "$flag" = "known" ]; then
    if [ $result = PASS ]; then
      known_pass=$((known_pass + 1))
      echo "PASS $suite $name $cfg seed $seed (listed as a known issue, now passes)"
    else
      known_fail=$((known_fail + 1))
      echo "KNOWN $suite $name $cfg seed $seed (listed known issue, log $log)"
    fi
  elif [ $result = PASS ]; then
    pass=$((pass + 1))
    echo "PASS $suite $name $cfg seed $seed"
  else
    fail=$((fail + 1))
    echo "FAIL $suite $name $cfg seed $seed (rc $rc, log $log)"
    tail -n 5 "$log" | sed 's/^/  /'
  fi
done <"$list"

echo "test: $pass passed, $fail failed, $known_fail known issues failing, $known_pass known issues passing"
[ $fail -eq 0 ]
