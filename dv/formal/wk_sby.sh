#!/usr/bin/env bash
# Runs the tasks of one SymbiYosys file and requires each to end as expected.
# Usage: dv/formal/wk_sby.sh pass|fail SBY_FILE WORK_DIR [TASK...]
# Run from the repository root. With no TASK, every task of the file's [tasks] section runs (a
# file without that section is one task). Each task works in WORK_DIR/<task>. A task tagged
# "cover" in [tasks] runs sby's mode cover (reachability of the harness's cover statements);
# the others run mode prove.
#   pass: sby exits 0 and its log ends "DONE (PASS, rc=0)"; a proof's log also says
#         "successful proof by k-induction" (a bounded check is never taken for a proof), a
#         cover task's log names at least one reached cover statement and no unreached one.
#   fail: sby exits non-zero, its log says "DONE (FAIL" and names a failed assertion (an error,
#         a time-out or an undecided result is not the expected failure).
# Exits non-zero if any task does not end as expected, after running all of them.
set -u
expect=$1 sby_file=$2 work=$3
shift 3
if [ "$expect" != pass ] && [ "$expect" != fail ]; then
  echo "wk_sby: first argument must be pass or fail"
  exit 2
fi
if [ ! -f "$sby_file" ]; then
  echo "wk_sby: no file $sby_file"
  exit 2
fi
command -v sby > /dev/null || { echo "wk_sby: sby is not on PATH"; exit 2; }
tasks=("$@")
if [ ${#tasks[@]} -eq 0 ]; then
  mapfile -t tasks < <(awk '/^\[/ { in_tasks = ($0 == "[tasks]"); next }
    in_tasks && $1 != "" && $1 !~ /^#/ { print $1 }' "$sby_file")
fi
if [ ${#tasks[@]} -eq 0 ]; then
  tasks=("")
fi
prove=0
grep -Eq '^(~cover:[[:space:]]*)?mode[[:space:]]+prove' "$sby_file" && prove=1
cover_tasks=" $(awk '/^\[/ { in_tasks = ($0 == "[tasks]"); next }
  in_tasks && $1 !~ /^#/ { for (i = 1; i <= NF; i++) if ($i == "cover") print $1 }' \
  "$sby_file" | tr '\n' ' ')"
mkdir -p "$work"
bad=0
for task in "${tasks[@]}"; do
  dir=$work/${task:-default}
  start=$(date +%s)
  sby -f -d "$dir" "$sby_file" $task
  status=$?
  secs=$(( $(date +%s) - start ))
  log=$dir/logfile.txt
  name="$(basename "$sby_file" .sby)${task:+ $task}"
  if [ ! -f "$log" ]; then
    echo "wk_sby: $name: no log $log"
    bad=1
    continue
  fi
  if [ "$expect" = pass ] && [ -n "$task" ] && [[ $cover_tasks == *" $task "* ]]; then
    if [ $status -eq 0 ] && grep -q 'DONE (PASS, rc=0)' "$log" \
       && grep -q 'reached cover statement' "$log" && ! grep -q 'nreached cover' "$log"; then
      echo "wk_sby: $name: PASS (every cover statement reached) in ${secs} s"
      grep 'reached cover statement' "$log" | sed 's/.*summary: *//'
    else
      echo "wk_sby: $name: COVER NOT REACHED (sby exit status $status) in ${secs} s"
      grep -E 'DONE|nreached|ERROR|UNKNOWN|TIMEOUT' "$log"
      bad=1
    fi
  elif [ "$expect" = pass ]; then
    if [ $status -eq 0 ] && grep -q 'DONE (PASS, rc=0)' "$log" \
       && { [ $prove -eq 0 ] || grep -q 'successful proof by k-induction' "$log"; }; then
      echo "wk_sby: $name: PASS (proved) in ${secs} s"
    else
      echo "wk_sby: $name: NOT PROVED (sby exit status $status) in ${secs} s"
      grep -E 'DONE|failed assertion|ERROR|UNKNOWN|TIMEOUT' "$log"
      bad=1
    fi
  else
    if [ $status -ne 0 ] && grep -q 'DONE (FAIL' "$log" && grep -q 'failed assertion' "$log"; then
      echo "wk_sby: $name: FAIL as expected in ${secs} s"
      grep 'failed assertion' "$log"
    else
      echo "wk_sby: $name: did not fail as expected (sby exit status $status) in ${secs} s"
      grep -E 'DONE|ERROR|UNKNOWN|TIMEOUT' "$log"
      bad=1
    fi
  fi
done
exit $bad
