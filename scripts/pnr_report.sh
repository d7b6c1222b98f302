#!/usr/bin/env bash
# ============================================================================
# pnr_report.sh : routed results of every make pnr unit
# ============================================================================
# usage: [PNR_RESULTS=DIR[:DIR...]] scripts/pnr_report.sh [UNIT...]
#        scripts/pnr_report.sh --expand [UNIT...]

set -uo pipefail
cd "$(dirname "$0")/.."

# A unit's result is taken from the first directory that holds one, so
# results made in another copy of the repository can be judged here.
IFS=: read -r -a result_dirs <<<"${PNR_RESULTS:-build/pnr}"

# ----------------------------------------------------------------------------
# Units and sizes
# ----------------------------------------------------------------------------
# Units past 40,000 cells at full size are placed at TILE_DIM 2 when they
# shrink with it. mr_ibuf holds one port at every size, so its own units are
# placed one by one instead. mr_col is past 40,000 cells even at TILE_DIM 2,
# so it is placed by its own units, each at the size its cell count gives.
# mr_ibuf_room is laid out inside mr_ibuf_window_fit.
# mr_tile_switch is placed as one row buffer at full size and its crossbar
# at TILE_DIM 2.
reduced_dim=2
reduced_units=" mr_tile_slots mr_tile_xbar mr_csr "
ibuf_units=(mr_ibuf_dispatch mr_ibuf_free mr_ibuf_route mr_ibuf_store mr_ibuf_window_entry mr_ibuf_window_fit mr_ibuf_window_ctrl mr_ibuf_window_count mr_ibuf_window_send mr_ibuf_window_pick mr_ibuf_order)
switch_units=(mr_tile_rowbuf mr_tile_xbar)
col_units=(mr_col_alloc mr_col_load mr_col_buf mr_col_out)
all_units=(mr_vcsel mr_adapt mr_tx mr_rx mr_route mr_cong mr_ibuf mr_csr mr_tile_slots mr_col mr_tile_switch)

# one line per placed unit: name and flow variant
expand() {
  local unit part
  for unit in "$@"; do
    if [[ $unit == mr_ibuf ]]; then
      for part in "${ibuf_units[@]}"; do
        echo "$part base"
      done
    elif [[ $unit == mr_tile_switch ]]; then
      expand "${switch_units[@]}"
    elif [[ $unit == mr_col ]]; then
      expand "${col_units[@]}"
    elif [[ $reduced_units == *" $unit "* ]]; then
      echo "$unit td$reduced_dim"
    else
      echo "$unit base"
    fi
  done
}

if [[ ${1:-} == --expand ]]; then
  shift
  (($# > 0)) || set -- "${all_units[@]}"
  expand "$@"
  exit 0
fi

(($# > 0)) || set -- "${all_units[@]}"

# ----------------------------------------------------------------------------
# Table
# ----------------------------------------------------------------------------
format='%-5s %-17s %-5s %7s %9s %6s %8s %4s %9s %8s %9s %8s %7s %7s  %s\n'
printf "$format" "" unit size cells "area um2" util unrouted drc \
  "setup WC" "hold BC" "setup BC" "hold WC" time memory manifest

passed=0
failed=0
while read -r unit variant; do
  out=${result_dirs[0]}
  for dir in "${result_dirs[@]}"; do
    if [[ -f $dir/$unit.$variant.check.log ]]; then
      out=$dir
      break
    fi
  done
  check_log=$out/$unit.$variant.check.log
  manifest=$out/$unit.$variant.manifest
  reports=$out/reports/asap7/$unit/$variant
  logs=$out/logs/asap7/$unit/$variant
  size=full
  [[ $variant == base ]] || size=$variant

  problems=()
  cells="" area="" util="" unrouted="" drc="" setup="" hold="" setup_fast="" hold_slow="" time="" memory=""
  origin=-

  if [[ ! -f $check_log ]]; then
    problems+=("no result")
  else
    # sources, by content
    origin=layout
    [[ ! -f $out/$unit.$variant.recheck ]] || origin=rechecked
    if [[ ! -s $manifest ]]; then
      problems+=("no source manifest")
    elif grep -q -v -E '^[0-9a-f]{64}  [^/]' "$manifest" || grep -q '\.\./' "$manifest"; then
      problems+=("manifest has a line that is not a sum of a repository file")
    elif ! sums=$(sha256sum -c --strict "$manifest" 2>&1); then
      changed=$(sed -n 's/: FAILED.*//p' <<<"$sums" | paste -s -d ' ')
      problems+=("sources differ: ${changed:-sha256sum failed}")
    fi
    for unit_config in syn/pnr/$unit.mk syn/pnr/$unit.sdc syn/pnr/$unit.tcl; do
      if [[ -f $unit_config && -s $manifest ]] && ! grep -q "  $unit_config\$" "$manifest"; then
        problems+=("made without $unit_config")
      fi
    done
    grep -qx 'pnr section end' "$check_log" || problems+=("check report ends early")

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
    drc_count=$(grep -ho 'Number of violations = [0-9]*' "$logs/5_2_route.log" 2>/dev/null | tail -n 1 | tr -dc '0-9')
    if [[ -f $reports/5_route_drc.rpt && -n $drc_count ]]; then
      drc=$(grep -c 'violation type' "$reports/5_route_drc.rpt")
      ((drc_count > drc)) && drc=$drc_count
    fi

    time=$(cat "$out/$unit.$variant.time" 2>/dev/null)
    memory=$(grep -ho 'Peak memory: [0-9]*KB' "$logs"/*.log 2>/dev/null | tr -dc '0-9\n' | sort -n | tail -n 1)

    missing=()
    for name in cells area util unrouted drc setup hold setup_fast hold_slow; do
      [[ -n ${!name} ]] || missing+=("$name")
    done

    # verdict
    if ((${#missing[@]} > 0)); then
      problems+=("missing ${missing[*]}")
    fi
    [[ -z $unrouted || $unrouted -eq 0 ]] || problems+=("$unrouted unrouted nets")
    [[ -z $drc || $drc -eq 0 ]] || problems+=("$drc DRC violations")
    ((checks == 0)) || problems+=("$checks check_setup lines")
    for name in setup hold setup_fast hold_slow; do
      if [[ -n ${!name} ]] && awk -v slack="${!name}" 'BEGIN { exit !(slack < 0) }'; then
        problems+=("negative $name slack")
      fi
    done
  fi

  verdict=ok
  if ((${#problems[@]} > 0)); then
    verdict=FAIL
    failed=$((failed + 1))
  else
    passed=$((passed + 1))
  fi

  [[ -z $time ]] || time="$(((time + 30) / 60)) min"
  [[ -z $memory ]] || memory=$(awk -v k="$memory" 'BEGIN { printf "%.1f GB", k / 1048576 }')
  [[ -z $util ]] || util="$util %"
  printf "$format" "$verdict" "$unit" "$size" "${cells:--}" "${area:--}" "${util:--}" "${unrouted:--}" \
    "${drc:--}" "${setup:--}" "${hold:--}" "${setup_fast:--}" "${hold_slow:--}" "${time:--}" "${memory:--}" \
    "$origin"
  if ((${#problems[@]} > 0)); then
    joined=""
    for problem in "${problems[@]}"; do
      joined+="${joined:+, }$problem"
    done
    echo "      $joined"
  fi
done < <(expand "$@")

echo "pnr $passed passed, $failed failed"
((failed == 0))
