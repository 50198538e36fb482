#!/usr/bin/env bash
set -uo pipefail

BUILD=${BUILD:-build}
OUT=$BUILD/coverage
JOBS=${JOBS:-$(nproc)}
CC=${CC:-gcc}
CFLAGS=${CFLAGS:--O2 -Wall -std=c99}
COVERAGE_MIN=${COVERAGE_MIN:-90}
RUN_TIMEOUT=${RUN_TIMEOUT:-3600}
BUILD_JOBS=${BUILD_JOBS:-2}
# runs that add no point to the others, by name of the test list or unit_NAME
COVERAGE_SKIP=${COVERAGE_SKIP:-}

HERE=dv/coverage
TB_LIST=dv/tb/tb.f
TEST_LIST=dv/tests/list.tsv
EXCLUSIONS=$HERE/exclusions.tsv
# a line in which Verilator reports an error or a failed assertion
ERROR_LINE='^(\[[0-9]+\] )?%(Error|Fatal)'
# IMPURE is the note on every out-of-line task that reads the testbench's signals
VERILATOR_FLAGS=(--binary --timing --assert --coverage-line --coverage-user
  --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style -Wno-IMPURE
  --output-groups 0 -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1")

# assertion failures are counted from the log, not stopped on, so that
# every run reaches its end and writes its coverage
RUN_FLAGS=(+verilator+error+limit+1000000)

absolute() {
  case "$1" in
    /*) echo "$1" ;;
    *) echo "$PWD/$1" ;;
  esac
}

die() {
  echo "coverage: $*" >&2
  exit 4
}

skipped() {
  [[ " $COVERAGE_SKIP " == *" $1 "* ]] || return 1
  echo "$1" >>"$OUT/skipped.txt"
}

# run table: name, build, seed, plusargs; build table: build, list, top, parameters
collect() {
  local name seed args extra word build params plusargs bad skip dir
  : >"$OUT/builds.tsv"
  : >"$OUT/runs.tsv"
  : >"$OUT/skipped.txt"

  while IFS=$'\t' read -r name seed args extra || [ -n "$name" ]; do
    case "$name" in
      '' | '#'*) continue ;;
    esac
    if skipped "$name"; then
      continue
    fi
    params=""
    plusargs=""
    bad=""
    skip=0
    for word in ${args:-}; do
      if [ "$skip" -eq 1 ]; then
        skip=0
        continue
      fi
      case "$word" in
        -G*) params="$params $word" ;;
        +*) plusargs="$plusargs $word" ;;
        --two-state=random:*) plusargs="$plusargs +verilator+rand+reset+2" ;;
        --two-state-module) skip=1 ;;
        --two-state-module=*) ;;
        *) bad="$bad $word" ;;
      esac
    done
    if [ -n "${extra:-}" ] || ! [[ "$seed" =~ ^[0-9]+$ ]] || [ -n "$bad" ]; then
      printf '%s\tunmapped\t0\t%s\n' "$name" "${bad:-malformed line}" >>"$OUT/runs.tsv"
      continue
    fi
    build=tb$(echo "$params" | sed -e 's/ -G/_/g' -e 's/=/_/g' | tr '[:upper:]' '[:lower:]')
    grep -q -x -F "$build" <(cut -f 1 "$OUT/builds.tsv") ||
      printf '%s\t%s\ttb\t%s\n' "$build" "$TB_LIST" "$params" >>"$OUT/builds.tsv"
    printf '%s\t%s\t%s\t%s\n' "$name" "$build" "$seed" "$plusargs" >>"$OUT/runs.tsv"
  done <"$TEST_LIST"

  for dir in dv/unit/*/; do
    [ -f "$dir/files.f" ] || continue
    name=$(basename "$dir")
    skipped "unit_$name" && continue
    printf 'unit_%s\tdv/unit/%s/files.f\ttb_%s\t\n' "$name" "$name" "$name" >>"$OUT/builds.tsv"
    printf 'unit_%s\tunit_%s\t1\t\n' "$name" "$name" >>"$OUT/runs.tsv"
  done
}

# the model is C, so it is compiled by the C compiler and linked as an object
build_one() {
  local build list top params dir source object files
  IFS=$'\t' read -r build list top params < <(sed -n "${1}p" "$OUT/builds.tsv")
  dir=$OUT/builds/$build
  rm -rf "$dir"
  mkdir -p "$dir"
  local -a objects=()
  if ! scripts/filelist.sh flatten "$list" >"$dir/flat.f" 2>"$dir/build.log"; then
    echo "failed" >"$dir/status"
    return
  fi
  # testbench tasks are compiled out of line, from a copy of the testbench
  # sources with a metacomment after each task header: inlined, they turn the
  # initial block into one function that the C++ compiler takes tens of minutes on
  mkdir -p "$dir/src/dv"
  cp -r dv/tb dv/unit "$dir/src/dv/"
  find "$dir/src/dv" -name '*.sv' -o -name '*.svh' |
    xargs sed -z -i -E 's#(task automatic [A-Za-z0-9_]+ *\([^;]*\);)#\1 /*verilator no_inline_task*/#g'

  # an include option split from its folder is joined again
  grep -v -E '\.(c|cc|cpp|so)$' "$dir/flat.f" |
    awk '$0 == "-I" { getline folder; print "-I" folder; next } { print }' >"$dir/inline.f"
  sed -E "s#^(-I|\+incdir\+)?dv/(tb|unit)(/|$)#\1$dir/src/dv/\2\3#" "$dir/inline.f" >"$dir/files.f"
  while read -r source; do
    object=$dir/$(basename "${source%.*}").o
    # shellcheck disable=SC2086
    if ! $CC $CFLAGS -c "$source" -o "$object" >>"$dir/build.log" 2>&1; then
      echo "failed" >"$dir/status"
      return
    fi
    objects+=("$(absolute "$object")")
  done < <(grep -E '\.c$' "$dir/flat.f")

  # a testbench whose tasks write the design's registers directly (tb_csr)
  # is refused out of line, and is built from its own sources instead
  echo "failed" >"$dir/status"
  for files in "$dir/files.f" "$dir/inline.f"; do
    rm -rf "$dir/obj"
    echo "build from $files" >>"$dir/build.log"
    # shellcheck disable=SC2086
    if verilator "${VERILATOR_FLAGS[@]}" -j "$BUILD_JOBS" --top-module "$top" $params \
      -Mdir "$dir/obj" -o "$(absolute "$dir/sim")" -f "$files" "${objects[@]}" \
      >>"$dir/build.log" 2>&1; then
      echo "built" >"$dir/status"
      break
    fi
  done
  printf '  %-8s %s\n' "$(cat "$dir/status")" "$build"
}

# result: status, seconds, detail
run_one() {
  local name build seed plusargs log data start rc line passed failed errors status detail why
  IFS=$'\t' read -r name build seed plusargs < <(sed -n "${1}p" "$OUT/runs.tsv")
  log=$OUT/logs/$name.log
  data=$OUT/data/$name.dat
  start=$(date +%s)
  rm -f "$data"
  : >"$log"

  if [ "$build" = unmapped ]; then
    echo "cannot map to the simulator: $plusargs" >>"$log"
    printf 'fail\t0\tcannot map:%s\n' "$plusargs" >"$OUT/results/$name"
    printf '  %-8s %s\n' fail "$name"
    return
  fi
  if [ "$(cat "$OUT/builds/$build/status" 2>/dev/null)" != built ]; then
    printf 'build\t0\tbuild %s failed, see %s\n' "$build" "$OUT/builds/$build/build.log" \
      >"$OUT/results/$name"
    printf '  %-8s %s\n' build "$name"
    return
  fi

  # shellcheck disable=SC2086
  timeout --kill-after=10 "$RUN_TIMEOUT" "$OUT/builds/$build/sim" $plusargs \
    "+verilator+seed+$seed" "${RUN_FLAGS[@]}" "+verilator+coverage+file+$data" >>"$log" 2>&1
  rc=$?

  line=$(grep -E -o '[0-9]+ passed, [0-9]+ failed' "$log" | tail -n 1)
  passed=${line%% passed*}
  failed=${line#*, }
  failed=${failed%% failed*}
  errors=$(grep -c -E "$ERROR_LINE" "$log")

  status=fail
  if [ "$rc" -eq 124 ] || [ "$rc" -eq 137 ]; then
    detail="wall-clock limit of $RUN_TIMEOUT s"
  elif [ "$rc" -ne 0 ]; then
    detail="exit $rc${line:+, $line}"
  elif [ -z "$line" ]; then
    detail="no 'N passed, M failed' line"
  elif [ "$errors" -ne 0 ]; then
    detail="$line, $errors errors logged"
  elif [ "$failed" -ne 0 ] || [ "$passed" -eq 0 ]; then
    detail=$line
  else
    status=pass
    detail=$line
  fi
  [ -s "$data" ] || detail="$detail, no coverage written"
  printf '%s\t%s\t%s\n' "$status" "$(($(date +%s) - start))" "$detail" >"$OUT/results/$name"

  # a listed run is known only when it ended and every error line matches its check
  if [ "$status" = fail ] && scripts/known_issue.sh listed "$name"; then
    if [ "$rc" -ne 0 ] || [ -z "$line" ]; then
      printf 'fail\tdid not run to its end\n' >"$OUT/known/$name"
    elif why=$(scripts/known_issue.sh check "$name" "$log" "$ERROR_LINE"); then
      printf 'known\t%s\n' "$why" >"$OUT/known/$name"
    else
      printf 'fail\t%s\n' "$why" >"$OUT/known/$name"
    fi
  fi
  printf '  %-8s %s\n' "$status" "$name"
}

case "${1:-all}" in
  build-one)
    build_one "$2"
    exit 0
    ;;
  run-one)
    run_one "$2"
    exit 0
    ;;
  all) ;;
  *) die "usage: $0 [all]" ;;
