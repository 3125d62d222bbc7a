#!/usr/bin/env bash
# Usage: formal/run_proof.sh DIR LIMIT NAME:SBY_FILE:TASK
set -uo pipefail

dir=$1
limit=$2
entry=$3
name=${entry%%:*}
rest=${entry#*:}
file=${rest%%:*}
task=${rest#*:}
log=$dir/$name.log

start=$(date +%s)
status=0
(cd "$dir" && TMPDIR=${TMPDIR:-/tmp} timeout --kill-after=10 "$limit" sby -f "$file.sby" $task) \
  >"$log" 2>&1 </dev/null || status=$?
took=$(($(date +%s) - start))
echo "wall time $took s" >>"$log"

# Only sby's own PASS line counts. A time-out, a crash or an undecided run fails.
done_line=$(grep -o 'DONE ([A-Z]*, rc=[0-9]*)' "$log" | tail -n 1 || true)
if [[ $status -eq 0 && $done_line == "DONE (PASS, rc=0)" ]]; then
  echo "PASS formal.$name ($took s)"
  exit 0
fi
if [[ $status -eq 124 || $status -eq 137 ]]; then
  reason="no result within $limit s"
elif [[ -n $done_line ]]; then
  reason="sby $done_line, see $log"
else
  reason="sby exited with $status and no result, see $log"
fi
echo "FAIL formal.$name: $reason ($took s)"
exit 1
