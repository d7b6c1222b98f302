#!/usr/bin/env bash
# ============================================================================
# run_tests.sh : run the test list and count the results
# ============================================================================
# usage: scripts/run_tests.sh [LIST [KNOWN]]

set -uo pipefail
cd "$(dirname "$0")/.."

list=${1:-dv/tests.txt}
known_list=${2:-dv/known_failures.txt}
# default limit in seconds, name selection by regular expression
default_limit=${TEST_TIMEOUT:-600}
filter=${TEST_FILTER:-}
out=build/tests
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

# known failures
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

# tests
if [[ ! -f $list ]]; then
  fail "$list is missing"
else
  while read -r -u 3 name command; do
    [[ -z $name || $name == \#* ]] && continue
    [[ -n $filter && ! $name =~ $filter ]] && continue
    limit=$default_limit
    if [[ $command =~ ^timeout=([0-9]+)[[:space:]]+(.*)$ ]]; then
      limit=${BASH_REMATCH[1]}
      command=${BASH_REMATCH[2]}
    fi
    if [[ -n ${seen[$name]:-} ]]; then
      fail "$name  (listed twice in $list)"
      continue
    fi
    seen[$name]=1
    if [[ -z $command ]]; then
      fail "$name  (no command)"
      continue
    fi

    # The limit is sent to the whole process group, so a simulator started
    # by a make rule is stopped as well.
    log=$out/$name.log
    start=$SECONDS
    timeout --kill-after=10 "$limit" bash -c "$command" </dev/null >"$log" 2>&1
    rc=$?
    time=$((SECONDS - start))
    if ((rc == 124 || (rc == 137 && time >= limit))); then
      result="timeout after $limit s"
    else
      result="exit $rc"
    fi

    if ((rc == 0)); then
      passed=$((passed + 1))
      if [[ -v known[$name] ]]; then
        echo "PASS  $name  ($time s, listed in $known_list and can be removed)"
      else
        echo "PASS  $name  ($time s)"
      fi
    elif [[ -v known[$name] ]]; then
      known_failed=$((known_failed + 1))
      echo "known-fail  $name  ($result, ${known[$name]})"
    else
      fail "$name  ($result, $time s, $log)"
      tail -n 15 "$log" | sed 's/^/      /'
    fi
  done 3<"$list"
fi

if ((${#seen[@]} == 0 && failed == 0)); then
  fail "no test selected from $list"
fi

for name in "${!known[@]}"; do
  [[ -n $filter || -n ${seen[$name]:-} ]] || echo "note  $name in $known_list is not in $list"
done

echo "$known_failed known failures (listed in $known_list)"
echo "$passed passed, $failed failed"
((failed == 0))
