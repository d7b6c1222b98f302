#!/usr/bin/env bash
# ============================================================================
# run.sh : build and run the mr_ibuf unit testbench
# ============================================================================
# usage: dv/unit/ibuf/run.sh [BUILD_DIR] [plusargs...]
# TILE_DIM (default 2) and SEED (default 1) come from the environment.
# VERILATOR_FLAGS adds build options, for example coverage.

set -euo pipefail
cd "$(dirname "$0")/../../.."

build=${1:-build/ibuf-tb}
shift || true
dim=${TILE_DIM:-2}
seed=${SEED:-1}

mkdir -p "$build"
# The model is large and the run is short, so it is compiled at -O0.
verilator --binary --timing --assert -j 2 ${VERILATOR_FLAGS:-} \
  --output-groups 0 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
  --x-initial unique --x-assign unique \
  +define+MR_TILE_DIM="$dim" \
  --top-module tb_ibuf -Mdir "$build" -o sim \
  -f rtl/mr_if.f rtl/mr_age_arb.sv rtl/mr_ibuf*.sv rtl/chk/mr_ibuf_chk.sv rtl/chk/mr_ibuf_deny_chk.sv \
  rtl/chk/mr_ibuf_order_chk.sv rtl/chk/mr_ibuf_window_chk.sv \
  dv/unit/ibuf/tb_ibuf.sv \
  >"$build/build.log" 2>&1 || { tail -n 40 "$build/build.log"; echo "FAIL  build"; exit 1; }

set +e
"$build/sim" +verilator+rand+reset+2 +verilator+seed+"$seed" \
  +verilator+coverage+file+"$build/coverage.dat" "$@" 2>&1 | tee "$build/run.log"
rc=${PIPESTATUS[0]}
set -e
((rc == 0)) || { echo "FAIL  exit $rc"; exit 1; }
grep -v '^- ' "$build/run.log" | tail -n 1 | grep -q PASS || { echo "FAIL  no PASS line"; exit 1; }
