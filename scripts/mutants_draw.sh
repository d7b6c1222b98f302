#!/usr/bin/env bash
# ============================================================================
# mutants_draw.sh : draws one-line RTL faults into the mutant table
# ============================================================================
#
# Usage: scripts/mutants_draw.sh SEED UNIT:COUNT[:PATTERN]...
# UNIT is a file prefix under rtl/ (mr_tile takes every rtl/mr_tile*.sv).
# PATTERN, a Perl regular expression, keeps only the lines whose code matches
# it. Each unit's COUNT is drawn half from control lines and half from the
# rest, with the odd one alternating between the two. A unit short of lines
# of one class takes the rest from the other, and the next unit makes up the
# control share. Rows already in the table are never redrawn or removed.

set -euo pipefail
cd "$(dirname "$0")/.."

seed=$1
shift
table=dv/mutants.tsv
[[ -f $table ]] || printf 'id\tfile\tline\tclass\told\tnew\ttest\n' >"$table"
# Rows leave the table when their line is gone, so the next id follows the
# highest one rather than the row count.
next=$(($(awk -F'\t' 'NR > 1 { id = substr($1, 2) + 0; if (id > top) top = id } END { print top + 0 }' "$table") + 1))
odd=0
owed=0

for share in "$@"; do
  unit=${share%%:*}
  rest=${share#*:}
  count=${rest%%:*}
  pattern=
  [[ $rest == *:* ]] && pattern=${rest#*:}
  mapfile -t files < <(ls rtl/"$unit"*.sv)
  if [[ -n $pattern ]]; then
    candidates=$(python3 scripts/mutants_ops.py candidates --match "$pattern" "${files[@]}")
  else
    candidates=$(python3 scripts/mutants_ops.py candidates "${files[@]}")
  fi
  control_lines=$(grep -cP '\tcontrol$' <<<"$candidates" || true)
  data_lines=$(grep -cP '\tdata$' <<<"$candidates" || true)

  # class split
  half=$((count / 2))
  want=$((half + owed))
  if ((count % 2)); then
    want=$((want + odd))
    odd=$((1 - odd))
  fi
  control_count=$((want < 0 ? 0 : (want > count ? count : want)))
  data_count=$((count - control_count))
  if ((control_count > control_lines)); then
    data_count=$((data_count + control_count - control_lines))
    control_count=$control_lines
  fi
  if ((data_count > data_lines)); then
    spare=$((control_lines - control_count))
    extra=$((data_count - data_lines))
    control_count=$((control_count + (extra < spare ? extra : spare)))
    data_count=$data_lines
  fi
  owed=$((want - control_count))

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
