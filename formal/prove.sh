#!/usr/bin/env bash
# usage: formal/prove.sh SBY_FILE BUILD_DIR TIMEOUT_SECONDS
set -u -o pipefail

sby_file=$1
build=$2
limit=$3

dir=$(dirname "$sby_file")
name=$(basename "$sby_file" .sby)
unit=$(basename "$dir")
work=$(realpath -m "$build/$name")
log=$build/$name.log
mkdir -p "$build"

# mode and depth from the options
mode=$(awk '$1 == "mode" { print $2 }' "$sby_file")
depth=$(awk '$1 == "depth" { print $2 }' "$sby_file")
case "$mode" in
  prove) bound="k-induction depth $depth, unbounded" ;;
  bmc) bound="bmc depth $depth, bounded to $depth cycles" ;;
  *)
    echo "FAIL $unit/$name: no mode prove or bmc in $sby_file"
    exit 1
    ;;
esac

# the labelled assertions of the proof wrapper are its properties
wrapper=$dir/${name}_fv.sv
if [ ! -f "$wrapper" ]; then
  echo "FAIL $unit/$name: no wrapper $wrapper"
  exit 1
fi
properties=$(awk '
  label != "" && $1 ~ /^assert/ { print label }
  { label = "" }
  /^ *[a-z_][a-z0-9_]* *: *assert *\(/ { sub(/ *:.*/, ""); print $1; next }
  /^ *[a-z_][a-z0-9_]* *: *$/ { sub(/ *:.*/, ""); label = $1 }
' "$wrapper")
if [ -z "$properties" ]; then
  echo "FAIL $unit/$name: no labelled assertion in $wrapper"
  exit 1
fi

start=$(date +%s)
rc=0
(cd "$dir" && timeout "$limit" sby -f -d "$work" "$name.sby") > "$log" 2>&1 || rc=$?
seconds=$(($(date +%s) - start))

status=$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' "$log" | tail -1)
if [ "$rc" -eq 124 ]; then
  status=TIMEOUT
elif [ -z "$status" ]; then
  status=ERROR
fi
failed=$(sed -n 's/.*Assert failed in [a-z0-9_]*: \([a-z_][a-z0-9_]*\)$/\1/p' "$log" | sort -u)

fail=0
for p in $properties; do
  if [ "$status" = PASS ]; then
    echo "PASS $unit/$name $p: $bound, proof ${seconds} s"
  elif [ "$status" = FAIL ] && echo "$failed" | grep -qx "$p"; then
    echo "FAIL $unit/$name $p: counterexample, see $log"
    fail=1
  else
    echo "FAIL $unit/$name $p: proof ended $status, undecided, see $log"
    fail=1
  fi
done
exit $fail
