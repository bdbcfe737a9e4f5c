#!/usr/bin/env bash
set -euo pipefail

BUILD_DIR=${BUILD_DIR:-build}
SEED=${SEED:-1}
JOBS=${JOBS:-$(nproc)}
MIN_LINE=${MIN_LINE:-90}
MIN_BRANCH=${MIN_BRANCH:-90}

out=$BUILD_DIR/coverage
waivers=dv/coverage_waivers.txt
top_tests="formats smoke attn_bf16_1ctx attn_4ctx reset traps corner rand1 rand2 rand3 rand_pressure
  scatter_during_walk flush_frees_registers commit_and_flush_same_cycle qos_table qchannel counters
  power_regs power_wake streams_first_group streams_flush_qk streams_flush_drain rob_full store_strict
  flush_every_tag fault_mid_gather large_tables qscatter_int8 qscatter_fp8 qscatter_flush qscatter_sat
  qscatter_ring claim_fork claim_race claim_traps claim_errors claim_flush_older claim_reset
  claim_qchannel claim_regs tree_mask tree_attn"

fail() {
  echo "coverage: FAIL: $*" >&2
  exit 1
}

# INPUTS
for tool in verilator verilator_coverage python3; do
  command -v "$tool" >/dev/null || fail "$tool not found"
done
for file in "$waivers" dv/tb/tb_large.f; do
  [[ -f $file ]] || fail "$file not found"
done
# Line ranges left out of coverage must still span the functions their comments name, so that an
# edit above them cannot shift the ranges onto other code.
if grep '^coverage_off .*-lines' dv/coverage.vlt | grep -qv '// *[a-z0-9_]'; then
  fail "dv/coverage.vlt: a line range names no function"
