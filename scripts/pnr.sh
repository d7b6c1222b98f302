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

# Units past 40,000 cells at full size are placed at TILE_DIM 2 when they
# shrink with it. mr_ibuf holds one port at every size, so its own units are
# placed one by one instead.
reduced_dim=2
reduced_units=" mr_tile_slots mr_tile_switch mr_col mr_csr "
ibuf_units=(mr_ibuf_room mr_ibuf_dispatch mr_ibuf_free mr_ibuf_route mr_ibuf_store mr_ibuf_window)

requested=("$@")
((${#requested[@]} > 0)) ||
  requested=(mr_vcsel mr_adapt mr_tx mr_rx mr_route mr_cong mr_ibuf mr_csr mr_tile_slots mr_col mr_tile_switch)
units=()
for unit in "${requested[@]}"; do
  if [[ $unit == mr_ibuf ]]; then
    units+=("${ibuf_units[@]}")
  else
    units+=("$unit")
  fi
done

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
printf '%-5s %-16s %9s %4s %9s %9s %7s %10s %6s %7s %8s\n' \
  "" unit unrouted drc "setup WC" "hold BC" cells "area um2" "util" "time" "memory"

for unit in "${units[@]}"; do
  # size
  variant=base
  label=$unit
  size=()
  if [[ $reduced_units == *" $unit "* ]]; then
    variant=td$reduced_dim
    label=$unit/$variant
    size=(PNR_TILE_DIM=$reduced_dim)
  fi

  log=$out/$unit.$variant.flow.log
  check_log=$out/$unit.$variant.check.log
  reports=$out/reports/asap7/$unit/$variant
  logs=$out/logs/asap7/$unit/$variant
  start=$SECONDS

  # flow
  "${flow[@]}" UNIT="$unit" "${size[@]}" clean_all >/dev/null 2>&1
  if ! "${flow[@]}" UNIT="$unit" "${size[@]}" finish >"$log" 2>&1; then
    echo "FAIL  $label  flow stopped after $(((SECONDS - start) / 60)) min ($log)"
    grep -E -m 5 '\[ERROR|^Error|error:' "$log" | sed 's/^/      /'
    status=1
    continue
  fi
  time=$((SECONDS - start))
  memory=$(grep -ho 'Peak memory: [0-9]*KB' "$logs"/*.log | tr -dc '0-9\n' | sort -n | tail -n 1)

  # checks on the routed design
  "${flow[@]}" UNIT="$unit" "${size[@]}" RUN_SCRIPT=syn/pnr_check.tcl RUN_LOG_NAME_STEM=pnr_check run >"$check_log" 2>&1

  # figures
  field() { sed -n "s/^pnr $1 //p" "$check_log" | tail -n 1; }
  unrouted=$(field unrouted)
  cells=$(field cells)
  area=$(field area)
  util=$(field utilization)
  setup=$(field 'setup_slack WC')
  hold=$(field 'hold_slack BC')
  setup_fast=$(field 'setup_slack BC')
  hold_slow=$(field 'hold_slack WC')
  checks=$(sed -n '/^pnr section checks$/,/^pnr section end$/p' "$check_log" | sed '1d;$d' | grep -c .)
  # The router's last count backs up its report, which is empty when clean.
  drc=""
  drc_count=$(grep -ho 'Number of violations = [0-9]*' "$logs/5_2_route.log" 2>/dev/null | tail -n 1 | tr -dc '0-9')
  if [[ -f $reports/5_route_drc.rpt && -n $drc_count ]]; then
    drc=$(grep -c 'violation type' "$reports/5_route_drc.rpt")
    ((drc_count > drc)) && drc=$drc_count
  fi
  missing=()
  for name in unrouted cells area util setup hold setup_fast hold_slow drc memory; do
    [[ -n ${!name} ]] || missing+=("$name")
  done
  grep -qx 'pnr section end' "$check_log" || missing+=("report end")

  # verdict
  verdict=ok
  note=""
  if ((${#missing[@]} > 0)); then
    verdict=FAIL
    note="  (missing ${missing[*]}, $check_log)"
  elif ((unrouted > 0 || drc > 0)); then
    verdict=FAIL
    note="  ($unrouted unrouted nets, $drc DRC violations, $check_log)"
  elif ((checks > 0)); then
    verdict=FAIL
    note="  ($checks check_setup lines, $check_log)"
  elif awk -v a="$setup" -v b="$hold" -v c="$setup_fast" -v d="$hold_slow" \
    'BEGIN { exit !(a < 0 || b < 0 || c < 0 || d < 0) }'; then
    verdict=FAIL
    note="  (setup $setup / $setup_fast ps, hold $hold_slow / $hold ps at WC / BC, $check_log)"
  fi
  [[ $verdict == ok ]] || status=1
  printf '%-5s %-16s %9s %4s %9s %9s %7s %10s %5s%% %4d min %5.1f GB%s\n' \
    "$verdict" "$label" "${unrouted:-?}" "${drc:-?}" "${setup:-?}" "${hold:-?}" "${cells:-?}" \
    "${area:-?}" "${util:-?}" $(((time + 30) / 60)) "$(awk -v k="${memory:-0}" 'BEGIN { print k / 1048576 }')" "$note"
  if [[ $verdict == FAIL && -n $setup ]]; then
    for section in setup_path hold_path; do
      ends=$(sed -n "/^pnr section $section\$/,/^pnr section /p" "$check_log" |
        sed -n 's/^Startpoint: \([^ ]*\).*/\1/p; s/^Endpoint: \([^ ]*\).*/\1/p' | paste -sd ' ')
      echo "      $section ${ends/ / -> }"
    done
  fi
done

echo "pnr took $(((SECONDS - start_all) / 60)) min"
exit $status
