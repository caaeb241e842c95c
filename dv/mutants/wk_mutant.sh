#!/usr/bin/env bash
# Planted test bugs (mutants) of the RTL, see doc/testbench.rst, "Mutants".
#
#   wk_mutant.sh candidates
#     Lists the candidate lines of the draw (file:line:text): RTL statement lines of
#     rtl/<unit>/*.sv outside the packages, without comments, blank lines, declarations and
#     named constants.
#   wk_mutant.sh run TABLE ID WORK
#     Copies the repository's files into WORK (emptied first), replaces the old text of mutant
#     ID of TABLE by its new text there (the old text must occur exactly once in its file), runs
#     the mutant's check in the copy with the copy's own build folder (WORK/build) and exits 0
#     only if the check fails at run time: a self-check, scoreboard, assertion or cycle
#     watchdog failure kills. A build failure, a failed prerequisite, a wall-clock time-out
#     (MUTANT_TIMEOUT seconds, default 2400) or a check that passes is no kill: exit 1.
#     SPIKE_FROM: a build folder whose Spike installation (venv, spike, spike.stamp) the copy
#     links instead of installing its own.
#   wk_mutant.sh judge TABLE RESULTS
#     Exits 0 when every mutant's check passed (killed), apart from at most two mutants whose
#     table result starts with "waived" (the reason follows).
set -u

candidates() {
  local f
  for f in $(ls rtl/*/*.sv | grep -v '_pkg\.sv$'); do
    awk -v f="$f" '
      { line = $0; sub(/\/\/.*/, "", line) }
      line ~ /^[ \t]*$/ { next }
      line ~ /^[ \t]*(input|output|inout|parameter|localparam|logic|wire|reg|bit|int|integer|genvar|typedef|import)[ \t]/ { next }
      line ~ /^[ \t]*[A-Z][A-Za-z0-9_]*[ \t]*=[^;]*,[ \t]*$/ { next }
      line ~ /[^=!<>]=[^=]/ || line ~ /<=/ ||
        line ~ /^[ \t]*(end else if|else if|if|case|unique case|casez|unique casez) *\(/ {
        print f ":" FNR ":" $0
      }' "$f"
  done
}

# Field N (1-based) of the table row of mutant ID; the table is tab-separated, '#' comments.
field() {
  awk -F '\t' -v id="$2" -v n="$3" '$1 == id { print $n; found = 1 } END { exit !found }' "$1"
}

run() {
  local table=$1 id=$2 work=$3
  local file old new check cfg log status src
  file=$(field "$table" "$id" 2) || { echo "mutant $id: not in $table"; exit 1; }
  old=$(field "$table" "$id" 4)
  new=$(field "$table" "$id" 5)
  check=$(field "$table" "$id" 6)
  cfg=$(field "$table" "$id" 7)
  [ -n "$check" ] && [ -n "$cfg" ] || { echo "mutant $id: no check or configuration"; exit 1; }
  src=$(pwd)
  rm -rf "$work"
  mkdir -p "$work"
  git ls-files --cached --others --exclude-standard -z | grep -zv '^build/' \
    | tar --null -T - -cf - | tar -xf - -C "$work" || { echo "copy failed"; exit 1; }
  [ -f "$work/$file" ] || { echo "mutant $id: no file $file"; exit 1; }
  OLD="$old" NEW="$new" python3 - "$work/$file" <<'EOF_PY' || exit 1
import os, sys
path = sys.argv[1]
old = os.environ["OLD"].replace("\\n", "\n")
new = os.environ["NEW"].replace("\\n", "\n")
text = open(path).read()
if text.count(old) != 1:
    sys.exit(f"old text found {text.count(old)} times in {path}")
open(path, "w").write(text.replace(old, new))
EOF_PY
  echo "mutant $id: $file"
  diff <(cd "$src" && cat "$file") "$work/$file"
  if [ -n "${SPIKE_FROM:-}" ] && [ -e "$SPIKE_FROM/spike.stamp" ]; then
    mkdir -p "$work/build"
    for f in venv spike spike.stamp; do
      ln -sfn "$(cd "$SPIKE_FROM" && pwd)/$f" "$work/build/$f"
    done
  fi
  log=$work/build/$check/$check.log
  echo "check: make test-$check CFG=$cfg in $work"
  CHECK_TIMEOUT=${MUTANT_TIMEOUT:-2400} make -C "$work" --no-print-directory \
    CFG="$cfg" "test-$check"
  status=0
  for r in "$work"/build/results/*.fail; do
    [ -e "$r" ] || continue
    [ "$(basename "$r" .fail)" = "$check" ] || { echo "no kill: $(basename "$r" .fail) failed"; status=1; }
  done
  if [ ! -e "$work/build/results/$check.fail" ]; then
    echo "SURVIVED: test-$check passes with mutant $id"
    exit 1
  fi
  if grep -qE '^exit status 124$' "$log"; then
    echo "no kill: wall-clock time-out"; status=1
  fi
  if grep -qE "%Error: Exiting due to|%Error: '?make -C|make(\[[0-9]+\])?: \*\*\*|Killed signal|\
No such file or directory|command not found" "$log"; then
    echo "no kill: build error or missing file"; status=1
  fi
  [ "$status" -eq 0 ] || exit 1
  echo "KILLED: test-$check fails with mutant $id:"
  grep -vE '^%Warning|^[[:space:]]' "$log" | grep -m 5 -iE 'error|fatal|fail|mismatch|watchdog' \
    | cut -c1-200
  exit 0
}

# Every mutant of TABLE must have passed its check (killed) in RESULTS, apart from at most two
# whose table result starts with "waived".
judge() {
  local table=$1 results=$2 id result killed=0 waived=0 bad=0
  while IFS=$'\t' read -r id result; do
    if [ -e "$results/mutant-$id.pass" ] && [ ! -e "$results/mutant-$id.fail" ]; then
      killed=$((killed + 1))
    elif [[ "$result" == waived* ]]; then
      waived=$((waived + 1))
      echo "mutant $id: not killed, $result"
    else
      bad=$((bad + 1))
      echo "mutant $id: not killed and not waived"
    fi
  done < <(awk -F '\t' '$1 ~ /^[0-9]+$/ { print $1 "\t" $9 }' "$table")
  echo "$killed killed, $waived waived, $bad not killed"
  [ "$((killed + waived + bad))" -gt 0 ] && [ "$bad" -eq 0 ] && [ "$waived" -le 2 ]
}

case "${1:-}" in
  candidates) candidates ;;
  run) [ $# -eq 4 ] || { echo "usage: $0 run TABLE ID WORK"; exit 1; }; run "$2" "$3" "$4" ;;
  judge) [ $# -eq 3 ] || { echo "usage: $0 judge TABLE RESULTS"; exit 1; }; judge "$2" "$3" ;;
  *) echo "usage: $0 candidates | run TABLE ID WORK | judge TABLE RESULTS"; exit 1 ;;
esac
