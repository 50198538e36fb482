#!/usr/bin/env bash
set -uo pipefail

if [ "$#" -lt 2 ]; then
  echo "usage: $0 TOP LOG [ARG...]" >&2
  exit 2
fi
top=$1
log=$2
shift 2

gatesyn lint --top "$top" --rules chip --no-latches --language 1364-2005 "$@" >"$log" 2>&1
rc=$?

# warnings count as findings, notes do not
findings=$(grep -c -E '^(Warning|ERROR|Error|FATAL):' "$log")
if [ "$rc" -ne 0 ] || [ "$findings" -ne 0 ]; then
  grep -E '^(Warning|ERROR|Error|FATAL):' "$log" | head -40
  echo "elab $top: exit $rc, $findings findings (see $log)"
  exit 1
fi
echo "elab $top: clean"
