#!/usr/bin/env bash
set -euo pipefail

# a comment line gives the reason of the waivers below it, up to a blank line
status=0
count=0
for file in "$@"; do
  previous=""
  number=0
  while IFS= read -r line || [ -n "$line" ]; do
    number=$((number + 1))
    trimmed=$(echo "$line" | sed -e 's/^[[:space:]]*//' -e 's/[[:space:]]*$//')
    case "$trimmed" in
      '' | '`verilator_config')
        previous=""
        continue
        ;;
      '//'* | '#'*)
        previous=$trimmed
        continue
        ;;
    esac
    count=$((count + 1))
    reason=$(echo "$previous" | sed -e 's#^//[[:space:]]*##' -e 's/^#[[:space:]]*//')
    if [ -z "$reason" ]; then
      echo "$file:$number: waiver without a reason"
      status=1
    fi
  done <"$file"
done
[ "$status" -eq 0 ] && echo "waivers: $count, each with a reason"
exit "$status"
