#!/usr/bin/env bash
# =============================================================================
# run.sh : apply one mutant to a copy of the tree and run its test
# =============================================================================
set -uo pipefail
root="$(cd "$(dirname "$0")/../.." && pwd)"
id="$1"
table="$root/dv/mutants/mutants.tsv"
work="$root/build/mutants/$id"

IFS=$'\t' read -r _ unit _ file line old new test _ < <(awk -F'\t' -v id="$id" '$1 == id' "$table")
[ -n "${test:-}" ] || { echo "$id unknown"; exit 2; }
# a test named as suite:case runs that one case of the unit suite
target="${test%%:*}"
case_arg=()
[ "$target" = "$test" ] || case_arg=("UNIT_TEST=${test#*:}")

# copy of the tracked and untracked source files
rm -rf "$work" && mkdir -p "$work/src"
(cd "$root" && git ls-files -co --exclude-standard | grep -v '^build/' | tar -cf - -T -) |
  tar -xf - -C "$work/src"

# one-line fault
if ! python3 - "$work/src/$file" "$line" "$old" "$new" <<'PY'
import sys
path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
code = lines[number - 1].split("//")[0].strip() if number <= len(lines) else ""
if code != old:
    # the line moved: take the one line that still holds the drawn text
    hits = [i + 1 for i, text in enumerate(lines) if text.split("//")[0].strip() == old]
    if len(hits) != 1:
        sys.exit(1)
    number = hits[0]
indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
lines[number - 1] = indent + new
open(path, "w").write("\n".join(lines))
PY
then
  echo "$id $unit gone"
  exit 0
fi

# test vectors of the tree's build of this unit, which do not depend on the RTL
vec="$root/build/${target#test-}/vec"
if [ -d "$vec" ]; then
  mkdir -p "$work/build/${target#test-}" && cp -a "$vec" "$work/build/${target#test-}/"
fi

# run the named test on the copy; the testbench decides, not the clock
# one core per row; the rows share the tree's compiler cache, so a row
# recompiles only what its change touches
export CCACHE_DIR="${CCACHE_DIR:-$root/build/ccache}"
timeout 2400 make -C "$work/src" --no-print-directory "$target" "${case_arg[@]}" BUILD="$work/build" \
  JOBS="${MUTANT_BUILD_JOBS:-1}" VL_OPT="${MUTANT_OPT:-}" > "$work/log" 2>&1
status=$?
if [ $status -eq 0 ]; then
  verdict=survived
elif [ $status -eq 124 ]; then
  verdict=timeout
elif grep -qE '[0-9]+ passed, [1-9][0-9]* failed|Assertion failed|watchdog|\$fatal|FAIL' "$work/log"; then
  verdict=killed
else
  verdict=build-error
fi
# the log stays, the copy and its build go
rm -rf "$work/src" "$work/build"
echo "$id $unit $verdict"
