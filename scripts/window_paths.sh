#!/usr/bin/env bash
# ============================================================================
# window_paths.sh : flop at every boundary between the window parts
# ============================================================================
# usage: scripts/window_paths.sh

set -euo pipefail
cd "$(dirname "$0")/.."

top=mr_ibuf_window
slang_args="--allow-toplevel-iface-ports --unroll-limit=16384 --no-implicit-memories"
out=build/window_paths
mkdir -p "$out"

# gate netlist with the parts kept
# The slang options are those of equiv_window.sh, with the hierarchy kept.
# Every instance below a part is flattened into it, and the parts are mapped
# to single-bit gates, so that a path is followed bit by bit and not through
# a whole word operator.
yosys -q -l "$out/yosys.log" -p "
  read_slang -f rtl/mr_rtl.f -D MR_RAM_MACROS --top $top $slang_args --keep-hierarchy
  hierarchy -top $top
  proc
  flatten A:top %n
  opt_clean
  memory_map
  opt -fast
  techmap
  opt -fast
  opt_clean
  write_json $out/window.json
" >/dev/null 2>&1 || {
  echo "FAIL  window_paths  $top does not synthesize ($out/yosys.log)"
  exit 1
}

# combinational paths per part and per crossing
python3 - "$out/window.json" "$top" <<'PY'
import collections, json, sys

netlist = json.load(open(sys.argv[1]))['modules']
top = netlist[sys.argv[2]]


def is_flop(kind):
    return 'DFF' in kind or 'DLATCH' in kind or kind.startswith(('$_SR', '$mem'))


def graph(module):
    """Bit fanout through the combinational cells of a module."""
    fanout = collections.defaultdict(list)
    fanin = collections.defaultdict(list)
    for cell in module['cells'].values():
        if is_flop(cell['type']) or cell['type'] in netlist:
            continue
        dirs = cell.get('port_directions', {})
        ins = [b for p, bits in cell['connections'].items() if dirs.get(p) == 'input'
               for b in bits if isinstance(b, int)]
        outs = [b for p, bits in cell['connections'].items() if dirs.get(p) == 'output'
                for b in bits if isinstance(b, int)]
        for i in ins:
            fanout[i].extend(outs)
        for o in outs:
            fanin[o].extend(ins)
    return fanout, fanin


def reach(start, edges):
    seen = set(start)
    todo = list(start)
    while todo:
        for nxt in edges.get(todo.pop(), ()):
            if nxt not in seen:
                seen.add(nxt)
                todo.append(nxt)
    return seen


def port_bits(module, direction):
    return {name: [b for b in port['bits'] if isinstance(b, int)]
            for name, port in module['ports'].items()
            if port['direction'] == direction and name not in ('clk', 'rst_n')}


# per part: outputs fed from an input, inputs that feed an output
parts = {}
for inst, cell in top['cells'].items():
    if cell['type'] not in netlist:
        continue
    module = netlist[cell['type']]
    if any(inner['type'] in netlist for inner in module['cells'].values()):
        sys.exit('FAIL  window_paths  part %s was not flattened' % inst)
    fanout, fanin = graph(module)
    ins = port_bits(module, 'input')
    outs = port_bits(module, 'output')
    from_in = reach([b for bits in ins.values() for b in bits], fanout)
    to_out = reach([b for bits in outs.values() for b in bits], fanin)
    pairs = collections.defaultdict(int)
    if cell['type'].startswith('mr_ibuf_window_send'):
        out_bits = {b: name for name, bits in outs.items() for b in bits}
        for name, bits in ins.items():
            for b in reach(bits, fanout):
                if b in out_bits:
                    pairs[(name, out_bits[b])] += 1
    parts[inst] = dict(cell=cell, module=module, from_in=from_in, to_out=to_out, pairs=pairs)

# window wiring: part outputs and part inputs by net bit
# Glue cells of the window itself, if any, are passed through.
fanout, fanin = graph(top)
drivers = {}
for inst, part in parts.items():
    module, cell = part['module'], part['cell']
    for name, port in module['ports'].items():
        if port['direction'] != 'output':
            continue
        for index, (inner, outer) in enumerate(zip(port['bits'], cell['connections'][name])):
            if isinstance(outer, int):
                drivers[outer] = (inst, name, index, isinstance(inner, int) and inner in part['from_in'])

crossings = collections.OrderedDict()
for inst, part in sorted(parts.items()):
    module, cell = part['module'], part['cell']
    for name, port in module['ports'].items():
        if port['direction'] != 'input' or name in ('clk', 'rst_n'):
            continue
        for inner, outer in zip(port['bits'], cell['connections'][name]):
            if not isinstance(outer, int):
                continue
            to_out = isinstance(inner, int) and inner in part['to_out']
            for source in reach([outer], fanin):
                if source in drivers:
                    sender, sender_port, _, from_in = drivers[source]
                    if sender == inst:
                        continue
                    key = (sender, sender_port, inst, name)
                    entry = crossings.setdefault(key, [0, 0, 0, 0])
                    entry[0] += 1
                    entry[1] += from_in
                    entry[2] += to_out
                    entry[3] += from_in and to_out

# report
print('%-36s %-28s %6s %8s %8s  %s' % ('From', 'To', 'Bits', 'From in', 'To out', 'Verdict'))
bad = 0
for (sender, sender_port, receiver, receiver_port), (bits, from_in, to_out, both) in crossings.items():
    verdict = 'VIOLATION' if both else 'ok'
    bad += both > 0
    print('%-36s %-28s %6d %8d %8d  %s' % ('%s.%s' % (sender, sender_port),
                                           '%s.%s' % (receiver, receiver_port),
                                           bits, from_in, to_out, verdict))

send = [p for inst, p in parts.items() if p['cell']['type'].startswith('mr_ibuf_window_send')]
paths = 0
for part in send:
    for (source, sink), bits in sorted(part['pairs'].items()):
        print('send input %-16s to output %-12s %6d bits  VIOLATION' % (source, sink, bits))
        paths += 1

print('crossings %d, violating %d, send input-to-output paths %d' % (len(crossings), bad, paths))
if not send:
    sys.exit('FAIL  window_paths  no instance of mr_ibuf_window_send found')
if bad or paths:
    print('FAIL  window_paths  %d violating crossings, %d send paths' % (bad, paths))
    sys.exit(1)
print('ok    window_paths  every crossing starts or ends at a flop')
PY
