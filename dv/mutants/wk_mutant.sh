#!/usr/bin/env bash
# Planted test bugs (mutants) of the RTL, see doc/testbench.rst, "Mutants".
#
#   wk_mutant.sh candidates
#     Lists the candidate lines of the draw (file:line:text): RTL statement lines of
#     rtl/<unit>/*.sv outside the packages, without comments, blank lines, declarations and
#     named constants.
#   wk_mutant.sh draw
#     Repeats the draw, made once on the RTL of commit DRAW_COMMIT: its candidates shuffled by
#     shuf with the recorded random source; the first 80 lines, in draw order. Its output must
#     equal the recorded draw, dv/mutants/wk_mutant_draw.txt (needs the commit in the clone).
#   wk_mutant.sh check TABLE DRAW [ID]
#     Checks every row of TABLE (or row ID) against the current tree, before any run: its old
#     text occurs exactly once in its file, the fault changes one line, and that line is the
#     line of the row's draw rank in DRAW; for the whole table also the ids, ranks and the 15
#     control and 15 datapath rows. Names every row that fails.
#   wk_mutant.sh base CHECK CFG WORK
#     Runs make test-CHECK with CFG in an unmutated copy in WORK; exits 0 when it passes (the
#     base of mutants whose check follows CFG, when the tree's make runs another CFG).
#   wk_mutant.sh run TABLE DRAW ID WORK RESULTS BASE
#     Copies the repository's files into WORK (emptied first), replaces the old text of mutant
#     ID by its new text there, runs the mutant's check in the copy with the copy's own build
#     folder (WORK/build) and exits 0 only if the check fails at run time (killed): a
#     self-check, reference-model, scoreboard or assertion failure, or the testbench's cycle
#     watchdog. A check named eqy:<config> is an equivalence proof instead: eqy runs <config>
#     in the copy with the tree's file in WORK/gold, and exit 0 means proved equivalent.
#     No kill (exit 1): the check BASE has not passed (RESULTS/BASE.pass missing; BASE is the
#     tree's check or an unmutated copy's, empty for a proof), a build error or failed
#     prerequisite, no testbench built in the run, a wall-clock time-out (MUTANT_TIMEOUT
#     seconds, default 3600, a safety net only), or a check that passes. The last line is
#     "RESULT <id> <killed|proved|survived|no-kill> <seconds> s: <message>".
#     SPIKE_FROM: a build folder whose Spike installation (venv, spike, spike.stamp) the copy
#     links instead of installing its own. Top-level checks (top_*) run one at a time (a lock
#     in WORK/..). After the run (and after base) only the logs of WORK are kept: the copy and
#     its build are deleted to bound the disk space of make -jN mutants (WK_KEEP_OBJ=1 keeps
#     them).
#   wk_mutant.sh judge TABLE DRAW RESULTS
#     Checks the table (as check), lists each mutant's result from RESULTS/mutant-<id>.* and its
#     log, and exits 0 when every mutant was killed or proved equivalent, apart from at most two
#     whose table result starts with "waived" (the reason follows).
set -u

DRAW_COMMIT=085e437
DRAW_N=80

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

# The draw: GNU shuf reading the candidates from a pipe, with a seeded AES-CTR stream as its
# random source (the coreutils manual's recipe for repeatable output).
draw() {
  local tmp
  tmp=$(mktemp -d)
  git archive "$DRAW_COMMIT" rtl | tar -xf - -C "$tmp" || { rm -rf "$tmp"; exit 1; }
  (cd "$tmp" && candidates) | shuf -n "$DRAW_N" --random-source=<(openssl enc -aes-256-ctr \
    -pass pass:wicklow -nosalt -pbkdf2 < /dev/zero 2> /dev/null)
  rm -rf "$tmp"
}

# Field N (1-based) of the table row of mutant ID; the table is tab-separated, '#' comments.
field() {
  awk -F '\t' -v id="$2" -v n="$3" '$1 == id { print $n; found = 1 } END { exit !found }' "$1"
}

