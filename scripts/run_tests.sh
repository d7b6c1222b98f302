#!/usr/bin/env bash
# ============================================================================
# run_tests.sh : run the test list in parallel and count the results
# ============================================================================
# usage: scripts/run_tests.sh [LIST [KNOWN]]

set -uo pipefail
cd "$(dirname "$0")/.."

list=${1:-dv/tests.txt}
known_list=${2:-dv/known_failures.txt}

# ----------------------------------------------------------------------------
# Settings
# ----------------------------------------------------------------------------
# default limit in seconds, name selection by regular expression, tests at once
default_limit=${TEST_TIMEOUT:-600}
filter=${TEST_FILTER:-}
out=build/tests

# Every entry builds with two compile jobs and can take up to 4 GB, so the
# default runs one entry per two cores and per 4 GB of memory.
cores=$(nproc)
memory=$(awk '/^MemTotal:/ { print int($2 / 4194304) }' /proc/meminfo)
jobs=$((cores / 2 < memory ? cores / 2 : memory))
((jobs >= 1)) || jobs=1
jobs=${JOBS:-$jobs}

mkdir -p "$out"
passed=0
failed=0
known_failed=0
declare -A known=()
declare -A seen=()

fail() {
  echo "FAIL  $*"
  failed=$((failed + 1))
}

if ((BASH_VERSINFO[0] < 5 || (BASH_VERSINFO[0] == 5 && BASH_VERSINFO[1] < 1))); then
  fail "run_tests.sh needs bash 5.1 or later, found $BASH_VERSION"
  echo "$passed passed, $failed failed"
  exit 1
fi
if [[ ! $jobs =~ ^[1-9][0-9]*$ ]]; then
  fail "JOBS=$jobs is not a positive number"
  echo "$passed passed, $failed failed"
  exit 1
fi

# ----------------------------------------------------------------------------
# Known failures
# ----------------------------------------------------------------------------
if [[ ! -f $known_list ]]; then
  fail "$known_list is missing"
