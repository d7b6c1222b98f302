#!/usr/bin/env bash
# ============================================================================
# lint.sh : Verilator and slang lint of every shipped build
# ============================================================================
# usage: scripts/lint.sh [TOP...]

set -uo pipefail
cd "$(dirname "$0")/.."

out=build/lint
mkdir -p "$out"
builds=("2 rtl/mr_td2.f" "4 rtl/mr_td4.f" "8 rtl/mr_rtl.f")
checkers=rtl/mr_chk.f
verilator_mode=()
slang_mode=()
status=0

# tops
# Without a top, every module is linted alone, and MR_LINT_UNIT turns on the
# waivers for its open interface ports.
tops=("$@")
if ((${#tops[@]} == 0)); then
  for file in rtl/mr_*.sv rtl/mem/*.sv; do
    name=$(basename "$file" .sv)
    [[ $name == *_pkg ]] || tops+=("$name")
  done
  verilator_mode=(+define+MR_LINT_UNIT)
  slang_mode=(--allow-toplevel-iface-ports)
fi

for file in rtl/lint_waivers.vlt "$checkers"; do
  [[ -f $file ]] || { echo "FAIL  lint  missing $file"; exit 1; }
done

# one tool on one build
run() {
  local tool=$1 dim=$2 top=$3
  shift 3
  local log=$out/${top}_td${dim}_$tool.log
  if "$@" >"$log" 2>&1; then
    echo "ok    $tool  td$dim  $top"
  else
    echo "FAIL  $tool  td$dim  $top  ($log)"
    grep -E -A4 '^%(Warning|Error)|(error|warning):' "$log" | head -30 | sed 's/^/      /'
    status=1
  fi
}

# A unit file missing from the list would only show as an unknown top.
listed=()
for top in "${tops[@]}"; do
  file=$(ls rtl/"$top".sv rtl/mem/"$top".sv 2>/dev/null | head -n 1)
  if [[ -n $file ]] && ! grep -qxF "$file" rtl/mr_rtl.f rtl/mr_if.f; then
    echo "FAIL  lint  $file is not listed in rtl/mr_rtl.f"
    status=1
  else
    listed+=("$top")
  fi
done

# Verilator needs more than the machine's 24 GB for the whole top at full
# size, so there it lints every unit alone and slang takes the whole top.
units=(mr_rx mr_route mr_adapt mr_vcsel mr_ibuf mr_tile mr_col mr_tx mr_cong mr_csr)

for build in "${builds[@]}"; do
  read -r dim list <<<"$build"
  for top in "${listed[@]}"; do
    if [[ $top == mr_top && $dim == 8 ]]; then
      for unit in "${units[@]}"; do
        run verilator "$dim" "$unit" \
          verilator --lint-only -Wall +define+MR_LINT_UNIT --top-module "$unit" \
          rtl/lint_waivers.vlt -f "$list" -f "$checkers"
      done
    else
      run verilator "$dim" "$top" \
        verilator --lint-only -Wall "${verilator_mode[@]}" --top-module "$top" \
        rtl/lint_waivers.vlt -f "$list" -f "$checkers"
    fi
    run slang "$dim" "$top" \
      slang -Werror --error-limit 0 "${slang_mode[@]}" --top "$top" \
      -f "$list" -f "$checkers"
  done
done

exit $status
