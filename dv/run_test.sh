#!/usr/bin/env bash
set -u
name=$1
shift
dir=${TEST_DIR:-build/test}
mkdir -p "$dir"
log=$dir/$name.log

# A test passes only if the simulator exits 0 and the testbench printed its PASS line.
if "$@" >"$log" 2>&1 && grep -q '^PASS' "$log" && ! grep -q '^FAIL' "$log"; then
  echo PASS >"$dir/$name.result"
else
  echo FAIL >"$dir/$name.result"
fi
printf '%-40s %s\n' "$name" "$(cat "$dir/$name.result")"
