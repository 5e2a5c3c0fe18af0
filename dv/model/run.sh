#!/usr/bin/env bash
# Check one model configuration
set -euo pipefail

name=$1
model=$2
deadlock=$3
expect=$4
shift 4
out=${OUT:?OUT must name the build folder}
limit=${LIMIT:-300}
mkdir -p "$out"

# Set the configuration's constants
src=$out/$name.m
cp "$model" "$src"
for setting in "$@"; do
  key=${setting%%=*}
  value=${setting#*=}
  if ! grep -q "^  $key : " "$src"; then
    echo "model: $name: $model has no constant $key"
    exit 1
  fi
  sed -i "s/^  $key : [^;]*;/  $key : $value;/" "$src"
done

# Build the verifier, single-threaded for an expected failure so that the
# search is breadth first and always reports the same shortest trace
threads=${THREADS:-4}
if [ "$expect" != pass ]; then
  threads=1
fi
echo "model: $name: building"
rumur --quiet --threads "$threads" --deadlock-detection "$deadlock" --output "$out/$name.c" "$src"
cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread

# Run it under the time limit
echo "model: $name: running"
start=$SECONDS
status=0
timeout "$limit" "$out/$name" > "$out/$name.log" 2>&1 || status=$?
seconds=$((SECONDS - start))
states=$(grep -o '^[[:space:]]*[0-9]* states' "$out/$name.log" | tail -1 | tr -dc '0-9')
fired=$(grep -o '[0-9]* rules fired' "$out/$name.log" | tail -1 | tr -dc '0-9')
found=$(grep -A2 'error trace for the error' "$out/$name.log" | tail -1 | sed 's/^[[:space:]]*//' || true)

if [ "$status" -eq 124 ]; then
  echo "model: $name: FAILED, ran past ${limit} s"
  exit 1
fi
if [ "$expect" = pass ]; then
  if [ "$status" -eq 0 ] && grep -q 'No error found' "$out/$name.log"; then
    echo "model: $name: passed, ${states} states, ${fired} rules fired in ${seconds} s"
    exit 0
  fi
  echo "model: $name: FAILED: ${found:-see $out/$name.log}"
  grep 'not hit' "$out/$name.log" || true
  exit 1
fi
if [ "$status" -ne 0 ] && [ "$found" = "$expect" ]; then
  echo "model: $name: failed as expected ($found), ${states} states, ${fired} rules fired in ${seconds} s"
  exit 0
fi
echo "model: $name: FAILED, expected \"$expect\", got \"${found:-no error}\""
exit 1
