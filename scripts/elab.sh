#!/usr/bin/env bash
# ============================================================================
# elab.sh : Yosys elaboration check of the synthesis build
# ============================================================================
# usage: scripts/elab.sh TOP DIM...    (DIM 8 is rtl/mr_rtl.f, others rtl/mr_tdDIM.f)

set -uo pipefail
cd "$(dirname "$0")/.."

top=${1:?usage: scripts/elab.sh TOP DIM...}
shift
(($# > 0)) || set -- 2 8
out=build/elab
mkdir -p "$out"
status=0

if [[ -f rtl/$top.sv ]] && ! grep -qxF "rtl/$top.sv" rtl/mr_rtl.f; then
  echo "FAIL  elab  rtl/$top.sv is not listed in rtl/mr_rtl.f"
  exit 1
fi

for dim in "$@"; do
  if ((dim == 8)); then
    list=rtl/mr_rtl.f
  else
    list=rtl/mr_td$dim.f
  fi
  log=$out/${top}_td$dim.log
  bufs=$out/${top}_td$dim.bufs.il
  rm -f "$bufs"
  start=$SECONDS

  # read, loops and drivers, latches
  # The window's request counts unroll past slang's default limit of 4,000.
  yosys -q -l "$log" -p "
    read_slang -f $list --top $top --allow-toplevel-iface-ports --unroll-limit=16384
    hierarchy -top $top
    proc
    check -assert
    select -assert-none t:\$dlatch* t:\$adlatch* t:\$sr
    tee -q -o $bufs dump t:\$buf
  " >/dev/null 2>&1
  rc=$?

  # undriven nets
  # read_slang ties an undriven net to 'x through a $buf and check does not
  # see it, so every $buf fed by a constant holding an x bit is a failure.
  undriven=""
  if ((rc == 0)); then
    undriven=$(awk '
      /^ *cell \$buf /                         { xbit = 0; net = "" }
      /^ *connect \\A .*[0-9]+'"'"'[01xzm-]*x/ { xbit = 1 }
      /^ *connect \\Y /                        { net = $0; sub(/^ *connect \\Y /, "", net) }
      /^ *end$/ && xbit                        { print net; xbit = 0 }
    ' "$bufs")
  fi
  time=$((SECONDS - start))

  # report
  if ((rc != 0)); then
    echo "FAIL  elab  td$dim  $top  (${time} s, $log)"
    grep -E -A8 '^(ERROR|Warning)|error:' "$log" | head -40 | sed 's/^/      /'
    status=1
  elif [[ -n $undriven ]]; then
    echo "FAIL  elab  td$dim  $top  (${time} s, $(wc -l <<<"$undriven") undriven nets)"
    head -20 <<<"$undriven" | sed 's/^/      /'
    status=1
  else
    echo "ok    elab  td$dim  $top  (${time} s)"
  fi
done

exit $status
