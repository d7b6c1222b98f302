#!/usr/bin/env bash
# ============================================================================
# pnr_top.sh : mr_top netlist at TILE_DIM 2 and its tests
# ============================================================================
# usage: scripts/pnr_top.sh [synth|gate|smoke]...

set -uo pipefail
cd "$(dirname "$0")/.."

# Yosys abc can hang when TMPDIR is a long path.
export TMPDIR=/tmp

dim=2
out=build/pnr/top_td$dim
flow=(make -f "${FLOW_HOME:-}/Makefile" DESIGN_CONFIG=syn/pnr/mr_top.mk UNIT=mr_top PNR_TILE_DIM=$dim)
netlist=build/pnr/results/asap7/mr_top/td$dim/1_2_yosys.v
cells=${FLOW_HOME:-}/platforms/asap7/verilog/stdcell
steps=("$@")
((${#steps[@]} > 0)) || steps=(synth gate smoke)
for step in "${steps[@]}"; do
  [[ $step == @(synth|gate|smoke) ]] || {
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
for tool in yosys iverilog vvp verilator perl prlimit timeout; do
  command -v "$tool" >/dev/null || {
    echo "FAIL  top  $tool is not on PATH"
    exit 1
  }
done

# peak resident memory of a /usr/bin/time -v report, in GB
peak() {
  awk -F': ' '/Maximum resident set size/ { printf "%.1f", $2 / 1048576 }' "$1"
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
# Reset from X and traffic in Icarus
# ----------------------------------------------------------------------------
# The sequential cell models carry ifnone edge paths that Icarus does not
# support. Those lines are dropped from the log, and any other warning about
# a port fails the run because it means a width or name no longer matches.
gate() {
  local start=$SECONDS rc
  [[ -f $netlist ]] || {
    echo "FAIL  top  gate  $netlist is missing"
    return 1
  }
  compgen -G "$cells/*RVT*.v" >/dev/null || {
    echo "FAIL  top  gate  no cell models in $cells"
    return 1
  }
  rm -f "$out/gate"
  /usr/bin/time -v -o "$out/gate.build.time" iverilog -g2012 -o "$out/gate" -s tb_pnr_top syn/tb_pnr_top.sv "$netlist" \
    "$cells"/*RVT*.v "$cells/empty.v" syn/models/*.sv 2>&1 |
    grep -v 'ifnone with an edge-sensitive path' >"$out/gate.build.log"
  if [[ ${PIPESTATUS[0]} -ne 0 || ! -f $out/gate ]]; then
    echo "FAIL  top  gate build ($out/gate.build.log)"
    head -n 5 "$out/gate.build.log" | sed 's/^/      /'
    return 1
  fi
  if grep -qi 'port' "$out/gate.build.log"; then
    echo "FAIL  top  gate port mismatch ($out/gate.build.log)"
    grep -i -m 5 'port' "$out/gate.build.log" | sed 's/^/      /'
    return 1
  fi
  /usr/bin/time -v -o "$out/gate.time" timeout 3600 vvp -n "$out/gate" >"$out/gate.log" 2>&1
  rc=$?
  if ((rc == 0)) && grep -q '^PASS' "$out/gate.log" && ! grep -q '^ERROR' "$out/gate.log"; then
    echo "ok    top  $(grep '^PASS' "$out/gate.log" | sed 's/^PASS  //')  [$((SECONDS - start)) s]"
    echo "      compile peak $(peak "$out/gate.build.time") GB, simulation peak $(peak "$out/gate.time") GB"
  else
    echo "FAIL  top  gate exit $rc ($out/gate.log)"
    grep -m 10 -E '^(ERROR|FAIL)' "$out/gate.log" | sed 's/^/      /'
    return 1
  fi
}

# ----------------------------------------------------------------------------
# Top-level test on the netlist
# ----------------------------------------------------------------------------
smoke() {
  local start=$SECONDS rc model=build/verif/td${dim}_netlist/Vtb
  [[ -f $netlist ]] || {
    echo "FAIL  top  smoke  $netlist is missing"
    return 1
  }
  # Every process of the build is capped, so that a build that outgrows the
  # machine fails instead of starving the jobs beside it.
  /usr/bin/time -v -o "$out/smoke.build.time" prlimit --as=12000000000 env NETLIST=$netlist BUILD_JOBS=3 bash dv/tb/build.sh "$dim" \
    >"$out/smoke.build.log" 2>&1 || {
    echo "FAIL  top  netlist testbench build ($out/smoke.build.log)"
    tail -n 5 "$out/smoke.build.log" | sed 's/^/      /'
    return 1
  }
  [[ -x $model ]] || {
    echo "FAIL  top  netlist testbench build left no $model"
    return 1
  }
  /usr/bin/time -v -o "$out/smoke.time" timeout 3600 "$model" +test=smoke +seed=1 +verilator+rand+reset+2 +verilator+seed+1 >"$out/smoke.log" 2>&1
  rc=$?
  if ((rc == 0)) && grep -q '^PASS' "$out/smoke.log"; then
    echo "ok    top  $(grep -m 1 '^PASS' "$out/smoke.log") on the netlist  [$((SECONDS - start)) s]"
    grep '^built' "$out/smoke.build.log" | sed 's/^/      /'
    echo "      build $(peak "$out/smoke.build.time") GB in its largest process, run peak $(peak "$out/smoke.time") GB"
  else
    echo "FAIL  top  smoke on the netlist exit $rc ($out/smoke.log)"
    grep -m 10 -iE 'error|fail' "$out/smoke.log" | sed 's/^/      /'
    return 1
  fi
}

# Each step needs the result of the one before, so the first failure ends the run.
for step in "${steps[@]}"; do
  "$step" || exit 1
done
