#!/usr/bin/env bash
# Usage: formal/run_proof.sh DIR LIMIT NAME:SBY_FILE:TASK[+TASK...]
set -uo pipefail

dir=$1
limit=$2
entry=$3
name=${entry%%:*}
rest=${entry#*:}
file=${rest%%:*}
tasks=${rest#*:}
log=$dir/$name.log

# Entries that share a .sby file run in parallel, and sby keeps one status
# database per file and folder, so each entry runs its own copy.
if [[ $name != "$file" ]]; then
  cp "$dir/$file.sby" "$dir/$name.sby"
  file=$name
fi

start=$(date +%s)
: >"$log"
verdict=""
notes=""

# Tasks run in turn under one limit. Only sby's own result with return code 0
# counts, which for a cover task is the expected FAIL of its reach assertion.
IFS=+ read -r -a task_list <<<"$tasks"
for task in "${task_list[@]}"; do
  left=$((limit - ($(date +%s) - start)))
  if [[ $left -le 0 ]]; then
    verdict="no result within $limit s"
    break
  fi
  status=0
  (cd "$dir" && TMPDIR=${TMPDIR:-/tmp} timeout --kill-after=10 "$left" sby -f "$file.sby" $task) \
    >>"$log" 2>&1 </dev/null || status=$?
  done_line=$(grep -o "\[${file}${task:+_$task}\] DONE ([A-Z]*, rc=[0-9]*)" "$log" | tail -n 1 || true)
  done_line=${done_line#*] }
  if [[ $status -eq 124 || $status -eq 137 ]]; then
    verdict="no result within $limit s"
    break
  elif [[ $task == *cover* && $done_line == "DONE (PASS, rc="* ]]; then
    verdict="goals not all reached within the depth of task $task, see $log"
    break
  elif [[ $task == *goals* && -n $done_line ]]; then
    :
  elif [[ $status -ne 0 || -z $done_line || $done_line != *"rc=0)" ]]; then
    verdict="sby ${done_line:-exited with $status and no result} in task ${task:-default}, see $log"
    break
  fi
  # A goals task checks the properties and every goal in one run of the
  # engine, and its log gives the first step of each goal. sby calls such a
  # run undecided, so the engine's own log decides.
  if [[ $task == *goals* ]]; then
    if ! steps=$(python3 "$(dirname "$0")/goal_steps.py" "$dir/${file}_$task" 2>>"$log"); then
      verdict="task $task: ${steps:-no goal steps}, see $log"
      break
    fi
    notes="$notes, $task goals at steps $steps"
  elif [[ $task == *cover* ]]; then
    trace=$dir/${file}_$task/engine_0/trace.vcd
    steps=$(python3 "$(dirname "$0")/cover_steps.py" "$trace" 2>>"$log")
    if [[ -z $steps ]]; then
      verdict="no goal steps in $trace"
      break
    fi
    notes="$notes, goals at steps $steps"
  fi
done
took=$(($(date +%s) - start))
echo "wall time $took s" >>"$log"

if [[ -z $verdict ]]; then
  echo "PASS formal.$name ($took s$notes)"
  exit 0
fi
echo "FAIL formal.$name: $verdict ($took s)"
exit 1
