#!/usr/bin/env bash
set -uo pipefail

out=$1
units=$2
limit=$3
fail=0
summary=$out/summary.txt

# PARTS
if [[ ! -s $out/parts/list ]]; then
  echo "FAIL synth: no part list in $out/parts"
  exit 1
fi
# Wall time, peak memory and cells of each build, its worst slack with wires
# by fan-out, and the slack of the synthesis tool's own layout estimate
# (FLOW-040).
printf '%-14s %-30s %8s %8s %9s %11s %10s\n' part module seconds peak_MB cells slack estimate \
  > "$summary"
while IFS=$'\t' read -r name module params; do
  dir=$out/parts/$name
  seconds=$(cat "$dir/seconds" 2>/dev/null)
  memory=$(awk '$1 == "peak" && $2 == "memory" { print $3 }' "$dir/results.txt" 2>/dev/null)
  cells=$(awk '$1 == "cells" { print $2 }' "$dir/results.txt" 2>/dev/null)
  part_slack=$(awk '$1 == "worst" && $2 == "slack" { print $3 }' "$dir/results.txt" 2>/dev/null)
  note=$(grep -m1 'FLOW-040' "$dir/synth.log" 2>/dev/null)
  estimate=$(sed -n -e 's/.* met with \([0-9.]*\) ps to spare.*/+\1/p' \
    -e 's/.* missed by \([0-9.]*\) ps.*/-\1/p' <<<"$note")
  # A part that only connects units has no timed path, so it has no estimate either.
  [[ $part_slack == none && -z $estimate ]] && estimate=none
  if [[ -z $seconds || -z $memory || -z $cells || -z $part_slack || -z $estimate ]]; then
    echo "FAIL synth: figures of part $name not read"
    fail=1
    continue
  fi
  variant=$module
  [[ -n $params ]] && variant="$module $(sed -e 's/Cfg=[^ ]*//' -e 's/^ *//' <<<"$params")"
  printf '%-14s %-30s %8s %8s %9s %11s %10s\n' "$name" "$variant" "$seconds" "$memory" "$cells" \
    "$part_slack" "$estimate" >> "$summary"
done < "$out/parts/list"
echo >> "$summary"

# WHOLE DESIGN
cells=$(awk '$1 == "cells" { print $2 }' "$out/results.txt" 2>/dev/null)
memory=$(awk '$1 == "peak" && $2 == "memory" { print $3 }' "$out/results.txt" 2>/dev/null)
# The worst path that does not start at the reset synchronizer, whose paths
# into the reset stages are given apart below.
slack=$(grep -v -m1 ', from u_rst_sync\.' "$out/endpoints.txt" 2>/dev/null \
  | sed -n 's/^Endpoint [^,]*, slack \([-0-9.]*\),.*/\1/p')
if [[ -z $cells || -z $slack || -z $memory ]]; then
  echo "FAIL synth: results not read from $out/results.txt and endpoints.txt"
  exit 1
fi

# PER UNIT
# The endpoint report runs worst first, so the first endpoint inside a unit's
# instance ends that unit's worst path. Every line must parse.
lines=$(wc -l < "$out/endpoints.txt" 2>/dev/null || echo 0)
if (( lines == 0 || lines >= limit )); then
  echo "FAIL synth: endpoint report missing or cut at $limit lines"
  exit 1
fi
awk -v units="$units" '
  BEGIN {
    count = split(units, list, " ")
    for (i = 1; i <= count; i++) {
      split(list[i], pair, "=")
      unit[pair[2]] = pair[1]
      order[i] = pair[2]
      levels = pair[2] == "" ? 0 : split(pair[2], names, ".")
      if (levels > deepest) deepest = levels
    }
  }
  !/^Endpoint [^,]+, slack -?[0-9.]+, from [^ ,]+$/ { print "UNPARSED " NR; bad = 1; exit }
  $6 ~ /^u_rst_sync\./ { next }
  {
    end = substr($2, 1, length($2) - 1)
    slack = substr($4, 1, length($4) - 1)
    cell = end
    sub(/\/.*/, "", cell)
    levels = split(cell, names, ".")
    instance = ""
    for (depth = 0; depth <= deepest && depth < levels; depth++) {
      if (depth > 0) instance = instance (depth > 1 ? "." : "") names[depth]
      if ((instance in unit) && !(instance in found)) {
        found[instance] = sprintf("%-10s %12s  %s -> %s", unit[instance], slack, $6, end)
      }
    }
    if (length(found) == count) exit
  }
  END {
    if (bad) exit 1
    for (i = 1; i <= count; i++) {
      if (order[i] in found) print found[order[i]]
      else print "MISSING " unit[order[i]]
    }
  }' "$out/endpoints.txt" > "$out/units.txt" || fail=1
printf '%-10s %12s  %s\n' unit slack_ps "worst path" >> "$summary"
if grep -q -E '^(UNPARSED|MISSING) ' "$out/units.txt"; then
  grep -E '^(UNPARSED|MISSING) ' "$out/units.txt" | sed 's/^/FAIL synth: endpoint report: /'
  fail=1
fi
[[ -s $out/units.txt ]] || { echo "FAIL synth: no unit was reported"; fail=1; }
grep -v -E '^(UNPARSED|MISSING) ' "$out/units.txt" >> "$summary"

# RESET RELEASE
# The checks after the synchronizer, the recovery of the stages it releases,
# less its own inner path. The synthesis tool times no removal.
release=$out/reset_release.txt
if [[ -f $release ]]; then
  read -r stages worst < <(awk '
    !/^Endpoint [^,]+, slack -?[0-9.]+, from [^ ,]+$/ { print "unparsed " NR; exit }
    $2 !~ /^u_rst_sync\./ {
      value = substr($4, 1, length($4) - 1) + 0
      if (count == 0 || value < worst) worst = value
      count++
    }
    END { if (count) print count, worst; else print 0, "none" }' "$release")
  if [[ $stages == unparsed ]]; then
    echo "FAIL synth: line $worst of $release not read"
    fail=1
  elif (( stages == 0 )); then
    echo "FAIL synth: no reset stage is timed from the synchronizer"
    fail=1
  fi
  printf '\nreset release: %s endpoints after the synchronizer, worst recovery slack %s ps, removal not timed by synthesis\n' \
    "$stages" "$worst" >> "$summary"
else
  printf '\nreset release: no reset synchronizer in the design\n' >> "$summary"
fi

cat "$summary"
echo "design: cells $cells, worst slack $slack ps with pin loads alone, timed in $(cat "$out/seconds") s at $memory MB"

if [[ $fail -ne 0 ]]; then
  echo "FAIL synth: a part or unit figure is missing"
  exit 1
fi
if [[ -f $release && $stages != unparsed && $stages -gt 0 ]] \
  && awk -v value="$worst" 'BEGIN { exit !(value < 0) }'; then
  echo "FAIL synth: reset release misses recovery by $worst ps"
  exit 1
fi
if awk -v value="$slack" 'BEGIN { exit !(value < 0) }'; then
  echo "FAIL synth: $(basename "$out") misses the clock by $slack ps"
  exit 1
fi
echo "PASS synth: $(basename "$out")"