esac

[ -f "$TEST_LIST" ] || die "$TEST_LIST not found"
[ -f "$EXCLUSIONS" ] || die "$EXCLUSIONS not found"
command -v verilator >/dev/null || die "verilator is not on PATH"
rm -rf "$OUT/data" "$OUT/logs" "$OUT/results" "$OUT/known" "$OUT/annotated"
mkdir -p "$OUT/builds" "$OUT/data" "$OUT/logs" "$OUT/results" "$OUT/known"
collect

# Runs start as soon as their own model is built, in list order. Builds wait
# in chains, so that at most JOBS / BUILD_JOBS of them compile at once.
chains=$(((JOBS + BUILD_JOBS - 1) / BUILD_JOBS))
jobs=$OUT/jobs.mk
awk -F '\t' -v script="$0" -v chains="$chains" '
  FILENAME == ARGV[1] {
    index_of[$1] = FNR
    builds = builds " build-" FNR
    printf "build-%d:%s\n\t@%s build-one %d\n", FNR, (FNR > chains ? " | build-" (FNR - chains) : ""), script, FNR
    next
  }
  {
    runs = runs " run-" FNR
    printf "run-%d:%s\n\t@%s run-one %d\n", FNR, ($2 in index_of) ? " build-" index_of[$2] : "", script, FNR
  }
  END { print "all:" runs; print ".PHONY: all" runs builds }' "$OUT/builds.tsv" "$OUT/runs.tsv" >"$jobs"
