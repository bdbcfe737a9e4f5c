#!/usr/bin/env bash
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
# The layout names each further copy of a module after the module and its instance, as
# elk_mac_lane_u_lane or \elk_mac_lane_g_lane[1].u_lane. Each module of the netlist goes to the
# longest entry or box whose name it starts with, and every copy of an entry is proved on its own.
names=()
for spec in "$@"; do
  IFS=: read -r module wall box_list setting_list <<< "$spec"
  names+=("$module" ${box_list//,/ })
done
grep -o '^module [^ (]*' "$netlist" | cut -d' ' -f2 | NAMES="${names[*]}" awk '
  BEGIN { count = split(ENVIRON["NAMES"], name, " ") }
  {
    plain = $0
    sub(/^\\/, "", plain)
    best = ""
    for (i = 1; i <= count; i++) {
      if ((plain == name[i] || index(plain, name[i] "_") == 1) && length(name[i]) > length(best)) {
        best = name[i]
      }
    }
    if (best != "") {
      print best "\t" $0
    }
  }
' > "$out_dir/copies.txt"

# CHECKS
# Up to EQUIV_JOBS checks run side by side. Each writes its line to a file of its own, and the
# summary takes the lines in the order of the entries.
check_copy() {
  local module=$1 wall=$2 box_list=$3 setting_list=$4 copy=$5 folder=$6
  local boxes settings attempt start result seconds peak_mb verdict
  IFS=, read -r -a boxes <<< "$box_list"
  IFS=, read -r -a settings <<< "$setting_list"
  # A check that was killed (exit 137, by the guard or the kernel) is no answer, so it runs
  # again once the memory is back, up to three times.
  for attempt in 1 2 3; do
    wait_for_memory
    start=$(date +%s)
    if env EQUIV_WALL_S="$wall" "${settings[@]}" "$(dirname "$0")/equiv.sh" "$file_list" "$netlist" "$stages" \
        "$out_dir/$folder" "$module=$copy" "${boxes[@]}" > "$out_dir/$folder.log" 2>&1; then
      result=PASS
    else
      result=FAIL
    fi
    seconds=$(( $(date +%s) - start ))
    if [ "$result" = PASS ] || ! grep -q 'eqcheck exit 137' "$out_dir/$folder.log"; then
      break
    fi
    echo "$copy: killed after $seconds s, try $attempt of 3" | tee -a "$out_dir/$folder.line"
  done

  # A passed check keeps its report and log but not its copies of the netlist and libraries,
  # which take half a gigabyte each.
  if [ "$result" = PASS ]; then
    rm -rf "$out_dir/$folder/in"
  fi

  # Peak memory as eqcheck reports it, else as the process accounting saw it. A check that was
  # ended from outside leaves a report with zero.
  peak_mb=$(grep -o '"peak_rss_mb": *[1-9][0-9]*' "$out_dir/$folder/report.json" 2>/dev/null | grep -o '[0-9]*$')
  if [ -z "$peak_mb" ] && [ -s "$out_dir/$folder/usage.txt" ]; then
    peak_mb=$(awk '/peak_kb/ { printf "%d", $4 / 1024 }' "$out_dir/$folder/usage.txt")
  fi
  verdict=$(grep -o '"verdict": *"[A-Z_ ]*"' "$out_dir/$folder/report.json" 2>/dev/null | cut -d'"' -f4)
  if [ "$result" = FAIL ] && grep -q 'eqcheck exit' "$out_dir/$folder.log"; then
    verdict="$verdict ($(grep -o 'eqcheck exit [0-9]*' "$out_dir/$folder.log"))"
  fi
  printf '%-34s %-4s %6d s %7s MB  %s\n' "$copy" "$result" "$seconds" "${peak_mb:--}" \
    "${verdict:-$(tail -n 1 "$out_dir/$folder.log")}" | tee -a "$out_dir/$folder.line"
}

jobs_max=${EQUIV_JOBS:-1}
lines=()
for spec in "$@"; do
  IFS=: read -r module wall box_list setting_list <<< "$spec"
  mapfile -t copies < <(awk -F'\t' -v name="$module" '$1 == name { print $2 }' "$out_dir/copies.txt")
  if [ ${#copies[@]} -eq 0 ]; then
    folder=$(printf '%s' "$module" | tr -c 'A-Za-z0-9_' '_')
    printf '%-34s FAIL      - s       - MB  not in the netlist\n' "$module" | tee "$out_dir/$folder.line"
    lines+=("$out_dir/$folder.line")
    continue
  fi

  for copy in "${copies[@]}"; do
    folder=$(printf '%s' "$copy" | tr -c 'A-Za-z0-9_' '_')
    folder=${folder#_}
    rm -f "$out_dir/$folder.line"
    lines+=("$out_dir/$folder.line")
    while [ "$(jobs -rp | wc -l)" -ge "$jobs_max" ]; do
      wait -n
    done
    check_copy "$module" "$wall" "$box_list" "$setting_list" "$copy" "$folder" &
  done
done
wait

# SUMMARY
# A check that left no line is counted as failed.
total=${#lines[@]}
failed=0
for line in "${lines[@]}"; do
  if [ -s "$line" ]; then
    cat "$line" >> "$summary"
  else
    echo "$(basename "$line" .line): FAIL, the check left no result" >> "$summary"
  fi
  if ! grep -q '^[^ ]* *PASS ' "$line" 2>/dev/null; then
    failed=$((failed + 1))
  fi
done
echo "$((total - failed)) passed, $failed failed" | tee -a "$summary"
[ "$failed" -eq 0 ]