else
  while read -r name reason; do
    [[ -z $name || $name == \#* ]] && continue
    if [[ -z $reason ]]; then
      fail "$name in $known_list has no reason"
    fi
    known[$name]=$reason
  done <"$known_list"
fi

# ----------------------------------------------------------------------------
# Test list
# ----------------------------------------------------------------------------
names=()
declare -A limit_of=()
declare -A command_of=()
declare -A needs_of=()
declare -A after_of=()
declare -A alone_of=()
declare -A selected=()

if [[ ! -f $list ]]; then
  fail "$list is missing"
else
  while read -r -u 3 name command; do
    [[ -z $name || $name == \#* ]] && continue
    if [[ -n ${seen[$name]:-} ]]; then
      fail "$name  (listed twice in $list)"
      continue
    fi
    seen[$name]=1
    limit=$default_limit
    needs=
    after=
    alone=
    while [[ $command =~ ^(timeout=|needs=|after=|alone)([^[:space:]]*)[[:space:]]*(.*)$ ]]; do
      case ${BASH_REMATCH[1]} in
        timeout=) limit=${BASH_REMATCH[2]} ;;
        needs=) needs=${BASH_REMATCH[2]} ;;
        after=) after=${BASH_REMATCH[2]//,/ } ;;
        *) alone=1 ;;
      esac
      command=${BASH_REMATCH[3]}
    done
    if [[ ! $limit =~ ^[0-9]+$ ]]; then
      fail "$name  (timeout=$limit is not a number of seconds)"
      continue
    fi
    if [[ -z $command ]]; then
      fail "$name  (no command)"
      continue
    fi
    names+=("$name")
    limit_of[$name]=$limit
    command_of[$name]=$command
    needs_of[$name]=$needs
    after_of[$name]=$after
    alone_of[$name]=$alone
  done 3<"$list"
fi

# A test is run when its name matches, and so is the entry it needs, even when
# the filter leaves that entry out.
for name in "${names[@]}"; do
  [[ -n $filter && ! $name =~ $filter ]] && continue
  while [[ -n $name && -z ${selected[$name]:-} ]]; do
    selected[$name]=1
    name=${needs_of[$name]:-}
  done
done

# A name of after= that ends in * stands for every other entry that starts
# with the text before it.
queue=()
for name in "${names[@]}"; do
  [[ -n ${selected[$name]:-} ]] || continue
  needs=${needs_of[$name]}
  if [[ -n $needs && -z ${command_of[$needs]:-} ]]; then
    fail "$name  (needs $needs, which is not in $list)"
    continue
  fi
  unknown=
  expanded=
  read -r -a others <<<"${after_of[$name]}"
  for other in "${others[@]}"; do
    if [[ $other == *\* ]]; then
      matched=
      for entry in "${names[@]}"; do
        [[ $entry != "$name" && $entry == "${other%\*}"* ]] || continue
        expanded+=" $entry"
        matched=1
      done
      [[ -n $matched ]] || unknown+=" $other"
    else
      [[ -n ${command_of[$other]:-} ]] || unknown+=" $other"
      expanded+=" $other"
    fi
  done
  after_of[$name]=${expanded# }
  if [[ -n $unknown ]]; then
    fail "$name  (after$unknown, not in $list)"
    continue
  fi
  queue+=("$name")
done

# ----------------------------------------------------------------------------
# Results
# ----------------------------------------------------------------------------
declare -A state=()
declare -A name_of=()
declare -A start_of=()

report() {
  local name=$1 rc=$2 time=$3 result=$4
  local log=$out/$name.log
  local cpu
  # The result file tells the coverage entry which entries passed.
  if ((rc == 0)); then
    echo passed >"$out/$name.result"
  else
    echo failed >"$out/$name.result"
  fi
  cpu=$(awk 'NF == 2 && $1 ~ /^[0-9.]+$/ { printf "%.0f", $1 + $2 }' "$out/$name.time" 2>/dev/null)
  [[ -z $cpu ]] || time="$time s, CPU $cpu"
  if ((rc == 0)); then
    passed=$((passed + 1))
    state[$name]=passed
    if [[ -v known[$name] ]]; then
      echo "PASS  $name  ($time s, listed in $known_list and can be removed)"
    else
      echo "PASS  $name  ($time s)"
    fi
    return
  fi
  state[$name]=failed
  if [[ -v known[$name] ]]; then
    known_failed=$((known_failed + 1))
    echo "known-fail  $name  ($result, ${known[$name]})"
  else
    if [[ -f $log ]]; then
      fail "$name  ($result, $time s, $log)"
      tail -n 15 "$log" | sed 's/^/      /'
    else
      fail "$name  ($result)"
    fi
  fi
}

# ----------------------------------------------------------------------------
# Scheduler
# ----------------------------------------------------------------------------
# Entries start in list order as slots free up. An entry whose need has not
# finished is passed over, and one whose need failed is reported without
# running. An entry marked alone waits until no other entry runs, no later
# entry starts before it, and nothing else starts while it runs. Each limit
# counts from the start of its own entry.
# An entry with after=NAME,... also waits until each of those entries that
# was selected has ended, whatever its result.
after_done() {
  local other
  for other in ${after_of[$1]}; do
    [[ -z ${selected[$other]:-} ]] && continue
    [[ ${state[$other]:-} == passed || ${state[$other]:-} == failed ]] || return 1
  done
  return 0
}

stop_all() {
  local pid
  for pid in "${!name_of[@]}"; do
    kill -TERM "$pid" 2>/dev/null
  done
  wait
  echo "stopped with ${#name_of[@]} tests running"
  echo "$passed passed, $((failed + 1)) failed"
  exit 1
}
trap stop_all INT TERM

start_test() {
  local name=$1
  # The limit is sent to the whole process group, so a simulator started by a
  # make rule is stopped as well.
  rm -f "$out/$name.time" "$out/$name.result"
  timeout --kill-after=10 "${limit_of[$name]}" \
    /usr/bin/time -f '%U %S' -o "$out/$name.time" bash -c "${command_of[$name]}" \
    </dev/null >"$out/$name.log" 2>&1 &
  name_of[$!]=$name
  start_of[$name]=$SECONDS
  state[$name]=running
}

while true; do
  waiting=()
  blocked=
  for name in "${queue[@]}"; do
    needs=${needs_of[$name]}
    need_state=passed
    [[ -z $needs ]] || need_state=${state[$needs]:-waiting}
    [[ $need_state != passed ]] || after_done "$name" || need_state=waiting
    if [[ -z $blocked && -n ${alone_of[$name]} && $need_state == passed ]]; then
      blocked=1
      if ((${#name_of[@]} == 0)); then
        start_test "$name"
        alone_running=1
        continue
      fi
      waiting+=("$name")
    elif [[ $need_state == failed ]]; then
      rm -f "$out/$name.log"
      report "$name" 1 0 "not run, $needs failed"
    elif [[ -z $blocked && -z ${alone_running:-} ]] && ((${#name_of[@]} < jobs)) \
      && [[ $need_state == passed ]]; then
      start_test "$name"
    else
      waiting+=("$name")
    fi
  done
  queue=("${waiting[@]}")
  if ((${#name_of[@]} == 0)); then
    for name in "${queue[@]}"; do
      report "$name" 1 0 "not run, ${needs_of[$name]:-${after_of[$name]}} never ran"
    done
    break
  fi

  wait -n -p done_pid "${!name_of[@]}"
  rc=$?
  name=${name_of[$done_pid]}
  unset "name_of[$done_pid]"
  [[ -z ${alone_of[$name]} ]] || alone_running=
  time=$((SECONDS - start_of[$name]))
  limit=${limit_of[$name]}
  if ((rc == 124 || (rc == 137 && time >= limit))); then
    result="timeout after $limit s"
  else
    result="exit $rc"
  fi
  report "$name" "$rc" "$time" "$result"
done
trap - INT TERM

if ((${#selected[@]} == 0 && failed == 0)); then
  fail "no test selected from $list"
fi

for name in "${!known[@]}"; do
  [[ -n $filter || -n ${seen[$name]:-} ]] || echo "note  $name in $known_list is not in $list"
done

echo "$known_failed known failures (listed in $known_list)"
echo "$passed passed, $failed failed"
((failed == 0))
