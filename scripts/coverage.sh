#!/usr/bin/env bash
# ============================================================================
# coverage.sh : line, branch and cover point coverage of rtl/
# ============================================================================
# usage: scripts/coverage.sh

set -uo pipefail
cd "$(dirname "$0")/.."

# ----------------------------------------------------------------------------
# Settings
# ----------------------------------------------------------------------------
out=build/cov
data=$out/data
list=dv/tests.txt
known_list=dv/known_failures.txt
exclusions=dv/coverage_exclusions.txt
cover_list=dv/cover_points.txt
target=90
flags="--coverage-line --coverage-user"

status=0
start=$SECONDS
rm -rf "$data" "$out/logs" "$out/annotate"
mkdir -p "$data" "$out/logs"

fail() {
  echo "FAIL  $*"
  status=1
}

for file in "$list" "$known_list" "$exclusions" "$cover_list"; do
  [[ -f $file ]] || { echo "FAIL  $file is missing"; exit 1; }
done

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
# The unit testbenches and the top2 entries of the test list are run again
# with coverage. A test counts only when it passes. A known failure is
# reported and its data is left out.
declare -A known=()
while read -r name reason; do
  [[ -z $name || $name == \#* ]] && continue
  known[$name]=$reason
done <"$known_list"

result() {
  local name=$1 rc=$2 time=$3
  if ((rc == 0)); then
    echo "ok    $name  ($time s)"
  elif [[ -v known[$name] ]]; then
    echo "known-fail  $name  (exit $rc)"
    rm -f "$data/$name".*dat
  else
    fail "$name  (exit $rc, $out/logs/$name.log)"
    rm -f "$data/$name".*dat
  fi
}

# unit testbenches
run_unit() {
  local name=$1 limit=$2 dir=$out/unit/$1
  shift 2
  local step=$SECONDS rc
  rm -rf "$dir"
  mkdir -p "$dir"
  VERILATOR_FLAGS=$flags timeout --kill-after=10 "$limit" "$@" "$dir" \
    </dev/null >"$out/logs/$name.log" 2>&1
  rc=$?
  # Every size of a unit testbench writes its own data file.
  local index=0
  while read -r file; do
    cp "$file" "$data/$name.$index.dat"
    index=$((index + 1))
  done < <(find "$dir" -name coverage.dat | sort)
  ((rc != 0 || index > 0)) || rc=1
  result "$name" "$rc" $((SECONDS - step))
  ((rc == 0)) || echo "$name" >>"$out/logs/unit.failed"
}

# The units run one after another beside the top-level build. Their flags
# are those of the unit entries of the test list, so the compiler cache holds
# their objects when those entries ran first. The build folder is the last
# argument of each command.
run_units() {
  run_unit unit-rx 2400 bash -c 'BUILD_DIR=$0 bash dv/unit/rx/run.sh'
  run_unit unit-ibuf 2400 bash dv/unit/ibuf/run.sh
  run_unit unit-col 2400 bash -c 'bash dv/unit/col/run.sh "$0" 1'
  run_unit unit-csr 2400 bash -c 'BUILD_DIR=$0 bash dv/unit/csr/run.sh 2 4'
  run_unit unit-tile 2400 bash -c 'TILE_DIMS="2 4" bash dv/unit/tile/run.sh "$0"'
}
rm -f "$out/logs/unit.failed"
run_units &
units=$!

# ----------------------------------------------------------------------------
# Top-level testbench at TILE_DIM 2
# ----------------------------------------------------------------------------
# dv/tb/build.sh with coverage, in its own folder. build.sh reuses a build
# newer than every source, so one older than this script is removed first.
top=$out/td2
mkdir -p "$top"
if [[ -x $top/Vtb && scripts/coverage.sh -nt $top/Vtb ]]; then
  rm -f "$top/Vtb"
fi

step=$SECONDS
if BUILD_DIR=$top VERILATOR_FLAGS=$flags bash dv/tb/build.sh 2 >"$out/logs/build-td2.log" 2>&1; then
  echo "ok    build td2  ($((SECONDS - step)) s)"
else
  tail -n 20 "$out/logs/build-td2.log"
  fail "build td2  ($out/logs/build-td2.log)"
  rm -f "$top/Vtb"
fi

# top-level tests, two at a time
run_top() {
  local name=$1 limit=$2 test=$3 seed=$4 step=$SECONDS rc
  timeout --kill-after=10 "$limit" "$top/Vtb" +test="$test" +seed="$seed" \
    +verilator+rand+reset+2 +verilator+seed+"$seed" \
    +verilator+coverage+file+"$data/$name.dat" </dev/null >"$out/logs/$name.log" 2>&1
  rc=$?
  ((rc != 0)) || [[ -f $data/$name.dat ]] || rc=1
  result "$name" "$rc" $((SECONDS - step))
}

if [[ -x $top/Vtb ]]; then
  pattern='^(top2-[^ ]+)[[:space:]]+(timeout=([0-9]+)[[:space:]]+)?(needs=[^ ]+[[:space:]]+)?bash dv/tb/run.sh 2 ([^ ]+) ([0-9]+)$'
  declare -A running=()
  while read -r line; do
    [[ $line =~ $pattern ]] || continue
    while ((${#running[@]} >= 2)); do
      wait -n -p done_pid "${!running[@]}"
      unset "running[$done_pid]"
    done
    run_top "${BASH_REMATCH[1]}" "${BASH_REMATCH[3]:-600}" "${BASH_REMATCH[5]}" \
      "${BASH_REMATCH[6]}" &
    running[$!]=1
  done <"$list"
  ((${#running[@]} == 0)) || wait "${!running[@]}"
  # A failure inside a background job shows only in its output.
  for log in "$out"/logs/top2-*.log; do
    name=$(basename "$log" .log)
    [[ -f $data/$name.dat || -v known[$name] ]] || status=1
  done
fi

wait "$units"
[[ ! -s $out/logs/unit.failed ]] || status=1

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

echo "coverage run took $(((SECONDS - start) / 60)) min"
if ((status == 0)); then
  echo "PASS  coverage"
else
  echo "FAIL  coverage"
fi
exit $status
