#!/usr/bin/env bash
# Run every test listed in dv/**/tests.txt under $SIM and count the results.
# A line of tests.txt reads: name top filelist seed...
# A run passes when the simulator exits 0 and the log holds "TEST PASSED".
set -u
build=${BUILD:-build/test}
jobs=${JOBS:-2}
filter=${1:-}
limit=${TEST_TIMEOUT:-900}
mkdir -p "$build"

# Rank the top-level tests first, and the refetch races and random scenarios
# ahead of them, so that no long run is left to start last
rank() {
  case "$1:$2" in
    dv/top/*:*refetch_race*) echo 0 ;;
    dv/top/*:*random*) echo 1 ;;
    dv/top/*) echo 2 ;;
    *) echo 3 ;;
  esac
}

known=dv/known_issues.txt
runs=$build/runs.txt
: > "$runs.ranked"
while read -r list; do
  while read -r name top flist seeds; do
    case "$name" in ''|'#'*) continue ;; esac
    if [ -n "$filter" ] && [[ "$name" != $filter ]]; then continue; fi
    for seed in $seeds; do
      echo "$(rank "$list" "$name") $name $top $flist $seed" >> "$runs.ranked"
    done
  done < "$list"
done < <(find dv -name tests.txt | sort)
sort -s -n -k 1,1 "$runs.ranked" | cut -d ' ' -f 2- > "$runs"

total=$(wc -l < "$runs")
if [ "$total" -eq 0 ]; then
  echo "no tests found"
  echo "0 passed, 1 failed"
  exit 1
fi
echo "running $total test runs on $jobs jobs"

run_one() {
  local name=$1 top=$2 flist=$3 seed=$4
  local log=$build/$name.$seed.log
  local start=$SECONDS
  timeout "$limit" $SIM -f "$flist" --top "$top" --seed "$seed" > "$log" 2>&1
  local rc=$?
  if [ $rc -eq 0 ] && grep -q '^TEST PASSED' "$log"; then
    echo "PASS $name seed $seed ($((SECONDS - start)) s)"
  else
    echo "FAIL $name seed $seed rc $rc, see $log"
  fi
}
export -f run_one
export SIM build limit

xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _ < "$runs" | tee "$build/results.txt"

passed=0
failed=0
known_fail=0
while read -r verdict name _ seed _; do
  if [ "$verdict" = PASS ]; then
    passed=$((passed + 1))
  elif [ -f "$known" ] && grep -q "^$name[[:space:]]" "$known"; then
    known_fail=$((known_fail + 1))
    echo "known issue: $name seed $seed fails as listed in $known"
  else
    failed=$((failed + 1))
  fi
done < "$build/results.txt"

missing=$((total - passed - failed - known_fail))
if [ "$missing" -ne 0 ]; then
  echo "$missing runs gave no verdict"
  failed=$((failed + missing))
fi
echo "$known_fail known-issue runs failed"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
