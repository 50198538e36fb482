#!/usr/bin/env bash
set -uo pipefail

usage() {
  echo "usage: $0 OUT_DIR (settings from syn/synth.mk through make)" >&2
  echo "       $0 --summary OUT_DIR UNIT.. (the units' results under OUT_DIR/UNIT)" >&2
  exit 2
}

# the results of the units, side by side; a unit without its reports fails
if [ "${1:-}" = "--summary" ]; then
  [ "$#" -ge 3 ] || usage
  out=$2
  shift 2
  mkdir -p "$out"
  summary=$out/summary.rpt
  missing=""
  {
    printf '%-12s %12s %16s %9s %12s %10s %9s %12s %12s %7s %8s %8s\n' unit wns_ps tns_ps failing \
      reset_wns_ps cells registers area_um2 macro_um2 macros peak_mb wall_s
    for unit in "$@"; do
      dir=$out/$unit
      if [ ! -s "$dir/results.rpt" ] || [ ! -s "$dir/endpoints.rpt" ] || [ ! -s "$dir/run.json" ]; then
        missing="$missing $unit"
        continue
      fi
      wns=$(awk '/^worst slack/ { print $3 }' "$dir/results.rpt")
      tns=$(awk '/^total negative slack/ { print $4 }' "$dir/results.rpt")
      cells=$(awk '/^cells/ { print $2 }' "$dir/results.rpt")
      registers=$(awk '/^registers/ { print $2 }' "$dir/results.rpt")
      area=$(awk '/^area/ { print $2 }' "$dir/results.rpt")
      failing=$(awk '/^Endpoint/ { s = $4; sub(/,$/, "", s); if (s + 0 < 0) n++ } END { print n + 0 }' \
        "$dir/endpoints.rpt")
      macro_area=$(awk '$3 ~ /^fake/ { a += $2; n += $1 } END { printf "%.3f %d", a, n }' "$dir/cells.rpt")
      peak=$(grep -o '"peak_rss_mb": *[0-9]*' "$dir/run.json" | grep -o '[0-9]*$')
      wall=$(grep -o '"wall_s": *[0-9.]*' "$dir/run.json" | grep -o '[0-9.]*$')
      reset_wns=$(awk '/^Endpoint/ { s = $4; sub(/,$/, "", s); if (n == 0 || s + 0 < w) w = s + 0; n++ } END { if (n) print w; else print "none" }' \
        "$dir/reset_endpoints.rpt" 2>/dev/null)
      printf '%-12s %12s %16s %9s %12s %10s %9s %12s %12s %7s %8s %8s\n' "$unit" "$wns" "$tns" "$failing" \
        "${reset_wns:-none}" "$cells" "$registers" "$area" ${macro_area} "$peak" "$wall"
    done
  } >"$summary"
  cat "$summary"
  if [ -n "$missing" ]; then
    echo "synth: no results for:$missing"
    exit 1
  fi
  exit 0
fi

[ "$#" -eq 1 ] || usage
out=$1
here=$(dirname "$0")

for name in SYNTH_TOP SYNTH_LIST SYNTH_SDC SYNTH_CELL_LIBS SYNTH_MACRO_LIBS SYNTH_THREADS; do
  if [ -z "${!name:-}" ]; then
    echo "synth: $name is not set" >&2
    exit 2
  fi
done
for file in $SYNTH_CELL_LIBS $SYNTH_MACRO_LIBS "$SYNTH_SDC" "$SYNTH_LIST"; do
  if [ ! -f "$file" ]; then
    echo "synth: $file not found" >&2
    exit 2
  fi
done

rm -rf "$out"
mkdir -p "$out"

