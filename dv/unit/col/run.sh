#!/usr/bin/env bash
# ============================================================================
# run.sh : build and run the mr_col and mr_tx testbench
# ============================================================================
# usage: dv/unit/col/run.sh [build-dir] [seed]
# Builds tb_col at TILE_DIM 2 and 4 under build-dir (default build/col-tb)
# and runs each from random initial state. Exits nonzero on any failure.
# VERILATOR_FLAGS adds build options, for example coverage, and
# STOP_AT_FIRST_FAILURE=1 skips the sizes after a failing one.

set -euo pipefail
root=$(cd "$(dirname "$0")/../../.." && pwd)
cd "$root"

out=${1:-build/col-tb}
seed=${2:-1}

sources=(
  -f rtl/mr_if.f
  rtl/mr_col_arb.sv
  rtl/mr_col_buf.sv
  rtl/mr_col_alloc.sv
  rtl/mr_col_out.sv
  rtl/mr_col_load.sv
  rtl/mr_col.sv
  rtl/mr_tx_metric.sv
  rtl/mr_tx.sv
  rtl/chk/mr_col_chk.sv
  rtl/chk/mr_tx_chk.sv
  dv/unit/col/tb_col.sv
)

status=0
for dim in 2 4; do
  ((status == 0)) || [[ -z ${STOP_AT_FIRST_FAILURE:-} ]] || break
  dir=$out/td$dim
  mkdir -p "$dir"
  # The model is large and the run is short, so it is compiled at -O0.
  verilator --binary --timing --assert --x-initial unique --x-assign unique ${VERILATOR_FLAGS:-} \
    --output-groups 0 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
    --timescale 1ns/1ps -j 2 +define+MR_TILE_DIM=$dim --top-module tb_col -Mdir "$dir" -o tb_col \
    "${sources[@]}" >"$dir/build.log" 2>&1 || {
    echo "FAIL  tb_col td$dim build ($dir/build.log)"
    tail -20 "$dir/build.log"
    status=1
    continue
  }
  if "$dir/tb_col" +verilator+rand+reset+2 +seed="$seed" \
    +verilator+coverage+file+"$dir/coverage.dat" >"$dir/run.log" 2>&1 \
    && grep -q '^PASS' "$dir/run.log"; then
    grep '^check\|^PASS' "$dir/run.log"
  else
    echo "FAIL  tb_col td$dim ($dir/run.log)"
    tail -20 "$dir/run.log"
    status=1
  fi
done
exit $status
