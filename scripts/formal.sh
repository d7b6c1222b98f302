#!/usr/bin/env bash
# ============================================================================
# formal.sh : run the SymbiYosys proofs and report one line each
# ============================================================================
# usage: scripts/formal.sh [NAME...]

set -uo pipefail
cd "$(dirname "$0")/.."

list=formal/proofs.txt
out=$PWD/build/formal
limit=${FORMAL_TIMEOUT:-1800}
passed=0
failed=0

# Yosys abc can hang on a long temporary path.
export TMPDIR=/tmp

mkdir -p "$out"

fail() {
  echo "FAIL  $*"
  failed=$((failed + 1))
}

for tool in sby yosys yosys-abc yices-smt2 bitwuzla; do
  command -v "$tool" >/dev/null || fail "formal  $tool is not on PATH"
done
[[ -f $list ]] || { fail "formal  $list is missing"; echo "$passed passed, $failed failed"; exit 1; }

# small package
# The free list is proved with 16 slots. Its package copy differs from
# rtl/mr_pkg.sv in the two lines below and nothing else.
mkdir -p "$out/small"
sed -e 's/localparam int IBUF_FLITS = 512;/localparam int IBUF_FLITS = 16;/' \
  -e 's/localparam int SLOT_BITS = 9;/localparam int SLOT_BITS = 4;/' \
  rtl/mr_pkg.sv >"$out/small/mr_pkg.sv"
if (($(diff rtl/mr_pkg.sv "$out/small/mr_pkg.sv" | grep -c '^>') != 2)); then
  fail "formal  IBUF_FLITS or SLOT_BITS not found in rtl/mr_pkg.sv"
fi

# tile package
# The tile arbiters are proved with ages of 2 bits, which saturate after
# three cycles. This copy differs from rtl/mr_pkg.sv in that line only.
mkdir -p "$out/tile"
sed -e 's/localparam int AGE_BITS = 10;/localparam int AGE_BITS = 2;/' \
  rtl/mr_pkg.sv >"$out/tile/mr_pkg.sv"
if (($(diff rtl/mr_pkg.sv "$out/tile/mr_pkg.sv" | grep -c '^>') != 1)); then
  fail "formal  AGE_BITS not found in rtl/mr_pkg.sv"
fi

while read -r -u 3 name file task; do
  [[ -z $name || $name == \#* ]] && continue
  (($# == 0)) || [[ " $* " == *" $name "* ]] || continue
  if [[ ! -f formal/$file ]]; then
    fail "$name  (formal/$file is missing)"
    continue
  fi
  missing=$(awk '/^\[/ { files = ($0 == "[files]"); next } files && NF { print $NF }' "formal/$file" |
    while read -r source; do [[ -f formal/$source ]] || echo "${source#../}"; done)
  if [[ -n $missing ]]; then
    fail "$name  ($(echo $missing) missing)"
    continue
  fi

  # run
  dir=$out/$name
  start=$SECONDS
  (cd formal && timeout "$limit" sby -f -d "$dir" "$file" "$task") >"$out/$name.log" 2>&1
  rc=$?
  time=$((SECONDS - start))

  # result
  # Only a PASS of the whole task counts. Timeout, error and UNKNOWN fail.
  mode=$(awk '$1 == "mode" { print $2 }' "$dir/config.sby" 2>/dev/null)
  depth=$(awk '$1 == "depth" { print $2 }' "$dir/config.sby" 2>/dev/null)
  engine=$(awk '/^\[engines\]/ { getline; print; exit }' "$dir/config.sby" 2>/dev/null)
  if ((rc == 124)); then
    fail "$name  timeout after $limit s"
  elif ((rc != 0)) || ! grep -q 'DONE (PASS, rc=0)' "$dir/logfile.txt" 2>/dev/null; then
    fail "$name  ($engine, ${time} s, $out/$name.log)"
    grep -E 'failed assertion|unreached cover|ERROR|Error' "$out/$name.log" | head -5 | sed 's/^/      /'
  else
    case $mode in
      prove) result=unbounded ;;
      cover) result="covers reached within depth ${depth:-20}" ;;
      *) result="depth ${depth:-20}" ;;
    esac
    echo "pass  $name  $result  ($engine, ${time} s)"
    passed=$((passed + 1))
  fi
done 3<"$list"

echo "$passed passed, $failed failed"
((failed == 0))
