#!/usr/bin/env bash
# ============================================================================
# pnr_top.sh : mr_top netlist at TILE_DIM 2 and its tests
# ============================================================================
# usage: scripts/pnr_top.sh [synth|reset|smoke]...

set -uo pipefail
cd "$(dirname "$0")/.."

# Yosys abc can hang when TMPDIR is a long path.
export TMPDIR=/tmp

dim=2
out=build/pnr/top_td$dim
flow=(make -f "${FLOW_HOME:-}/Makefile" DESIGN_CONFIG=syn/pnr/mr_top.mk UNIT=mr_top PNR_TILE_DIM=$dim)
netlist=build/pnr/results/asap7/mr_top/td$dim/1_2_yosys.v
model=build/verif/td${dim}_netlist/Vtb
steps=("$@")
((${#steps[@]} > 0)) || steps=(synth reset smoke)
for step in "${steps[@]}"; do
  [[ $step == @(synth|reset|smoke) ]] || {
    echo "FAIL  top  unknown step $step"
    exit 1
  }
done
mkdir -p "$out"

# ----------------------------------------------------------------------------
# Tools
# ----------------------------------------------------------------------------
[[ -n ${FLOW_HOME:-} && -f $FLOW_HOME/Makefile ]] || {
  echo "FAIL  top  FLOW_HOME does not hold the OpenROAD flow"
  exit 1
}
[[ -x /usr/bin/time ]] || {
  echo "FAIL  top  /usr/bin/time is missing"
  exit 1
}
for tool in yosys verilator perl prlimit timeout; do
  command -v "$tool" >/dev/null || {
    echo "FAIL  top  $tool is not on PATH"
    exit 1
  }
done

# peak resident memory of a /usr/bin/time -v report, in GB or MB
peak() {
  awk -F': ' '/Maximum resident set size/ { printf "%.1f", $2 / 1048576 }' "$1"
}

peak_mb() {
  awk -F': ' '/Maximum resident set size/ { printf "%d", $2 / 1024 }' "$1"
}

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------
synth() {
  local start=$SECONDS
  "${flow[@]}" clean_synth >/dev/null 2>&1
  rm -f "$netlist"
  if ! /usr/bin/time -v -o "$out/synth.time" "${flow[@]}" synth >"$out/synth.log" 2>&1 ||
    [[ ! -f $netlist ]]; then
    echo "FAIL  top  synthesis stopped after $(((SECONDS - start) / 60)) min ($out/synth.log)"
    grep -E -m 5 'ERROR|Error|error:' "$out/synth.log" | sed 's/^/      /'
    return 1
  fi
  local stat=build/pnr/reports/asap7/mr_top/td$dim/synth_stat.txt cells_count
  cells_count=$(awk '$NF == "cells" && NF == 3 { print $1 }' "$stat" 2>/dev/null | tail -n 1)
  [[ -n $cells_count ]] || {
    echo "FAIL  top  synthesis gave no cell count ($stat)"
    return 1
  }
  echo "ok    top  synthesis, $cells_count cells, $(((SECONDS - start) / 60)) min, peak $(peak "$out/synth.time") GB"
}

# ----------------------------------------------------------------------------
# Netlist testbench
# ----------------------------------------------------------------------------
# built once for both tests, and not tried again after a failure
model_state=untried
model() {
  local start=$SECONDS
  case $model_state in
    built) return 0 ;;
    failed)
      echo "FAIL  top  no netlist testbench, its build failed above"
      return 1
      ;;
  esac
  model_state=failed
  [[ -f $netlist ]] || {
    echo "FAIL  top  $netlist is missing"
    return 1
  }
  # Every process of the build is capped, so that a build that outgrows the
  # machine fails instead of starving the jobs beside it.
  /usr/bin/time -v -o "$out/model.time" prlimit --as=12000000000 \
    env NETLIST=$netlist BUILD_JOBS="${BUILD_JOBS:-2}" bash dv/tb/build.sh "$dim" >"$out/model.log" 2>&1 || {
    echo "FAIL  top  netlist testbench build ($out/model.log)"
    tail -n 5 "$out/model.log" | sed 's/^/      /'
    return 1
  }
  [[ -x $model ]] || {
    echo "FAIL  top  netlist testbench build left no $model"
    return 1
  }
  if grep -q '^built' "$out/model.log"; then
    echo "ok    top  netlist testbench built in $(((SECONDS - start) / 60)) min"
    grep '^built' "$out/model.log" | sed 's/^/      /'
  fi
  model_state=built
}

# ----------------------------------------------------------------------------
# Reset from two random states
# ----------------------------------------------------------------------------
# The Icarus compile of this netlist with the cell models needs more than
# 15.5 GB, so reset from an unknown state is checked in Verilator instead.
# top2-smoke runs twice on the same stimulus with the flops and RAM words
# started from two random seeds. Every output must agree in every cycle from
# the end of reset, each payload only while its valid is high.
compare_traces() {
  awk -v other="$2" -v first="$3" -v second="$4" '
    {
      if ((getline line < other) <= 0) {
        print "cycle " $1 ": the trace of seed " second " ends"
        bad = 1
        exit
      }
      if ($0 == line) next
      count = split(line, theirs)
      for (i = 2; i <= NF && i <= count; ++i)
        if ($i != theirs[i]) break
      name = (i <= NF) ? $i : theirs[i]
      sub(/=.*/, "", name)
      mine = (i <= NF) ? $i : "nothing"
      sub(/^[^=]*=/, "", mine)
      other_value = (i <= count) ? theirs[i] : "nothing"
      sub(/^[^=]*=/, "", other_value)
      print "cycle " $1 ": " name " is " mine " with seed " first " and " other_value " with seed " second
      bad = 1
      exit
    }
    END {
      if (!bad && (getline line < other) > 0) {
        print "cycle " (line + 0) ": the trace of seed " first " ends"
        bad = 1
      }
      exit bad
    }' "$1"
}

reset() {
  local start=$SECONDS seed seeds=(1 2) rc failed=0 traced=1 log trace difference
  model || return 1
  for seed in "${seeds[@]}"; do
    log=$out/reset.s$seed.log
    trace=$out/reset.s$seed.trace
    rm -f "$trace"
    /usr/bin/time -v -o "$out/reset.s$seed.time" timeout 3600 "$model" +test=smoke +seed=1 \
      +verilator+rand+reset+2 +verilator+seed+"$seed" +out_trace="$trace" >"$log" 2>&1
    rc=$?
    if ((rc != 0)) || ! grep -q '^PASS' "$log"; then
      echo "FAIL  top  reset, top2-smoke from random state $seed exit $rc ($log)"
      grep -m 10 -iE 'error|fail' "$log" | sed 's/^/      /'
      failed=1
    fi
    [[ -s $trace ]] || {
      echo "FAIL  top  reset, no output trace from random state $seed ($trace)"
      failed=1
      traced=0
    }
  done

  # A failed run still has its trace compared, for the first cycle at which
  # the outputs part.
  if ((traced == 1)) &&
    ! difference=$(compare_traces "$out/reset.s${seeds[0]}.trace" "$out/reset.s${seeds[1]}.trace" "${seeds[@]}"); then
    echo "FAIL  top  reset, outputs differ between random states ${seeds[0]} and ${seeds[1]}"
    echo "      $difference"
    failed=1
  fi
  ((failed == 0)) || return 1
  echo "ok    top  reset, outputs equal from random states ${seeds[0]} and ${seeds[1]} in" \
    "$(wc -l <"$out/reset.s${seeds[0]}.trace") cycles of top2-smoke  [$((SECONDS - start)) s]"
  echo "      run peak $(peak_mb "$out/reset.s${seeds[0]}.time") MB"
}

# ----------------------------------------------------------------------------
# Top-level test on the netlist
# ----------------------------------------------------------------------------
smoke() {
  local start=$SECONDS rc
  model || return 1
  /usr/bin/time -v -o "$out/smoke.time" timeout 3600 "$model" +test=smoke +seed=1 +verilator+rand+reset+2 +verilator+seed+1 >"$out/smoke.log" 2>&1
  rc=$?
  if ((rc == 0)) && grep -q '^PASS' "$out/smoke.log"; then
    echo "ok    top  $(grep -m 1 '^PASS' "$out/smoke.log") on the netlist  [$((SECONDS - start)) s]"
    echo "      run peak $(peak_mb "$out/smoke.time") MB"
  else
    echo "FAIL  top  smoke on the netlist exit $rc ($out/smoke.log)"
    grep -m 10 -iE 'error|fail' "$out/smoke.log" | sed 's/^/      /'
    return 1
  fi
}

# Both tests need the netlist, so a failed synthesis ends the run.
status=0
for step in "${steps[@]}"; do
  "$step" && continue
  status=1
  [[ $step != synth ]] || break
done
exit $status