# sources of the file list, without the simulation models of the macros
includes=""
: >"$out/sources.txt"
while read -r word; do
  case "$word" in
    '' | //* | '#'*) ;;
    +incdir+*) includes="$includes ${word#+incdir+}" ;;
    -* | +*) echo "synth: option $word of $SYNTH_LIST is not passed on" ;;
    "${SYNTH_MODEL_DIR:-none}"/*) ;;
    *) echo "$word" >>"$out/sources.txt" ;;
  esac
done <"$SYNTH_LIST"
export SYNTH_INCLUDES=$includes
export SYNTH_PARAMETERS=${SYNTH_PARAMETERS:-}
printf '%s\n' $SYNTH_PARAMETERS >"$out/params.txt"
export SYNTH_DONT_USE=${SYNTH_DONT_USE:-}
export TMPDIR=/tmp

# address space of the run, so that a design that outgrows the machine stops here
# with exit 1 instead of being killed by the kernel along with other work
if [ -n "${SYNTH_MEMORY_MB:-}" ]; then
  ulimit -v $((SYNTH_MEMORY_MB * 1024))
fi

log=$out/synth.log
echo "synth: $SYNTH_TOP ($SYNTH_PARAMETERS), $(wc -l <"$out/sources.txt") sources, log in $log"
gatesyn --run-record "$out/run.json" "$here/synth.tcl" "$out" >"$log" 2>&1
rc=$?
if [ "$rc" -ne 0 ]; then
  grep -E '^(Error|ERROR|FATAL)' "$log" | head -20
  grep -o '"peak_rss_mb": *[0-9]*' "$out/run.json" 2>/dev/null
  echo "synth: $SYNTH_TOP failed with exit $rc, see $log"
  exit 1
fi

missing=""
for file in "$SYNTH_TOP.v" results.rpt wns.rpt tns.rpt paths.rpt paths_end.rpt endpoints.rpt \
  cells.rpt area.rpt memories.rpt reset.rpt; do
  [ -s "$out/$file" ] || missing="$missing $file"
done
[ -n "$(ls -A "$out/stages" 2>/dev/null)" ] || missing="$missing stages/"
if [ -n "$missing" ]; then
  echo "synth: missing or empty in $out:$missing"
  exit 1
fi

# summary; negative slack is reported, never fatal
grep -E 'FLOW-04[0-2]' "$log" | head -3
echo "worst setup slack: $(tr -s ' \n' ' ' <"$out/wns.rpt")"
echo "total negative slack: $(tr -s ' \n' ' ' <"$out/tns.rpt")"
echo "area: $(tr -s ' \n' ' ' <"$out/area.rpt")"
grep -E '^(cpu|peak memory)' "$out/results.rpt"

# paths from rst_n: worst slack and failing endpoints
reset_wns=$(awk '/^Endpoint/ { s = $4; sub(/,$/, "", s); if (n == 0 || s + 0 < w) w = s + 0; n++ } END { if (n) print w; else print "none" }' \
  "$out/reset_endpoints.rpt")
reset_failing=$(awk '/^Endpoint/ { s = $4; sub(/,$/, "", s); if (s + 0 < 0) n++ } END { print n + 0 }' \
  "$out/reset_endpoints.rpt")
echo "worst slack from rst_n: $reset_wns ($reset_failing failing endpoints)"

# the ten worst paths with their logic levels (cells after the launching one, buffers included)
awk '
  function flush() {
    if (end != "") printf "%s\t%s\t%s\t%d\n", start, end, slack, levels
  }
  /^Endpoint/ {
    flush()
    end = $2; sub(/,$/, "", end); slack = $4
    start = ""; levels = 0; first = ""; delete seen
    next
  }
  /^Startpoint/ { start = $2; sub(/,$/, "", start); next }
  / -> / {
    for (i = 1; i <= NF; i++) if ($i == "->") pin = $(i - 1)
    cell = pin; sub(/\/[^\/]*$/, "", cell)
    if (first == "") { first = cell; next }
    if (cell != first && !(cell in seen)) { seen[cell] = 1; levels++ }
  }
  END { flush() }
' "$out/paths.rpt" >"$out/levels.rpt"
echo "10 worst paths (start, end, slack, logic levels):"
awk -F '\t' '{ printf "  %s  %s  %s  %d\n", $1, $2, $3, $4 }' "$out/levels.rpt"

# worst path of each pair of parts, over every timed endpoint
awk '
  function part(pin) {
    sub(/^gen_pushout\./, "", pin)
    if (pin !~ /\//) return "ports"
    if (pin !~ /\./) return "top"
    sub(/\..*/, "", pin)
    return pin
  }
  /^Endpoint/ {
    end = $2; slack = $4; start = $6
    sub(/,$/, "", end); sub(/,$/, "", slack)
    key = part(start) " -> " part(end)
    if (!(key in worst)) { worst[key] = slack; order[++count] = key; example[key] = start " " end }
    paths[key]++
  }
  END {
    for (i = 1; i <= count; i++) printf "%s\t%s\t%d\t%s\n", order[i], worst[order[i]], paths[order[i]], example[order[i]]
  }
' "$out/endpoints.rpt" >"$out/units.rpt"
echo "worst path by pair of parts (parts, slack, endpoints):"
awk -F '\t' '{ printf "  %-36s %12s %6d\n", $1, $2, $3 }' "$out/units.rpt"
