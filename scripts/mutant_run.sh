#!/usr/bin/env bash
# ============================================================================
# mutant_run.sh : applies one mutant to a copy and runs its test
# ============================================================================
#
# Usage: scripts/mutant_run.sh ID
# The test column names a test of dv/tests.txt, eqy for an equivalence proof
# by formal/mutants/ID.eqy, or waived for a row listed with its reason in
# dv/mutants_waived.txt. Exit 0 when the test catches the mutant (fails on
# it), 1 when the mutant survives or its proof fails, 2 when the row cannot
# be applied or the mutant does not build, 3 when the mutant is proved
# equivalent and 4 when it is waived.

set -uo pipefail
cd "$(dirname "$0")/.."
root=$PWD

id=$1
table=dv/mutants.tsv
row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
if [[ -z $row ]]; then
  echo "mutant $id: not in $table"
  exit 2
fi
IFS=$'\t' read -r _ file line _ old new test <<<"$row"

copy=build/mutants/$id
proof=build/mutants/$id.eqy
rm -rf "$copy" "$proof"
mkdir -p "$copy"

# Only the logs beside the copy are kept. A copy with its builds takes up to
# a gigabyte, and the whole table would not fit on a small disk.
trap 'rm -rf "$copy" "$proof"' EXIT
git ls-files -z | xargs -0 cp --parents -t "$copy"

current=$(sed -n "${line}p" "$copy/$file")
if [[ $(echo "$current" | sed 's/^[[:space:]]*//;s/[[:space:]]*$//') != "$old" ]]; then
  echo "mutant $id: line $file:$line no longer reads '$old'"
  exit 2
fi
python3 - "$copy/$file" "$line" "$old" "$new" <<'PY'
import sys
path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
lines[number - 1] = lines[number - 1].replace(old, new, 1)
open(path, "w").write("\n".join(lines))
PY

# A mutant that does not build is no kill. The mutated module is elaborated
# as the top, which takes a second where the whole of mr_top takes a minute.
module=$(basename "$file" .sv)
if ! grep -q "^module $module\b" "$copy/$file"; then
  module=mr_top
fi
if ! (cd "$copy" && verilator --lint-only -Wno-fatal -Wno-lint -Wno-style \
  +define+MR_TILE_DIM=2 -f rtl/mr_rtl.f --top-module "$module") >"$copy.build.log" 2>&1; then
  echo "mutant $id: does not build"
  exit 2
fi

# waiver
if [[ $test == waived ]]; then
  reason=$(awk -v id="$id" '$1 == id { $1 = ""; sub(/^ +/, ""); print; exit }' dv/mutants_waived.txt 2>/dev/null)
  if [[ -z $reason ]]; then
    echo "mutant $id: waived without a reason in dv/mutants_waived.txt"
    exit 1
  fi
  echo "mutant $id: waived ($file:$line), $reason"
  exit 4
fi

# equivalence proof
# eqy runs in a folder that holds the unchanged tree as gold and the mutated
# copy as gate, which the config reads by those names.
if [[ $test == eqy ]]; then
  config=formal/mutants/$id.eqy
  if [[ ! -f $config ]]; then
    echo "mutant $id: $config is missing"
    exit 1
  fi
  mkdir -p "$proof"
  ln -s "$root" "$proof/gold"
  ln -s "$root/$copy" "$proof/gate"
  start=$SECONDS
  (cd "$proof" && TMPDIR=/tmp timeout "${EQY_TIMEOUT:-3600}" eqy -f "$root/$config" -d run) \
    >"$copy.eqy.log" 2>&1
  rc=$?
  if ((rc == 0)) && [[ -f $proof/run/PASS ]] \
    && grep -q 'Successfully proved designs equivalent' "$copy.eqy.log"; then
    echo "mutant $id: proved equivalent by eqy ($file:$line, $((SECONDS - start)) s)"
    exit 3
  fi
  if ((rc == 124)); then
    echo "mutant $id: eqy timed out (not proved)"
  else
    echo "mutant $id: eqy did not prove equivalence ($copy.eqy.log)"
  fi
  exit 1
fi

# command of a test list entry, without its options, and the entry it needs
entry() {
  local line needs=
  line=$(awk -v name="$1" '$1 == name { $1 = ""; print; exit }' dv/tests.txt)
  line=${line#"${line%%[![:space:]]*}"}
  while [[ $line =~ ^(timeout=|needs=|after=|alone)([^[:space:]]*)[[:space:]]*(.*)$ ]]; do
    [[ ${BASH_REMATCH[1]} != needs= ]] || needs=${BASH_REMATCH[2]}
    line=${BASH_REMATCH[3]}
  done
  command=$line
  need=$needs
}
entry "$test"
if [[ -z $command ]]; then
  echo "mutant $id: test $test is not in dv/tests.txt"
  exit 2
fi
test_command=$command

# The entry that the test needs (the top-level testbench build) is run on the
# copy before the test's time-out starts, because that build alone can take
# longer than a test. Its flags are those of the tree's build, so unchanged
# objects come from the compiler cache.
if [[ -n $need ]]; then
  build_entry=$need
  entry "$build_entry"
  if [[ -z $command ]] || ! (cd "$copy" && timeout 3600 bash -c "$command") >"$copy.tb.log" 2>&1; then
    echo "mutant $id: $build_entry does not pass on the copy"
    exit 2
  fi
fi

# A wall-clock time-out (MUTANT_TIMEOUT seconds, 2400 by default) is no kill,
# the testbench's cycle watchdog is one. The limit covers the unit
# testbench's own build, which beside the full-size build in CI can take
# three times as long as on an idle machine.
limit=${MUTANT_TIMEOUT:-2400}
start=$SECONDS
(cd "$copy" && STOP_AT_FIRST_FAILURE=1 timeout "$limit" bash -c "$test_command") >"$copy.test.log" 2>&1
rc=$?
elapsed=$((SECONDS - start))
if ((rc == 124)); then
  echo "mutant $id: test $test timed out after $limit s (no kill)"
  exit 1
fi
# The build check above elaborates the mutated module alone, so a failure
# of the test's own build is looked for here and counted as no kill.
# Verilator's compile errors carry a column, its assertion messages do not.
if ((rc != 0)) && grep -qE '%Error(-[A-Z0-9_]+)?: [^ ]+\.s?v:[0-9]+:[0-9]+:|[^ ]+:[0-9]+:[0-9]+: (fatal )?error: |FAIL .* build( |$)' "$copy.test.log"; then
  echo "mutant $id: test $test did not build ($copy.test.log, no kill)"
  exit 2
fi
if ((rc != 0)); then
  echo "mutant $id: killed by $test ($file:$line, $elapsed s)"
  exit 0
fi
echo "mutant $id: survived $test ($file:$line, $elapsed s)"
exit 1
