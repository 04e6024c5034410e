#!/usr/bin/env bash
# draw: pick 30 rtl lines with shuf (fixed random source) and write dv/mutants.tsv
# add:  a later draw that only adds rows, up to 30, after rows whose lines are gone have left
# add-since REF N: a later draw of N more rows (N even), only on lines changed or added since commit REF
# run:  apply each row of an enabled unit to a copy of the tree and run its test
set -euo pipefail

table=dv/mutants.tsv
enabled=dv/mutants_enabled.txt
work=$(realpath -m "${BUILD:-build}/mutants")
count=30

unit_of() {
  case "$(basename "$1")" in
    bz_sf_*|bz_ram_*) echo sf ;;
    bz_req_buffer*|bz_rb_*) echo rb ;;
    bz_mem_port*|bz_mp_*) echo mp ;;
    bz_data_buf*|bz_db_*) echo db ;;
    bz_io_port*) echo io ;;
    bz_ctrl_events*) echo top ;;
    bz_ctrl*) echo ctrl ;;
    bz_sync*) echo sync ;;
    *) echo top ;;
  esac
}

test_of() {
  case "$1" in
    sf) echo test-sf ;;
    rb) echo test-rb ;;
    mp) echo test-mp ;;
    db) echo test-db ;;
    io) echo test-io ;;
    ctrl) echo test-ctrl ;;
    sync) echo test-sync ;;
    *) echo test-top-mutant ;;
  esac
}

# fixed operator list, tried in this order on each drawn line
mutate() {
  perl -e '
    my $s = $ARGV[0];
    my @ops = (
      [q{==}, q{!=}], [q{!=}, q{==}], [q{&&}, q{||}], [q{||}, q{&&}],
      [q{<=}, q{<}], [q{>=}, q{>}], [q{ < }, q{ <= }], [q{ > }, q{ >= }],
      [q{+ 1}, q{- 1}], [q{- 1}, q{+ 1}], [q{1'"'"'b1}, q{1'"'"'b0}], [q{1'"'"'b0}, q{1'"'"'b1}],
      [q{ & }, q{ | }], [q{ | }, q{ & }], [q{~}, q{}], [q{!}, q{}]);
    for my $op (@ops) {
      my ($from, $to) = @$op;
      if ($from eq q{<=}) {
        my $p = index($s, q{(});
        next if $p < 0 || index($s, q{<=}) < $p;
      }
      my $i = index($s, $from);
      next if $i >= 0 && $from =~ /1$/ && substr($s, $i + length($from)) =~ /^\s*\)\s*\{/;
      if ($i >= 0) { substr($s, $i, length($from)) = $to; print $s; exit 0; }
    }
    exit 1;' "$1"
}

is_control() {
  grep -Eq '\b(if|case)\b|\?|(valid|ready|state|grant|hold|busy|free|done|wait|credit|full|empty|head|tail)[a-z_]*\b' <<<"$1"
}

candidates() {
  local cand=$1
  : >"$cand"
  # The macro tiling is synthesis only and bz_home is wiring only. Lines under `ifndef SYNTHESIS are
  # simulation only and lines under `ifdef BZ_ASAP7 are compiled by the ASAP7 flow only, so neither is
  # drawn. Rows drawn before this rule (M46) keep their lines.
  for f in rtl/bz_*.v; do
    case "$f" in rtl/bz_ram_asap7_*|rtl/bz_home.v) continue ;; esac
    awk -v f="$f" '
      /^[[:space:]]*`(ifdef|ifndef)[[:space:]]/ {
        depth++
        on[depth] = ($1 ~ /ifndef/ && $2 == "SYNTHESIS") || ($1 ~ /ifdef$/ && $2 == "BZ_ASAP7")
        off[depth] = ($1 ~ /ifdef$/ && $2 == "SYNTHESIS") || ($1 ~ /ifndef/ && $2 == "BZ_ASAP7")
        next
      }
      /^[[:space:]]*`else/ { if (depth) { t = on[depth]; on[depth] = off[depth]; off[depth] = t }; next }
      /^[[:space:]]*`endif/ { if (depth) depth--; next }
      { for (d = 1; d <= depth; d++) if (on[d]) next }
      /^[[:space:]]*\/\// { next }
      /^[[:space:]]*(module|input|output|localparam|parameter|`|wire|reg|end|begin|else|default)/ { next }
      /[=!<>&|~+-]/ { gsub(/\t/, " "); print f "\t" FNR "\t" $0 }' "$f" >>"$cand"
  done
}

