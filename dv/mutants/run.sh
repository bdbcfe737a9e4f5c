#!/usr/bin/env bash
set -u
cd "$(dirname "$0")/../.."

table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
work=${MUTANT_DIR:-build/mutants}
limit=${MUTANT_TIMEOUT:-300}
parallel=${MUTANT_JOBS:-$(nproc)}
results=$work/results.tsv
waivers=${MUTANT_WAIVERS:-dv/mutants/waivers.tsv}

# Top-level tests are named top-BUILD-TEST. This rule stands in while the Makefile has none.
top_rule='top-%: ; @dv/run_test.sh $@ $(SIM) $(SIM_FLAGS) -f dv/tb/tb_$(word 1,$(subst -, ,$*)).f --top tb_elk --seed $(SEED) +test=$(word 2,$(subst -, ,$*))'

if (($# == 0)) || [[ $1 == all ]]; then
  ids=$(awk -F'\t' '!/^#/ { print $1 }' "$table")
else
  ids="$*"
fi

fresh_copy() {
  rm -rf "$1"
  mkdir -p "$1"
  cp -r Makefile tools rtl dv "$1"/
}

# RUN ONE TEST IN A COPY
# A compile error and a wall-clock time-out are reported apart, because neither is a kill.
run_in() {
  local dir=$1 test=$2 rc log
  local extra=()
  (cd "$dir" && make -n "$test" >/dev/null 2>&1) || extra=(--eval="$top_rule")
  (cd "$dir" && timeout -k 10 "$limit" make -s "${extra[@]}" "$test" >/dev/null 2>&1)
  rc=$?
  log=$dir/build/test/$test.log
  if ((rc == 124 || rc == 137)); then
    echo time-out
  elif [[ ! -f $log ]]; then
    echo "no build"
  elif [[ $(cat "$dir/build/test/$test.result") == PASS ]]; then
    echo pass
  elif ! grep -q '^PASS\|^FAIL\|^ERROR' "$log" && grep -q '^[^ ]*:[0-9]*: error:' "$log"; then
    echo "no build"
  else
    echo fail
  fi
}

first_fault() {
  grep -m1 '^FAIL\|^ERROR\|: error:\|[Ff]atal' "$1/build/test/$2.log" 2>/dev/null | cut -c1-110
}

throttle() {
  while (($(jobs -rp | wc -l) >= parallel)); do
    wait -n || true
  done
}

# BASELINES
# Every test runs once on the unchanged copy. A test that fails there gives no verdict.
declare -A baseline
tests=$(awk -F'\t' -v ids=" $(echo $ids) " '!/^#/ && index(ids, " " $1 " ") { print $6 }' "$table" | sort -u)
fresh_copy "$work/base"
for test in $tests; do
  throttle
  run_in "$work/base" "$test" >"$work/base/$test.verdict" &
done
wait
for test in $tests; do
  baseline[$test]=$(cat "$work/base/$test.verdict")
  printf 'baseline %-24s %s\n' "$test" "${baseline[$test]}"
done

# MUTANTS
# Each mutant runs in its own copy, so they run side by side and their rows are joined in table
# order afterwards.
mutate() {
  local id=$1 file line old new test dir detail= verdict
  IFS=$'\t' read -r _ file line old new test < <(awk -F'\t' -v id="$id" '$1 == id' "$table")
  dir=$work/$id
  if [[ -z ${file:-} ]]; then
    verdict="no such row"
  elif [[ $(sed -n "${line}p" "$file") != "$old" ]]; then
    # A text that only moved is a table to mend, not a row to drop, so it fails the step.
    detail=$(grep -nxF -- "$old" "$file" | cut -d: -f1 | paste -sd, | sed 's/^./text now at line &/')
    verdict=$([[ -n $detail ]] && echo "line moved" || echo "line gone")
  elif [[ ${baseline[$test]} != pass ]]; then
    verdict="pending"
    detail="test is ${baseline[$test]} unchanged"
  else
    fresh_copy "$dir"
    LINE=$line NEW=$new perl -i -pe '$_ = "$ENV{NEW}\n" if $. == $ENV{LINE}' "$dir/$file"
    verdict=$(run_in "$dir" "$test")
    case $verdict in
      fail) verdict=killed ;;
      pass) verdict=survived ;;
    esac

    # A survivor proved equivalent, or one of the two waived, is listed with its reason.
    if [[ $verdict == survived && -f $waivers ]]; then
      verdict=$(awk -F'\t' -v id="$id" '$1 == id { print $2 }' "$waivers")
      detail=$(awk -F'\t' -v id="$id" '$1 == id { print $3 }' "$waivers")
      verdict=${verdict:-survived}
    fi
    [[ -n $detail ]] || detail=$(first_fault "$dir" "$test")
  fi
  printf '%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$file" "$line" "$test" "$verdict" "$detail" >"$work/$id.row"
  printf '%-4s %-42s %-18s %s\n' "$id" "$file:$line" "$test" "$verdict"
}

for id in $ids; do
  rm -f "$work/$id.row"
  throttle
  mutate "$id" &
done
wait
printf 'id\tfile\tline\ttest\tverdict\tdetail\n' >"$results"
for id in $ids; do
  if [[ -f $work/$id.row ]]; then
    cat "$work/$id.row" >>"$results"
  else
    printf '%s\t\t\t\tno result\t\n' "$id" >>"$results"
  fi
done

# SUMMARY
echo
column -t -s $'\t' "$results"
echo
cut -f5 "$results" | tail -n +2 | sort | uniq -c
! cut -f5 "$results" | grep -qx 'survived\|time-out\|no result\|line moved'
