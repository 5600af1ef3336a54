#!/usr/bin/env bash
# Fails when the elaboration log holds a warning that the waiver list does not name.
set -uo pipefail
log=$1
waivers=$2
[[ -f $log ]] || { echo "elab: no log $log"; exit 1; }
[[ -f $waivers ]] || { echo "elab: no waiver list $waivers"; exit 1; }

# A warning reads "Warning: [ID] path:line: text"; a waiver line "ID path:line reason"
unwaived=0
waived=0
while IFS= read -r line; do
  id=$(sed -n 's/^Warning: \[\([^]]*\)\] .*/\1/p' <<<"$line")
  where=$(sed -n 's/^Warning: \[[^]]*\] \([^ ]*\):.*/\1/p' <<<"$line")
  if [[ -z $id ]]; then
    echo "elab: unparsed warning: $line"
    unwaived=$((unwaived + 1))
  elif grep -v '^#' "$waivers" | awk -v id="$id" -v where="$where" \
      '$1 == id && $2 == where { found = 1 } END { exit !found }'; then
    waived=$((waived + 1))
  else
    echo "elab: warning not waived: $line"
    unwaived=$((unwaived + 1))
  fi
done < <(grep '^Warning' "$log")

echo "elab: $unwaived warnings not waived, $waived waived"
[[ $unwaived -eq 0 ]]
