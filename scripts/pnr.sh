#!/usr/bin/env bash
# ============================================================================
# pnr.sh : unit placement and routing on ASAP7 at 425 MHz
# ============================================================================

set -uo pipefail
cd "$(dirname "$0")/.."

# Yosys abc can hang when TMPDIR is a long path.
export TMPDIR=/tmp

out=build/pnr
flow=(make -f "${FLOW_HOME:-}/Makefile" DESIGN_CONFIG=syn/pnr.mk)
mkdir -p "$out"
status=0
start_all=$SECONDS

units=$(scripts/pnr_report.sh --expand "$@")

# ----------------------------------------------------------------------------
# Tools
# ----------------------------------------------------------------------------
[[ -n ${FLOW_HOME:-} && -f $FLOW_HOME/Makefile ]] || {
  echo "FAIL  pnr  FLOW_HOME does not hold the OpenROAD flow"
  exit 1
}
for tool in yosys openroad klayout; do
  command -v "$tool" >/dev/null || {
    echo "FAIL  pnr  $tool is not on PATH"
    exit 1
  }
done

# ----------------------------------------------------------------------------
# Units
# ----------------------------------------------------------------------------
while read -r -u 3 unit variant; do
  size=()
  [[ $variant == base ]] || size=(PNR_TILE_DIM=${variant#td})

  log=$out/$unit.$variant.flow.log
  check_log=$out/$unit.$variant.check.log
  rm -f "$check_log" "$out/$unit.$variant.time"
  start=$SECONDS

  # flow
  "${flow[@]}" UNIT="$unit" "${size[@]}" clean_all >/dev/null 2>&1
  if ! "${flow[@]}" UNIT="$unit" "${size[@]}" finish >"$log" 2>&1; then
    echo "FAIL  $unit/$variant  flow stopped after $(((SECONDS - start) / 60)) min ($log)"
    grep -E -m 5 '\[ERROR|^Error|error:' "$log" | sed 's/^/      /'
    status=1
    continue
  fi
  echo $((SECONDS - start)) >"$out/$unit.$variant.time"

  # checks on the routed design
  if ! "${flow[@]}" UNIT="$unit" "${size[@]}" RUN_SCRIPT=syn/pnr_check.tcl RUN_LOG_NAME_STEM=pnr_check \
    run >"$check_log" 2>&1; then
    echo "FAIL  $unit/$variant  check stopped ($check_log)"
    status=1
    continue
  fi
  echo "ran   $unit/$variant  in $(((SECONDS - start) / 60)) min"
done 3<<<"$units"

echo "pnr took $(((SECONDS - start_all) / 60)) min"
exit $status