# pick rows from the shuffled candidates until the table holds count rows, half of them control
pick() {
  local cand=$1 pass=$2 n_ctl=$3 n_dat=$4 id=$5
  openssl enc -aes-256-ctr -pass pass:"$pass" -nosalt </dev/zero 2>/dev/null | head -c 1048576 >"$work/seed" || true
  while IFS=$'\t' read -r f ln text; do
    if awk -F'\t' -v f="$f" -v t="$text" 'FNR > 1 && $4 == f && $6 == t { found = 1 } END { exit !found }' "$table"; then
      continue
    fi
    local new
    new=$(mutate "$text") || continue
    local cls=data
    if is_control "$text"; then cls=control; fi
    if [[ $cls == control && $n_ctl -ge $((count / 2)) ]]; then continue; fi
    if [[ $cls == data && $n_dat -ge $((count / 2)) ]]; then continue; fi
    [[ $cls == control ]] && n_ctl=$((n_ctl + 1)) || n_dat=$((n_dat + 1))
    id=$((id + 1))
    local u
    u=$(unit_of "$f")
    printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$u" "$cls" "$f" "$ln" "$text" "$new" "$(test_of "$u")" >>"$table"
    [[ $((n_ctl + n_dat)) -ge $count ]] && break
  done < <(shuf --random-source="$work/seed" "$cand")
}

draw() {
  if [[ -s $table ]]; then
    echo "mutants: $table exists; later draws only add rows" >&2
    exit 1
  fi
  mkdir -p "$work"
  candidates "$work/candidates.tsv"
  printf 'id\tunit\tclass\tfile\tline\told\tnew\ttest\n' >"$table"
  pick "$work/candidates.tsv" bludenz 0 0 0
  echo "mutants: drew $(($(wc -l <"$table") - 1)) rows into $table"
}

add() {
  [[ -s $table ]] || { echo "mutants: no table $table" >&2; exit 1; }
  mkdir -p "$work"
  local rows n_ctl n_dat last
  rows=$(($(wc -l <"$table") - 1))
  if [[ $rows -ge $count ]]; then
    echo "mutants: $table already holds $rows rows"
    return
  fi
  n_ctl=$(awk -F'\t' 'FNR > 1 && $3 == "control"' "$table" | wc -l)
  n_dat=$(awk -F'\t' 'FNR > 1 && $3 == "data"' "$table" | wc -l)
  last=$(awk -F'\t' 'FNR > 1 { n = substr($1, 2) + 0; if (n > m) m = n } END { print m + 0 }' "$table")
  candidates "$work/candidates.tsv"
  pick "$work/candidates.tsv" "bludenz-$((last + 1))" "$n_ctl" "$n_dat" "$last"
  echo "mutants: added $(($(wc -l <"$table") - 1 - rows)) rows to $table"
}

add_since() {
  local ref=${1:-} n=${2:-}
  [[ -n $ref && $n =~ ^[0-9]+$ && $n -ge 2 && $((n % 2)) -eq 0 ]] || { echo "usage: $0 add-since REF N" >&2; exit 2; }
  [[ -s $table ]] || { echo "mutants: no table $table" >&2; exit 1; }
  git rev-parse -q --verify "$ref^{commit}" >/dev/null || { echo "mutants: no commit $ref" >&2; exit 1; }
  mkdir -p "$work"
  local rows last
  rows=$(($(wc -l <"$table") - 1))
  last=$(awk -F'\t' 'FNR > 1 { n = substr($1, 2) + 0; if (n > m) m = n } END { print m + 0 }' "$table")
  candidates "$work/candidates_all.tsv"

  # new-side line numbers of every hunk since ref, kept only where they are candidates
  git diff -U0 "$ref" -- 'rtl/bz_*.v' | awk '
    /^\+\+\+ / { f = substr($2, 3); next }
    /^@@ / { split($3, a, ","); first = substr(a[1], 2) + 0; n = (2 in a) ? a[2] + 0 : 1
             for (i = 0; i < n; i++) print f "\t" first + i }' >"$work/changed.tsv"
  awk -F'\t' 'NR == FNR { on[$1 "\t" $2] = 1; next } on[$1 "\t" $2]' \
    "$work/changed.tsv" "$work/candidates_all.tsv" >"$work/candidates.tsv"

  # the half-control rule applies to the new rows alone
  local count=$n
  pick "$work/candidates.tsv" "bludenz-$((last + 1))" 0 0 "$last"
  echo "mutants: added $(($(wc -l <"$table") - 1 - rows)) rows changed since $ref to $table"
}

