#!/bin/sh
# Runs one test of the msv_top testbench and prints PASS or FAIL with its log
binary=$1
test=$2
seed=$3
logs=$4
shift 4
max_cycles=""
if [ $# -gt 0 ] && [ -n "$1" ]; then
  max_cycles="+MAX_CYCLES=$1"
  shift
fi
mkdir -p "$logs"
log="$logs/${test}_${seed}.log"
"$binary" +TEST="$test" +SEED="$seed" +verilator+seed+"$seed" +verilator+rand+reset+2 \
  +verilator+quiet $max_cycles "$@" > "$log" 2>&1
status=$?
last=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$log" | tail -1)
if [ $status -eq 0 ] && [ -n "$last" ] && echo "$last" | grep -qE '^[1-9][0-9]* passed, 0 failed$'; then
  echo "PASS $test seed $seed: $last"
  exit 0
fi
echo "FAIL $test seed $seed: ${last:-no result line, exit status $status} ($log)"
exit 1
