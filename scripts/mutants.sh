#!/usr/bin/env bash
set -uo pipefail

BUILD=${BUILD:-build}
OUT=$BUILD/mutants
JOBS=${JOBS:-$(nproc)}
MUTANT_TIMEOUT=${MUTANT_TIMEOUT:-900}
MUTANT_SEED=${MUTANT_SEED:-saone-sbm}
TABLE=dv/mutants/mutants.tsv
WAIVED=dv/mutants/waived.tsv
UNITS=dv/mutants/units.txt
HEADER=$'id\tfile\tline\tclass\told\tnew\ttest'
MAX_WAIVED=2
SCRIPTS=$(cd "$(dirname "$0")" && pwd)

die() {
  echo "mutants: $*" >&2
  exit 2
}

unit_files() {
  local unit=$1
  case "$unit" in
    link_mem) ls rtl/sbm_link_*.v 2>/dev/null ;;
    *) ls rtl/sbm_"$unit".v rtl/sbm_"$unit"_*.v 2>/dev/null ;;
  esac
}

# the test that should catch a fault of the unit
unit_test() {
  local unit=$1
  if [ -n "${TEST:-}" ]; then
    echo "$TEST"
    return
  fi
  if [ -d "dv/unit/$unit" ]; then
    echo "unit_$unit"
    return
  fi
  case "$unit" in
    occupancy) echo unit_admit ;;
    pushout) echo unit_link_mem ;;
    tree_pipe) echo unit_addr_tree ;;
    stats) echo unit_csr ;;
    *) awk -F '\t' '$1 != "" && $1 !~ /^#/ { print $1; exit }' dv/tests/list.tsv 2>/dev/null ;;
  esac
}

random_source() {
  openssl enc -aes-256-ctr -pass pass:"$1" -nosalt -pbkdf2 </dev/zero 2>/dev/null
}

rows() {
  [ -f "$TABLE" ] || die "$TABLE not found"
  awk -F '\t' 'NR > 1 && $1 != ""' "$TABLE"
}

draw() {
  local unit=$1 count=$2
  shift 2
  local -a files
  if [ "$#" -gt 0 ]; then
    files=("$@")
  else
    mapfile -t files < <(unit_files "$unit")
  fi
  [ "${#files[@]}" -gt 0 ] || die "no files for unit $unit"
  [[ "$count" =~ ^[1-9][0-9]*$ ]] || die "COUNT must be a positive number"
  command -v openssl >/dev/null || die "openssl is needed for a repeatable draw"

  local test
  test=$(unit_test "$unit")
  [ -n "$test" ] || die "no test for unit $unit (set TEST)"
  if ! scripts/tests.sh names | cut -f 1 | grep -q -x -F "$test"; then
    die "test $test does not exist (set TEST to one of: scripts/tests.sh names)"
  fi

  [ -f "$TABLE" ] || echo "$HEADER" >"$TABLE"
  mkdir -p "$OUT"
  local pool=$OUT/pool_$unit.tsv
  local drawn=$OUT/drawn_$unit.tsv

  # lines already in the table are never drawn again
  python3 "$SCRIPTS/mutate.py" candidates "${files[@]}" |
    awk -F '\t' -v table="$TABLE" '
      BEGIN { while ((getline row < table) > 0) { split(row, f, "\t"); seen[f[2] "\t" f[3]] = 1; seen[f[2] "\t" f[5]] = 1 } }
      !(($1 "\t" $2) in seen) && !(($1 "\t" $4) in seen)' >"$pool"

  local existing control_count data_count
  existing=$(rows | awk -F '\t' -v unit="$unit" 'index($1, unit "-") == 1' | wc -l)
  control_count=$(((count + 1) / 2))
  data_count=$((count - control_count))

  local seed="$MUTANT_SEED-$unit-$existing"
  {
    awk -F '\t' '$3 == "control"' "$pool" | shuf --random-source=<(random_source "$seed-control") | head -n "$control_count"
    awk -F '\t' '$3 == "data"' "$pool" | shuf --random-source=<(random_source "$seed-data") | head -n "$data_count"
  } >"$drawn"

  # one class short: the other fills up
  local have
  have=$(wc -l <"$drawn")
  if [ "$have" -lt "$count" ]; then
    echo "mutants: only $have of $count lines from the split, filling from either class" >&2
    shuf --random-source=<(random_source "$seed-fill") "$pool" |
      grep -v -x -F -f "$drawn" | head -n "$((count - have))" >>"$drawn"
  fi

  # numbers continue after the highest one the unit ever had, since removed rows leave gaps
  local highest
  highest=$(rows | awk -F '\t' -v unit="$unit" 'index($1, unit "-") == 1 { n = substr($1, length(unit) + 2) + 0; if (n > max) max = n } END { print max + 0 }')
  local number=$highest first=$highest file line class old new
  while IFS=$'\t' read -r file line class old new; do
    number=$((number + 1))
    printf '%s-%02d\t%s\t%s\t%s\t%s\t%s\t%s\n' "$unit" "$number" "$file" "$line" "$class" "$old" "$new" "$test" >>"$TABLE"
    printf '%s-%02d  %s:%s  %s\n' "$unit" "$number" "$file" "$line" "$class"
  done < <(sort -t $'\t' -k 1,1 -k 2,2n "$drawn")
  echo "added $((number - first)) rows to $TABLE"
}

