#!/usr/bin/env bash
# usage: top_tests.sh BINARY LIST KNOWN_ISSUES DIR JOBS TIMEOUT
set -uo pipefail
bin=$1 list=$2 known=$3 dir=$4 jobs=$5 limit=$6

fail() {
  echo "FAIL test-top: $*"
  exit 1
}

[[ -x $bin && -f $list && -f $known ]] || fail "missing $bin, $list or $known"
bad=$(grep -Ev '^[[:space:]]*(#|$)|^[A-Za-z0-9_]+ [0-9]+$' "$list")
[[ -z $bad ]] || fail "unparsed line in $list: $bad"
bad=$(grep -Ev '^[[:space:]]*(#|$)|^[A-Za-z0-9_]+ [0-9]+ +[^ ].*$' "$known")
[[ -z $bad ]] || fail "unparsed line in $known: $bad"

# every run keeps its own log, status and coverage file, named by test and seed
tests=$(grep -Ev '^[[:space:]]*(#|$)' "$list")
twice=$(sort <<<"$tests" | uniq -d)
[[ -z $twice ]] || fail "row given twice in $list: $twice"
mkdir -p "$dir/cov"
while read -r t seed; do
  rm -f "$dir/$t.$seed.status" "$dir/cov/$t.$seed.dat"
done <<<"$tests"

# one test, its status file written last
run_one() {
  local t=$1 seed=$2 rc=0
  local log=$dir/$t.$seed.log status=$dir/$t.$seed.status
  timeout "$limit" "$bin" +TEST="$t" +SEED="$seed" +verilator+rand+reset+2 +verilator+seed+"$seed" \
    +verilator+coverage+file+"$dir/cov/$t.$seed.dat" >"$log" 2>&1 || rc=$?
  if [[ $rc -eq 0 ]] && grep -q "^TEST $t PASS" "$log" && ! grep -q '%Error' "$log"; then
    echo pass >"$status"
  elif [[ $rc -eq 124 ]]; then
    echo "timed out after $limit s" >"$status"
  elif [[ $rc -eq 0 ]] && grep -q '%Error' "$log"; then
    echo "exit status 0 after $(grep -m1 -o '%Error: .*' "$log")" >"$status"
  elif [[ $rc -eq 0 ]]; then
    echo "no PASS line" >"$status"
  else
    echo "exit status $rc$(grep -m1 -o '%Error: .*' "$log" | sed 's/^/, /')" >"$status"
  fi
}
export -f run_one
export bin dir limit

xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' run <<<"$tests" &
runner=$!

# report in list order as the results arrive
# a known issue is one test on one seed, so the same test on another seed still fails
pass=0 fail=0 xfail=0 xpass=0
while read -r t seed; do
  while [[ ! -e $dir/$t.$seed.status ]] && kill -0 "$runner" 2>/dev/null; do
    sleep 1
  done
  status=$(cat "$dir/$t.$seed.status" 2>/dev/null || echo "no result")
  log=$dir/$t.$seed.log
  listed=$(awk -v t="$t" -v s="$seed" '$1 == t && $2 == s' "$known")
  if [[ $status == pass && -n $listed ]]; then
    echo "XPASS $t $seed (listed in $known, see $log)"
    xpass=$((xpass + 1))
  elif [[ $status == pass ]]; then
    echo "PASS $t $seed"
    pass=$((pass + 1))
  elif [[ -n $listed ]]; then
    echo "XFAIL $t $seed ($status, see $log)"
    xfail=$((xfail + 1))
  else
    echo "FAIL $t $seed ($status, see $log)"
    fail=$((fail + 1))
  fi
done <<<"$tests"
wait "$runner"

echo "$pass passed, $fail failed, $xfail known issues failed, $xpass known issues passed"
[[ $fail -eq 0 ]]
