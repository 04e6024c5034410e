#!/usr/bin/env bash
# usage: top_tests.sh BINARY LIST KNOWN_ISSUES DIR JOBS TIMEOUT
set -uo pipefail
bin=$1 list=$2 known=$3 dir=$4 jobs=$5 limit=$6

[[ -x $bin && -f $list && -f $known ]] || { echo "FAIL test-top: missing $bin, $list or $known"; exit 1; }
mkdir -p "$dir/cov"
tests=$(grep -Ev '^[[:space:]]*(#|$)' "$list")
while read -r t seed; do
  rm -f "$dir/$t.status" "$dir/cov/$t.dat"
done <<<"$tests"

# one test, its status file written last
run_one() {
  local t=$1 seed=$2 rc=0
  timeout "$limit" "$bin" +TEST="$t" +SEED="$seed" +verilator+rand+reset+2 +verilator+seed+"$seed" \
    +verilator+coverage+file+"$dir/cov/$t.dat" >"$dir/$t.log" 2>&1 || rc=$?
  if [[ $rc -eq 0 ]] && grep -q "^TEST $t PASS" "$dir/$t.log" && ! grep -q '%Error' "$dir/$t.log"; then
    echo pass >"$dir/$t.status"
  elif [[ $rc -eq 124 ]]; then
    echo "timed out after $limit s" >"$dir/$t.status"
  elif [[ $rc -eq 0 ]] && grep -q '%Error' "$dir/$t.log"; then
    echo "exit status 0 after $(grep -m1 -o '%Error: .*' "$dir/$t.log")" >"$dir/$t.status"
  elif [[ $rc -eq 0 ]]; then
    echo "no PASS line" >"$dir/$t.status"
  else
    echo "exit status $rc$(grep -m1 -o '%Error: .*' "$dir/$t.log" | sed 's/^/, /')" >"$dir/$t.status"
  fi
}
export -f run_one
export bin dir limit

xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' run <<<"$tests" &
runner=$!

# report in list order as the results arrive
pass=0 fail=0 xfail=0 xpass=0
while read -r t seed; do
  while [[ ! -e $dir/$t.status ]] && kill -0 "$runner" 2>/dev/null; do
    sleep 1
  done
  status=$(cat "$dir/$t.status" 2>/dev/null || echo "no result")
  listed=0
  grep -q "^$t " "$known" && listed=1
  if [[ $status == pass && $listed -eq 1 ]]; then
    echo "XPASS $t (listed in $known, see $dir/$t.log)"
    xpass=$((xpass + 1))
  elif [[ $status == pass ]]; then
    echo "PASS $t"
    pass=$((pass + 1))
  elif [[ $listed -eq 1 ]]; then
    echo "XFAIL $t ($status, see $dir/$t.log)"
    xfail=$((xfail + 1))
  else
    echo "FAIL $t ($status, see $dir/$t.log)"
    fail=$((fail + 1))
  fi
done <<<"$tests"
wait "$runner"

echo "$pass passed, $fail failed, $xfail known issues failed, $xpass known issues passed"
[[ $fail -eq 0 ]]