# The static check of the rows (see the usage above).
check() {
  python3 - "$@" << 'EOF_PY'
import os, sys
table, draw = sys.argv[1], sys.argv[2]
only = sys.argv[3] if len(sys.argv) > 3 else None
drawn = []
for line in open(draw):
    f = line.rstrip("\n").split(":", 2)
    drawn.append((f[0], f[2]) if len(f) == 3 else (None, None))
rows, bad = [], []
for n, line in enumerate(open(table), 1):
    if line.startswith("#") or not line.strip():
        continue
    f = line.rstrip("\n").split("\t")
    if len(f) != 10:
        bad.append(f"table line {n}: {len(f)} fields, expected 10")
        continue
    rows.append(f)
for f in rows:
    mid, path, cls, old, new, check, cfg, rank = f[:8]
    # the line of the draw, compared without its indentation (the old text may omit it)
    if only is not None and mid != only:
        continue
    name = f"mutant {mid} ({path}, draw rank {rank})"
    old, new = old.replace("\\n", "\n"), new.replace("\\n", "\n")
    if cls not in ("control", "datapath"):
        bad.append(f"{name}: class '{cls}' is neither control nor datapath")
    if cfg not in ("edge", "sensor") or not check:
        bad.append(f"{name}: no check or configuration")
    if not os.path.isfile(path):
        bad.append(f"{name}: no file {path} in the tree: redraw the row")
        continue
    count = open(path).read().count(old)
    if count != 1:
        bad.append(f"{name}: old text found {count} times in {path}, not exactly once: the "
                   "line has changed since the draw; redraw the row (doc/testbench.rst, Mutants)")
    ol, nl = old.split("\n"), new.split("\n")
    diff = [k for k in range(len(ol)) if len(ol) == len(nl) and ol[k] != nl[k]]
    if len(diff) != 1:
        bad.append(f"{name}: the new text must change exactly one line of the old text")
        continue
    if not rank.isdigit() or not 1 <= int(rank) <= len(drawn):
        bad.append(f"{name}: draw rank not in the recorded draw")
    elif drawn[int(rank) - 1] != (path, ol[diff[0]]) and \
            (drawn[int(rank) - 1][0], drawn[int(rank) - 1][1].strip()) != \
            (path, ol[diff[0]].strip()):
        bad.append(f"{name}: the changed line is not the line of draw rank {rank} ("
                   f"{drawn[int(rank) - 1][0]}: {drawn[int(rank) - 1][1].strip()})")
if only is None:
    ids = [f[0] for f in rows]
    ranks = [f[7] for f in rows]
    if len(rows) != 30 or len(set(ids)) != 30 or len(set(ranks)) != 30:
        bad.append(f"table: {len(rows)} rows, {len(set(ids))} ids, {len(set(ranks))} draw ranks; "
                   "expected 30 of each")
    ncontrol = sum(f[2] == "control" for f in rows)
    if ncontrol != 15 or len(rows) - ncontrol != 15:
        bad.append(f"table: {ncontrol} control and {len(rows) - ncontrol} datapath rows, "
                   "expected 15 and 15")
elif not any(f[0] == only for f in rows):
    bad.append(f"mutant {only}: not in {table}")
for b in bad:
    print("TABLE: " + b)
sys.exit(1 if bad else 0)
EOF_PY
}

# Applies the row's fault to FILE: the old text (exactly once) becomes the new text.
apply() {
  OLD="$2" NEW="$3" python3 - "$1" << 'EOF_PY'
import os, sys
path = sys.argv[1]
old = os.environ["OLD"].replace("\\n", "\n")
new = os.environ["NEW"].replace("\\n", "\n")
text = open(path).read()
if text.count(old) != 1:
    sys.exit(f"old text found {text.count(old)} times in {path}")
open(path, "w").write(text.replace(old, new))
EOF_PY
}

# copy WORK: the tracked and new files of the repository into WORK (emptied first), with the
# Spike installation of SPIKE_FROM linked into WORK/build.
copy() {
  local work=$1 f
  rm -rf "$work"
  mkdir -p "$work/build"
  git ls-files --cached --others --exclude-standard -z | grep -zv '^build/' \
    | tar --null -T - -cf - | tar -xf - -C "$work" || return 1
  if [ -n "${SPIKE_FROM:-}" ] && [ -e "$SPIKE_FROM/spike.stamp" ]; then
    for f in venv spike spike.stamp; do
      ln -sfn "$(cd "$SPIKE_FROM" && pwd)/$f" "$work/build/$f"
    done
  fi
}

# prune WORK: everything of the copy but its logs (the copy of the repository and its build,
# a few hundred megabytes each), unless WK_KEEP_OBJ is 1; the results and logs stay readable.
prune() {
  local work=$1
  [ "${WK_KEEP_OBJ:-0}" = 1 ] && return 0
  find "$work" -type f ! -name '*.log' -delete 2> /dev/null
  find "$work" -depth -type d -empty -delete 2> /dev/null
  return 0
}

