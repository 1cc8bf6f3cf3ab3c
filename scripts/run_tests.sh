#!/usr/bin/env bash
# Runs every testbench folder in parallel and prints the totals; listed known failures do not fail the run.
set -u
jobs=$1
shift
root=$(cd "$(dirname "$0")/.." && pwd)
known=$root/dv/known_failures.txt
mkdir -p "$root/build"
results=$root/build/test_results.txt

[ $# -gt 0 ] || { echo "no testbench found"; echo "0 passed, 1 failed"; exit 1; }
# Benches with the most runs start first, so the longest one does not start last
for dir in "$@"; do echo "$(grep -cv '^\s*\(#\|$\)' "$dir/runs.txt" 2>/dev/null || true) $dir"; done \
  | sort -rn | cut -d' ' -f2- | xargs -P "$jobs" -I{} "$root/scripts/unit_test.sh" {} > "$results" 2>&1
sort "$results"

passed=0; failed=0; expected=0
while read -r verdict name _; do
  case "$verdict" in
    PASS) passed=$((passed + 1)) ;;
    FAIL)
      if [ -f "$known" ] && grep -qx "${name%:}" <(sed 's/[[:space:]]*#.*//' "$known"); then
        expected=$((expected + 1))
      else
        failed=$((failed + 1))
      fi ;;
    *) failed=$((failed + 1)) ;;
  esac
done < "$results"

echo "known issues: $expected listed test(s) failed as expected (dv/known_failures.txt)"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
