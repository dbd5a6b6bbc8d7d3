#!/bin/sh
# Joins the closing latency lines of the parts of make tb-latency, one line per shape
logs=$1
expected=$2
status=0
for shape in "M=64 K=16 T=16 iters=10" "M=32 K=32 T=32 iters=10"; do
  lines=$(grep -h "latency $shape:" "$logs"/latency_*.log 2>/dev/null)
  if [ -z "$lines" ]; then
    echo "latency $shape: no part reported"
    status=1
    continue
  fi
  echo "$lines" | awk -v shape="$shape" -v expected="$expected" '
    {
      for (i = 1; i <= NF; i++) {
        if ($i == "ran,") ran += $(i - 1)
        if ($i == "min") { if (min == "" || $(i + 1) < min) min = $(i + 1) }
        if ($i == "max") { if (max == "" || $(i + 1) > max) max = $(i + 1) }
        if ($i == "table") table = $(i + 1)
      }
      parts++
    }
    END {
      ok = (ran == expected && min == max && min == table)
      printf "latency %s: %d parts, %d of %d jobs ran, min %d max %d spread %d, table %d: %s\n",
        shape, parts, ran, expected, min, max, max - min, table, ok ? "PASS" : "FAIL"
      exit ok ? 0 : 1
    }' || status=1
done
exit $status
