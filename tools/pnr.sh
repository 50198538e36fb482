#!/usr/bin/env bash
set -uo pipefail

usage() {
  echo "usage: $0 OUT_DIR (settings from syn/layout.mk and syn/synth.mk through make)" >&2
  echo "       $0 --summary OUT_DIR UNIT.. (the units' results under OUT_DIR/UNIT)" >&2
  exit 2
}

here=$(cd "$(dirname "$0")" && pwd)

# every unit's results side by side; a unit without results or with a failed check is named
if [ "${1:-}" = "--summary" ]; then
  [ "$#" -ge 3 ] || usage
  out=$2
  shift 2
  mkdir -p "$out"
  summary=$out/summary.rpt
  failed=""
  fields="num_cells cells macros setup_wns_WC setup_tns_WC setup_wns_BC setup_tns_BC hold_wns_WC hold_wns_BC
    unrouted_nets wiring_faults drc_violations die_area_um2 wall_s peak_mb status"
  {
    printf '%-11s %9s %8s %6s %10s %12s %10s %12s %10s %10s %8s %7s %5s %12s %7s %7s %s\n' unit size cells macros \
      setup_wc setup_tns_wc setup_bc setup_tns_bc hold_wc hold_bc unrouted wiring drc die_um2 wall_s peak_mb status
    for unit in "$@"; do
      results=$out/$unit/results.rpt
      if [ ! -s "$results" ]; then
        failed="$failed $unit"
        printf '%-11s %s\n' "$unit" "no results"
        continue
      fi
      values=()
      for field in $fields; do
        value=$(awk -v key="$field" '$1 == key { print $2; found = 1 } END { if (!found) print "missing" }' "$results")
        values+=("$value")
      done
      printf '%-11s %9s %8s %6s %10s %12s %10s %12s %10s %10s %8s %7s %5s %12s %7s %7s %s\n' "$unit" "${values[@]}"
      [ "${values[-1]}" = pass ] || failed="$failed $unit"
    done
    echo "times in ps, setup and hold at the slow (WC) and fast (BC) corners after routing"
  } >"$summary"
  cat "$summary"
  if [ -n "$failed" ]; then
    echo "pnr: failed:$failed"
    exit 1
  fi
  echo "pnr: every unit passed"
  exit 0
fi

[ "$#" -eq 1 ] || usage
out=$(mkdir -p "$1" && cd "$1" && pwd)

for name in PNR_UNIT PNR_TOP PNR_CONFIG PNR_SDC PNR_CORES FLOW_HOME; do
  if [ -z "${!name:-}" ]; then
    echo "pnr: $name is not set" >&2
    exit 2
  fi
done
router=$(command -v laypnr) || { echo "pnr: laypnr is not on PATH" >&2; exit 2; }
config=$(realpath "$PNR_CONFIG")
sdc=$(realpath "$PNR_SDC")
timeout=${PNR_TIMEOUT:-14400}
rm -rf "$out"
mkdir -p "$out"
results=$out/results.rpt
start=$(date +%s)

# synthesis at the layout size, with the same settings as make synth
SYNTH_TOP=$PNR_TOP SYNTH_PARAMETERS=${PNR_PARAMETERS:-} "$here/synth.sh" "$out/synth" \
  >"$out/synth.txt" 2>&1
rc=$?
tail -n 4 "$out/synth.txt" | sed 's/^/  /'
if [ "$rc" -ne 0 ]; then
  echo "pnr: $PNR_UNIT: synthesis failed, see $out/synth.txt"
  exit 1
fi
netlist=$out/synth/$PNR_TOP.v

# the flow to the final reports; the GDS merge is not run
work=$out/flow
flow_dirs() {
  local kind=$1
  echo "$work/$kind/asap7/$PNR_UNIT/base"
}
flow_results=$(flow_dirs results)
flow_logs=$(flow_dirs logs)
flow_reports=$(flow_dirs reports)
# the flow's make runs its steps in order, apart from the jobs and flags of the make that called it
unset MAKEFLAGS MFLAGS MAKELEVEL MAKEOVERRIDES
flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$config" WORK_HOME="$work"
  NUM_CORES="$PNR_CORES" OPENROAD_EXE="$router" ${PNR_FLOW_SETTINGS:-})
export LAYOUT_TOP=$PNR_TOP LAYOUT_UNIT=$PNR_UNIT LAYOUT_NETLIST=$netlist LAYOUT_SDC=$sdc

