#!/usr/bin/env bash
set -euo pipefail

build=$1
name=$2
model=$3
expect=$4
shift 4

mkdir -p "$build"
edits=()
for setting in "$@"; do
  edits+=(-e "s/^  ${setting%%=*}: .*;/  ${setting%%=*}: ${setting#*=};/")
done
if [ ${#edits[@]} -eq 0 ]; then
  cp "$model" "$build/$name.m"
else
  sed "${edits[@]}" "$model" > "$build/$name.m"
fi
for setting in "$@"; do
  grep -q "^  ${setting%%=*}: ${setting#*=};" "$build/$name.m" \
    || { echo "$name: constant ${setting%%=*} not found"; exit 1; }
done

rumur --threads 1 --deadlock-detection stuck --colour off \
  --output "$build/$name.c" "$build/$name.m"
cc -std=c11 -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread

start=$(date +%s)
status=0
timeout 300 "$build/$name" > "$build/$name.log" 2>&1 || status=$?
elapsed=$(( $(date +%s) - start ))

states=$(grep -Eo '^[[:space:]]+[0-9]+ states' "$build/$name.log" | tail -1 | tr -dc 0-9 || true)
if [ "$status" -eq 124 ]; then
  echo "$name: FAIL, over five minutes"
  exit 1
fi
if grep -q 'No error found' "$build/$name.log"; then
  result=pass
elif grep -q 'error trace for' "$build/$name.log"; then
  result=fail
  reason=$(grep -m1 -A2 'error trace for' "$build/$name.log" | tail -1 | sed 's/^[[:space:]]*//' || true)
else
  result=error
  reason=$(grep -m1 'not hit' "$build/$name.log" | sed 's/^[[:space:]]*//' || true)
fi

if [ "$result" = "$expect" ]; then
  echo "$name: ok ($result as expected), ${states:-?} states, ${elapsed} s ${reason:+, $reason}"
else
  echo "$name: FAIL (expected $expect, got $result), ${states:-?} states, ${elapsed} s ${reason:+, $reason}"
  exit 1
fi
