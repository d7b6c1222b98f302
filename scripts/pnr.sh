#!/usr/bin/env bash
# ============================================================================
# pnr.sh : unit placement and routing on ASAP7 at 425 MHz
# ============================================================================
# usage: scripts/pnr.sh [UNIT...]
#        scripts/pnr.sh --manifest [UNIT...]
#        scripts/pnr.sh --recheck [UNIT...]
#        scripts/pnr.sh --sinks [UNIT...]

set -uo pipefail
cd "$(dirname "$0")/.."

# Yosys abc can hang when TMPDIR is a long path.
export TMPDIR=/tmp

out=build/pnr
root=$(pwd -P)
mkdir -p "$out"
status=0
start_all=$SECONDS

mode=layout
if [[ ${1:-} == --manifest || ${1:-} == --recheck || ${1:-} == --sinks ]]; then
  mode=${1#--}
  shift
fi

units=$(scripts/pnr_report.sh --expand "$@")

# ----------------------------------------------------------------------------
# Tools
# ----------------------------------------------------------------------------
[[ -n ${FLOW_HOME:-} && -f $FLOW_HOME/Makefile ]] || {
  echo "FAIL  pnr  FLOW_HOME does not hold the OpenROAD flow"
  exit 1
}
for tool in yosys openroad klayout slang sha256sum; do
  command -v "$tool" >/dev/null || {
    echo "FAIL  pnr  $tool is not on PATH"
    exit 1
  }
done

# ----------------------------------------------------------------------------
# Flow config of a unit
# ----------------------------------------------------------------------------
# Settings for a single unit go in syn/pnr/UNIT.mk, which includes syn/pnr.mk,
# a boundary of its own in syn/pnr/UNIT.sdc, which sources syn/mr_unit.sdc,
# and flow hooks in syn/pnr/UNIT.tcl. syn/pnr.mk is in the manifest of every
# unit, so a change there voids every result.
config() {
  local unit=$1
  if [[ -f syn/pnr/$unit.mk ]]; then
    echo "syn/pnr/$unit.mk"
  else
    echo syn/pnr.mk
  fi
}

# ----------------------------------------------------------------------------
# Source manifest
# ----------------------------------------------------------------------------
# sha256 sums of every repository file that the synthesis of one unit reads,
# by path from the repository root. slang elaborates the unit with the
# defines and file list of the flow and keeps only the files its hierarchy
# uses.
file_lists() {
  local entry
  echo "$1"
  for entry in $(sed -e 's://.*::' "$1" | grep -o '[^[:space:]]*\.f'); do
    file_lists "$entry"
  done
}

manifest() {
  local unit=$1 variant=$2 size=() vars defines files deps
  [[ $variant == base ]] || size=(PNR_TILE_DIM=${variant#td})

  vars=$(make -s --no-print-directory -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$(config "$unit")" UNIT="$unit" "${size[@]}" \
    print-VERILOG_DEFINES print-VERILOG_FILES) || return 1
  defines=$(sed -n 's/^VERILOG_DEFINES: //p' <<<"$vars")
  files=$(sed -n 's/^VERILOG_FILES: //p' <<<"$vars")
  [[ -n $files ]] || return 1

  deps=$(mktemp)
  # shellcheck disable=SC2086
  if ! slang -q --top "$unit" $defines $files --allow-toplevel-iface-ports \
    --Mall "$deps" --depfile-trim >/dev/null; then
    rm -f "$deps"
    return 1
  fi

  {
    cat "$deps"
    file_lists rtl/mr_rtl.f
    ls syn/models/*.sv
    echo syn/config.mk syn/pnr.mk syn/mr_unit.sdc syn/pnr_check.tcl | tr ' ' '\n'
    [[ ! -f syn/pnr/$unit.mk ]] || echo "syn/pnr/$unit.mk"
    [[ ! -f syn/pnr/$unit.sdc ]] || echo "syn/pnr/$unit.sdc"
    [[ ! -f syn/pnr/$unit.tcl ]] || echo "syn/pnr/$unit.tcl"
  } | sed "s:^$root/::" | sort -u >"$deps.list"
  rm -f "$deps"

  # every file inside this repository
  if grep -q -e '^/' -e '\.\./' "$deps.list"; then
    rm -f "$deps.list"
    return 1
  fi
  xargs sha256sum -- <"$deps.list"
  local rc=$?
  rm -f "$deps.list"
  return $rc
}

# ----------------------------------------------------------------------------
# Manifest of a finished result
# ----------------------------------------------------------------------------
# Only for results made in this copy from the files now on disk, so a file
# changed after the unit's first flow log refuses the manifest.
if [[ $mode == manifest ]]; then
  while read -r -u 3 unit variant; do
    check_log=$out/$unit.$variant.check.log
    first_log=$(ls -tr "$out/logs/asap7/$unit/$variant"/*.log 2>/dev/null | head -n 1)
    if [[ ! -f $check_log || -z $first_log ]]; then
      echo "FAIL  $unit/$variant  no result to record"
      status=1
      continue
    fi
    if ! manifest "$unit" "$variant" >"$out/$unit.$variant.manifest.new"; then
      echo "FAIL  $unit/$variant  sources could not be listed"
      rm -f "$out/$unit.$variant.manifest.new"
      status=1
      continue
    fi
    newer=$(find $(awk '{ print $2 }' "$out/$unit.$variant.manifest.new") -newer "$first_log" | head -n 1)
    if [[ -n $newer ]]; then
      echo "FAIL  $unit/$variant  $newer changed after the run started"
      rm -f "$out/$unit.$variant.manifest.new"
      status=1
      continue
    fi
    rm -f "$out/$unit.$variant.recheck" "$out/$unit.$variant.manifest.before-recheck"
    mv "$out/$unit.$variant.manifest.new" "$out/$unit.$variant.manifest"
    echo "ok    $unit/$variant  manifest of $(wc -l <"$out/$unit.$variant.manifest") files"
  done 3<<<"$units"
  exit $status
fi

# ----------------------------------------------------------------------------
# Recheck of a result after a source change
# ----------------------------------------------------------------------------
# The layout steps read only the netlist and SDC of synthesis and the flow
# settings. When nothing but RTL sources, file lists and macro models have
# changed, and synthesis of the current sources gives the same files byte for
# byte, the result stands for the current sources too.
synthesis_files=(1_2_yosys.v 1_2_yosys.sdc 1_synth.odb 1_synth.sdc)

# newest of the last COUNT commits that holds every file of a manifest
declare -A blob_sum
revision() {
  local list=$1 count=$2 rev blob path
  for rev in $(git rev-list --max-count="$count" HEAD); do
    # shellcheck disable=SC2046
    while read -r _ _ blob path; do
      [[ -n ${blob_sum[$blob]:-} ]] || blob_sum[$blob]=$(git cat-file blob "$blob" | sha256sum | cut -d ' ' -f 1)
      echo "${blob_sum[$blob]}  $path"
    done < <(git ls-tree -r "$rev" -- $(awk '{ print $2 }' "$list")) >"$list.tree"
    if cmp -s <(sort -k 2,2 "$list.tree") <(sort -k 2,2 "$list"); then
      git rev-parse --short "$rev"
      break
    fi
  done
  rm -f "$list.tree"
}

if [[ $mode == recheck ]]; then
  scratch=""
  trap 'rm -rf "$scratch"' EXIT
  export LC_ALL=C

  while read -r -u 3 unit variant; do
    size=()
    [[ $variant == base ]] || size=(PNR_TILE_DIM=${variant#td})
    recorded=$out/$unit.$variant.manifest
    results=$out/results/asap7/$unit/$variant
    if [[ ! -s $recorded || ! -f $out/$unit.$variant.check.log ]]; then
      echo "FAIL  $unit/$variant  no result to recheck"
      status=1
      continue
    fi
    if ! manifest "$unit" "$variant" >"$recorded.new"; then
      echo "FAIL  $unit/$variant  sources could not be listed"
      rm -f "$recorded.new"
      status=1
      continue
    fi

    # files changed, gone or new
    changed=$(join -j 2 -a 1 -a 2 -e none -o 0,1.1,2.1 <(sort -k 2,2 "$recorded") <(sort -k 2,2 "$recorded.new") |
      awk '$2 != $3 { print $1 }')
    if [[ -z $changed ]]; then
      echo "ok    $unit/$variant  sources unchanged"
      rm -f "$recorded.new"
      continue
    fi
    echo "      $unit/$variant  changed $(paste -s -d ' ' <<<"$changed")"
    settings=$(grep -v -E '^(rtl|syn/models)/' <<<"$changed")
    if [[ -n $settings ]]; then
      echo "FAIL  $unit/$variant  flow settings changed ($(paste -s -d ' ' <<<"$settings")), lay the unit out again"
      rm -f "$recorded.new"
      status=1
      continue
    fi

    # synthesis alone, apart from the result
    scratch=$(mktemp -d "$root/$out/recheck.XXXXXX")
    if ! make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$(config "$unit")" UNIT="$unit" "${size[@]}" \
      WORK_HOME="$scratch" synth >"$out/$unit.$variant.recheck.log" 2>&1; then
      echo "FAIL  $unit/$variant  synthesis stopped ($out/$unit.$variant.recheck.log)"
      status=1
    elif ! (cd "$results" && sha256sum "${synthesis_files[@]}") >"$scratch/sums" 2>/dev/null; then
      echo "FAIL  $unit/$variant  result has no synthesis files"
      status=1
    elif ! sums=$(cd "$scratch/results/asap7/$unit/$variant" && sha256sum -c "$scratch/sums" 2>&1); then
      echo "FAIL  $unit/$variant  $(sed -n 's/: FAILED.*//p' <<<"$sums" | paste -s -d ' ') differ, lay the unit out again"
      status=1
    elif ! sha256sum -c --quiet --strict "$recorded.new" >/dev/null 2>&1; then
      echo "FAIL  $unit/$variant  sources changed during the recheck"
      status=1
    else
      old=$(revision "$recorded" 200)
      new=$(revision "$recorded.new" 1)
      {
        echo "old revision  ${old:-unknown}"
        echo "new revision  ${new:-$(git rev-parse --short HEAD) with changes not committed}"
        sed 's/^/changed       /' <<<"$changed"
        cat "$scratch/sums"
      } >"$out/$unit.$variant.recheck"
      mv "$recorded" "$recorded.before-recheck"
      mv "$recorded.new" "$recorded"
      echo "ok    $unit/$variant  synthesis identical, manifest of $(wc -l <"$recorded") files"
    fi
    rm -rf "$scratch" "$recorded.new"
  done 3<<<"$units"
  exit $status
fi

# ----------------------------------------------------------------------------
# Clock sinks of a result
# ----------------------------------------------------------------------------
if [[ $mode == sinks ]]; then
  while read -r -u 3 unit variant; do
    size=()
    [[ $variant == base ]] || size=(PNR_TILE_DIM=${variant#td})
    sinks_log=$out/$unit.$variant.sinks.log
    if [[ ! -f $out/$unit.$variant.check.log ]]; then
      echo "FAIL  $unit/$variant  no result to read"
      status=1
      continue
    fi
    if ! make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$(config "$unit")" UNIT="$unit" "${size[@]}" \
      RUN_SCRIPT=syn/pnr_sinks.tcl RUN_LOG_NAME_STEM=pnr_sinks run >"$sinks_log" 2>&1 ||
      [[ $(grep -c '^pnr sinks ' "$sinks_log") -ne 2 ]]; then
      echo "FAIL  $unit/$variant  clock sinks not read ($sinks_log)"
      status=1
      continue
    fi
    awk -v name="$unit/$variant" '$1 == "pnr" && $2 == "sinks" {
      printf "sinks %-24s %s earliest %7.1f ps  latest %7.1f ps\n", name, $3, $4, $5 }' "$sinks_log"
  done 3<<<"$units"
  exit $status
fi

# ----------------------------------------------------------------------------
# Units
# ----------------------------------------------------------------------------
while read -r -u 3 unit variant; do
  size=()
  [[ $variant == base ]] || size=(PNR_TILE_DIM=${variant#td})
  flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$(config "$unit")" UNIT="$unit" "${size[@]}")

  log=$out/$unit.$variant.flow.log
  check_log=$out/$unit.$variant.check.log
  sources=$out/$unit.$variant.manifest.new
  rm -f "$check_log" "$out/$unit.$variant".{manifest,time,recheck,recheck.log,manifest.before-recheck}
  start=$SECONDS

  # sources at the start
  if ! manifest "$unit" "$variant" >"$sources"; then
    echo "FAIL  $unit/$variant  sources could not be listed"
    status=1
    continue
  fi

  # flow
  "${flow[@]}" clean_all >/dev/null 2>&1
  if ! "${flow[@]}" finish >"$log" 2>&1; then
    echo "FAIL  $unit/$variant  flow stopped after $(((SECONDS - start) / 60)) min ($log)"
    grep -E -m 5 '\[ERROR|^Error|error:' "$log" | sed 's/^/      /'
    status=1
    continue
  fi
  echo $((SECONDS - start)) >"$out/$unit.$variant.time"

  # checks on the routed design
  if ! "${flow[@]}" RUN_SCRIPT=syn/pnr_check.tcl RUN_LOG_NAME_STEM=pnr_check run >"$check_log" 2>&1; then
    echo "FAIL  $unit/$variant  check stopped ($check_log)"
    status=1
    continue
  fi

  # sources unchanged through the run
  if ! sha256sum -c --quiet --strict "$sources" >/dev/null 2>&1; then
    echo "FAIL  $unit/$variant  sources changed during the run"
    status=1
    continue
  fi
  mv "$sources" "$out/$unit.$variant.manifest"
  echo "ran   $unit/$variant  in $(((SECONDS - start) / 60)) min"
done 3<<<"$units"

echo "pnr took $(((SECONDS - start_all) / 60)) min"
exit $status