fi
while read -r file first last name; do
  [[ $(sed -n "${first}p" "$file") =~ function\ automatic.*[[:space:]]$name\( &&
    $(sed -n "${last}p" "$file") =~ ^[[:space:]]*endfunction &&
    $(sed -n "${first},${last}p" "$file" | grep -c endfunction) == 1 ]] ||
    fail "dv/coverage.vlt: lines $first-$last of $file are no longer function $name"
done < <(sed -n 's|^coverage_off -file "\([^"]*\)" -lines \([0-9]*\)-\([0-9]*\) *// *\([a-z0-9_]*\).*|\1 \2 \3 \4|p' \
  dv/coverage.vlt)
rm -rf "$out"/*.dat "$out"/run "$out"/annotate "$out"/obj_*/verilated "$out"/obj_*/built
mkdir -p "$out/run"

# BUILDS AND RUNS
# One make schedules the compiles and the runs, so a unit's runs start while the top level is
# still compiling.
units=()
for list in dv/unit/*/tb_large.f; do
  units+=("$(basename "$(dirname "$list")")")
done
((${#units[@]} > 0)) || fail "no unit testbenches found"
make --no-print-directory -k -j"$JOBS" -f dv/coverage.mk OUT="$out" SEED="$SEED" UNITS="${units[*]}" \
  TOP_TESTS="$(echo $top_tests)" || true
for name in top "${units[@]}"; do
  [[ -f $out/obj_$name/built ]] || fail "build of $name failed, see $out/run/build_$name.log"
done
runs=()
for test in $top_tests; do
  runs+=("top-$test")
done
for unit in "${units[@]}"; do
  runs+=("unit-$unit")
done

# A failing test is reported and its coverage still counts, because the test target is where
# it fails. A run that leaves no coverage file fails the check.
missing=0
for name in "${runs[@]}"; do
  log=$out/run/$name.log
  result=FAIL
  if grep -q '^PASS' "$log" && ! grep -q '^FAIL' "$log"; then
    result=PASS
  fi
  if [[ ! -s $out/$name.dat ]]; then
    result="$result, no coverage file"
    missing=1
  fi
  printf 'coverage: %-28s %s\n' "$name" "$result"
done
((missing == 0)) || fail "a run wrote no coverage file, see $out/run"

# MERGE
verilator_coverage --write "$out/merged.dat" "$out"/*.dat >"$out/run/merge.log" 2>&1 ||
  fail "merge failed, see $out/run/merge.log"
verilator_coverage --annotate "$out/annotate" --annotate-min 1 "$out/merged.dat" \
  >"$out/run/annotate.log" 2>&1 || fail "annotation failed, see $out/run/annotate.log"

# REPORT
# Points are summed over instances and runs. A line of rtl/ is hit when any point whose line
# range names it was hit. A branch is an arm of a decision (if, else, elsif, case and the two
# arms of ?:), and block points count as lines only.
set +e
python3 - "$out/merged.dat" "$waivers" "$MIN_LINE" "$MIN_BRANCH" >"$out/report.txt" <<'EOF'
import collections, glob, re, sys

merged, waiver_file, min_line, min_branch = sys.argv[1:]
BRANCH_KINDS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}

# waivers
whole, ranges = set(), collections.defaultdict(list)
for number, text in enumerate(open(waiver_file), 1):
    fields = text.split(None, 1)
    if not fields or fields[0].startswith("#"):
        continue
    if len(fields) < 2 or not fields[1].strip():
        sys.exit(f"coverage: FAIL: {waiver_file}:{number} has no reason")
    match = re.fullmatch(r"(.+):(\d+)(?:-(\d+))?", fields[0])
    if match:
        first = int(match.group(2))
        ranges[match.group(1)].append((first, int(match.group(3) or first)))
    else:
        whole.add(fields[0])

def waived(path, line):
    return path in whole or any(a <= line <= b for a, b in ranges.get(path, ()))

# points summed over instances and runs
points, spans, covers = collections.Counter(), {}, collections.Counter()
for text in open(merged, encoding="latin-1"):
    match = re.match(r"C '(.*)' (\d+)\s*$", text)
    if not match:
        continue
    keys = dict(kv.split("\x02", 1) for kv in match.group(1).split("\x01") if "\x02" in kv)
    path, line, kind = keys.get("f", ""), int(keys.get("l", 0)), keys.get("o", "")
    count = int(match.group(2))
    if keys.get("t") in ("line", "branch"):
        if path.startswith("rtl/"):
            key = (path, line, keys.get("n", ""), kind)
            points[key] += count
            spans[key] = set()
            for part in filter(None, (keys.get("S") or str(line)).split(",")):
                a, _, b = part.partition("-")
                spans[key].update(range(int(a), int(b or a) + 1))
    elif keys.get("t") not in ("toggle", "expr"):
        covers[(path, kind.split(".")[-1])] += count
if not points:
    sys.exit("coverage: FAIL: the merged file holds no line coverage of rtl/")

# per file
lines_hit = collections.defaultdict(dict)
branches = collections.defaultdict(lambda: [0, 0])
for key, count in points.items():
    path, line, _, kind = key
    if waived(path, line):
        continue
    for number in spans[key]:
        if not waived(path, number):
            lines_hit[path][number] = lines_hit[path].get(number, False) or count > 0
    if kind in BRANCH_KINDS:
        branches[path][0] += count > 0
        branches[path][1] += 1

def percent(hit, total):
    return f"{100.0 * hit / total:6.1f}" if total else "     -"

def row(name, lh, lt, bh, bt):
    print(f"{name:40s} {lh:6d}/{lt:<6d} {percent(lh, lt)}   {bh:6d}/{bt:<6d} {percent(bh, bt)}")

def unit_of(path):
    parts = path.split("/")
    return parts[1] if len(parts) > 2 else "top"

files = sorted(set(lines_hit) | set(branches))
print(f"{'file':40s} {'lines hit/total':>20s}   {'branches hit/total':>20s}")
totals = [0, 0, 0, 0]
for unit in sorted({unit_of(p) for p in files}):
    sums = [0, 0, 0, 0]
    for path in (p for p in files if unit_of(p) == unit):
        figures = (sum(lines_hit[path].values()), len(lines_hit[path]), *branches[path])
        row("  " + path, *figures)
        sums = [a + b for a, b in zip(sums, figures)]
    row(f"unit {unit}", *sums)
    totals = [a + b for a, b in zip(totals, sums)]
row("TOTAL", *totals)

# cover points, those named in the sources first
named = {}
for path in sorted(glob.glob("rtl/**/*.sv", recursive=True) + glob.glob("dv/**/*.sv", recursive=True)):
    source = open(path).read()
    for match in re.finditer(r"`ELK_COVER\(\s*(\w+)", source):
        named[(path, match.group(1))] = source.count("\n", 0, match.start()) + 1
print()
print("cover points")
missed = 0
for (path, name), line in sorted(named.items()):
    count = covers.get((path, name), 0)
    state = "not built" if (path, name) not in covers else "hit" if count else "MISSED"
    missed += state == "MISSED"
    print(f"  {state:9s} {count:8d}  {path}:{line} {name}")
for (path, name), count in sorted(covers.items()):
    if (path, name) not in named:
        missed += count == 0
        print(f"  {'hit' if count else 'MISSED':9s} {count:8d}  {path} {name}")
print(f"cover points: {sum(1 for c in covers.values() if c)} hit, {missed} missed")

line_ok = totals[1] and 100.0 * totals[0] / totals[1] >= float(min_line)
branch_ok = totals[3] and 100.0 * totals[2] / totals[3] >= float(min_branch)
print()
print(f"coverage: lines {percent(totals[0], totals[1]).strip()}% (target {min_line}%), "
      f"branches {percent(totals[2], totals[3]).strip()}% (target {min_branch}%)")
sys.exit(0 if line_ok and branch_ok else 2)
EOF
result=$?
set -e
cat "$out/report.txt"
case $result in
  0) echo "coverage: PASS" ;;
  2) fail "under target" ;;
  *) fail "report could not be computed" ;;
esac