waived_reason() {
  [ -f "$WAIVED" ] || return 1
  awk -F '\t' -v id="$1" '$1 == id { print ($2 == "" ? "no reason given" : $2); found = 1 } END { exit !found }' "$WAIVED"
}

# a tree that shares everything with the repository but rtl/
make_tree() {
  local dir=$1 root entry
  root=$(pwd)
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r rtl "$dir/rtl"
  for entry in * .[!.]*; do
    case "$entry" in
      rtl | build | .git | '.[!.]*') continue ;;
    esac
    [ -e "$entry" ] && ln -s "$root/$entry" "$dir/$entry"
  done
}

# outcome: killed, survived, build, timeout, gone or error
run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local dir=$OUT/$id result=$OUT/$id.result used rc

  make_tree "$dir"
  if ! used=$(python3 "$SCRIPTS/mutate.py" apply "$dir/$file" "$line" "$old" "$new"); then
    printf 'gone\tline %s of %s no longer holds the old text (%s)\n' "$line" "$file" "$used" >"$result"
    return
  fi

  # the first error decides, as the test passed on the unchanged design; without the
  # limit a mutant that breaks a handshake can run on to its time limit
  (cd "$dir" && BUILD=build TEST_TIMEOUT=$MUTANT_TIMEOUT SIM_ERROR_LIMIT=1 \
    scripts/tests.sh run "$test" >/dev/null 2>&1)
  rc=$?
  case "$rc" in
    0) printf 'survived\t%s passes\n' "$test" >"$result" ;;
    1) printf 'killed\t%s fails\n' "$test" >"$result" ;;
    2) printf 'build\tdoes not build, remove the row\n' >"$result" ;;
    3) printf 'timeout\twall-clock limit, not a kill\n' >"$result" ;;
    *) printf 'error\tthe test could not run (exit %s)\n' "$rc" >"$result" ;;
  esac
  [ "$used" = "$line" ] || sed -i "s/\$/ (line moved to $used)/" "$result"
  [ "${KEEP_TREES:-0}" = 1 ] || rm -rf "$dir"
}

