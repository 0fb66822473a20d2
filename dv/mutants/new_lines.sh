#!/bin/sh
# List the lines that a range of commits added to the RTL, as path:line keys for draw.py --only
set -e
base=$1
shift
git diff --unified=0 "$base" -- "$@" | awk '
  /^\+\+\+ b\// { path = substr($0, 7); next }
  /^@@/ {
    split($3, added, ",")
    start = substr(added[1], 2)
    count = (length(added) > 1) ? added[2] : 1
    for (i = 0; i < count; i++) print path ":" start + i
  }'
