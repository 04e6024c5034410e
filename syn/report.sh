#!/usr/bin/env bash
# usage: report.sh WORK_HOME [layout]
set -euo pipefail
reports=$1/reports/asap7/bz_home/base
stat=$reports/synth_stat.txt
fail() {
  echo "report: $*" >&2
  exit 1
}
[[ -f $stat ]] || fail "missing $stat"
hier=$(sed -n '/=== design hierarchy ===/,$p' "$stat")
[[ -n $hier ]] || fail "no design hierarchy section in $stat"

# synthesis totals, from the whole-design section of the statistics
totals=$(awk '$1 ~ /^[0-9]+$/ && $NF ~ /^DFF/ { ff += $1; seen_ff = 1 }
              $1 ~ /^[0-9]+$/ && $NF ~ /^fakeram|^fakeregfile/ { ram += $1 }
              $1 ~ /^[0-9]+$/ && $NF == "cells" { cells = $1 }
              END { if (cells == "" || !seen_ff) exit 1
                    print "cells:", cells; print "flip-flops outside macros:", ff; print "macros:", ram + 0 }' \
  <<<"$hier") || fail "cell or flip-flop count missing in $stat"
echo "$totals"
area=$(grep -m1 "Chip area for top module" "$stat") || fail "chip area missing in $stat"
echo "$area"

# flip-flops and cells by unit from the netlist timing run
if [[ ${2:-} != layout ]]; then
  timing=$1/bz_timing.rpt
  [[ -f $timing ]] || fail "missing $timing"
  for table in "flip-flops by unit" "cells by unit"; do
    rows=$(sed -n "/^$table/,/^  total/p" "$timing")
    grep -q '^  total' <<<"$rows" || fail "no table '$table' in $timing"
    echo "$rows"
  done
fi

# routed design
if [[ ${2:-} == layout ]]; then
  finish=$reports/6_finish.rpt
  drc=$reports/5_route_drc.rpt
  for file in "$finish" "$drc"; do
    [[ -f $file ]] || fail "missing $file"
  done
  slack=$(grep -E "^(tns|wns|worst slack)" "$finish") || fail "no slack lines in $finish"
  echo "$slack"
  echo "router drc violations: $(grep -c "violation type" "$drc" || true)"
fi
