#!/usr/bin/env bash
# usage: report.sh WORK_HOME [layout], or report.sh WORK_HOME unit MODULE SECONDS
set -euo pipefail
design=bz_home
[[ ${2:-} == unit ]] && design=$3
reports=$1/reports/asap7/$design/base
stat=$reports/synth_stat.txt
fail() {
  echo "report: $*" >&2
  exit 1
}
# One slack figure in ps from a timing log. A corner with no timed path reports about 1e42 ps, which
# is taken as missing, like a figure that is absent, repeated or not a number.
slack_value() {
  local value
  value=$(sed -n "s/^$1: //p" "$2")
  [[ $value =~ ^-?[0-9]{1,9}\.[0-9]+$ ]] || fail "'$1' missing, repeated or not a time in $2"
  echo "$value"
}
[[ -f $stat ]] || fail "missing $stat"

# one unit of the layout flow, in one line
if [[ ${2:-} == unit ]]; then
  check=$1/check.log
  drc=$reports/5_route_drc.rpt
  for file in "$check" "$drc"; do
    [[ -f $file ]] || fail "missing $file"
  done
  # the hierarchy section holds the total where synthesis kept submodules
  section=$(sed -n '/=== design hierarchy ===/,$p' "$stat")
  [[ -n $section ]] || section=$(sed -n "/=== $design ===/,\$p" "$stat")
  cells=$(awk '$1 ~ /^[0-9]+$/ && $NF == "cells" { print $1; exit }' <<<"$section")
  [[ -n $cells ]] || fail "cell count missing in $stat"
  routed=$(sed -n 's/^routed nets: //p' "$check")
  area=$(sed -n 's/^Design area \([0-9.]*\) um^2 \([0-9.]*\)% utilization.*/\1 um2, utilization \2%/p' "$check")
  [[ -n $routed && -n $area ]] || fail "routed nets or area missing in $check"
  # setup and hold, worst and total, at both corners
  declare -A slack
  for name in setup hold; do
    for corner in WC BC; do
      slack[$name$corner]=$(slack_value "worst $name slack $corner" "$check")
      slack[${name}tns$corner]=$(slack_value "total negative $name slack $corner" "$check")
    done
  done
  violations=$(grep -c "violation type" "$drc" || true)
  # hold buffers of the repairs after clock-tree synthesis and global routing, peak memory of any step
  logs=$1/logs/asap7/$design/base
  buffers=$(cat "$logs"/4_1_cts.log "$logs"/5_1_grt.log | awk '/Inserted [0-9]+ hold buffers/ { n += $4 } END { print n + 0 }')
  memory=$(cat "$logs"/*.log | awk '/Peak memory: [0-9]+KB/ { sub(/.*Peak memory: /, ""); kb = $1 + 0; if (kb > m) m = kb }
    END { if (m == "") exit 1; printf "%.1f", m / 1048576 }') || fail "no peak memory in $logs"
  # clock arrival that the port delays start from, after clock-tree synthesis
  latency=$(sed -n 's/^port_latency: .* at \([0-9.]*\) ps (BC) and \([0-9.]*\) ps (WC).*/\1 ps BC, \2 ps WC/p' "$logs"/4_1_cts.log)
  grep -q '^port_latency: no register clock pin' "$logs"/4_1_cts.log && latency="ideal edge, no register"
  [[ -n $latency ]] || fail "no port_latency line in $logs/4_1_cts.log"
  # the final constraints carry the reference pin on every port delay
  final_sdc=$1/results/asap7/$design/base/6_final.sdc
  [[ -f $final_sdc ]] || fail "missing $final_sdc"
  delays=$(grep -c '^set_\(input\|output\)_delay' "$final_sdc" || true)
  referenced=$(grep -c '^set_\(input\|output\)_delay.* -reference_pin ' "$final_sdc" || true)
  if [[ $latency == ideal* ]]; then
    [[ $referenced == 0 ]] || fail "reference pins in $final_sdc of a unit without registers"
  elif [[ $delays == 0 || $referenced != "$delays" ]]; then
    fail "$referenced of $delays port delays in $final_sdc carry the reference pin"
  fi
  # a unit passes with every net routed, no router violation and no negative slack
  verdict=pass
  read -r done_nets _ all_nets <<<"$routed"
  [[ $done_nets == "$all_nets" && $violations == 0 ]] || verdict=FAIL
  for value in "${slack[@]}"; do
    [[ $value == -* ]] && verdict=FAIL
  done
  echo "$design: $verdict, $cells cells, area $area, routed nets $routed, router drc violations $violations," \
    "setup WC ${slack[setupWC]} ps (total ${slack[setuptnsWC]}), setup BC ${slack[setupBC]} ps (total ${slack[setuptnsBC]})," \
    "hold WC ${slack[holdWC]} ps (total ${slack[holdtnsWC]}), hold BC ${slack[holdBC]} ps (total ${slack[holdtnsBC]})," \
    "$buffers hold buffers, port clock $latency, $4 s, peak memory $memory GB"
  [[ $verdict == pass ]]
  exit
fi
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
  # setup and hold, worst and total, at both corners, from the timing run of the netlist
  sta_log=$1/bz_sta.log
  [[ -f $sta_log ]] || fail "missing $sta_log"
  negative=()
  for name in setup hold; do
    for corner in WC BC; do
      worst=$(slack_value "worst $name slack $corner" "$sta_log")
      total=$(slack_value "total negative $name slack $corner" "$sta_log")
      echo "$name slack $corner: worst $worst ps, total $total ps"
      [[ $worst == -* || $total == -* ]] && negative+=("$name $corner")
    done
  done
  if ((${#negative[@]} == 0)); then
    echo "timing: no negative setup or hold slack at either corner"
  else
    echo "timing: negative slack in ${negative[*]}, on the netlist before placement and clock-tree synthesis"
  fi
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
