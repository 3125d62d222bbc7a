#!/usr/bin/env bash
set -uo pipefail

out=$1
laid_out=" $2 "
fail=0

if [[ ! -s $out/parts/list ]]; then
  echo "FAIL pnr-account: no part list in $out/parts"
  exit 1
fi

# OWN CELLS OF EACH PART
# A part's cell count includes one cell for each instance of a part below it,
# so those are taken off.
printf '%-22s %-22s %9s %9s  %s\n' part module cells own parameters
while IFS=$'\t' read -r name module params; do
  dir=$out/parts/$name
  cells=$(awk '$1 == "cells" { print $2 }' "$dir/results.txt" 2>/dev/null)
  if [[ -z $cells || ! -f $dir/cells.txt || ! -f $dir/boxes ]]; then
    echo "FAIL pnr-account: figures of part $name not read"
    fail=1
    continue
  fi
  boxes=0
  for box in $(cut -f1 "$dir/boxes" | sort -u); do
    count=$(awk -v box="$box" '$NF == box && $2 == "0.000" { print $1; exit }' "$dir/cells.txt")
    if [[ -z $count ]]; then
      echo "FAIL pnr-account: instances of $box in part $name not read"
      fail=1
      count=0
    fi
    boxes=$((boxes + count))
  done
  own=$((cells - boxes))
  # The configuration struct is shown by name only, since its value is a long number.
  params=$(sed -E "s/Cfg=[0-9]+'h[0-9a-fA-F]+/Cfg/" <<<"$params")
  printf '%-22s %-22s %9s %9s  %s\n' "$name" "$module" "$cells" "$own" "${params:--}"

  # A part with cells of its own must be laid out.
  if [[ $laid_out != *" $module "* ]] && ((own > 0)); then
    echo "FAIL pnr-account: $module has $own cells of its own and is not laid out"
    fail=1
  fi
done < "$out/parts/list"

((fail == 0)) && echo "PASS pnr-account: every part with cells of its own is laid out"
exit $fail
