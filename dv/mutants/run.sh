#!/usr/bin/env bash
# Apply each row of mutants.tsv to a copy of the tree and run its test there.
# These are deliberate test bugs; the product RTL is never changed.
# A mutant is killed when its test fails; one that does not build is reported
# for removal from the table, and a survivor fails the run unless waivers.txt
# names it with a reason. A row that equivalent.txt names is proved equal to the
# RTL by its script instead of being tested, and a proof that fails, cannot run
# or ends undecided fails the run. Rows run JOBS at a time, each in its own copy.
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
build=${BUILD:-$root/build/mutants}
jobs=${JOBS:-2}
table=$root/dv/mutants/mutants.tsv
waivers=$root/dv/mutants/waivers.txt
proofs=$root/dv/mutants/equivalent.txt
mkdir -p "$build"

# Swap exactly the recorded text on the recorded line
swap=$(cat <<'PY'
import os, sys
path = sys.argv[1]
lines = open(path).read().split("\n")
index = int(os.environ["LINE"]) - 1
old, new = os.environ["OLD"], os.environ["NEW"]
if index >= len(lines) or lines[index].split("//")[0].strip() != old:
    sys.exit(1)
indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
lines[index] = indent + new
open(path, "w").write("\n".join(lines))
PY
)

# Name the proof script of a row listed as equivalent, or nothing
proof_of() {
  [ -f "$proofs" ] && awk -F '\t' -v id="$1" '$1 == id {print $2}' "$proofs"
}

# Run the equivalence proof of one row from the repository root
prove_one() {
  local id=$1 unit=$2 file=$3 line=$4 proof=$5 copy=$6 mode=-s tree rc
  case $proof in *.tcl) mode=-c ;; esac
  if [ ! -f "$root/$proof" ]; then
    echo "UNPROVED $id $unit $file:$line: $proof not found"
    return
  fi
  tree=$(cd "$copy" && pwd)
  (cd "$root" && MUTANT="$tree" timeout "${MUTANT_PROOF_TIMEOUT:-2400}" yosys -q -l "$tree/proof.log" $mode "$proof" \
    > "$tree/proof.out" 2>&1)
  rc=$?
  if [ $rc -eq 0 ] && grep -q '^ *Equivalence successfully proven' "$tree/proof.log"; then
    echo "EQUIVALENT $id $unit $file:$line proved by $proof"
  elif [ $rc -eq 124 ]; then
    echo "UNPROVED $id $unit $file:$line: $proof ran past the wall-clock limit, so it is undecided"
  else
    echo "UNPROVED $id $unit $file:$line: $proof failed with exit $rc, see $tree/proof.log"
  fi
}

mutate_one() {
  local id=$1 unit file line kind old new test
  IFS=$'\t' read -r _ unit file line kind old new test \
    < <(awk -F '\t' -v id="$id" '$1 == id' "$table")
  local copy=$build/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r "$root/rtl" "$root/dv" "$copy/"

  # Apply the row
  if ! OLD="$old" NEW="$new" LINE="$line" python3 -c "$swap" "$copy/$file"; then
    echo "GONE $id $file:$line no longer holds its text; remove the row"
    return
  fi

  # Build against the first test, then run each named test until one fails
  local first=${test%%,*} top flist seeds seed name rc
  read -r _ top flist _ < <(grep -h "^$first " $(find "$copy/dv" -name tests.txt))
  if ! (cd "$copy" && $SIM_ELAB -f "$flist" --top "$top" > "$copy/elab.log" 2>&1); then
    echo "NOBUILD $id $file:$line does not build; remove the row"
    return
  fi

  # Prove a row listed as equivalent instead of running its tests
  local proof
  proof=$(proof_of "$id")
  if [ -n "$proof" ]; then
    prove_one "$id" "$unit" "$file" "$line" "$proof" "$copy"
    return
  fi
  local verdict=survived
  for name in ${test//,/ }; do
    read -r _ top flist seeds < <(grep -h "^$name " $(find "$copy/dv" -name tests.txt))
    seed=${seeds%% *}
    (cd "$copy" && timeout "${MUTANT_TIMEOUT:-900}" $SIM -f "$flist" --top "$top" --seed "$seed" \
      > "$copy/$name.log" 2>&1)
    rc=$?
    if [ $rc -eq 124 ]; then
      echo "TIMEOUT $id under $name ran past the wall-clock limit, which is no kill"
    elif [ $rc -ne 0 ] || ! grep -q '^TEST PASSED' "$copy/$name.log"; then
      verdict="killed by $name"
      break
    fi
  done
  if [ "$verdict" != survived ]; then
    echo "KILLED $id $unit $file:$line $verdict"
  elif [ -f "$waivers" ] && grep -q "^$id[[:space:]]" "$waivers"; then
    echo "WAIVED $id $unit $file:$line: $(grep "^$id[[:space:]]" "$waivers" | cut -f2-)"
  else
    echo "SURVIVED $id $unit $file:$line '$old' -> '$new' under $test"
  fi
}

# Run one row and print its lines together once it ends
run_row() {
  local id=$1
  mutate_one "$id" > "$build/$id.verdict" 2>&1
  cat "$build/$id.verdict"
}
export -f proof_of prove_one mutate_one run_row
export root build table waivers proofs swap

# Select the rows, with the proved ones first because their proofs take longest
ids=()
tested=()
while IFS=$'\t' read -r id _; do
  [ "$id" = id ] && continue
  [ -n "$id" ] || continue
  if [ -n "${MUTANT_IDS:-}" ] && [[ " $MUTANT_IDS " != *" $id "* ]]; then continue; fi
  rm -f "$build/$id.verdict"
  if [ -n "$(proof_of "$id")" ]; then
    ids+=("$id")
  else
    tested+=("$id")
  fi
done < "$table"
ids+=("${tested[@]}")
echo "mutants: running ${#ids[@]} rows on $jobs jobs"

if [ "${#ids[@]}" -gt 0 ]; then
  printf '%s\n' "${ids[@]}" | xargs -P "$jobs" -n 1 bash -c 'run_row "$1"' _
fi

# Count the verdicts
killed=0
equivalent=0
unproved=0
survived=0
waived=0
broken=0
missing=0
for id in "${ids[@]}"; do
  case $(grep -v '^TIMEOUT ' "$build/$id.verdict" 2>/dev/null | tail -n 1 | cut -d ' ' -f 1) in
    KILLED) killed=$((killed + 1)) ;;
    EQUIVALENT) equivalent=$((equivalent + 1)) ;;
    UNPROVED) unproved=$((unproved + 1)) ;;
    SURVIVED) survived=$((survived + 1)) ;;
    WAIVED) waived=$((waived + 1)) ;;
    GONE|NOBUILD) broken=$((broken + 1)) ;;
    *)
      echo "mutants: $id gave no verdict"
      missing=$((missing + 1))
      ;;
  esac
done

# Hold the whole table to two waivers
waiver_rows=0
[ -f "$waivers" ] && waiver_rows=$(awk -F '\t' '!/^#/ && NF' "$waivers" | wc -l)
if [ "$waiver_rows" -gt 2 ]; then
  echo "mutants: waivers.txt names $waiver_rows rows, over the limit of two"
fi

echo "mutants: $killed killed, $equivalent equivalent, $unproved unproved, $survived survived," \
  "$waived waived, $broken to remove"
[ "$survived" -eq 0 ] && [ "$unproved" -eq 0 ] && [ "$broken" -eq 0 ] && [ "$missing" -eq 0 ] &&
  [ "$waiver_rows" -le 2 ]
