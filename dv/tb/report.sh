#!/usr/bin/env bash
# =============================================================================
# report.sh : case results with known issues set apart
# =============================================================================
# usage: report.sh <results file> <case list> <known failures file>
set -u
results=$1; list=$2; known=$3
declare -A reason
if [ -f "$known" ]; then
  while read -r name text; do
    [ -z "$name" ] || [ "${name:0:1}" = "#" ] && continue
    reason[$name]=$text
  done < "$known"
fi

pass=0; fail=0; issues=0
while read -r verdict name rest; do
  if [ -n "${reason[$name]+set}" ]; then
    if [ "$verdict" = PASS ]; then
      echo "PASS $name (known issue, passes now: ${reason[$name]})"
      pass=$((pass + 1))
    else
      echo "KNOWN ISSUE $name: ${reason[$name]} $rest"
      issues=$((issues + 1))
    fi
  elif [ "$verdict" = PASS ]; then
    echo "PASS $name"
    pass=$((pass + 1))
  else
    echo "FAIL $name $rest"
    fail=$((fail + 1))
  fi
done < <(sort -k2 "$results")

# a case that never reported counts as failed
total=$(grep -vc '^\s*\(#\|$\)' "$list")
missing=$((total - pass - fail - issues))
fail=$((fail + missing))
for name in "${!reason[@]}"; do
  grep -q "^\s*$name\s" "$list" || echo "warning: known issue $name is not in $list"
done
echo "known issues: $issues"
echo "$pass passed, $fail failed"
test "$fail" -eq 0
