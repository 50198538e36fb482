#!/usr/bin/env bash
set -uo pipefail

# exit 0 and the reason: the log shows the entry's known failure
# exit 1: the run has no entry
# exit 2 and what differs: the run has an entry, but failed otherwise
KNOWN_ISSUES=${KNOWN_ISSUES:-dv/tests/known_issues.tsv}

usage() {
  echo "usage: $0 listed NAME | $0 check NAME LOG ERROR_LINE" >&2
  exit 4
}

entry() {
  [ -f "$KNOWN_ISSUES" ] || return 1
  awk -F '\t' -v name="$1" '$1 == name { print; found = 1; exit } END { exit !found }' \
    "$KNOWN_ISSUES"
}

case "${1:-}" in
  listed)
    [ "$#" -eq 2 ] || usage
    entry "$2" >/dev/null
    exit
    ;;
  check)
    [ "$#" -eq 4 ] || usage
    ;;
  *) usage ;;
esac

name=$2
log=$3
error_line=$4

row=$(entry "$name") || exit 1
IFS=$'\t' read -r _ check reason extra <<<"$row"
if [ -z "${check:-}" ] || [ -z "${reason:-}" ] || [ -n "${extra:-}" ]; then
  echo "its entry in $KNOWN_ISSUES needs exactly three tab-separated fields"
  exit 2
fi
if [ -z "$error_line" ]; then
  echo "no pattern for the simulator's error lines is set"
  exit 2
fi

# grep exits with 2 on a pattern it cannot compile, and a check that cannot run fails
errors=$(grep -E -e "$error_line" "$log")
case $? in
  0) ;;
  1)
    echo "no error line in $log"
    exit 2
    ;;
  *)
    echo "cannot read $log or the error-line pattern"
    exit 2
    ;;
esac
others=$(grep -v -E -e "$check" <<<"$errors")
case $? in
  0)
    echo "$(wc -l <<<"$others") error lines outside the known check, first: $(head -n 1 <<<"$others")"
    exit 2
    ;;
  1) ;;
  *)
    echo "the check of its entry is not an extended regular expression"
    exit 2
    ;;
esac

echo "$reason"
exit 0
