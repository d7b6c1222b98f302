#!/usr/bin/env bash
# Builds and runs the intake and route pipeline unit test.
# VERILATOR_FLAGS adds build options, for example coverage.
set -euo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
build=${BUILD_DIR:-$root/build/rx/unit}
seed=${SEED:-1}

mkdir -p "$build"
cd "$root"
# The model is large and the run is short, so it is compiled at -O0.
verilator --binary --timing --assert --x-initial unique --x-assign unique \
  -j 2 -Wno-fatal +define+MR_TILE_DIM=2 ${VERILATOR_FLAGS:-} \
  --output-groups 0 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
  --Mdir "$build" --top-module tb_rx -o tb_rx \
  -f rtl/mr_if.f \
  rtl/mr_rx_credit.sv rtl/mr_rx_event.sv rtl/mr_rx.sv \
  rtl/mr_route.sv rtl/mr_adapt.sv rtl/mr_vcsel.sv \
  rtl/chk/mr_rx_chk.sv rtl/chk/mr_route_chk.sv rtl/chk/mr_vcsel_chk.sv \
  dv/unit/rx/tb_rx.sv

"$build/tb_rx" +verilator+rand+reset+2 +verilator+seed+"$seed" +seed="$seed" \
  +verilator+coverage+file+"$build/coverage.dat"

# output level table of mr_vcsel
verilator --binary --timing --assert --x-initial unique --x-assign unique \
  -j 2 -Wno-fatal +define+MR_TILE_DIM=2 ${VERILATOR_FLAGS:-} \
  --output-groups 0 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
  --Mdir "$build/vcsel" --top-module tb_vcsel -o tb_vcsel \
  -f rtl/mr_if.f rtl/mr_vcsel.sv rtl/chk/mr_vcsel_chk.sv dv/unit/rx/tb_vcsel.sv

"$build/vcsel/tb_vcsel" +verilator+rand+reset+2 +verilator+seed+"$seed" \
  +verilator+coverage+file+"$build/vcsel/coverage.dat"