echo "building $(wc -l <"$OUT/builds.tsv") models in $OUT/builds and running" \
  "$(wc -l <"$OUT/runs.tsv") simulations on $JOBS jobs, logs in $OUT/logs"
[ -s "$OUT/skipped.txt" ] &&
  echo "left out as adding no point: $(wc -l <"$OUT/skipped.txt") runs (COVERAGE_SKIP)"
make --no-print-directory -r -f "$jobs" -j "$JOBS" all

passed=0
failed=0
known=0
echo
echo "runs"
# a name left out that names no run is stale
for name in $COVERAGE_SKIP; do
  if ! grep -q -x -F "$name" "$OUT/skipped.txt"; then
    printf '  %-8s %-28s names no run, remove it from COVERAGE_SKIP\n' stale "$name"
    failed=$((failed + 1))
  fi
done
while IFS=$'\t' read -r name _; do
  IFS=$'\t' read -r status seconds detail <"$OUT/results/$name"
  verdict=""
  reason=""
  [ -f "$OUT/known/$name" ] && IFS=$'\t' read -r verdict reason <"$OUT/known/$name"
  if [ "$verdict" = known ]; then
    printf '  %-8s %-28s %5ss  %s (%s)\n' known "$name" "$seconds" "$detail" "$reason"
    known=$((known + 1))
  elif [ "$verdict" = fail ]; then
    printf '  %-8s %-28s %5ss  %s, not its known failure: %s, log %s\n' "$status" "$name" \
      "$seconds" "$detail" "$reason" "$OUT/logs/$name.log"
    failed=$((failed + 1))
  elif [ "$status" = pass ]; then
    printf '  %-8s %-28s %5ss  %s\n' pass "$name" "$seconds" "$detail"
    passed=$((passed + 1))
  else
    printf '  %-8s %-28s %5ss  %s, log %s\n' "$status" "$name" "$seconds" "$detail" \
      "$OUT/logs/$name.log"
    failed=$((failed + 1))
  fi
