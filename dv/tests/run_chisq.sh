#!/usr/bin/env bash
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
name=${2:-chisq_victims}
if [ -n "${BUILD:-}" ]; then
  build=$BUILD
elif [ -n "${OUT:-}" ]; then
  build=$OUT/dv_top
else
  build=$root/build/dv_top
fi
build=$(realpath -m "$build")
sim_result=$(BUILD="$build" "$root/dv/tests/run_top.sh" chisq_victims "${1:-11}" reduced "$name.sim")
echo "$sim_result"
if [ "${sim_result##*$'\n'}" != "PASS $name.sim" ]; then
  echo "FAIL $name: the simulation did not complete"
  exit 1
fi
python3 "$root/dv/tests/chisq_victims.py" "$build/run/$name.sim/victims.txt" "$name"
