#!/usr/bin/env bash
# ============================================================================
# synth.sh : unit synthesis on ASAP7 and slow-corner timing at 425 MHz
# ============================================================================
# usage: scripts/synth.sh [UNIT...]

set -uo pipefail
cd "$(dirname "$0")/.."

# Yosys abc can hang when TMPDIR is a long path.
export TMPDIR=/tmp

out=build/syn
flow=(make -f "${FLOW_HOME:-}/Makefile" DESIGN_CONFIG=syn/synth.mk)
units=("$@")
((${#units[@]} > 0)) || units=(mr_rx mr_route mr_adapt mr_vcsel mr_ibuf mr_tile_slot mr_tile_slots mr_tile_switch mr_col mr_tx mr_csr mr_cong)
mkdir -p "$out/models"
status=0
start_all=$SECONDS

# instances in the core, a tile being one mr_tile_slots with 8 x 8 x 8 slots
# and one mr_tile_switch
declare -A count=([mr_csr]=1 [mr_cong]=1 [mr_tile_slot]=32768)

# units timed with a black box, from the model that its own run writes
declare -A boxes=([mr_tile_slots]=mr_tile_slot)

# A black box is synthesized ahead of the unit that holds it, in the same
# call, so that its model is never older than its RTL.
ordered=()
for unit in "${units[@]}"; do
  box=${boxes[$unit]:-}
  if [[ -n $box && " ${ordered[*]} " != *" $box "* ]]; then
    ordered+=("$box")
  fi
  [[ " ${ordered[*]} " == *" $unit "* ]] || ordered+=("$unit")
done
units=("${ordered[@]}")
models=" ${boxes[*]} "

# ----------------------------------------------------------------------------
# Tools
# ----------------------------------------------------------------------------
[[ -n ${FLOW_HOME:-} && -f $FLOW_HOME/Makefile ]] || {
  echo "FAIL  synth  FLOW_HOME does not hold the OpenROAD flow"
  exit 1
}
for tool in yosys openroad sta verilator; do
  command -v "$tool" >/dev/null || {
    echo "FAIL  synth  $tool is not on PATH"
    exit 1
  }
done

# ----------------------------------------------------------------------------
# RAM wrapper on macros
# ----------------------------------------------------------------------------
if verilator --binary --timing -j 2 -Wall +define+MR_RAM_MACROS --top-module tb_ram_macros \
  -Mdir "$out/ram" -o sim rtl/mem/mr_ram_1r1w.sv syn/models/*.sv \
  syn/tb_ram_case.sv syn/tb_ram_macros.sv >"$out/ram.build.log" 2>&1 &&
  "$out/ram/sim" >"$out/ram.log" 2>&1 &&
  grep -q '^PASS' "$out/ram.log"; then
  echo "ok    synth  $(grep '^PASS' "$out/ram.log" | sed 's/^PASS  //')"
else
  echo "FAIL  synth  RAM wrapper on macros ($out/ram.build.log, $out/ram.log)"
  status=1
fi

# ----------------------------------------------------------------------------
# Units
# ----------------------------------------------------------------------------
libs=$("${flow[@]}" UNIT=mr_csr print-WC_LIB_FILES 2>/dev/null | sed -n 's/^WC_LIB_FILES: //p')
[[ -n $libs ]] || {
  echo "FAIL  synth  no slow-corner Liberty files from the flow"
  exit 1
}

printf '%-5s %-15s %8s %11s %7s %6s %9s  %s\n' "" unit cells "area um2" flops macros "slack ps" "critical path"
total_area=0
total_macros=0
left_out=()

for unit in "${units[@]}"; do
  log=$out/$unit.flow.log
  sta_log=$out/$unit.sta.log
  stat=$out/reports/asap7/$unit/base/synth_stat.txt
  netlist=$out/results/asap7/$unit/base/1_2_yosys.v
  model=$out/models/$unit.lib
  box=${boxes[$unit]:-}
  box_lib=$PWD/$out/models/$box.lib
  start=$SECONDS

  # The OpenDB step of the flow needs a LEF for every cell, so a unit with a
  # black box stops at the Yosys netlist.
  target=synth
  unit_libs=$libs
  flow_args=()
  if [[ -n $box ]]; then
    if [[ ! -f $box_lib ]]; then
      echo "FAIL  $unit  no timing model of $box"
      status=1
      left_out+=("$unit")
      continue
    fi
    target=$PWD/$netlist
    unit_libs="$libs $box_lib"
    flow_args=(BLACKBOX_LIBS="$box_lib")
  fi

  # synthesis
  rm -f "$model" "${model%.lib}.v"
  "${flow[@]}" UNIT="$unit" clean_synth >/dev/null 2>&1
  if ! "${flow[@]}" UNIT="$unit" "${flow_args[@]}" "$target" >"$log" 2>&1; then
    echo "FAIL  $unit  synthesis ($log)"
    grep -E -m 5 'ERROR|Error|error:' "$log" | sed 's/^/      /'
    status=1
    left_out+=("$unit")
    continue
  fi

  # timing, and the model of a black box
  sta_model=""
  [[ $models != *" $unit "* ]] || sta_model=$model
  STA_LIBS=$unit_libs STA_NETLIST=$netlist STA_SDC=syn/mr_unit.sdc STA_MODEL=$sta_model UNIT=$unit \
    sta -no_splash -exit syn/sta.tcl 2>&1 | grep -v 'Warning 1212' >"$sta_log"
  if [[ -n $sta_model ]]; then
    yosys -q -p "read_liberty -lib $model; write_verilog -noattr -blackboxes ${model%.lib}.v" >>"$sta_log" 2>&1 ||
      rm -f "$model"
  fi
  time=$((SECONDS - start))

  # figures
  cells=$(awk '$NF == "cells" && NF == 3 { print $1 }' "$stat" | tail -n 1)
  area=$(sed -n "s/^ *Chip area for module '.*': *//p" "$stat" | tail -n 1)
  flops=$(awk '$3 ~ /^(DFF|DHL|DLL)/ { n += $1 } END { print n + 0 }' "$stat")
  macros=$(awk '$3 ~ /^fake/ { n += $1 } END { print n + 0 }' "$stat")
  slack=$(sed -n 's/^sta setup_slack //p' "$sta_log")
  hold=$(sed -n 's/^sta hold_slack //p' "$sta_log")
  from=$(sed -n 's/^sta start //p' "$sta_log")
  to=$(sed -n 's/^sta end //p' "$sta_log")
  checks=$(sed -n '/^sta section checks$/,/^sta section end$/p' "$sta_log" | sed '1d;$d' | grep -c .)
  missing=()
  for field in cells area slack hold from to; do
    [[ -n ${!field} ]] || missing+=("$field")
  done
  grep -qx 'sta section end' "$sta_log" || missing+=("report end")
  [[ -z $sta_model || -s ${sta_model%.lib}.v ]] || missing+=("model")

  # Black boxes have a row of their own, so they leave the unit's figures.
  extra=""
  if [[ -n $box ]]; then
    # stat rounds the area of a cell type to three digits, so the area of
    # the model is taken
    boxed=$(awk -v cell="$box" '$3 == cell { print $1 }' "$stat")
    box_area=$(sed -n 's/^ *area : \([0-9.]*\).*/\1/p' "$box_lib" | head -n 1)
    if [[ -n $boxed && -n $box_area && -n $cells && -n $area ]]; then
      cells=$((cells - boxed))
      area=$(awk -v a="$area" -v n="$boxed" -v b="$box_area" 'BEGIN { printf "%.3f", a - n * b }')
      extra="  [$boxed $box left out]"
    else
      missing+=("$box count")
    fi
  fi

  # verdict
  verdict=ok
  note=""
  if ((${#missing[@]} > 0)); then
    verdict=FAIL
    note="  (missing ${missing[*]}, $stat, $sta_log)"
  elif ((checks > 0)); then
    verdict=FAIL
    note="  ($checks check_setup lines, $sta_log)"
  elif awk -v s="$slack" -v h="$hold" 'BEGIN { exit !(s < 0 || h < 0) }'; then
    verdict=FAIL
    note="  (setup $slack ps, hold $hold ps, $sta_log)"
  fi
  [[ $verdict == ok ]] || status=1
  printf '%-5s %-15s %8s %11.1f %7s %6s %9s  %s -> %s  [%d s]%s%s\n' \
    "$verdict" "$unit" "$cells" "${area:-0}" "$flops" "$macros" "${slack:-?}" "${from:-?}" "${to:-?}" "$time" "$extra" "$note"

  instances=${count[$unit]:-64}
  total_area=$(awk -v t="$total_area" -v n="$instances" -v a="${area:-0}" 'BEGIN { printf "%.1f", t + n * a }')
  total_macros=$((total_macros + instances * macros))
done

# ----------------------------------------------------------------------------
# Core estimate
# ----------------------------------------------------------------------------
echo "core estimate: $(awk -v a="$total_area" 'BEGIN { printf "%.3f", a / 1e6 }') mm2 of cells and macros, $total_macros macros, for the units above times their instance counts"
((${#left_out[@]} == 0)) || echo "core estimate leaves out ${left_out[*]}"
echo "synth took $(((SECONDS - start_all) / 60)) min"
exit $status
