#!/usr/bin/env bash
set -uo pipefail

if [[ $# -lt 2 ]]; then
  echo "usage: tools/tops.sh \"NAMED TOPS\" SOURCE_ARGS.." >&2
  exit 2
fi
named=$1
shift

# NAMED TOPS
# They are used when the build declares all of them.

if [[ -n $named ]]; then
  top_args=()
  for top in $named; do top_args+=(--top "$top"); done
  if slang -q "$@" "${top_args[@]}" >/dev/null 2>&1; then
    echo "$named"
    exit 0
  fi
fi

# UNBOUND MODULES
# Until a build's own top lands, every module that nothing instantiates is a top.
report=$(slang "$@" 2>&1)
tops=$(awk '/^Top level design units:/ { listing = 1; next }
  listing && /^[ \t]+[A-Za-z_]/ { print $1; next }
  listing { exit }' <<<"$report")
if [[ -z $tops ]]; then
  echo "tops.sh: no top module found: $(grep -m1 -i 'error' <<<"$report")" >&2
  exit 1
fi
echo $tops
