#!/usr/bin/env bash
set -uo pipefail

if [ "$#" -lt 3 ]; then
  echo "usage: $0 LIST TOP SEED [ARG...]" >&2
  exit 2
fi
list=$1
top=$2
seed=$3
shift 3

if [ ! -f "$list" ]; then
  echo "sim: file list $list not found" >&2
  exit 2
fi

status=$(mktemp "${TMPDIR:-/tmp}/sim_status.XXXXXX")
trap 'rm -f "$status"' EXIT

poppy sim -f "$list" --top "$top" --seed "$seed" \
  --threads "${SIM_THREADS:-1}" --build-threads "${SIM_BUILD_THREADS:-1}" \
  ${SIM_ERROR_LIMIT:+--stop-after-errors "$SIM_ERROR_LIMIT"} \
  --status "$status" --status-ended "$@"
rc=$?

# exit 2 for a refused build, so that callers never count it as a failure of the test
state=$(awk 'NR == 1 { print $1 }' "$status" 2>/dev/null)
case "$state" in
  ran)
    [ "$rc" -eq 0 ] && exit 0
    exit 1
    ;;
  stopped)
    echo "sim: stopped by the simulation time limit or the error limit" >&2
    exit 1
    ;;
  *)
    echo "sim: the design or testbench did not build (status: ${state:-none})" >&2
    exit 2
    ;;
esac