done <"$OUT/runs.tsv"

# runs and thresholds are counted together, and any failure fails the target
summary() {
  local threshold_passed=$1 threshold_failed=$2
  echo
  [ "$known" -gt 0 ] && echo "$known known failures, not counted"
  echo "$((passed + threshold_passed)) passed, $((failed + threshold_failed)) failed"
  [ "$failed" -eq 0 ] && [ "$threshold_failed" -eq 0 ]
  exit $?
}

echo
data=("$OUT"/data/*.dat)
if [ ! -s "${data[0]}" ]; then
  echo "no run wrote coverage"
  summary 0 2
fi
if ! verilator_coverage --write "$OUT/merged.dat" "${data[@]}" >"$OUT/merge.log" 2>&1; then
  echo "merge failed, see $OUT/merge.log"
  summary 0 2
fi
if ! verilator_coverage --annotate "$OUT/annotated" --annotate-min 1 "$OUT/merged.dat" \
  >>"$OUT/merge.log" 2>&1; then
  echo "annotation failed, see $OUT/merge.log"
  summary 0 2
fi

python3 "$HERE/report.py" "$OUT/merged.dat" --exclusions "$EXCLUSIONS" \
  --minimum "$COVERAGE_MIN" | tee "$OUT/report.txt"
line=$(grep -E -o '^thresholds: [0-9]+ passed, [0-9]+ failed' "$OUT/report.txt")
if [ -z "$line" ]; then
  echo "no result from $HERE/report.py"
  summary 0 2
fi
threshold_passed=$(echo "$line" | awk '{ print $2 }')
threshold_failed=$(echo "$line" | awk '{ print $4 }')
echo "annotated sources in $OUT/annotated"

# distinct failed assertions over all runs, most frequent first
if cat "$OUT"/logs/*.log | grep -q -E "$ERROR_LINE: .*Assertion failed"; then
  echo
  echo "failed assertions (failures, assertion)"
  cat "$OUT"/logs/*.log |
    sed -n -E 's/^(\[[0-9]+\] )?%Error: ([^ ]+): Assertion failed in ([^:]+).*/\2 \3/p' |
    sed -E 's/\[[0-9]+\]/[*]/g' | sort | uniq -c | sort -rn | head -n 20
fi

summary "$threshold_passed" "$threshold_failed"
