#!/usr/bin/env bash
set -uo pipefail

BUILD=${BUILD:-build}
OUT=$BUILD/equivalence
TABLE=dv/mutants/mutants.tsv
HERE=dv/mutants/equivalence
PROOF_TIMEOUT=${PROOF_TIMEOUT:-600}

[ "$#" -gt 0 ] || {
  echo "usage: $0 ID..." >&2
  exit 2
}
root=$(pwd)
passed=0
failed=0

for id in "$@"; do
  dir=$OUT/$id
  row=$(awk -F '\t' -v id="$id" '$1 == id' "$TABLE")
  if [ -z "$row" ] || [ ! -f "$HERE/$id.eqy" ]; then
    echo "  error     $id: no row in $TABLE or no $HERE/$id.eqy"
    failed=$((failed + 1))
    continue
  fi
  IFS=$'\t' read -r _ file line _ old new _ <<<"$row"

  # gold is the design as it stands, gate the same with the row's fault
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r rtl "$dir/gold"
  cp -r rtl "$dir/gate"
  if ! python3 scripts/mutate.py apply "$dir/gate/${file#rtl/}" "$line" "$old" "$new" >/dev/null; then
    echo "  error     $id: the fault no longer applies to $file"
    failed=$((failed + 1))
    continue
  fi
  if cmp -s "$dir/gold/${file#rtl/}" "$dir/gate/${file#rtl/}"; then
    echo "  error     $id: the fault left $file unchanged"
    failed=$((failed + 1))
    continue
  fi

  # a fault of one expression is proved on that expression alone, written
  # from the table's own text into a template beside the .eqy file
  if [ -f "$HERE/$id.v" ]; then
    python3 - "$HERE/$id.v" "$old" "$new" "$dir" "$id" <<'PYTHON'
import sys
template, old, new, out, name = sys.argv[1:]
text = open(template).read()
for side, line in (("gold", old), ("gate", new)):
    open(f"{out}/{side}/{name}.v", "w").write(text.replace("@LINE@", line))
PYTHON
  fi

  # every partition must be proved, a time-out or an unknown is a failure
  (cd "$dir" && timeout "$PROOF_TIMEOUT" eqy -f -j "${PROOF_JOBS:-$(nproc)}" -d work \
    "$root/$HERE/$id.eqy" >eqy.log 2>&1)
  rc=$?
  if [ "$rc" -eq 0 ] && [ -f "$dir/work/PASS" ]; then
    echo "  proved    $id"
    passed=$((passed + 1))
  else
    echo "  failed    $id (exit $rc), see $dir/eqy.log"
    failed=$((failed + 1))
  fi
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
