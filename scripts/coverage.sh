#!/usr/bin/env bash
# usage: coverage.sh BUILD TOP_DIR TOP_LIST
set -euo pipefail
build=$1 top=$2 list=$3
out=$build/coverage_report
exclusions=dv/coverage_exclusions.txt
known=dv/coverage_known_miss.txt
top_known=dv/tests/known_issues.txt
target=90

fail() {
  echo "FAIL coverage: $*"
  exit 1
}

[[ -f $exclusions && -f $known && -f $top_known && -f $list ]] || fail "missing $exclusions, $known, $top_known or $list"
bad=$(grep -Ev '^[[:space:]]*(#|$)|^rtl/[^ ]+\.v(:[0-9]+-[0-9]+)? +[^ ].*$' "$exclusions" || true)
[[ -z $bad ]] || fail "unparsed line in $exclusions: $bad"
bad=$(grep -Ev '^[[:space:]]*(#|$)|^(lines|branches) [0-9]+\.[0-9] +[^ ].*$|^cover [^ ]+ +[^ ].*$' "$known" || true)
[[ -z $bad ]] || fail "unparsed line in $known: $bad"
bad=$(grep -Ev '^[[:space:]]*(#|$)|^[A-Za-z0-9_]+ [0-9]+ +[^ ].*$' "$top_known" || true)
[[ -z $bad ]] || fail "unparsed line in $top_known: $bad"
twice=$(grep -Ev '^[[:space:]]*(#|$)' "$list" | sort | uniq -d || true)
[[ -z $twice ]] || fail "row given twice in $list: $twice"

# The top-level build's failure is ignored by make coverage, so results of an older build would still
# be found here. They count only when the build is newer than its sources and the results newer still.
bin=$top/obj/Vbz_tb_top
[[ -x $bin ]] || fail "no coverage build $bin"
stale=$(find rtl dv/tb dv/tests dv/chk -type f \( -name '*.v' -o -name '*.vh' -o -name '*.sv' -o -name '*.svh' \
  -o -name '*.vlt' -o -name '*.f' \) -newer "$bin" | head -1)
[[ -z $stale ]] || fail "coverage build $bin is older than $stale"

# data of every unit run and of every top-level test
# a test that fails only in the coverage build fails the script, although the report goes on without it
status=0
files=()
for unit in sf rb mp db ctrl io sync; do
  found=$(find "$build/$unit" -maxdepth 1 -name '*.dat' 2>/dev/null)
  [[ -n $found ]] || fail "no coverage data in $build/$unit"
  files+=($found)
done
while read -r t seed; do
  result=$(cat "$top/$t.$seed.status" 2>/dev/null) || fail "no result of top-level test $t $seed"
  [[ $top/$t.$seed.status -nt $bin ]] || fail "result of top-level test $t $seed is older than $bin"
  if [[ $result != pass && -z $(awk -v t="$t" -v s="$seed" '$1 == t && $2 == s' "$top_known") ]]; then
    echo "FAIL coverage build: $t $seed ($result)"
    status=1
  fi
  if [[ -s $top/cov/$t.$seed.dat ]]; then
    files+=("$top/cov/$t.$seed.dat")
  else
    [[ $result != pass ]] || fail "no coverage data from top-level test $t $seed"
    echo "note: $t $seed ($result) left no coverage data"
  fi
done < <(grep -Ev '^[[:space:]]*(#|$)' "$list")

# merge, then drop the instance path and the parameter suffix of rtl points, so that every instance,
# size and testbench adds to one point per source position
rm -rf "$out"
mkdir -p "$out"
verilator_coverage --write "$out/raw.dat" "${files[@]}"
perl -pe 'if (/\x01f\x02rtl\//) { s/\x01h\x02[^\x01\x27]*//; s/(\x01page\x02[^\x01]*?)__[^\x01]*/$1/ }' \
  "$out/raw.dat" >"$out/flat.dat"
verilator_coverage --write "$out/merged.dat" "$out/flat.dat"
verilator_coverage --filter-type line --write-info "$out/line.info" "$out/merged.dat"
verilator_coverage --filter-type branch --write-info "$out/branch.info" "$out/merged.dat"
verilator_coverage --filter-type user --write "$out/user.dat" "$out/merged.dat"
for f in "$out/line.info" "$out/branch.info" "$out/user.dat"; do
  [[ -s $f ]] || fail "verilator_coverage wrote no $f"
done

