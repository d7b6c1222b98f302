#!/usr/bin/env bash
# ============================================================================
# run.sh : build if needed, then run one testbench test
# ============================================================================
# Usage: dv/tb/run.sh TILE_DIM TEST [SEED] [plusargs...]
set -euo pipefail

dim=${1:?usage: run.sh TILE_DIM TEST [SEED]}
test=${2:?usage: run.sh TILE_DIM TEST [SEED]}
seed=${3:-1}
shift $(( $# < 3 ? $# : 3 ))
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"

bash dv/tb/build.sh "$dim"
log=build/verif/td$dim/$test.s$seed.log

# A coverage build writes its counts beside the log, where make coverage
# reads them. Other builds ignore the file.
counts=build/verif/td$dim/$test.s$seed.dat
rm -f "$counts"
set +e
build/verif/td"$dim"/Vtb +test="$test" +seed="$seed" \
  +verilator+rand+reset+2 +verilator+seed+"$seed" \
  +verilator+coverage+file+"$counts" "$@" 2>&1 | tee "$log"
rc=${PIPESTATUS[0]}
set -e
exit "$rc"
