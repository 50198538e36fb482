#!/usr/bin/env bash
set -uo pipefail

BUILD=${BUILD:-build}
OUT=$BUILD/test
JOBS=${JOBS:-$(nproc)}
CC=${CC:-gcc}
CFLAGS=${CFLAGS:--O2 -Wall -std=c99}
# a wall-clock guard only, as every test also has its own cycle limit
TEST_TIMEOUT=${TEST_TIMEOUT:-1800}
SIM=${SIM:-}
# the lines in which the simulator reports an error, set with SIM
SIM_ERROR_LINE=${SIM_ERROR_LINE:-}

MODEL_SOURCES="dv/model/test_model.c dv/model/sbm_model.c"
TB_LIST=dv/tb/tb.f
TEST_LIST=dv/tests/list.tsv
KNOWN_ISSUES=dv/tests/known_issues.tsv

die() {
  echo "tests: $*" >&2
  exit 4
}

# run table: name, kind, seed, arguments
collect() {
  local kind=$1
  local dir name seed args extra

  if [ "$kind" = all ] || [ "$kind" = model ]; then
    printf 'model\tmodel\t0\t\n'
    printf 'loop_model\tloop\t1\t\n'
  fi

  if [ "$kind" = all ] || [ "$kind" = unit ]; then
    for dir in dv/unit/*/; do
      [ -d "$dir" ] || continue
      name=$(basename "$dir")
      printf 'unit_%s\tunit\t1\t\n' "$name"
    done
  fi

  if [ "$kind" = all ] || [ "$kind" = list ]; then
    if [ ! -f "$TEST_LIST" ]; then
      printf 'test_list\tmissing\t0\t\n'
      return
    fi
    while IFS=$'\t' read -r name seed args extra || [ -n "$name" ]; do
      case "$name" in
        '' | '#'*) continue ;;
      esac
      if [ -n "${extra:-}" ] || ! [[ "$seed" =~ ^[0-9]+$ ]]; then
        printf '%s\tmalformed\t0\t\n' "$name"
        continue
      fi
      printf '%s\tlist\t%s\t%s\n' "$name" "$seed" "${args:-}"
    done <"$TEST_LIST"
  fi
}

# result file: status, seconds, detail
write_result() {
  printf '%s\t%s\t%s\n' "$2" "$3" "$4" >"$OUT/$1.result"
}

# A failed run with an entry in the known issues counts as known only when it
# ran to its end and every error line of its log matches the entry's check.
# The verdict file holds known or fail, then the reason or what differs.
write_known() {
  local name=$1 status=$2 ended=$3 log=$4 why
  rm -f "$OUT/$name.known"
  [ "$status" = pass ] && return
  scripts/known_issue.sh listed "$name" || return
  if [ "$status" != fail ] || [ "$ended" -eq 0 ]; then
    printf 'fail\tdid not run to its end (%s)\n' "$status" >"$OUT/$name.known"
  elif why=$(scripts/known_issue.sh check "$name" "$log" "$SIM_ERROR_LINE"); then
    printf 'known\t%s\n' "$why" >"$OUT/$name.known"
  else
    printf 'fail\t%s\n' "$why" >"$OUT/$name.known"
  fi
}

# status: pass, fail, build, timeout or missing
run_one() {
  local name=$1 kind=$2 seed=$3 args=$4
  local log=$OUT/$name.log
  local start rc status detail line passed failed ended
  local -a words=()
  read -r -a words <<<"$args"

  start=$(date +%s)
  rm -f "$OUT/$name.result" "$OUT/$name.run"
  : >"$log"

  case "$kind" in
    model)
      local missing=""
      for source in $MODEL_SOURCES; do
        [ -f "$source" ] || missing="$missing $source"
      done
      if [ -n "$missing" ]; then
        echo "missing:$missing" >>"$log"
        rc=4
      else
        mkdir -p "$OUT/model"
        # shellcheck disable=SC2086
        if $CC $CFLAGS -o "$OUT/model/test_model" $MODEL_SOURCES >>"$log" 2>&1; then
          timeout --kill-after=10 "$TEST_TIMEOUT" "$OUT/model/test_model" >>"$log" 2>&1
          rc=$?
          [ "$rc" -eq 2 ] && rc=1
        else
          rc=2
        fi
      fi
      ;;
    loop)
      timeout --kill-after=10 "$TEST_TIMEOUT" \
        make --no-print-directory -s loop-model BUILD="$BUILD" LOOP_SEED="$seed" >>"$log" 2>&1
      rc=$?
      ;;
    unit)
      local files=dv/unit/${name#unit_}/files.f
      if [ ! -f "$files" ]; then
        echo "missing: $files" >>"$log"
        rc=4
      else
        timeout --kill-after=10 "$TEST_TIMEOUT" \
          $SIM "$files" "tb_${name#unit_}" "$seed" >>"$log" 2>&1
        rc=$?
      fi
      ;;
    list)
      if [ ! -f "$TB_LIST" ]; then
        echo "missing: $TB_LIST" >>"$log"
        rc=4
      else
        timeout --kill-after=10 "$TEST_TIMEOUT" \
          $SIM "$TB_LIST" tb "$seed" "${words[@]}" >>"$log" 2>&1
        rc=$?
      fi
      ;;
    missing)
      echo "missing: $TEST_LIST" >>"$log"
      rc=4
      ;;
    malformed)
      echo "malformed line in $TEST_LIST (want name, seed, arguments)" >>"$log"
      rc=4
      ;;
    *)
      echo "unknown run kind $kind" >>"$log"
      rc=4
      ;;
  esac

  # the last tally line decides, and it must count at least one check
  line=$(grep -E -o '[0-9]+ passed, [0-9]+ failed' "$log" | tail -n 1)
  passed=${line%% passed*}
  failed=${line#*, }
  failed=${failed%% failed*}

  case "$rc" in
    0)
      if [ -z "$line" ]; then
        status=fail
        detail="no 'N passed, M failed' line"
      elif [ "$failed" -ne 0 ] || [ "$passed" -eq 0 ]; then
        status=fail
        detail=$line
      else
        status=pass
        detail=$line
      fi
      ;;
    2)
      status=build
      detail="did not build"
      ;;
    4)
      status=missing
      detail=$(tail -n 1 "$log")
      ;;
    124 | 137)
      status=timeout
      detail="wall-clock limit of $TEST_TIMEOUT s"
      ;;
    *)
      status=fail
      detail="exit $rc${line:+, $line}"
      ;;
  esac
  write_result "$name" "$status" "$(($(date +%s) - start))" "$detail"
  ended=0
  [ "$rc" -le 1 ] && [ -n "$line" ] && ended=1
  write_known "$name" "$status" "$ended" "$log"
  # what the result was run with, so that a later step can tell whether it may reuse it
  printf '%s\t%s\t%s\n' "$kind" "$seed" "$args" >"$OUT/$name.run"
  printf '  %-8s %s\n' "$status" "$name"
}

summary() {
  local table=$1
  local name kind seed args status seconds detail verdict reason
  local passed=0 failed=0 known=0

  echo
  echo "summary"
  while IFS=$'\t' read -r name kind seed args; do
    if [ -f "$OUT/$name.result" ]; then
      IFS=$'\t' read -r status seconds detail <"$OUT/$name.result"
    else
      status=fail
      seconds=0
      detail="no result"
    fi
    verdict=""
    reason=""
    [ -f "$OUT/$name.known" ] && IFS=$'\t' read -r verdict reason <"$OUT/$name.known"
    if [ "$status" = pass ] && scripts/known_issue.sh listed "$name"; then
      printf '  %-8s %-28s %5ss  known issue passes, remove it from %s\n' fixed "$name" "$seconds" "$KNOWN_ISSUES"
      passed=$((passed + 1))
    elif [ "$verdict" = known ]; then
      printf '  %-8s %-28s %5ss  %s (%s)\n' known "$name" "$seconds" "$detail" "$reason"
      known=$((known + 1))
    elif [ "$verdict" = fail ]; then
      printf '  %-8s %-28s %5ss  %s, not its known failure: %s, log %s\n' "$status" "$name" \
        "$seconds" "$detail" "$reason" "$OUT/$name.log"
      failed=$((failed + 1))
    elif [ "$status" = pass ]; then
      printf '  %-8s %-28s %5ss  %s\n' pass "$name" "$seconds" "$detail"
      passed=$((passed + 1))
    else
      printf '  %-8s %-28s %5ss  %s, log %s\n' "$status" "$name" "$seconds" "$detail" "$OUT/$name.log"
      failed=$((failed + 1))
    fi
  done <"$table"

  if [ -f "$KNOWN_ISSUES" ]; then
    while IFS=$'\t' read -r name _; do
      case "$name" in '' | '#'*) continue ;; esac
      if ! cut -f 1 "$table" | grep -q -x -F "$name"; then
        [ "$(basename "$table")" = runs.tsv ] &&
          printf '  %-8s %-28s names no run, remove it from %s\n' stale "$name" "$KNOWN_ISSUES"
      fi
    done <"$KNOWN_ISSUES"
  fi

  [ "$known" -gt 0 ] && echo "$known known failures, not counted"
  echo "$passed passed, $failed failed"
  [ "$failed" -eq 0 ]
}

run_table() {
  local table=$1
  local count
  count=$(wc -l <"$table")
  [ "$count" -gt 0 ] || die "nothing to run"

  # the model self-test goes first, the simulations share the cores
  if [ "$(head -n 1 "$table" | cut -f 2)" = model ]; then
    IFS=$'\t' read -r name kind seed args < <(head -n 1 "$table")
    run_one "$name" "$kind" "$seed" "$args"
    tail -n +2 "$table" >"$table.rest"
  else
    cp "$table" "$table.rest"
  fi

  if [ -s "$table.rest" ]; then
    awk '{ print NR }' "$table.rest" |
      xargs -P "$JOBS" -n 1 "$0" one "$table.rest"
  fi
}

mode=${1:-all}
[ "$mode" = names ] || mkdir -p "$OUT"

case "$mode" in
  all | model | unit | list)
    [ -n "$SIM" ] || [ "$mode" = model ] || die "SIM is not set (run through make)"
    table=$OUT/runs.tsv
    [ "$mode" = all ] || table=$OUT/runs_$mode.tsv
    collect "$mode" >"$table"
    dups=$(cut -f 1 "$table" | sort | uniq -d)
    [ -z "$dups" ] || die "duplicate run names: $dups"
    echo "running $(wc -l <"$table") tests on $JOBS jobs, logs in $OUT"
    run_table "$table"
    summary "$table"
    ;;
  one)
    IFS=$'\t' read -r name kind seed args < <(sed -n "${3}p" "$2")
    run_one "$name" "$kind" "$seed" "$args"
    ;;
  run)
    [ "$#" -ge 2 ] || die "usage: $0 run NAME [SEED]"
    # kept off disk, as concurrent runs share the build folder
    row=$(collect all | awk -F '\t' -v name="$2" '$1 == name && !found { print; found = 1 }')
    [ -n "$row" ] || die "no test named $2 (see: $0 names)"
    IFS=$'\t' read -r name kind seed args <<<"$row"
    [ -n "${3:-}" ] && seed=$3
    run_one "$name" "$kind" "$seed" "$args"
    IFS=$'\t' read -r status seconds detail <"$OUT/$name.result"
    echo "$name seed $seed: $status in $seconds s ($detail), log $OUT/$name.log"
    if [ -f "$OUT/$name.known" ]; then
      IFS=$'\t' read -r verdict reason <"$OUT/$name.known"
      if [ "$verdict" = known ]; then
        echo "$name: the known failure of $KNOWN_ISSUES"
      else
        echo "$name: listed in $KNOWN_ISSUES, but not its known failure: $reason"
      fi
    fi
    case "$status" in
      pass) exit 0 ;;
      fail) exit 1 ;;
      build) exit 2 ;;
      timeout) exit 3 ;;
      *) exit 4 ;;
    esac
    ;;
  names)
    collect all | cut -f 1,3,4
    ;;
  *)
    die "usage: $0 all|model|unit|list|names, or $0 run NAME [SEED]"
    ;;
esac
