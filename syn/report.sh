#!/usr/bin/env bash
# usage: report.sh WORK_HOME [layout]
set -euo pipefail
reports=$1/reports/asap7/bz_home/base
stat=$reports/synth_stat.txt
[[ -f $stat ]] || { echo "report: missing $stat" >&2; exit 1; }

# synthesis totals, from the whole-design section of the statistics
sed -n '/=== design hierarchy ===/,$p' "$stat" |
  awk '$1 ~ /^[0-9]+$/ && $NF ~ /^DFF/ { ff += $1 }
       $1 ~ /^[0-9]+$/ && $NF ~ /^fakeram/ { ram += $1 }
       $1 ~ /^[0-9]+$/ && $NF == "cells" { cells = $1 }
       END { print "cells:", cells + 0; print "flip-flops outside macros:", ff + 0; print "macros:", ram + 0 }'
grep -m1 "Chip area for top module" "$stat"

# flip-flops by unit from the netlist timing run
if [[ -f $1/bz_timing.rpt ]]; then
  sed -n '/^flip-flops by unit/,/^macros/p' "$1/bz_timing.rpt"
fi

# routed design
if [[ ${2:-} == layout ]]; then
  finish=$reports/6_finish.rpt
  drc=$reports/5_route_drc.rpt
  for file in "$finish" "$drc"; do
    [[ -f $file ]] || { echo "report: missing $file" >&2; exit 1; }
  done
  grep -E "^(tns|wns|worst slack)" "$finish"
  echo "router drc violations: $(grep -c "violation type" "$drc" || true)"
fi
