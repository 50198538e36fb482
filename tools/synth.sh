#!/usr/bin/env bash
set -uo pipefail

if [ "$#" -ne 1 ]; then
  echo "usage: $0 OUT_DIR (settings from syn/synth.mk through make synth)" >&2
  exit 2
fi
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
export SYNTH_DONT_USE=${SYNTH_DONT_USE:-}
export TMPDIR=/tmp

log=$out/synth.log
echo "synth: $SYNTH_TOP, $(wc -l <"$out/sources.txt") sources, log in $log"
gatesyn --run-record "$out/run.json" "$here/synth.tcl" "$out" >"$log" 2>&1
rc=$?
if [ "$rc" -ne 0 ]; then
  grep -E '^(Error|ERROR|FATAL)' "$log" | head -20
  echo "synth: failed with exit $rc, see $log"
  exit 1
fi

missing=""
for file in "$SYNTH_TOP.v" wns.rpt tns.rpt paths.rpt cells.rpt area.rpt; do
  [ -s "$out/$file" ] || missing="$missing $file"
done
if [ -n "$missing" ]; then
  echo "synth: missing or empty in $out:$missing"
  exit 1
fi

# summary; negative slack is reported, never fatal
grep -E 'FLOW-04[0-2]' "$log" | head -3
echo "worst setup slack: $(tr -s ' \n' ' ' <"$out/wns.rpt")"
echo "total negative slack: $(tr -s ' \n' ' ' <"$out/tns.rpt")"
echo "area: $(tr -s ' \n' ' ' <"$out/area.rpt")"
echo "10 worst paths (start, end, slack):"
awk '/^Endpoint/ { sub(/,$/, "", $2); printf "  %s  %s  %s\n", $6, $2, $4 }' "$out/paths_end.rpt" | sed 's/,//g'

# worst path of each pair of units, over every timed endpoint
awk '
  function unit(pin) {
    sub(/^gen_pushout\./, "", pin)
    if (pin !~ /\./) return "ports"
    sub(/\..*/, "", pin)
    return pin
  }
  /^Endpoint/ {
    end = $2; slack = $4; start = $6
    sub(/,$/, "", end); sub(/,$/, "", slack)
    key = unit(start) " -> " unit(end)
    if (!(key in worst)) { worst[key] = slack; order[++count] = key; example[key] = start " " end }
    paths[key]++
  }
  END {
    for (i = 1; i <= count; i++) printf "%s\t%s\t%d\t%s\n", order[i], worst[order[i]], paths[order[i]], example[order[i]]
  }
' "$out/endpoints.rpt" >"$out/units.rpt"
echo "worst path by unit pair (units, slack, endpoints):"
awk -F '\t' '{ printf "  %-36s %12s %6d\n", $1, $2, $3 }' "$out/units.rpt"
