#!/usr/bin/env bash
# Runs one check for make and records its result without stopping make.
# Usage: dv/run_check.sh RESULTS_DIR NAME LOG 'COMMAND'
# COMMAND runs in bash with a time limit of CHECK_TIMEOUT seconds (default 3600: the largest
# testbench builds take several minutes on a loaded machine), its output in
# LOG. Exit status 0 writes RESULTS_DIR/NAME.pass, anything else (a failure, a missing tool, a
# crash, the time limit) writes RESULTS_DIR/NAME.fail with the end of the log. This script
# always exits 0: the summary (dv/summary.sh) gives the exit status.
set -u
results=$1 name=$2 log=$3 command=$4
mkdir -p "$results" "$(dirname "$log")"
rm -f "$results/$name.pass" "$results/$name.fail"
timeout "${CHECK_TIMEOUT:-3600}" bash -o pipefail -c "$command" > "$log" 2>&1
status=$?
if [ "$status" -eq 0 ]; then
  touch "$results/$name.pass"
  echo "PASS $name"
else
  echo "exit status $status" >> "$log"
  tail -n 20 "$log" > "$results/$name.fail"
  echo "FAIL $name (log: $log)"
fi
exit 0