# make_check WORK CHECK CFG: make test-CHECK with CFG in the copy WORK, in its own build folder;
# nothing of the calling make's command line (its BUILD_DIR) passes through MAKEFLAGS. A
# top-level check (top_*) waits for the lock WORK/../top.lock: one top-level build at a time.
# A top-level mutant's testbench compiles in full (the changed line changes the header that
# every generated C++ file includes, so the compiler cache answers none of them): it is built
# without line and branch coverage (no coverage check reads a copy; the covergroups stay) and
# with the generated C++ at -O0 (MUTANT_TOP_OPT), since its one program runs for seconds.
MUTANT_TOP_OPT=${MUTANT_TOP_OPT:-OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O1}
make_check() {
  local work=$1 check=$2 cfg=$3 lock=/dev/null
  local top_flags=()
  if [[ "$check" == top_* ]]; then
    lock=$work/../top.lock
    top_flags=("VERILATOR_COV_FLAGS=" "VERILATOR_OPT=$MUTANT_TOP_OPT")
  fi
  (
    local t0=$SECONDS
    if [[ "$check" == top_* ]]; then
      flock 9
      echo "waited $((SECONDS - t0)) s for the top-level lock"
    fi
    [ -n "${OBJCACHE:-}" ] && export WK_CXX="$OBJCACHE ${WK_CXX:-g++}"
    CHECK_TIMEOUT=${MUTANT_TIMEOUT:-3600} env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL \
      make -C "$work" -j2 --no-print-directory BUILD_DIR=build CFG="$cfg" "${top_flags[@]}" \
      "test-$check"
  ) 9> "$lock"
}

# The check CHECK with CFG in an unmutated copy WORK: passes when the check passes.
base() {
  local check=$1 cfg=$2 work=$3
  copy "$work" || { echo "copy failed"; exit 1; }
  echo "check: make test-$check CFG=$cfg in the unmutated copy $work"
  make_check "$work" "$check" "$cfg"
  local passed=1
  [ -e "$work/build/results/$check.pass" ] && passed=0
  prune "$work"
  return $passed
}

