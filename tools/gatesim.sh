#!/usr/bin/env bash
set -uo pipefail
out_dir=$1
name=$2
netlist=$3
shift 3

if [ ! -s "$netlist" ]; then
  echo "FAIL $name: $netlist is missing" >&2
  exit 1
fi

mkdir -p "$out_dir"
log=$out_dir/$name.log
status=0
poppy sim "$netlist" "$@" >"$log" 2>&1 || status=$?
if [ "$status" -eq 0 ] && grep -q '^PASS' "$log" && ! grep -q '^FAIL' "$log"; then
  echo "PASS $name"
  exit 0
fi
tail -20 "$log" >&2
echo "FAIL $name: poppy exit $status, log $log" >&2
exit 1
