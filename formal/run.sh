#!/usr/bin/env bash
# Formal proof runner
set -u
build=${BUILD:-build/formal}
jobs=${JOBS:-2}
filter=${1:-}
here=$(cd "$(dirname "$0")" && pwd)
mkdir -p "$build"
build=$(cd "$build" && pwd)

# Check the tools first
for tool in sby yosys yosys-abc yices-smt2 bitwuzla; do
  if ! command -v "$tool" > /dev/null; then
    echo "formal: $tool not found"
    echo "formal: 0 passed, 1 failed"
    exit 1
  fi
done

# Collect the proofs
runs=$build/runs.txt
: > "$runs"
while read -r folder task budget; do
  case "$folder" in ''|'#'*) continue ;; esac
  if [ -n "$filter" ] && [[ "$folder/$task" != $filter ]]; then continue; fi
  echo "$folder $task $budget" >> "$runs"
done < "$here/proofs.txt"
total=$(wc -l < "$runs")
if [ "$total" -eq 0 ]; then
  echo "formal: no proofs selected"
  echo "formal: 0 passed, 1 failed"
  exit 1
fi
echo "formal: running $total proofs on $jobs jobs"

run_one() {
  local folder=$1 task=$2 budget=$3
  local dir=$build/$folder/$task
  local log=$build/$folder.$task.log
  local start=$SECONDS

  # Fail a proof whose script is missing
  if [ ! -f "$here/$folder/$folder.sby" ]; then
    echo "FAIL $folder/$task MISSING: $folder/$folder.sby not found"
    return
  fi

  # Run the task under its time limit
  rm -rf "$dir"
  mkdir -p "$(dirname "$dir")"
  (cd "$here/$folder" && timeout "$budget" sby -f "$folder.sby" -d "$dir" "$task") > "$log" 2>&1
  local rc=$?
  local status

  # Pass only on exit 0 with a PASS status
  status=$(cat "$dir/status" 2>/dev/null | awk '{print $1}')
  if [ $rc -eq 0 ] && [ "$status" = PASS ]; then
    echo "PASS $folder/$task ($((SECONDS - start)) s)"
  elif [ $rc -eq 124 ]; then
    echo "FAIL $folder/$task timed out after $budget s, see $log"
  else
    echo "FAIL $folder/$task ${status:-ERROR} rc $rc ($((SECONDS - start)) s), see $log"
  fi
}
export -f run_one
export build here

xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _ < "$runs" | tee "$build/results.txt"

# Count the verdicts; a counterexample listed as a known issue does not fail
known=dv/known_issues.txt
passed=0
failed=0
known_fail=0
while read -r verdict name status _; do
  if [ "$verdict" = PASS ]; then
    passed=$((passed + 1))
  elif [ "$status" = FAIL ] && [ -f "$known" ] &&
      grep -q "^formal_${name/\//_}[[:space:]]" "$known"; then
    known_fail=$((known_fail + 1))
    echo "formal: known issue: $name fails as listed in $known"
  else
    failed=$((failed + 1))
  fi
done < "$build/results.txt"
missing=$((total - passed - failed - known_fail))
if [ "$missing" -ne 0 ]; then
  echo "formal: $missing proofs gave no verdict"
  failed=$((failed + missing))
fi
echo "formal: $known_fail known-issue proofs failed"
echo "formal: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
