#!/usr/bin/env python3
"""Flop bits per unit and per structure of one configuration (make size).

Usage: size_report.py NETLIST.il [MIN_BITS]. NETLIST is the flattened RTLIL that Yosys
writes after read_slang, proc, memory -nomap and light optimisation, with the RAM macros
as black boxes. Flop bits are the WIDTH of every flop cell plus WIDTH x SIZE of every
memory left to the flow (each becomes flops: the mapping keeps at most 4,096 bits in
flops); macro instances are counted per unit. The unit is the first instance level below
the top (g_port[p] levels skipped). Every line of the report comes from a parsed cell; a
cell or parameter that cannot be parsed, or a netlist without cells, fails the run.
"""
import collections
import re
import sys

FLOPS = {'$dff', '$dffe', '$adff', '$adffe', '$sdff', '$sdffe', '$sdffce', '$aldff',
         '$aldffe', '$dffsr', '$dffsre', '$ff'}


def unit_of(name):
    parts = name.lstrip('\\').split('.')
    first = parts[0]
    if first.startswith('g_port') and len(parts) > 1:
        first = parts[1]
    return first[2:] if first.startswith('u_') else 'top'


def value(text):
    text = text.strip()
    if re.fullmatch(r'-?\d+', text):
        return int(text)
    match = re.fullmatch(r"(\d+)'([01]+)", text)
    if match:
        return int(match.group(2), 2)
    raise ValueError('unparsed parameter value: ' + text)


def cells_of(path):
    cells = []
    cur = None
    with open(path, encoding='utf-8') as handle:
        for raw in handle:
            line = raw.strip()
            if line.startswith('cell '):
                _, typ, name = line.split(None, 2)
                cur = {'type': typ, 'name': name, 'par': {}, 'q': name}
            elif cur is not None and line.startswith('parameter '):
                parts = line.split(None, 2)
                if len(parts) != 3:
                    raise ValueError('unparsed parameter line: ' + line)
                cur['par'][parts[1]] = parts[2]
            elif cur is not None and line.startswith('connect \\Q '):
                cur['q'] = line.split(None, 2)[2].lstrip('{ ').split()[0]
            elif cur is not None and line == 'end':
                cells.append(cur)
                cur = None
    return cells


def main():
    if len(sys.argv) not in (2, 3):
        sys.exit('usage: size_report.py NETLIST.il [MIN_BITS]')
    min_bits = int(sys.argv[2]) if len(sys.argv) == 3 else 512
    cells = cells_of(sys.argv[1])
    if not cells:
        sys.exit('size_report: no cells in ' + sys.argv[1])
    regs = collections.Counter()
    mems = collections.Counter()
    macros = collections.Counter()
    kinds = collections.Counter()
    mem_list = []
    reg_list = collections.Counter()
    for cell in cells:
        typ = cell['type']
        if typ in FLOPS:
            sig = re.sub(r'\[\d+(:\d+)?\]$', '', cell['q'])
            unit = unit_of(sig)
            bits = value(cell['par']['\\WIDTH'])
            regs[unit] += bits
            reg_list[(unit, sig.lstrip('\\'))] += bits
        elif typ == '$mem_v2':
            unit = unit_of(cell['name'])
            width = value(cell['par']['\\WIDTH'])
            depth = value(cell['par']['\\SIZE'])
            mems[unit] += width * depth
            mem_list.append((unit, cell['par']['\\MEMID'].strip('"\\'), width, depth))
        elif typ.startswith('\\fake'):
            unit = unit_of(cell['name'])
            macros[unit] += 1
            kinds[(unit, typ.lstrip('\\'))] += 1
        elif typ.startswith('$mem') or typ.startswith('$_') or typ.startswith('$dlatch'):
            sys.exit('size_report: unexpected cell %s %s' % (typ, cell['name']))
    units = sorted(set(regs) | set(mems) | set(macros), key=lambda u: -(regs[u] + mems[u]))
    print('%-12s %9s %9s %9s %7s' % ('unit', 'registers', 'arrays', 'flops', 'macros'))
    for unit in units:
        print('%-12s %9d %9d %9d %7d' % (unit, regs[unit], mems[unit], regs[unit] + mems[unit],
                                         macros[unit]))
    print('%-12s %9d %9d %9d %7d' % ('total', sum(regs.values()), sum(mems.values()),
                                     sum(regs.values()) + sum(mems.values()),
                                     sum(macros.values())))
    print('\nmacros per unit and kind')
    for (unit, kind), count in sorted(kinds.items()):
        print('  %-12s %-22s %4d' % (unit, kind, count))
    print('\nflop arrays (width x depth = bits), largest first')
    for unit, name, width, depth in sorted(mem_list, key=lambda m: -m[2] * m[3]):
        if width * depth >= min_bits:
            print('  %-10s %-66s %5d x %5d = %6d' % (unit, name, width, depth, width * depth))
    print('\nregisters of at least %d bits (one signal)' % min_bits)
    for (unit, name), bits in sorted(reg_list.items(), key=lambda r: -r[1]):
        if bits >= min_bits:
            print('  %-10s %-76s %6d' % (unit, name, bits))


if __name__ == '__main__':
    main()
