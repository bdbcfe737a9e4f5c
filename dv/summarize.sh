#!/usr/bin/env bash
set -u
known=$1
shift
dir=${TEST_DIR:-build/test}
bad=0
for name in "$@"; do
  result=$(cat "$dir/$name.result" 2>/dev/null || echo MISSING)
  listed=$(grep -c "^$name " "$known" || true)
  if [ "$result" = PASS ]; then
    [ "$listed" -gt 0 ] && echo "passes but is listed as known failure: $name"
  elif [ "$listed" -gt 0 ]; then
    echo "known failure: $name ($(grep "^$name " "$known" | cut -d' ' -f2-))"
  else
    echo "FAILED: $name ($result), log in $dir/$name.log"
    bad=1
  fi
done
exit $bad
