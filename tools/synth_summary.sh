#!/usr/bin/env bash
set -uo pipefail

out=$1
fail=0

# WHOLE DESIGN
note=$(grep -m1 'FLOW-040' "$out/synth.log")
if [[ -z $note ]]; then
  echo "FAIL synth: no timing note in $out/synth.log"
  exit 1
fi
echo "$note" | sed 's/^Note: \[FLOW-040\] /design: /'
cells=$(awk '$1 == "cells" { print $2 }' "$out/results.txt")
slack=$(awk '$1 == "worst" && $2 == "slack" { print $3 }' "$out/results.txt")
if [[ -z $cells || -z $slack ]]; then
  echo "FAIL synth: results not read from $out/results.txt"
  exit 1
fi

# PER UNIT
summary=$out/summary.txt
printf '%-10s %12s  %s\n' unit slack_ps "worst path" > "$summary"
while read -r unit pattern count; do
  if [[ $pattern == NO_CELLS ]]; then
    printf '%-10s %12s  %s\n' "$unit" none "no cell matches $count" >> "$summary"
    fail=1
    continue
  fi
  line=$(grep -m1 '^Endpoint ' "$out/path_$unit.txt")
  unit_slack=$(sed -n 's/^Endpoint .*, slack \([-0-9.]*\).*/\1/p' <<<"$line")
  start=$(grep -m1 '^Startpoint ' "$out/path_$unit.txt" | sed 's/^Startpoint \([^,]*\),.*/\1/')
  end=$(sed -n 's/^Endpoint \([^,]*\),.*/\1/p' <<<"$line")
  if [[ -z $unit_slack ]]; then
    printf '%-10s %12s  %s\n' "$unit" none "path not read" >> "$summary"
    fail=1
    continue
  fi
  printf '%-10s %12s  %s -> %s\n' "$unit" "$unit_slack" "$start" "$end" >> "$summary"
done < "$out/units.txt"
cat "$summary"
echo "cells $cells, worst slack $slack ps"

if [[ $fail -ne 0 ]]; then
  echo "FAIL synth: a unit report is missing"
  exit 1
fi
if awk -v value="$slack" 'BEGIN { exit !(value < 0) }'; then
  echo "FAIL synth: $(basename "$out") misses the clock by $slack ps"
  exit 1
fi
echo "PASS synth: $(basename "$out")"