run() {
  local selected=$OUT/selected.tsv
  mkdir -p "$OUT"
  [ -f "$TABLE" ] || die "$TABLE not found"
  if [ -f "$WAIVED" ]; then
    local waived
    waived=$(awk -F '\t' '$1 != "" && $1 !~ /^#/' "$WAIVED" | wc -l)
    [ "$waived" -le "$MAX_WAIVED" ] || die "$WAIVED holds $waived rows, at most $MAX_WAIVED are allowed"
  fi

  if [ "${1:-}" = --units ]; then
    [ -f "$UNITS" ] || die "$UNITS not found"
    local units
    units=$(grep -v -E '^\s*(#|$)' "$UNITS" | tr -d ' ' | tr '\n' ' ')
    rows | awk -F '\t' -v units="$units" '
      BEGIN { n = split(units, list, " "); for (i = 1; i <= n; i++) wanted[list[i]] = 1 }
      { unit = $1; sub(/-[0-9]+$/, "", unit); if (unit in wanted) print }' >"$selected"
    if [ ! -s "$selected" ]; then
      echo "no rows for the units in $UNITS (${units:-none listed})"
      echo "0 passed, 0 failed"
      return 0
    fi
  elif [ "$#" -gt 0 ]; then
    : >"$selected"
    local id
    for id in "$@"; do
      rows | awk -F '\t' -v id="$id" '$1 == id' >>"$selected"
      grep -q -P "^\Q$id\E\t" "$selected" || die "no row $id in $TABLE"
    done
  else
    rows >"$selected"
  fi

  # every test must pass on the unchanged design, or its kills mean nothing
  local test baseline_failed=""
  rm -f "$OUT"/baseline_*.status
  cut -f 7 "$selected" | sort -u >"$OUT/baselines.txt"
  xargs -P "$JOBS" -n 1 "$0" baseline <"$OUT/baselines.txt"
  while read -r test; do
    if [ "$(cat "$OUT/baseline_$test.status" 2>/dev/null)" = pass ]; then
      echo "baseline $test: pass"
    else
      echo "baseline $test: fails, its rows cannot be judged ($(tail -n 1 "$OUT/baseline_$test.txt"))"
      baseline_failed="$baseline_failed $test"
    fi
  done <"$OUT/baselines.txt"

  local to_run=$OUT/to_run.tsv
  : >"$to_run"
  while IFS=$'\t' read -r id file line class old new test; do
    rm -f "$OUT/$id.result"
    if waived_reason "$id" >/dev/null; then
      continue
    fi
    if [[ " $baseline_failed " == *" $test "* ]]; then
      printf 'error\tbaseline of %s fails\n' "$test" >"$OUT/$id.result"
      continue
    fi
    printf '%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$file" "$line" "$old" "$new" "$test" >>"$to_run"
  done <"$selected"

  # the rows of the longest tests first, by the test stage's time where it ran
  if [ -s "$to_run" ]; then
    while IFS=$'\t' read -r id file line old new test; do
      printf '%s\t' "$(cut -f 2 "$BUILD/test/$test.result" 2>/dev/null || echo 0)"
      printf '%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$file" "$line" "$old" "$new" "$test"
    done <"$to_run" | sort -t $'\t' -k 1,1nr -s | cut -f 2- >"$to_run.sorted"
    mv "$to_run.sorted" "$to_run"
    echo "running $(wc -l <"$to_run") mutants on $JOBS jobs"
    awk '{ print NR }' "$to_run" | xargs -P "$JOBS" -n 1 "$0" one "$to_run"
  fi

  local killed=0 failed=0 waived_count=0 status detail reason
  echo
  echo "summary"
  while IFS=$'\t' read -r id file line class old new test; do
    if reason=$(waived_reason "$id"); then
      printf '  %-9s %-16s %s:%s  %s\n' waived "$id" "$file" "$line" "$reason"
      waived_count=$((waived_count + 1))
      continue
    fi
    if [ -f "$OUT/$id.result" ]; then
      IFS=$'\t' read -r status detail <"$OUT/$id.result"
    else
      status=error
      detail="no result"
    fi
    # a survivor with an equivalence proof counts once the proof passes
    if [ "$status" = survived ] && [ -f "dv/mutants/equivalence/$id.eqy" ]; then
      if BUILD=$BUILD dv/mutants/equivalence/prove.sh "$id" >"$OUT/$id.proof.txt" 2>&1; then
        status=proved
        detail="equivalent, dv/mutants/equivalence/$id.eqy"
      else
        detail="$detail, equivalence proof failed ($(tail -n 1 "$OUT/$id.proof.txt"))"
      fi
    fi
    printf '  %-9s %-16s %s:%s  %-7s %s\n' "$status" "$id" "$file" "$line" "$class" "$detail"
    if [ "$status" = killed ] || [ "$status" = proved ]; then
      killed=$((killed + 1))
    else
      failed=$((failed + 1))
    fi
  done <"$selected"
  [ "$waived_count" -gt 0 ] && echo "$waived_count waived, not counted"
  echo "$killed passed, $failed failed"
  [ "$failed" -eq 0 ]
}

case "${1:-}" in
  draw)
    [ "$#" -ge 3 ] || die "usage: $0 draw UNIT COUNT [FILE...]"
    shift
    draw "$@"
    ;;
  run)
    shift
    run "$@"
    ;;
  baseline)
    # a pass of the test stage with the same seed and arguments stands, unless a
    # source changed after it
    earlier=$BUILD/test/$2
    row=$(scripts/tests.sh names | awk -F '\t' -v name="$2" '$1 == name { print $2 "\t" $3; exit }')
    if [ -f "$earlier.result" ] && [ -f "$earlier.run" ] &&
      [ "$(cut -f 1 "$earlier.result")" = pass ] &&
      [ "$(cut -f 2,3 "$earlier.run")" = "$row" ] &&
      [ -z "$(find rtl dv tools scripts -type f -newer "$earlier.result" -print -quit)" ]; then
      echo "$2: pass of $earlier.result reused ($(cut -f 3 "$earlier.result"))" >"$OUT/baseline_$2.txt"
      echo pass >"$OUT/baseline_$2.status"
    elif BUILD=$BUILD scripts/tests.sh run "$2" >"$OUT/baseline_$2.txt" 2>&1; then
      echo pass >"$OUT/baseline_$2.status"
    else
      echo fail >"$OUT/baseline_$2.status"
    fi
    ;;
  one)
    IFS=$'\t' read -r id file line old new test < <(sed -n "${3}p" "$2")
    run_one "$id" "$file" "$line" "$old" "$new" "$test"
    printf '  %-9s %s\n' "$(cut -f 1 "$OUT/$id.result")" "$id"
    ;;
  *)
    die "usage: $0 draw UNIT COUNT [FILE...] | run [ID... | --units]"
    ;;
esac
