#!/usr/bin/env bash
set -uo pipefail

usage() {
  echo "usage: $0 TOP SYNTH_DIR NETLIST OUT_DIR" >&2
  echo "  SYNTH_DIR holds sources.txt, params.txt and stages/ of the synthesis of TOP" >&2
  exit 2
}

[ "$#" -eq 4 ] || usage
top=$1
synth_dir=$2
netlist=$3
out=$4

fail() {
  echo "equivalence $top: $*"
  exit 1
}

for name in SYNTH_LIST SYNTH_CELL_LIBS SYNTH_MACRO_LIBS EQUIV_CLOCKS EQUIV_WALL_S; do
  [ -n "${!name:-}" ] || fail "$name is not set"
done
for file in "$synth_dir/sources.txt" "$synth_dir/params.txt" "$netlist" $SYNTH_CELL_LIBS $SYNTH_MACRO_LIBS \
  "$SYNTH_LIST"; do
  [ -s "$file" ] || fail "$file is missing or empty"
done
[ -d "$synth_dir/stages" ] || fail "$synth_dir/stages is missing"
case "$EQUIV_WALL_S" in
  '' | *[!0-9]*) fail "EQUIV_WALL_S=$EQUIV_WALL_S is not a number of seconds" ;;
esac

# the checker refuses links on its paths and inputs in its working folder,
# so it runs in the real folder of OUT with its inputs in OUT/in
rm -rf "$out"
mkdir -p "$out/in" "$out/result" || fail "cannot make $out"
root=$(pwd -P)
work=$(cd "$out" && pwd -P) || fail "cannot enter $out"
log=$work/equiv.log
: >"$log"

# sources and include folders as synthesis read them; a netlist path from the root
includes=()
while read -r word; do
  case "$word" in
    +incdir+*) includes+=(-I "$root/${word#+incdir+}") ;;
  esac
done <"$SYNTH_LIST"
sources=()
while read -r source; do
  [ -n "$source" ] || continue
  case "$source" in
    /*) sources+=("$source") ;;
    *) sources+=("$root/$source") ;;
  esac
done <"$synth_dir/sources.txt"
[ "${#sources[@]}" -gt 0 ] || fail "no sources in $synth_dir/sources.txt"
parameters=()
read -r -a words <<<"$(tr '\n' ' ' <"$synth_dir/params.txt")"
for word in "${words[@]}"; do
  case "$word" in
    *=*) parameters+=(-G "$word") ;;
    *) fail "parameter '$word' of $synth_dir/params.txt is not NAME=VALUE" ;;
  esac
done

# copies, not links, of the netlist and the stages of its synthesis
cp "$netlist" "$work/in/net.v" || fail "cannot copy $netlist"
cp -r "$synth_dir/stages" "$work/in/stages" || fail "cannot copy $synth_dir/stages"
resolved=()
for lib in $SYNTH_CELL_LIBS $SYNTH_MACRO_LIBS; do
  resolved+=("$(readlink -f "$lib")")
done
lib_flags=()
for lib in "${resolved[@]}"; do
  lib_flags+=(--lib "$lib")
done

# reference of the RTL, with the macros as boxes compared at their pins
echo "equivalence $top (${words[*]}): reference, log in $log"
gatesyn ref --top "$top" "${lib_flags[@]}" --language 1364-2005 "${includes[@]}" "${parameters[@]}" \
  --findings "$work/in/findings.txt" -o "$work/in/ref.v" "${sources[@]}" >>"$log" 2>&1
rc=$?
[ "$rc" -eq 0 ] || fail "reference not written (exit $rc), see $log"
for file in ref.v ref.v.boxes findings.txt; do
  [ -s "$work/in/$file" ] || fail "$work/in/$file is missing or empty"
done
if grep -q -E '^stop ' "$work/in/findings.txt"; then
  fail "reference stopped: $(grep -E '^stop ' "$work/in/findings.txt" | head -3 | tr '\n' ' ')"
fi

# x in the reference stays free: the netlist must agree whatever value it takes, so an x
# that can reach a compared point fails the proof instead of passing as a don't care
unknowns=$(grep -c -E '^(x|z|undriven|full_case|parallel_case|latch|init) ' "$work/in/findings.txt")
if [ "$unknowns" -gt 0 ]; then
  echo "equivalence $top: $unknowns findings of x, z, undriven nets, pragmas or latches, checked with golden_x: free"
fi
boxes=$(grep -c -E "^module " "$work/in/ref.v.boxes")
echo "equivalence $top: $boxes macro boxes compared at their pins"

# the job
quoted() {
  local first=1 item
  printf '['
  for item in "$@"; do
    [ "$first" -eq 1 ] || printf ', '
    printf "'%s'" "$item"
    first=0
  done
  printf ']'
}
read -r -a clocks <<<"$EQUIV_CLOCKS"
{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/net.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  echo "liberty_files: $(quoted "${resolved[@]}")"
  echo "mode: replace"
  echo "golden_x: free"
  echo "coarse_cells: true"
  echo "clock: $(quoted "${clocks[@]}")"
  echo "hints: ['in/stages']"
  echo "budget_wall_s: $EQUIV_WALL_S"
  echo "threads: ${EQUIV_THREADS:-2}"
  echo "report_json: result/report.json"
  echo "log_file: result/eqcheck.log"
} >"$work/job.yaml"

# only exit 0 passes; no answer (2) within the budget is a failure
start=$(date +%s)
(cd "$work" && timeout --kill-after=30 $((EQUIV_WALL_S + 300)) \
  /usr/bin/time -v -o "$work/result/time.txt" eqcheck --config job.yaml) >>"$log" 2>&1
rc=$?
seconds=$(($(date +%s) - start))
peak=$(awk -F': ' '/Maximum resident set size/ { printf "%d", $2 / 1024 }' "$work/result/time.txt" 2>/dev/null)
verdict=$(grep -o 'Verdict: [A-Z_ -]*' "$log" | tail -n 1)
printf '%s\t%s\t%s\t%s\n' "$top" "$rc" "$seconds" "${peak:-unknown}" >"$work/result/summary.tsv"
case "$rc" in
  0)
    if ! grep -q 'Verdict: EQUIVALENT (exit 0)' "$log"; then
      fail "exit 0 without an equivalent verdict, see $log"
    fi
    echo "equivalence $top: equivalent in $seconds s, peak ${peak:-unknown} MB"
    exit 0
    ;;
  1) why="not equivalent" ;;
  2) why="no answer within the budget of $EQUIV_WALL_S s" ;;
  3) why="netlist refused" ;;
  4) why="job, library or reference refused" ;;
  124 | 137) why="killed after $seconds s" ;;
  *) why="the checker could not run (exit $rc)" ;;
esac
grep -E '\[(error|critical)\]|Verdict' "$log" | head -10
fail "$why${verdict:+ ($verdict)}, see $log"
