#!/usr/bin/env bash
set -uo pipefail

usage() {
  echo "usage: $0 test|reset OUT_DIR SEED [ARG...]" >&2
  echo "  runs the testbench of dv/gate on sbm_top with the unit netlists of GATE_SYNTH_OUT" >&2
  exit 2
}

[ "$#" -ge 3 ] || usage
mode=$1
out=$2
seed=$3
shift 3

case "$mode" in
  test)
    list=dv/gate/tb_gate.f
    top=tb
    ;;
  reset)
    list=dv/gate/tb_gate_reset.f
    top=tb_gate_reset
    ;;
  *) usage ;;
esac

fail() {
  echo "gate $mode: $*"
  exit 1
}

for name in GATE_UNITS GATE_UNIT_PREFIX GATE_SYNTH_OUT GATE_CELL_MODELS GATE_MODEL_DIR GATE_NUM_CELLS \
  GATE_TIMEOUT; do
  [ -n "${!name:-}" ] || fail "$name is not set"
done
for file in $list rtl/sbm_top.v $GATE_CELL_MODELS; do
  [ -s "$file" ] || fail "$file is missing or empty"
done

rm -rf "$out"
mkdir -p "$out/netlists" || fail "cannot make $out"

# GATE_RTL_UNITS=1 runs the same testbench on the unit RTL, as a reference for the netlist run
if [ "${GATE_RTL_UNITS:-0}" = 1 ]; then
  GATE_CELL_MODELS=""
  GATE_UNITS=""
fi

# each unit netlist takes the parameters that the RTL top passes it, and stops a run at
# values other than those it was built with
for unit in $GATE_UNITS; do
  module=$GATE_UNIT_PREFIX$unit
  netlist=$GATE_SYNTH_OUT/$unit/$module.v
  params=$GATE_SYNTH_OUT/$unit/params.txt
  [ -s "$netlist" ] || fail "no netlist $netlist"
  [ -s "$params" ] || fail "no $params"
  awk -v module="$module" -v params="$(tr -s '\n' ' ' <"$params" | sed 's/ *$//')" '
    BEGIN {
      n = split(params, words, " ")
      header = ""
      guard = ""
      for (i = 1; i <= n; i++) {
        split(words[i], pair, "=")
        header = header (i > 1 ? ", " : "") "parameter " pair[1] " = " pair[2]
        guard = guard (i > 1 ? " || " : "") pair[1] " != " pair[2]
      }
    }
    !done && $1 == "module" && index($2, module "(") == 1 {
      sub(module "\\(", module " #(" header ") (")
      done = 1
      inside = 1
    }
    inside && $1 == "endmodule" {
      print "  initial if (" guard ") $fatal(1, \"" module " was synthesized with " params "\");"
      inside = 0
    }
    { print }
    END { if (!done) exit 1 }
  ' "$netlist" >"$out/netlists/$module.v" || fail "module $module not found in $netlist"
done

# the RTL top under another name, for the wrapper that delays its outputs
sed 's/^module sbm_top #(/module sbm_top_units #(/' rtl/sbm_top.v >"$out/sbm_top_units.v"
grep -q '^module sbm_top_units #(' "$out/sbm_top_units.v" || fail "module sbm_top not found in rtl/sbm_top.v"

{
  for file in $GATE_CELL_MODELS; do echo "$file"; done
  find "$GATE_MODEL_DIR" -maxdepth 1 -name '*.v' | LC_ALL=C sort
  for unit in $GATE_UNITS; do echo "$out/netlists/$GATE_UNIT_PREFIX$unit.v"; done
  if [ "${GATE_RTL_UNITS:-0}" = 1 ]; then
    find rtl -maxdepth 1 -name "$GATE_UNIT_PREFIX*.v" ! -name sbm_top.v | LC_ALL=C sort
  fi
  echo "$out/sbm_top_units.v"
  echo "-f $list"
} >"$out/files.f"

# four states from x, no timing checks; the run ends within GATE_TIMEOUT seconds
log=$out/sim.log
echo "gate $mode: $top at ${GATE_NUM_CELLS} cells, seed $seed, log in $log"
start=$(date +%s)
timeout --kill-after=30 "$GATE_TIMEOUT" /usr/bin/time -v -o "$out/time.txt" \
  tools/sim.sh "$out/files.f" "$top" "$seed" -nospecify "$@" >"$log" 2>&1
rc=$?
seconds=$(($(date +%s) - start))
peak=$(awk -F': ' '/Maximum resident set size/ { printf "%d", $2 / 1024 }' "$out/time.txt" 2>/dev/null)
echo "gate $mode: exit $rc after $seconds s, peak ${peak:-unknown} MB"

case "$rc" in
  0) ;;
  124 | 137) fail "killed at the limit of $GATE_TIMEOUT s" ;;
  2) fail "the netlists or testbench did not build, see $log" ;;
  *)
    grep -E "${SIM_ERROR_LINE:-^(ERROR|FATAL):}" "$log" | head -10
    fail "failed (exit $rc), see $log"
    ;;
esac

# the closing line of the testbench must be there and clean
case "$mode" in
  test)
    line=$(grep -E -o '[0-9]+ passed, [0-9]+ failed' "$log" | tail -n 1)
    [ -n "$line" ] || fail "no 'N passed, M failed' line in $log"
    passed=${line%% passed*}
    failed=${line#*, }
    failed=${failed%% failed*}
    [ "$failed" -eq 0 ] && [ "$passed" -gt 0 ] || fail "$line"
    echo "gate $mode: $line"
    ;;
  reset)
    line=$(grep -E -o 'reset check: [0-9]+ cycles checked after reset, [0-9]+ errors' "$log" | tail -n 1)
    [ -n "$line" ] || fail "no reset check line in $log"
    grep -q ', 0 errors$' <<<"$line" || fail "$line"
    echo "gate $mode: ${line#reset check: }"
    ;;
esac
if grep -q -E "${SIM_ERROR_LINE:-^(ERROR|FATAL):}" "$log"; then
  fail "errors in $log"
fi
exit 0