run() {
  local table=$1 drawf=$2 id=$3 work=$4 results=$5 base=$6
  local file old new check cfg log status start outcome msg f
  start=$(date +%s)
  # result OUTCOME MESSAGE: the last line of the run, then the exit status
  result() {
    echo "RESULT $id $1 $(($(date +%s) - start)) s: $2"
    prune "$work"
    [ "$1" = killed ] || [ "$1" = proved ]
    exit
  }
  check "$table" "$drawf" "$id" || result no-kill "the row does not apply to the tree (above)"
  file=$(field "$table" "$id" 2)
  old=$(field "$table" "$id" 4)
  new=$(field "$table" "$id" 5)
  check=$(field "$table" "$id" 6)
  cfg=$(field "$table" "$id" 7)
  if [ -n "$base" ] && [ ! -e "$results/$base.pass" ]; then
    result no-kill "check $base does not pass on the tree ($results/$base.pass missing)"
  fi
  copy "$work" || result no-kill "copy failed"
  mkdir -p "$work/gold/$(dirname "$file")"
  cp "$file" "$work/gold/$file"
  apply "$work/$file" "$old" "$new" || result no-kill "the fault did not apply"
  echo "mutant $id: $file"
  diff "$work/gold/$file" "$work/$file"
  touch "$work/build/start.stamp"
  if [[ "$check" == eqy:* ]]; then
    log=$work/build/eqy/eqy.log
    mkdir -p "$(dirname "$log")"
    echo "check: eqy ${check#eqy:} in $work"
    (cd "$work" && timeout "${MUTANT_TIMEOUT:-3600}" env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL \
      eqy -f -d build/eqy/work "${check#eqy:}") > "$log" 2>&1
    status=$?
    tail -n 12 "$log"
    if [ "$status" -eq 0 ] && grep -q 'DONE (PASS' "$log" \
      && ! grep -q 'Could not prove' "$log"; then
      result proved "eqy: every partition proved equivalent ($(grep -c \
        'Proved equivalence of partition' "$log") of them, ${check#eqy:})"
    fi
    result survived "eqy did not prove equivalence (exit status $status, log $log)"
  fi
  log=$work/build/$check/$check.log
  echo "check: make test-$check CFG=$cfg in $work"
  make_check "$work" "$check" "$cfg"
  outcome=killed
  msg=""
  for f in "$work"/build/results/*.fail; do
    [ -e "$f" ] || continue
    if [ "$(basename "$f" .fail)" != "$check" ]; then
      outcome=no-kill
      msg="$(basename "$f" .fail) failed"
    fi
  done
  if [ ! -e "$work/build/results/$check.fail" ]; then
    result survived "test-$check passes with the mutant"
  fi
  if grep -qE '^exit status 124$' "$log"; then
    outcome=no-kill; msg="wall-clock time-out ($log)"
  fi
  if grep -qE "%Error: Exiting due to|%Error: '?make -C|make(\[[0-9]+\])?: \*\*\*|Killed signal|\
No such file or directory|command not found|^[^ ]+:[0-9]+:[0-9]+: (fatal )?error: |\
undefined reference" "$log"; then
    outcome=no-kill; msg="build error or missing file ($log)"
  fi
  if [ -z "$(find "$work/build" -type f -name 'V*' -perm -u+x -newer "$work/build/start.stamp" \
    | head -n 1)" ]; then
    outcome=no-kill; msg="no testbench was built ($log)"
  fi
  [ "$outcome" = killed ] || result no-kill "$msg"
  echo "test-$check fails with mutant $id:"
  grep -vE '^%Warning|^[[:space:]]|^exit status' "$log" \
    | grep -m 5 -E 'ERROR|Error|FAIL|MISMATCH|Assertion failed|watchdog|time limit|%Fatal' \
    | cut -c1-200
  msg=$(grep -vE '^%Warning|^[[:space:]]|^exit status' "$log" \
    | grep -m 1 -E 'ERROR|Error|FAIL|MISMATCH|Assertion failed|watchdog|time limit|%Fatal' \
    | cut -c1-160)
  result killed "${msg:-test-$check failed}"
}

# Every mutant of TABLE must be killed or proved equivalent in RESULTS, apart from at most two
# whose table result starts with "waived".
judge() {
  local table=$1 drawf=$2 results=$3 id result line ok=0 waived=0 bad=0 static=0
  check "$table" "$drawf" || static=1
  while IFS=$'\t' read -r id result; do
    line=$(grep -h '^RESULT ' "$results/../mutant-$id/mutant-$id.log" 2> /dev/null | tail -n 1)
    if [ -e "$results/mutant-$id.pass" ] && [ ! -e "$results/mutant-$id.fail" ]; then
      ok=$((ok + 1))
      echo "mutant $id: ${line#RESULT $id }"
    elif [[ "$result" == waived* ]]; then
      waived=$((waived + 1))
      echo "mutant $id: not killed (${line#RESULT $id }), $result"
    else
      bad=$((bad + 1))
      echo "mutant $id: NOT KILLED and not waived: ${line:-no result}"
    fi
  done < <(awk -F '\t' '$1 ~ /^[0-9]+$/ { print $1 "\t" $9 }' "$table")
  echo "$ok killed or proved equivalent, $waived waived, $bad not killed"
  [ "$static" -eq 0 ] || echo "the table does not apply to the tree (TABLE lines above)"
  [ "$static" -eq 0 ] && [ "$((ok + waived + bad))" -eq 30 ] && [ "$bad" -eq 0 ] \
    && [ "$waived" -le 2 ]
}

case "${1:-}" in
  candidates) candidates ;;
  draw) draw ;;
  check) [ $# -ge 3 ] || { echo "usage: $0 check TABLE DRAW [ID]"; exit 1; }; check "${@:2}" ;;
  base) [ $# -eq 4 ] || { echo "usage: $0 base CHECK CFG WORK"; exit 1; }; base "${@:2}" ;;
  run)
    [ $# -eq 7 ] || { echo "usage: $0 run TABLE DRAW ID WORK RESULTS BASE"; exit 1; }
    run "${@:2}"
    ;;
  judge) [ $# -eq 4 ] || { echo "usage: $0 judge TABLE DRAW RESULTS"; exit 1; }; judge "${@:2}" ;;
  *)
    echo "usage: $0 candidates | draw | check TABLE DRAW [ID] | base CHECK CFG WORK"
    echo "       | run TABLE DRAW ID WORK RESULTS BASE | judge TABLE DRAW RESULTS"
    exit 1
    ;;
esac
