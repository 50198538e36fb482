#!/usr/bin/env bash
set -euo pipefail

PO_LIST=rtl/sbm_po.f
DT_LIST=rtl/sbm_dt.f
INCLUDE_LINE=+incdir+rtl
DT_LINE=-GPUSHOUT=0

sources() {
  find rtl -maxdepth 1 -name '*.v' | LC_ALL=C sort
  find rtl/models -maxdepth 1 -name '*.v' 2>/dev/null | LC_ALL=C sort
}

write_list() {
  local list=$1
  shift
  {
    echo "$INCLUDE_LINE"
    for line in "$@"; do
      echo "$line"
    done
    sources
  } >"$list"
}

listed() {
  grep -v -E '^\s*(//|#|$)' "$1" | sed 's/[[:space:]]*$//'
}

check_list() {
  local list=$1
  local errors=0
  if [ ! -f "$list" ]; then
    echo "$list: missing"
    return 1
  fi
  while read -r source; do
    if ! listed "$list" | grep -q -x -F "$source"; then
      echo "$list: $source is not listed"
      errors=$((errors + 1))
    fi
  done < <(sources)
  while read -r entry; do
    case "$entry" in
      -* | +*) continue ;;
    esac
    if [ ! -f "$entry" ]; then
      echo "$list: $entry does not exist"
      errors=$((errors + 1))
    fi
  done < <(listed "$list")
  if ! listed "$list" | grep -q -x -F "$INCLUDE_LINE"; then
    echo "$list: $INCLUDE_LINE is missing"
    errors=$((errors + 1))
  fi
  [ "$errors" -eq 0 ]
}

# words of a list with nested lists expanded, one a line
flatten() {
  local list=$1
  local base word expect=""
  base=$(dirname "$list")
  [ -f "$list" ] || {
    echo "filelist: $list not found" >&2
    return 1
  }
  sed -e 's#//.*##' -e 's/#.*//' "$list" | tr -s ' \t' '\n\n' | while read -r word; do
    [ -n "$word" ] || continue
    case "$expect" in
      f)
        flatten "$word"
        expect=""
        continue
        ;;
      F)
        flatten "$base/$word"
        expect=""
        continue
        ;;
    esac
    case "$word" in
      -f) expect=f ;;
      -F) expect=F ;;
      *) echo "$word" ;;
    esac
  done
}

case "${1:-check}" in
  check)
    status=0
    check_list "$PO_LIST" || status=1
    check_list "$DT_LIST" || status=1
    if [ -f "$PO_LIST" ] && listed "$PO_LIST" | grep -q -E '^-GPUSHOUT='; then
      echo "$PO_LIST: sets PUSHOUT, which must stay at its default of 1"
      status=1
    fi
    if [ -f "$DT_LIST" ] && ! listed "$DT_LIST" | grep -q -x -F -- "$DT_LINE"; then
      echo "$DT_LIST: $DT_LINE is missing"
      status=1
    fi
    [ "$status" -eq 0 ] && echo "file lists: $(sources | wc -l) sources listed in both builds"
    exit "$status"
    ;;
  update)
    write_list "$PO_LIST"
    write_list "$DT_LIST" "$DT_LINE"
    echo "wrote $PO_LIST and $DT_LIST"
    ;;
  flatten)
    flatten "$2"
    ;;
  *)
    echo "usage: $0 check|update|flatten LIST" >&2
    exit 2
    ;;
esac
