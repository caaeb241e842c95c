#!/usr/bin/env bash
# Summarizes check results. Usage: dv/summary.sh RESULTS_DIR KNOWN_ISSUES [NAME...]
# Each NAME (default: every result in RESULTS_DIR) passes if RESULTS_DIR/NAME.pass exists and
# NAME.fail does not; a missing result is a failure. Failing names are listed, then the last line
# is exactly "N passed, N failed". A failure whose name starts a line of KNOWN_ISSUES (name, then
# the reason) counts as failed but does not make the exit status non-zero; any other does.
set -u
results=$1 known=$2
shift 2
if [ $# -eq 0 ]; then
  set -- $(find "$results" -maxdepth 1 \( -name '*.pass' -o -name '*.fail' \) -printf '%f\n' \
    2>/dev/null | sed 's/\.[a-z]*$//' | sort -u)
fi
passed=0 failed=0 status=0
for name in "$@"; do
  reason=$(awk -v n="$name" '$1 == n { $1 = ""; sub(/^ +/, ""); print; exit }' "$known" \
    2>/dev/null)
  if [ -e "$results/$name.pass" ] && [ ! -e "$results/$name.fail" ]; then
    passed=$((passed + 1))
    [ -z "$reason" ] || echo "NOTE $name passes but is listed in $known"
    continue
  fi
  failed=$((failed + 1))
  what=failed
  [ -e "$results/$name.fail" ] || what="no result"
  if [ -n "$reason" ]; then
    echo "FAIL $name ($what; known issue: $reason)"
  else
    echo "FAIL $name ($what)"
    status=1
  fi
done
[ $# -gt 0 ] || { echo "no results in $results"; status=1; }
echo "$passed passed, $failed failed"
exit $status
