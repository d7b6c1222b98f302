#!/usr/bin/env bash
# ============================================================================
# mutants_draw.sh : draws one-line RTL faults into the mutant table
# ============================================================================
#
# Usage: scripts/mutants_draw.sh COUNT SEED [FILES...]
# Appends COUNT rows to dv/mutants.tsv, half from control lines and half from
# the rest. Rows already in the table are never redrawn or removed.

set -euo pipefail
cd "$(dirname "$0")/.."

count=$1
seed=$2
shift 2
table=dv/mutants.tsv
files=("$@")
if ((${#files[@]} == 0)); then
  mapfile -t files < <(ls rtl/mr_*.sv | grep -v -e mr_pkg.sv)
fi

# candidate lines: code lines holding at least one operator of the list
candidates=$(python3 scripts/mutants_ops.py candidates "${files[@]}")
control=$(grep -P '\tcontrol$' <<<"$candidates" || true)
datapath=$(grep -P '\tdata$' <<<"$candidates" || true)

half=$((count / 2))
rest=$((count - half))
drawn=$( {
  shuf -n "$half" --random-source=<(yes "$seed") <<<"$control"
  shuf -n "$rest" --random-source=<(yes "$seed") <<<"$datapath"
} )

[[ -f $table ]] || printf 'id\tfile\tline\tclass\told\tnew\ttest\n' >"$table"
next=$(($(wc -l <"$table")))
while IFS=$'\t' read -r file line class; do
  [[ -n $file ]] || continue
  if grep -qP "\t${file}\t${line}\t" "$table"; then
    continue
  fi
  python3 scripts/mutants_ops.py row "M$(printf '%02d' "$next")" "$file" "$line" "$class" >>"$table"
  next=$((next + 1))
done <<<"$drawn"
