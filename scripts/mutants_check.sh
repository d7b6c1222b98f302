#!/usr/bin/env bash
# ============================================================================
# mutants_check.sh : runs every mutant of the table against its test
# ============================================================================
#
# Usage: scripts/mutants_check.sh [JOBS]
# Passes only when every mutant is caught by its test.

set -uo pipefail
cd "$(dirname "$0")/.."

jobs=${1:-4}
out=build/mutants
mkdir -p "$out"

cut -f1 dv/mutants.tsv | tail -n +2 | xargs -P "$jobs" -I{} bash -c \
  'scripts/mutant_run.sh {} >'"$out"'/{}.result 2>&1; echo "rc=$?" >>'"$out"'/{}.result'

killed=0
other=0
for id in $(cut -f1 dv/mutants.tsv | tail -n +2); do
  head -n 1 "$out/$id.result"
  if grep -qx 'rc=0' "$out/$id.result"; then
    killed=$((killed + 1))
  else
    other=$((other + 1))
  fi
done
echo "$killed killed, $other not killed"
((other == 0))
