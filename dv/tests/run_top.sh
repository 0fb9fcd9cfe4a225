#!/usr/bin/env bash
# usage: run_top.sh SIM LIST LOGDIR JOBS
# TOP_PLUSARGS, when set, is added to every run
sim=$1
list=$2
logdir=$3
jobs=${4:-2}
mkdir -p "$logdir"

run_one() {
  local name=$1 seed=$2
  local log=$logdir/$name-$seed.log
  if "$sim" +test="$name" +seed="$seed" +verilator+seed+"$seed" +verilator+rand+reset+2 $TOP_PLUSARGS > "$log" 2>&1; then
    echo "PASS $name seed $seed $(grep -o -E '^[0-9]+ passed, [0-9]+ failed' "$log")"
  else
    echo "FAIL $name seed $seed (log $log)"
    grep -m 5 -E '^ERROR|%Error|%Fatal' "$log"
  fi
  grep -E '^(PERF|FIGURE)' "$log"
}
export -f run_one
export sim logdir

grep -v -E '^\s*(#|$)' "$list" | awk '{print $1, $2}' | xargs -P "$jobs" -L 1 bash -c 'run_one "$0" "$1"' |
  tee "$logdir/summary.txt"
! grep -q -E '^FAIL|^PERF .* FAIL$' "$logdir/summary.txt"
