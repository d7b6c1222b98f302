#!/usr/bin/env bash
# ============================================================================
# mutants_draw.sh : draws one-line RTL faults into the mutant table
# ============================================================================
#
# Usage: scripts/mutants_draw.sh SEED UNIT:COUNT...
# UNIT is a file prefix under rtl/ (mr_tile takes every rtl/mr_tile*.sv).
# Each unit's COUNT is drawn half from control lines and half from the rest,
# with the odd one alternating between the two. Rows already in the table are
# never redrawn or removed.

set -euo pipefail
cd "$(dirname "$0")/.."

seed=$1
shift
table=dv/mutants.tsv
[[ -f $table ]] || printf 'id\tfile\tline\tclass\told\tnew\ttest\n' >"$table"
next=$(($(wc -l <"$table")))
odd=0

for share in "$@"; do
  unit=${share%%:*}
  count=${share##*:}
  mapfile -t files < <(ls rtl/"$unit"*.sv)
  candidates=$(python3 scripts/mutants_ops.py candidates "${files[@]}")
  half=$((count / 2))
  if ((count % 2)); then
    control_count=$((half + odd))
    odd=$((1 - odd))
  else
    control_count=$half
  fi
  data_count=$((count - control_count))

  drawn=$( {
    grep -P '\tcontrol$' <<<"$candidates" | shuf -n "$control_count" --random-source=<(yes "$seed")
    grep -P '\tdata$' <<<"$candidates" | shuf -n "$data_count" --random-source=<(yes "$seed")
  } || true)

  while IFS=$'\t' read -r file line class; do
    [[ -n $file ]] || continue
    grep -qP "\t${file}\t${line}\t" "$table" && continue
    python3 scripts/mutants_ops.py row "M$(printf '%02d' "$next")" "$file" "$line" "$class" >>"$table"
    next=$((next + 1))
  done <<<"$drawn"
done