echo "pnr: $PNR_UNIT ($PNR_TOP, ${PNR_PARAMETERS:-}), flow log in $out/flow.log"
timeout --kill-after=60 "$timeout" /usr/bin/time -v -o "$out/flow.time" \
  "${flow[@]}" "$flow_logs/6_report.log" "$flow_results/6_final.sdc" >"$out/flow.log" 2>&1
rc=$?
if [ "$rc" -eq 124 ] || [ "$rc" -eq 137 ]; then
  echo "pnr: $PNR_UNIT: the flow timed out after $timeout s"
fi
if [ "$rc" -ne 0 ]; then
  grep -E '^\[?(ERROR|Error)' "$out/flow.log" | head -10
  echo "pnr: $PNR_UNIT: the flow failed with exit $rc, see $out/flow.log"
fi

# outputs that the equivalence check and the netlist test read
for file in 6_final.v 6_final.odb 6_final.def; do
  [ -s "$flow_results/$file" ] && cp "$flow_results/$file" "$out/final.${file##*.}"
done

# checks of the routed design at both corners
if [ "$rc" -eq 0 ]; then
  PNR_CHECK_FILE=$out/checks.rpt RUN_SCRIPT=$here/pnr_check.tcl RUN_LOG_NAME_STEM=7_checks \
    timeout --kill-after=60 "$timeout" "${flow[@]}" run >"$out/checks.log" 2>&1
fi

end=$(date +%s)
synth_peak=$(grep -o '"peak_rss_mb": *[0-9]*' "$out/synth/run.json" 2>/dev/null | grep -o '[0-9]*$')
flow_peak=$(awk -F': ' '/Maximum resident set size/ { print int($2 / 1024) }' "$out/flow.time" 2>/dev/null)
check_peak=$(grep -o 'Peak memory: [0-9]*KB' "$out/checks.log" 2>/dev/null | grep -o '[0-9]*' | sort -n | tail -n 1)
peak=$(printf '%s\n' "${synth_peak:-0}" "${flow_peak:-0}" "$(( ${check_peak:-0} / 1024 ))" | sort -n | tail -n 1)

# one line a figure; a figure that cannot be read is missing, and missing fails
{
  echo "unit $PNR_UNIT"
  echo "top $PNR_TOP"
  echo "num_cells $(printf '%s\n' ${PNR_PARAMETERS:-} | awk -F= '$1 == "NUM_CELLS" { print $2 }')"
  echo "synth_cells $(awk '/^cells/ { print $2 }' "$out/synth/results.rpt")"
  echo "flow_exit $rc"
  [ -s "$out/checks.rpt" ] && cat "$out/checks.rpt"
  echo "wall_s $((end - start))"
  echo "peak_mb $peak"
} >"$results.new"

# router violations: the last count of the detailed route's log, and its report
drc_report=$flow_reports/5_route_drc.rpt
drc_log=$(grep -o 'DRT-0199\] *Number of violations = [0-9]*' "$flow_logs/5_2_route.log" 2>/dev/null \
  | tail -n 1 | grep -o '[0-9]*$')
if [ -f "$drc_report" ] && [ -n "$drc_log" ]; then
  drc_listed=$(grep -c -i '^ *violation type' "$drc_report")
  echo "drc_violations $((drc_log > drc_listed ? drc_log : drc_listed))" >>"$results.new"
fi

status=pass
reasons=""
fail() {
  status=fail
  reasons="$reasons $1"
}
value() {
  awk -v key="$1" '$1 == key { print $2; found = 1 } END { if (!found) print "missing" }' "$results.new"
}
[ "$rc" -eq 0 ] || fail "flow_exit=$rc"
grep -q '^checks done' "$out/checks.rpt" 2>/dev/null || fail "checks_incomplete"
for key in setup_wns_WC setup_wns_BC hold_wns_WC hold_wns_BC; do
  slack=$(value "$key")
  if ! [[ "$slack" =~ ^-?[0-9]+(\.[0-9]+)?$ ]]; then
    fail "$key=$slack"
  elif awk -v s="$slack" 'BEGIN { exit !(s < 0) }'; then
    fail "$key=$slack"
  fi
done
for key in unrouted_nets wiring_faults drc_violations; do
  count=$(value "$key")
  [ "$count" = 0 ] || fail "$key=$count"
done
echo "status $status" >>"$results.new"
echo "reasons${reasons:- none}" >>"$results.new"
mv "$results.new" "$results"

grep -E '^(num_cells|synth_cells|cells|macros|setup|hold|unrouted|wiring|drc|die|wall|peak)' "$results" \
  | sed 's/^/  /'
if [ "$status" != pass ]; then
  echo "pnr: $PNR_UNIT failed:$reasons"
  exit 1
fi
echo "pnr: $PNR_UNIT passed"
