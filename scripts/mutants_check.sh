#!/usr/bin/env bash
# ============================================================================
# mutants_check.sh : runs every mutant of the table against its test
# ============================================================================
#
# Usage: scripts/mutants_check.sh [JOBS]
# Passes only when every mutant is caught by its test or proved equivalent,
# apart from at most two waived with a reason. JOBS defaults to one mutant
# per core and per 2 GB of memory.

set -uo pipefail
cd "$(dirname "$0")/.."

# Most of a mutant's time goes to one Verilator process and the compile of
# the few files that it changes, so a mutant keeps about one core busy.
cores=$(nproc)
memory=$(awk '/^MemTotal:/ { print int($2 / 2097152) }' /proc/meminfo)
jobs=$((cores < memory ? cores : memory))
((jobs >= 1)) || jobs=1
jobs=${1:-$jobs}
out=build/mutants
mkdir -p "$out"

cut -f1 dv/mutants.tsv | tail -n +2 | xargs -P "$jobs" -I{} bash -c \
  '/usr/bin/time -f "%U %S" -o '"$out"'/{}.time scripts/mutant_run.sh {} >'"$out"'/{}.result 2>&1
  echo "rc=$?" >>'"$out"'/{}.result'

killed=0
proved=0
waived=0
other=0
for id in $(cut -f1 dv/mutants.tsv | tail -n +2); do
  cpu=$(awk 'NF == 2 && $1 ~ /^[0-9.]+$/ { printf "%.0f", $1 + $2 }' "$out/$id.time" 2>/dev/null)
  echo "$(head -n 1 "$out/$id.result")  (CPU ${cpu:-?} s)"
  case $(grep -o '^rc=[0-9]*' "$out/$id.result" | tail -n 1) in
    rc=0) killed=$((killed + 1)) ;;
    rc=3) proved=$((proved + 1)) ;;
    rc=4) waived=$((waived + 1)) ;;
    *) other=$((other + 1)) ;;
  esac
done
echo "$killed killed, $proved proved equivalent, $waived waived, $other not accounted for"
if ((waived > 2)); then
  echo "FAIL  $waived mutants waived, at most 2 may be"
  exit 1
fi
((other == 0))
