#!/usr/bin/env bash
# ============================================================================
# build.sh : Verilator build of mr_top with the C++ testbench
# ============================================================================
# Usage: dv/tb/build.sh TILE_DIM
# The binary is build/verif/td<TILE_DIM>/Vtb. A build newer than every RTL and
# testbench source is reused. Peak memory and time go to build.time.
set -euo pipefail

dim=${1:?usage: build.sh TILE_DIM}
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"

out=build/verif/td$dim
mkdir -p "$out"

# one build at a time per size
exec 9>"build/verif/td$dim.lock"
flock 9

sources=(
  dv/tb/tb_util.cpp
  dv/tb/model.cpp
  dv/tb/scoreboard.cpp
  dv/tb/neighbor.cpp
  dv/tb/axi.cpp
  dv/tb/harness.cpp
  dv/tb/dut_vl.cpp
  dv/tb/test_lib.cpp
  dv/tb/test_route.cpp
  dv/tb/test_corner.cpp
  dv/tb/test_link.cpp
  dv/tb/test_perf.cpp
  dv/tb/test_adapt.cpp
  dv/tb/tests.cpp
  dv/tb/main.cpp
)

if [[ -x $out/Vtb ]]; then
  newer=$(find rtl dv/tb sw/include -newer "$out/Vtb" \( -name '*.sv' -o -name '*.svh' -o -name '*.f' \
    -o -name '*.vlt' -o -name '*.cpp' -o -name '*.h' -o -name build.sh \) -print -quit)
  if [[ -z $newer ]]; then
    exit 0
  fi
fi

# Verilated flat, the full-size top needs more than 24 GB. The tile is
# verilated once as a hierarchical block instead, at every size.
if ((dim == 8)); then
  jobs=4
else
  jobs=2
fi

start=$(date +%s)
if ! /usr/bin/time -v -o "$out/build.time" \
  verilator --cc --exe --build -j "$jobs" --assert \
  --x-initial unique --x-assign unique -O2 -Wno-fatal \
  --hierarchical \
  +define+MR_TILE_DIM="$dim" \
  rtl/lint_waivers.vlt dv/tb/hier.vlt -f rtl/mr_rtl.f -f rtl/mr_chk.f \
  --top-module mr_top \
  -CFLAGS "-std=c++17 -DMR_TILE_DIM=$dim -I$root/dv/tb -I$root/sw/include" \
  "${sources[@]}" \
  -o Vtb --Mdir "$out" >"$out/build.log" 2>&1; then
  tail -n 40 "$out/build.log"
  echo "FAIL  build of td$dim, see $out/build.log"
  exit 1
fi
peak=$(awk -F': ' '/Maximum resident set size/ { printf "%.1f", $2 / 1048576 }' "$out/build.time")
echo "built $out/Vtb in $(($(date +%s) - start)) s, largest process ${peak} GB"
