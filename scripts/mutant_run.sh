#!/usr/bin/env bash
# ============================================================================
# mutant_run.sh : applies one mutant to a copy and runs its test
# ============================================================================
#
# Usage: scripts/mutant_run.sh ID
# Exit 0 when the test catches the mutant (fails on it), 1 when the mutant
# survives, 2 when the row cannot be applied or the mutant does not build.

set -uo pipefail
cd "$(dirname "$0")/.."

id=$1
table=dv/mutants.tsv
row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
if [[ -z $row ]]; then
  echo "mutant $id: not in $table"
  exit 2
fi
IFS=$'\t' read -r _ file line _ old new test <<<"$row"

copy=build/mutants/$id
rm -rf "$copy"
mkdir -p "$copy"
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

# A mutant that does not build is no kill.
if ! (cd "$copy" && verilator --lint-only -Wno-fatal -Wno-lint -Wno-style \
  +define+MR_TILE_DIM=2 -f rtl/mr_rtl.f --top-module mr_top) >"$copy.build.log" 2>&1; then
  echo "mutant $id: does not build"
  exit 2
fi

command=$(awk -v name="$test" '$1 == name { $1 = ""; print; exit }' dv/tests.txt)
if [[ -z $command ]]; then
  echo "mutant $id: test $test is not in dv/tests.txt"
  exit 2
fi

# A wall-clock time-out is no kill, the testbench's cycle watchdog is one.
(cd "$copy" && timeout 900 bash -c "$command") >"$copy.test.log" 2>&1
rc=$?
if ((rc == 124)); then
  echo "mutant $id: test $test timed out (no kill)"
  exit 1
fi
if ((rc != 0)); then
  echo "mutant $id: killed by $test ($file:$line)"
  exit 0
fi
echo "mutant $id: survived $test ($file:$line)"
exit 1
