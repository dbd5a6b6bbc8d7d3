#!/bin/sh
# Lists the cover points of the test plan that no log of the regression hit
points=$1
logs=$2
holes=0
for point in $(sed -e 's/#.*//' -e '/^ *$/d' "$points"); do
  if ! cat "$logs"/*.log 2>/dev/null | grep -q "^cover $point [1-9]"; then
    echo "cover hole: $point"
    holes=$((holes + 1))
  fi
done
echo "$holes cover points not hit"
