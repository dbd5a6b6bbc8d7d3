#!/bin/sh
# Runs one test of the msv_top testbench and prints PASS or FAIL with its log
binary=$1
test=$2
seed=$3
logs=$4
shift 4
max_cycles=""
if [ $# -gt 0 ]; then
  [ -n "$1" ] && max_cycles="+MAX_CYCLES=$1"
  shift
fi

# Runs of one test and seed that differ in their plusargs keep their own logs
tag=$(printf '%s' "$*" | sed -e 's/+//g' -e 's/=/-/g' -e 's/[^A-Za-z0-9-]/_/g')
mkdir -p "$logs"
log="$logs/${test}_${seed}${tag:+_$tag}.log"

# Coverage data of an instrumented binary, one file a run. A run that does not finish
# leaves none, which make coverage reports.
coverage=""
if [ -n "$TB_COVERAGE_DATA" ]; then
  mkdir -p "$TB_COVERAGE_DATA"
  coverage="$TB_COVERAGE_DATA/${test}_${seed}${tag:+_$tag}.dat"
  rm -f "$coverage"
  coverage="+verilator+coverage+file+$coverage"
fi
"$binary" $coverage +TEST="$test" +SEED="$seed" +verilator+seed+"$seed" +verilator+rand+reset+2 \
  +verilator+quiet $max_cycles "$@" > "$log" 2>&1
status=$?
last=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$log" | tail -1)
if [ $status -eq 0 ] && [ -n "$last" ] && echo "$last" | grep -qE '^[1-9][0-9]* passed, 0 failed$'; then
  echo "PASS $test seed $seed${*:+ $*}: $last"
  exit 0
fi
echo "FAIL $test seed $seed${*:+ $*}: ${last:-no result line, exit status $status} ($log)"
exit 1