# runs a command while holding one of two lock files, exit code 75 meaning that the slot is taken
run_in_slot() {
  local slot rc
  while :; do
    for slot in 0 1; do
      rc=0
      flock -n -E 75 "$work/sf_slot$slot.lock" "$@" || rc=$?
      [[ $rc != 75 ]] && return $rc
    done
    sleep 2
  done
}

# one row: judge it, then keep only its logs, because every row's build is a full copy
run_one() {
  judge_one "$1"
  if [[ -d $work/$1/build ]]; then
    find "$work/$1/build" -type f ! -name '*.log' ! -name log -delete
  fi
}

# copy the tree, apply the row, run its test; prints one result line
judge_one() {
  local row id unit cls f ln old new tst
  row=$(awk -F'\t' -v id="$1" '$1 == id' "$table")
  if [[ -z $row ]]; then
    echo "$1 ERROR no such row in $table"
    return
  fi
  IFS=$'\t' read -r id unit cls f ln old new tst <<<"$row"
  local dir=$work/$id
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r rtl dv formal Makefile scripts "$dir"/
  # the drawn text is looked up again, nearest to its drawn line, because edits move lines
  local at
  at=$(OLD="$old" LN="$ln" perl -ne 's/\t/ /g; chomp; if ($_ eq $ENV{OLD}) { $d = abs($. - $ENV{LN}); if (!defined $b || $d < $b) { $b = $d; $at = $. } } END { print $at // "" }' "$f")
  if [[ -z $at ]]; then
    echo "$id ERROR line gone at $f:$ln"
    return
  fi
  LN="$at" NEW="$new" perl -i -pe 'if ($. == $ENV{LN}) { $_ = $ENV{NEW} . "\n" }' "$dir/$f"

  # an equivalent row is judged by an eqy proof of its module against the unmutated module
  if [[ $tst == eqy ]]; then
    prove_one "$id" "$dir" "$f" "$at" "$unit"
    return
  fi

  # a top-level row may name its tests after a colon, and only those run, with their seeds from the
  # list of the build that the target names
  local target=${tst%%:*} names="" args=() t seed list=dv/tests/top.list
  [[ $tst == *:* ]] && names=${tst#*:}
  [[ $target == test-top-layout-mutant ]] && list=dv/tests/top_layout.list
  if [[ -n $names ]]; then
    : >"$dir/tests.list"
    for t in ${names//,/ }; do
      seed=$(awk -v t="$t" '$1 == t { print $2 }' "$list")
      if [[ ! $seed =~ ^[0-9]+$ ]]; then
        echo "$id ERROR test $t is not in $list exactly once"
        return
      fi
      echo "$t $seed" >>"$dir/tests.list"
    done
    args+=(MUTANT_LIST="$dir/tests.list")
  fi
  [[ $target == test-top*-mutant ]] && args+=(MUTANT_FIRST=1)

  # Only a failing test kills a row, and a failed bound assertion fails the test it fell in. A wall-clock
  # time-out (TIMEOUT), a crash (CRASH) or a build error is an error of the run, also where earlier tests
  # of a unit run passed.
  # A row that changes which signals the model keeps changes its precompiled header, and then every
  # file misses the compiler cache, so each row's build gets several jobs.
  # The largest file of the filter unit testbench takes about 5.4 GB to compile, so at most two rows
  # of test-sf build and run at once, each holding one of two lock files.
  local start=$SECONDS slot=()
  [[ $target == test-sf ]] && slot=(run_in_slot)
  if "${slot[@]}" make -C "$dir" "$target" BUILD="$dir/build" JOBS="${MUTANT_BUILD_JOBS:-4}" "${args[@]}" >"$dir/log" 2>&1; then
    if grep -q "^$id\b" dv/mutants_waived.txt 2>/dev/null; then
      echo "$id waived $unit $f:$at ($tst, $((SECONDS - start)) s)"
    else
      echo "$id SURVIVED $unit $f:$at ($tst, $((SECONDS - start)) s)"
    fi
  elif [[ $target == test-top*-mutant ]]; then
    if grep -q '^FAIL ' "$dir/log"; then
      echo "$id killed $unit $f:$at by $(grep -m1 '^FAIL ' "$dir/log" | cut -d' ' -f2) ($((SECONDS - start)) s)"
    else
      echo "$id ERROR no test failed, see $dir/log"
    fi
  elif grep -q '^FAIL ' "$dir/log"; then
    echo "$id killed $unit $f:$at by $(grep -m1 '^FAIL ' "$dir/log" | cut -d' ' -f2 | tr -d :) ($tst, $((SECONDS - start)) s)"
  elif grep -q '^TIMEOUT ' "$dir/log"; then
    echo "$id ERROR wall-clock time-out, no test failed, see $dir/log"
  elif grep -q '^CRASH ' "$dir/log"; then
    echo "$id ERROR simulator crash, no test failed, see $dir/log"
  elif grep -Eq '%Error: .*(Assertion failed|\$stop)' "$dir/log"; then
    echo "$id ERROR an assertion failed but no test failed, see $dir/log"
  else
    echo "$id ERROR no test failed, see $dir/log"
  fi
}

# one module per file, so the module of a row is its file name
prove_one() {
  local id=$1 dir=$2 f=$3 at=$4 unit=$5 top gold gate start=$SECONDS
  top=$(basename "$f" .v)
  gold=$(sed "s|^rtl/|$PWD/rtl/|" rtl/bz_home.f | tr '\n' ' ')
  gate=$(sed "s|^rtl/|$dir/rtl/|" rtl/bz_home.f | tr '\n' ' ')
  sed -e "s|@INC@|$PWD/rtl/include|" -e "s|@TOP@|$top|g" -e "s|@GOLD@|$gold|" -e "s|@GATE@|$gate|" \
    formal/eqy/mutant.eqy.in >"$dir/$id.eqy"
  if (cd "$dir" && timeout "${EQY_TIMEOUT:-900}" eqy -f -j "${MUTANT_BUILD_JOBS:-4}" "$id.eqy") >"$dir/log" 2>&1 &&
    grep -q 'Successfully proved designs equivalent' "$dir/log"; then
    echo "$id equivalent $unit $f:$at (eqy, $((SECONDS - start)) s)"
  else
    echo "$id ERROR eqy gave no proof, see $dir/log"
  fi
}

run() {
  [[ -s $table ]] || { echo "mutants: no table $table" >&2; exit 1; }
  [[ -f $enabled ]] || { echo "mutants: no list $enabled" >&2; exit 1; }
  mkdir -p "$work"
  local ids
  if [[ -n ${MUTANT_IDS:-} ]]; then
    ids=$(tr ' ,' '\n\n' <<<"$MUTANT_IDS" | grep .)
  else
    ids=$(awk -F'\t' 'NR == FNR { on[$1] = 1; next } FNR > 1 && on[$2] { print $1 }' "$enabled" "$table")
  fi
  if [[ -z $ids ]]; then
    echo "mutants: no unit enabled" >&2
    exit 1
  fi
  export -f run_one judge_one prove_one run_in_slot
  export table work
  xargs -P "${MUTANT_JOBS:-$(nproc)}" -I{} bash -c 'run_one {}' <<<"$ids" | sort | tee "$work/results.txt"
  local killed survived waived equivalent errors
  killed=$(grep -c ' killed ' "$work/results.txt" || true)
  survived=$(grep -c ' SURVIVED ' "$work/results.txt" || true)
  waived=$(grep -c ' waived ' "$work/results.txt" || true)
  equivalent=$(grep -c ' equivalent ' "$work/results.txt" || true)
  errors=$(grep -c ' ERROR ' "$work/results.txt" || true)
  if [[ $(wc -l <"$work/results.txt") -ne $(wc -l <<<"$ids") ]]; then
    echo "mutants: $(wc -l <<<"$ids") rows started but $(wc -l <"$work/results.txt") results came back" >&2
    errors=$((errors + 1))
  fi
  echo "mutants: $killed killed, $equivalent proved equivalent, $survived survived, $waived waived, $errors errors in $SECONDS s"
  [[ $survived -eq 0 && $errors -eq 0 ]]
}

case "${1:-}" in
  draw) draw ;;
  add) add ;;
  add-since) add_since "${2:-}" "${3:-}" ;;
  run) run ;;
  *) echo "usage: $0 draw|add|add-since REF N|run" >&2; exit 2 ;;
esac
