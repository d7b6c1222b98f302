#!/usr/bin/env bash
# ============================================================================
# run.sh : build and run the Murphi protocol models
# ============================================================================

set -u

root=$(cd "$(dirname "$0")/.." && pwd)
out=$root/build/model
threads=${MODEL_THREADS:-2}
mkdir -p "$out"

if ! command -v rumur >/dev/null; then
  echo "rumur not found (Debian package rumur)"
  echo "0 passed, 2 failed"
  exit 1
fi

passed=0
failed=0

for name in mr_link_credit mr_req_grant; do
  # The link model ends in idle states on purpose and checks progress with
  # its liveness property instead.
  case $name in
    mr_link_credit) options=(--deadlock-detection off) ;;
    *) options=() ;;
  esac

  log=$out/$name.log
  start=$(date +%s)
  if rumur --threads "$threads" "${options[@]}" "$root/model/$name.m" --output "$out/$name.c" \
    && cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread \
    && "$out/$name" >"$log" 2>&1 \
    && grep -q "No error found" "$log"; then
    result=PASS
    passed=$((passed + 1))
  else
    result=FAIL
    failed=$((failed + 1))
  fi
  seconds=$(($(date +%s) - start))

  states=$(grep -A2 "State Space Explored" "$log" 2>/dev/null | grep -o "[0-9]* states" | head -1)
  echo "$result $name: ${states:-no state count}, ${seconds} s, log in $log"
  if [ "$result" = FAIL ] && [ -f "$log" ]; then
    grep -v "explored in\|liveness constraints" "$log" | grep -v "^\s*$" | tail -20
  fi
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
