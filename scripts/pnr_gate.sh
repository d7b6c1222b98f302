#!/usr/bin/env bash
# ============================================================================
# pnr_gate.sh : routed netlist from X through reset in Icarus
# ============================================================================

set -uo pipefail
cd "$(dirname "$0")/.."

unit=${1:-mr_tx}
netlist=build/pnr/results/asap7/$unit/base/6_final.v
testbench=syn/tb_pnr_${unit#mr_}.sv
out=build/pnr/gate_$unit
models=${FLOW_HOME:-}/platforms/asap7/verilog/stdcell

# ----------------------------------------------------------------------------
# Inputs
# ----------------------------------------------------------------------------
for file in "$netlist" "$testbench" "$models/empty.v"; do
  [[ -f $file ]] || {
    echo "FAIL  gate  $unit  $file is missing"
    exit 1
  }
done
command -v iverilog >/dev/null || {
  echo "FAIL  gate  $unit  iverilog is not on PATH"
  exit 1
}
mkdir -p "$out"

# ----------------------------------------------------------------------------
# Build and run
# ----------------------------------------------------------------------------
# The sequential cell models carry ifnone edge paths that Icarus does not
# support. Those lines are dropped from the log, and any other warning about
# a port fails the run because it means a width or name no longer matches.
iverilog -g2012 -o "$out/sim" -s "tb_pnr_${unit#mr_}" "$testbench" "$netlist" \
  "$models"/*RVT*.v "$models/empty.v" 2>&1 | grep -v 'ifnone with an edge-sensitive path' >"$out/build.log"
if [[ ${PIPESTATUS[0]} -ne 0 || ! -x $out/sim ]]; then
  echo "FAIL  gate  $unit  build ($out/build.log)"
  head -n 5 "$out/build.log" | sed 's/^/      /'
  exit 1
fi
if grep -qi 'port' "$out/build.log"; then
  echo "FAIL  gate  $unit  port mismatch ($out/build.log)"
  grep -i -m 5 'port' "$out/build.log" | sed 's/^/      /'
  exit 1
fi

start=$SECONDS
timeout 600 vvp -n "$out/sim" >"$out/sim.log" 2>&1
rc=$?
if ((rc == 0)) && grep -q '^PASS' "$out/sim.log" && ! grep -q '^ERROR' "$out/sim.log"; then
  echo "ok    gate  $(grep '^PASS' "$out/sim.log" | sed 's/^PASS  //')  [$((SECONDS - start)) s]"
else
  echo "FAIL  gate  $unit  exit $rc ($out/sim.log)"
  grep -m 10 -E '^(ERROR|FAIL)' "$out/sim.log" | sed 's/^/      /'
  exit 1
fi