# per file and total, after the exclusions
awk -v target="$target" '
  FILENAME == ARGV[1] {
    if ($0 ~ /^[[:space:]]*(#|$)/) next
    split($1, part, ":")
    if (part[2] == "") { whole[part[1]] = 1; next }
    split(part[2], range, "-")
    for (n = range[1]; n <= range[2]; n++) excluded[part[1], n] = 1
    next
  }
  /^SF:/ { file = substr($0, 4); sub(/^.*\/rtl\//, "rtl/", file); keep = file ~ /^rtl\/[^\/]+\.v$/ && !(file in whole); next }
  !keep { next }
  /^(DA|BRDA):/ {
    split(substr($0, index($0, ":") + 1), field, ",")
    if ((file, field[1]) in excluded) next
    hit = (substr($0, 1, 2) == "DA" ? field[2] : field[4]) + 0 > 0
  }
  FILENAME == ARGV[2] && /^DA:/ { seen[file] = 1; lines[file]++; lines_hit[file] += hit }
  FILENAME == ARGV[3] && /^DA:/ { seen[file] = 1; single[file, field[1]] = hit }
  FILENAME == ARGV[3] && /^BRDA:/ { multi[file, field[1]] = 1; branches[file]++; branches_hit[file] += hit }
  END {
    for (key in single) {
      split(key, part, SUBSEP)
      if (key in multi) continue
      branches[part[1]]++
      branches_hit[part[1]] += single[key]
    }
    printf "%-28s %20s %20s\n", "file", "lines", "branches"
    n = 0
    for (file in seen) names[++n] = file
    for (i = 2; i <= n; i++)
      for (j = i; j > 1 && names[j - 1] > names[j]; j--) { t = names[j]; names[j] = names[j - 1]; names[j - 1] = t }
    for (i = 1; i <= n; i++) {
      file = names[i]
      printf "%-28s %7d/%-5d %6s %7d/%-5d %6s\n", file, lines_hit[file], lines[file],
        percent(lines_hit[file], lines[file]), branches_hit[file], branches[file],
        percent(branches_hit[file], branches[file])
      total_lines += lines[file]; total_lines_hit += lines_hit[file]
      total_branches += branches[file]; total_branches_hit += branches_hit[file]
    }
    printf "%-28s %7d/%-5d %6s %7d/%-5d %6s\n", "total", total_lines_hit, total_lines,
      percent(total_lines_hit, total_lines), total_branches_hit, total_branches, percent(total_branches_hit, total_branches)
  }
  function percent(hit, all) { return all ? sprintf("%.1f%%", 100 * hit / all) : "-" }' "$exclusions" "$out/line.info" "$out/branch.info" | tee "$out/report.txt"

# every rtl file is measured, excluded, or has no procedural code and so no point
for f in rtl/*.v; do
  grep -q "^$f " "$out/report.txt" && continue
  if grep -q "^$f " "$exclusions"; then
    echo "$f excluded: $(grep "^$f " "$exclusions" | cut -d ' ' -f 2-)"
  elif grep -qx "$f" rtl/bz_home.f && ! grep -Eq '^[[:space:]]*(always|initial|function|task)\b' "$f"; then
    echo "$f has no procedural code, so no line or branch point"
  else
    fail "no coverage data for $f"
  fi
done

# totals against the target, or against the figure of a listed miss
check() {
  local metric=$1 figure=$2 floor reason
  if awk -v f="$figure" -v t="$target" 'BEGIN { exit !(f >= t) }'; then
    echo "PASS $metric $figure% (target $target%)"
    return
  fi
  floor=$(awk -v m="$metric" '$1 == m { print $2 }' "$known")
  reason=$(awk -v m="$metric" '$1 == m { $1 = $2 = ""; sub(/^ +/, ""); print }' "$known")
  if [[ -n $floor ]] && awk -v f="$figure" -v l="$floor" 'BEGIN { exit !(f >= l) }'; then
    echo "MISS $metric $figure% (target $target%, listed at $floor% in $known: $reason)"
  else
    echo "FAIL $metric $figure% (target $target%${floor:+, listed at $floor%})"
    status=1
  fi
}
read -r lines_pct branches_pct < <(awk '$1 == "total" { print $3 + 0, $5 + 0 }' "$out/report.txt")
[[ -n $lines_pct && -n $branches_pct ]] || fail "no total in $out/report.txt"
check lines "$lines_pct"
check branches "$branches_pct"

# cover points of the top-level testbench, by label
points=$(awk -F '\001' '/^C / && index($0, "\001f\002dv/tb/bz_tb_cover.sv\001") {
    for (i = 2; i <= NF; i++) if (substr($i, 1, 2) == "o\002") name = substr($i, 3)
    print name, $NF ~ /\047 [0-9]+$/ ? substr($NF, match($NF, /[0-9]+$/)) : "unparsed"
  }' "$out/user.dat")
[[ -n $points ]] || fail "no cover points in $out/user.dat"
hit=0 total=0
while read -r point count; do
  [[ $count =~ ^[0-9]+$ ]] || fail "unparsed cover point $point in $out/user.dat"
  total=$((total + 1))
  if [[ $count -gt 0 ]]; then
    hit=$((hit + 1))
  elif grep -q "^cover $point " "$known"; then
    echo "MISS cover $point ($(grep "^cover $point " "$known" | cut -d ' ' -f 3-))"
  else
    echo "FAIL cover $point not hit"
    status=1
  fi
done <<<"$points"
echo "cover points: $hit of $total hit"
exit $status
