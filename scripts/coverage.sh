#!/usr/bin/env bash
# ============================================================================
# coverage.sh : line, branch and cover point coverage of rtl/
# ============================================================================
# usage: scripts/coverage.sh [LIST [KNOWN]]

set -uo pipefail
cd "$(dirname "$0")/.."

# ----------------------------------------------------------------------------
# Settings
# ----------------------------------------------------------------------------
out=build/cov
data=$out/data
results=build/tests
list=${1:-dv/tests.txt}
known_list=${2:-dv/known_failures.txt}
exclusions=dv/coverage_exclusions.txt
cover_list=dv/cover_points.txt
target=90

status=0
rm -rf "$data" "$out/annotate"
mkdir -p "$data"

fail() {
  echo "FAIL  $*"
  status=1
}

for file in "$list" "$known_list" "$exclusions" "$cover_list"; do
  [[ -f $file ]] || { echo "FAIL  $file is missing"; exit 1; }
done

# ----------------------------------------------------------------------------
# Data of the test list
# ----------------------------------------------------------------------------
# The unit entries and the top2 entries run on coverage builds and leave
# their data behind. scripts/run_tests.sh writes the result of each entry,
# and the data of an entry counts only when it passed. A known failure is
# reported and its data is left out. Every other entry without data fails.
declare -A known=()
while read -r name reason; do
  [[ -z $name || $name == \#* ]] && continue
  known[$name]=$reason
done <"$known_list"

# take NAME FILE...
take() {
  local name=$1 result index=0 file
  shift
  result=$(cat "$results/$name.result" 2>/dev/null)
  if [[ $result != passed ]]; then
    if [[ -v known[$name] ]]; then
      echo "known-fail  $name  (data left out)"
    else
      fail "$name  (${result:-no result} in $results)"
    fi
    return
  fi
  for file in "$@"; do
    [[ -f $file ]] || continue
    cp "$file" "$data/$name.$index.dat"
    index=$((index + 1))
  done
  if ((index == 0)); then
    fail "$name  (passed without coverage data)"
  else
    echo "ok    $name  ($index data file$( ((index == 1)) || echo s))"
  fi
}

# A unit entry builds in build/tests/UNIT, and every size of its testbench
# writes its own coverage.dat there. A top2 entry writes TEST.sSEED.dat
# beside its log in build/verif/td2.
unit_pattern='^(unit-([^ ]+))[[:space:]]'
top_pattern='^(top2-[^ ]+)[[:space:]].*bash dv/tb/run\.sh 2 ([^ ]+) ([0-9]+)$'
units=0
tops=0
while read -r line; do
  if [[ $line =~ $unit_pattern ]]; then
    name=${BASH_REMATCH[1]}
    dir=$results/${BASH_REMATCH[2]}
    if [[ $line != *" $dir"* && $line != *"=$dir "* ]]; then
      fail "$name  (does not build in $dir)"
      continue
    fi
    mapfile -t files < <(find "$dir" -name coverage.dat 2>/dev/null | sort)
    take "$name" "${files[@]}"
    units=$((units + 1))
  elif [[ $line =~ $top_pattern ]]; then
    take "${BASH_REMATCH[1]}" "build/verif/td2/${BASH_REMATCH[2]}.s${BASH_REMATCH[3]}.dat"
    tops=$((tops + 1))
  fi
done <"$list"
echo "data of $units unit entries and $tops top2 entries"
((units > 0 && tops > 0)) || fail "no unit or top2 entry in $list"

# ----------------------------------------------------------------------------
# Merge and annotate
# ----------------------------------------------------------------------------
merged=$out/merged.dat
if ! verilator_coverage --write "$merged" "$data"/*.dat >"$out/merge.log" 2>&1; then
  cat "$out/merge.log"
  echo "FAIL  verilator_coverage merge"
  exit 1
fi
verilator_coverage --annotate "$out/annotate" --annotate-min 1 "$merged" >"$out/annotate.log" 2>&1 \
  || fail "verilator_coverage annotate ($out/annotate.log)"

# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------
# A point is a (file, line, column, type, comment) record of the merged data,
# summed over hierarchy, and it is hit when its count is 1 or more. Line
# points are every line record of rtl/ outside rtl/chk. Branch points are the
# arms among them (if, elsif, else and case) and every branch record (an if
# without an else, and the conditional operator).
awk -v exclusions="$exclusions" -v cover_list="$cover_list" -v target="$target" '
  BEGIN {
    FS = "\047"
    while ((getline entry < exclusions) > 0) {
      if (entry ~ /^[[:space:]]*(#|$)/) continue
      count = split(entry, field, /[[:space:]]+/)
      range = field[2]
      sub(/^[^[:space:]]+[[:space:]]+[^[:space:]]+[[:space:]]*/, "", entry)
      if (count < 3 || entry == "" || range !~ /^[0-9]+(-[0-9]+)?$/) {
        printf "FAIL  exclusion without a file, a line range or a reason: %s\n", field[1]
        bad = 1
        continue
      }
      split(range, bound, "-")
      excluded++
      ex_file[excluded] = field[1]
      ex_first[excluded] = bound[1]
      ex_last[excluded] = (bound[2] == "") ? bound[1] : bound[2]
    }
    while ((getline entry < cover_list) > 0) {
      if (entry ~ /^[[:space:]]*(#|$)/) continue
      split(entry, field, /[[:space:]]+/)
      listed[field[1]] = 1
      listed_order[++listed_count] = field[1]
    }
  }

  /^C / {
    split($2, part, "\001")
    file = ""; line = 0; column = 0; type = ""; comment = ""
    for (k in part) {
      key = substr(part[k], 1, index(part[k], "\002") - 1)
      value = substr(part[k], index(part[k], "\002") + 1)
      if (key == "f") file = value
      else if (key == "l") line = value + 0
      else if (key == "n") column = value
      else if (key == "t") type = value
      else if (key == "o") comment = value
    }
    hits = $3 + 0

    if (type == "user") {
      cover[comment] += hits
      next
    }
    if (file !~ /^rtl\// || file ~ /^rtl\/chk\//) next
    for (e = 1; e <= excluded; e++) {
      if (file == ex_file[e] && line >= ex_first[e] && line <= ex_last[e]) {
        ex_used[e]++
        next
      }
    }
    id = file SUBSEP line SUBSEP column SUBSEP type SUBSEP comment
    if (!(id in point)) {
      point[id] = 0
      files[file] = 1
      is_branch[id] = (type == "branch") || (type == "line" && comment ~ /^(if|elsif|else|case)$/)
      is_line[id] = (type == "line")
    }
    point[id] += hits
  }

  END {
    for (e = 1; e <= excluded; e++) {
      if (!ex_used[e]) {
        printf "FAIL  exclusion %s %d-%d matches no coverage point\n", ex_file[e], ex_first[e], ex_last[e]
        bad = 1
      }
    }
    for (id in point) {
      split(id, id_part, SUBSEP)
      file = id_part[1]
      if (is_line[id]) { line_total[file]++; if (point[id] > 0) line_hit[file]++ }
      if (is_branch[id]) { branch_total[file]++; if (point[id] > 0) branch_hit[file]++ }
    }

    printf "\n%-32s %15s %8s %15s %8s\n", "File", "Lines", "", "Branches", ""
    count = 0
    for (file in files) order[++count] = file
    for (i = 2; i <= count; i++) {
      value = order[i]
      for (j = i - 1; j >= 1 && order[j] > value; j--) order[j + 1] = order[j]
      order[j + 1] = value
    }
    for (i = 1; i <= count; i++) {
      file = order[i]
      lines_all += line_total[file]; lines_hit += line_hit[file]
      branches_all += branch_total[file]; branches_hit += branch_hit[file]
      printf "%-32s %7d / %5d %7.1f%% %7d / %5d %7s\n", file, line_hit[file], line_total[file],
        line_total[file] ? 100 * line_hit[file] / line_total[file] : 100,
        branch_hit[file], branch_total[file],
        branch_total[file] ? sprintf("%.1f%%", 100 * branch_hit[file] / branch_total[file]) : "-"
    }
    line_pct = lines_all ? 100 * lines_hit / lines_all : 0
    branch_pct = branches_all ? 100 * branches_hit / branches_all : 0
    printf "%-32s %7d / %5d %7.1f%% %7d / %5d %6.1f%%\n\n", "Total", lines_hit, lines_all, line_pct,
      branches_hit, branches_all, branch_pct

    for (i = 1; i <= listed_count; i++) {
      name = listed_order[i]
      if (!(name in cover)) {
        printf "FAIL  cover %s is not in the data\n", name
        bad = 1
      } else if (cover[name] == 0) {
        printf "FAIL  cover %s missed\n", name
        bad = 1
      } else {
        printf "hit   cover %-24s %d\n", name, cover[name]
      }
    }
    for (name in cover) {
      if (!(name in listed)) printf "note  cover %s is not listed in %s\n", name, cover_list
    }

    printf "\nline coverage %.1f %% and branch coverage %.1f %% against %d %%\n", line_pct, branch_pct, target
    if (line_pct < target) { printf "FAIL  line coverage below %d %%\n", target; bad = 1 }
    if (branch_pct < target) { printf "FAIL  branch coverage below %d %%\n", target; bad = 1 }
    exit bad
  }
' "$merged" | tee "$out/report.txt"
((${PIPESTATUS[0]} == 0)) || status=1

if ((status == 0)); then
  echo "PASS  coverage"
else
  echo "FAIL  coverage"
fi
exit $status
