#!/usr/bin/env bash
# usage: tools/equiv_units.sh FILE_LIST NETLIST STAGES_DIR OUT_DIR MODULE:WALL_S[:BOX,..[:VAR=VALUE,..]]..
# EQUIV_FREE_GB holds each check until the machine has that much memory available.
# EQUIV_RSS_GB (5) and EQUIV_THREADS (2) pass to equiv.sh, as do the settings of an entry.
# Proves each module of NETLIST equal to its RTL with equiv.sh, one after another, and prints one
# line per module. Fails if any module is missing or not proved.
set -uo pipefail
file_list=$1
netlist=$2
stages=$3
out_dir=$4
shift 4
export EQUIV_RSS_GB=${EQUIV_RSS_GB:-5}
export EQUIV_THREADS=${EQUIV_THREADS:-2}

if [ ! -e "$netlist" ]; then
  echo "FAIL: $netlist is missing" >&2
  exit 1
fi
mkdir -p "$out_dir"
summary=$out_dir/summary.txt
: > "$summary"

wait_for_memory() {
  local need_kb=$(( ${EQUIV_FREE_GB:-0} * 1024 * 1024 ))
  while [ "$(awk '/MemAvailable/ { print $2 }' /proc/meminfo)" -lt "$need_kb" ]; do
    sleep 30
  done
}

# MODULES OF THE NETLIST
# Every copy of a module that the layout made (module_1, module_2 ..) is proved on its own.
mkdir -p "$out_dir/modules"
grep -o '^module [A-Za-z0-9_]*' "$netlist" | cut -d' ' -f2 > "$out_dir/modules/all.txt"

# CHECKS
failed=0
total=0
for spec in "$@"; do
  IFS=: read -r module wall box_list setting_list <<< "$spec"
  IFS=, read -r -a boxes <<< "$box_list"
  IFS=, read -r -a settings <<< "$setting_list"
  copies=$(grep -E "^${module}(_[0-9]+)?\$" "$out_dir/modules/all.txt" || true)
  if [ -z "$copies" ]; then
    printf '%-16s FAIL      - s       - MB  not in the netlist\n' "$module" | tee -a "$summary"
    failed=$((failed + 1))
    total=$((total + 1))
    continue
  fi

  for copy in $copies; do
    total=$((total + 1))
    wait_for_memory
    start=$(date +%s)
    if env EQUIV_WALL_S="$wall" "${settings[@]}" "$(dirname "$0")/equiv.sh" "$file_list" "$netlist" "$stages" "$out_dir/$copy" \
        "$module=$copy" "${boxes[@]}" > "$out_dir/$copy.log" 2>&1; then
      result=PASS
    else
      result=FAIL
      failed=$((failed + 1))
    fi
    seconds=$(( $(date +%s) - start ))

    # Peak memory as eqcheck reports it, else as the process accounting saw it. A check that was
    # ended from outside leaves a report with zero.
    peak_mb=$(grep -o '"peak_rss_mb": *[1-9][0-9]*' "$out_dir/$copy/report.json" 2>/dev/null | grep -o '[0-9]*$')
    if [ -z "$peak_mb" ] && [ -s "$out_dir/$copy/usage.txt" ]; then
      peak_mb=$(awk '/peak_kb/ { printf "%d", $4 / 1024 }' "$out_dir/$copy/usage.txt")
    fi
    verdict=$(grep -o '"verdict": *"[A-Z_ ]*"' "$out_dir/$copy/report.json" 2>/dev/null | cut -d'"' -f4)
    if [ "$result" = FAIL ] && grep -q 'eqcheck exit' "$out_dir/$copy.log"; then
      verdict="$verdict ($(grep -o 'eqcheck exit [0-9]*' "$out_dir/$copy.log"))"
    fi
    printf '%-16s %-4s %6d s %7s MB  %s\n' "$copy" "$result" "$seconds" "${peak_mb:--}" \
      "${verdict:-$(tail -n 1 "$out_dir/$copy.log")}" | tee -a "$summary"
  done
done

# SUMMARY
echo "$((total - failed)) passed, $failed failed" | tee -a "$summary"
[ "$failed" -eq 0 ]
