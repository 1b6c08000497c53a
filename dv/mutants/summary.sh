#!/usr/bin/env bash
# Mutant verdict: every row killed or waived in waivers.tsv; anything else fails
results=$1
waivers=$(dirname "$0")/waivers.tsv
total=$(wc -l <"$results")
killed=$(grep -c ': killed$' "$results")
failed=0
while read -r line; do
  id=${line%%:*}
  verdict=${line#*: }
  [ "$verdict" = killed ] && continue
  if [ "$verdict" = gone ] || [ "$verdict" = no-build ]; then
    echo "$id $verdict: the row leaves the table"
    continue
  fi
  if [ -f "$waivers" ] && grep -q "^$id	" "$waivers"; then
    echo "$id $verdict, waived: $(grep "^$id	" "$waivers" | cut -f2)"
  else
    echo "$id $verdict"
    failed=$((failed + 1))
  fi
done <"$results"
echo "mutants: $killed of $total killed"
echo "$killed passed, $failed failed"
[ "$failed" -eq 0 ]
